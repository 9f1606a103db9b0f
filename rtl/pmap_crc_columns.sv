module pmap_crc_columns
  import pmap_crc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pipe_en,
    input  crc_constants_t       [1:0] constgen_columns_constants,
    input  crc_columns_request_t       requester_columns_request,
    output crc_columns_result_t        columns_requester_result
);

  localparam int unsigned WINDOW_BYTES = 1 << CRC_DISTANCE_W;

  crc_column_row_t    [        CRC_MAX_W-1:0] rows;
  crc_byte_columns_t  [       WINDOW_BYTES:0] window;
  crc_field_columns_t [CRC_COLUMN_FIELDS-1:0] columns;

  logic                                       valid_d1;
  crc_field_columns_t [CRC_COLUMN_FIELDS-1:0] columns_d1;
  crc_byte_columns_t  [    CRC_END_BYTES-1:0] end_columns_d1;

  // rows of the requested width, zero above it
  always_comb begin
    for (int unsigned row = 0; row < CRC_MAX_W; row++) begin
      rows[row] = '0;
      for (int unsigned width = 0; width < pmap_pkg::CRC_WIDTHS; width++) begin
        if ((row < CRC_WIDTH_BITS[width]) &&
            (requester_columns_request.select == crc_select_e'(width))) begin
          rows[row] = constgen_columns_constants[requester_columns_request.bank]
              .columns[CRC_ROW_BASE[width]+row];
        end
      end
    end
  end

  // columns of the last bytes of the aligned image by distance, zero past the reach
  for (genvar distance = 0; distance <= WINDOW_BYTES; distance++) begin : g_distance
    for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_bit
      for (genvar row = 0; row < CRC_MAX_W; row++) begin : g_row
        if (distance < CRC_COLUMN_REACH_BYTES) begin : g_reach
          assign window[distance][bit_index][row] =
              rows[row][8*(CRC_IMAGE_BYTES-1-distance)+bit_index];
        end else begin : g_beyond
          assign window[distance][bit_index][row] = 1'b0;
        end
      end
    end
  end

  // field bits 7:0 lie at the requested distance, bits 15:8 one byte further back
  for (genvar field = 0; field < CRC_COLUMN_FIELDS; field++) begin : g_field
    crc_distance_t low_byte;

    assign low_byte = requester_columns_request.distance[field];
    assign columns[field] = crc_field_columns_t'({window[{1'b0, low_byte}+1'b1], window[low_byte]});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else if (pipe_en) begin
      valid_d1 <= requester_columns_request.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      columns_d1     <= columns;
      end_columns_d1 <= window[CRC_END_BYTES-1:0];
    end
  end

  assign columns_requester_result.valid       = valid_d1;
  assign columns_requester_result.columns     = columns_d1;
  assign columns_requester_result.end_columns = end_columns_d1;

endmodule
