module pmap_crc_lane
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
#(
    parameter int unsigned STAGES = CRC_LANE_STAGES
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 pipe_en,
    input  crc_constants_t [1:0] constgen_lane_constants,
    input  crc_request_t         requester_lane_request,
    output crc_result_t          lane_requester_result
);

  // stage 1: fold the initial value in and align the image end to byte 71
  logic [ CRC_SEED_W-1:0]                 seed;
  logic [CRC_IMAGE_W-1:0]                 folded_image;
  logic [CRC_SHIFT_W-1:0]                 shift_bytes;
  logic [CRC_IMAGE_W-1:0]                 aligned_image;
  logic [ CRC_TAIL_W-1:0]                 tail_index;
  logic [  CRC_BANKS-1:0][CRC_WIDTHS-1:0] set_used;

  logic                                   valid_d1;
  logic [  CRC_BANKS-1:0][CRC_WIDTHS-1:0] set_used_d1;
  logic [ CRC_TAIL_W-1:0]                 tail_index_d1;
  logic [CRC_IMAGE_W-1:0]                 image_d1;

  assign seed = constgen_lane_constants[requester_lane_request.bank]
      .seed[requester_lane_request.select];
  assign folded_image = requester_lane_request.image ^ CRC_IMAGE_W'(seed);
  assign shift_bytes = CRC_SHIFT_W'(CRC_IMAGE_BYTES) - requester_lane_request.length;
  assign aligned_image = folded_image << {shift_bytes, 3'b000};
  assign tail_index = (requester_lane_request.length < CRC_LENGTH_W'(CRC_TAILS - 1)) ?
      CRC_TAIL_W'(requester_lane_request.length) : CRC_TAIL_W'(CRC_TAILS - 1);

  // one constant set of the eight, by bank and width
  for (genvar bank = 0; bank < CRC_BANKS; bank++) begin : g_bank_used
    for (genvar width = 0; width < CRC_WIDTHS; width++) begin : g_width_used
      assign set_used[bank][width] = (requester_lane_request.bank == (bank != 0)) &&
          (requester_lane_request.select == crc_select_e'(width));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else if (pipe_en) begin
      valid_d1 <= requester_lane_request.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      set_used_d1   <= set_used;
      tail_index_d1 <= tail_index;
      image_d1      <= aligned_image;
    end
  end

  // stage 2: and-xor every stored row with the image in partial sums of 64 bits
  // Each set gets its own copy of the image, zero unless the set is in use, so the rows of every
  // set are simply ORed per CRC bit. Rows above the width have no set in use and come out zero.
  logic            [CRC_BANKS-1:0][     CRC_WIDTHS-1:0][CRC_IMAGE_W-1:0] set_image;
  logic            [CRC_BANKS-1:0][CRC_STORED_ROWS-1:0]                  stored_tail;
  crc_column_row_t [CRC_MAX_W-1:0]                                       terms;
  logic            [CRC_MAX_W-1:0][   CRC_PARTIALS-1:0]                  partial;
  crc_value_t                                                            tail;

  for (genvar bank = 0; bank < CRC_BANKS; bank++) begin : g_bank_image
    for (genvar width = 0; width < CRC_WIDTHS; width++) begin : g_width_image
      assign set_image[bank][width] = image_d1 & {CRC_IMAGE_W{set_used_d1[bank][width]}};
    end
    assign stored_tail[bank] = constgen_lane_constants[bank].tail[tail_index_d1];
  end

  always_comb begin
    for (int unsigned row = 0; row < CRC_MAX_W; row++) begin
      terms[row] = '0;
      tail[row]  = 1'b0;
      for (int unsigned bank = 0; bank < CRC_BANKS; bank++) begin
        for (int unsigned width = 0; width < CRC_WIDTHS; width++) begin
          if (row < CRC_WIDTH_BITS[width]) begin
            terms[row] |= set_image[bank][width] &
                constgen_lane_constants[bank].columns[CRC_ROW_BASE[width]+row];
            tail[row] |= set_used_d1[bank][width] & stored_tail[bank][CRC_ROW_BASE[width]+row];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < CRC_MAX_W; row++) begin
      for (int unsigned part = 0; part < CRC_PARTIALS; part++) begin
        partial[row][part] = ^terms[row][part*CRC_PARTIAL_BITS+:CRC_PARTIAL_BITS];
      end
    end
  end

  // stage 3: finish the sums
  // A two-stage lane finishes them in stage 2, behind the partial sums.
  if (STAGES == CRC_LANE_STAGES) begin : g_split_sum
    logic                                         valid_d2;
    logic       [CRC_MAX_W-1:0][CRC_PARTIALS-1:0] partial_d2;
    crc_value_t                                   tail_d2;
    crc_value_t                                   value;
    logic                                         valid_d3;
    crc_value_t                                   value_d3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_d2 <= 1'b0;
      end else if (pipe_en) begin
        valid_d2 <= valid_d1;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        partial_d2 <= partial;
        tail_d2    <= tail;
      end
    end

    always_comb begin
      for (int unsigned row = 0; row < CRC_MAX_W; row++) begin
        value[row] = (^partial_d2[row]) ^ tail_d2[row];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_d3 <= 1'b0;
      end else if (pipe_en) begin
        valid_d3 <= valid_d2;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        value_d3 <= value;
      end
    end

    assign lane_requester_result.valid = valid_d3;
    assign lane_requester_result.value = value_d3;
  end else begin : g_joined_sum
    crc_value_t value;
    logic       valid_d2;
    crc_value_t value_d2;

    always_comb begin
      for (int unsigned row = 0; row < CRC_MAX_W; row++) begin
        value[row] = (^partial[row]) ^ tail[row];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_d2 <= 1'b0;
      end else if (pipe_en) begin
        valid_d2 <= valid_d1;
      end
    end

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        value_d2 <= value;
      end
    end

    assign lane_requester_result.valid = valid_d2;
    assign lane_requester_result.value = value_d2;
  end

endmodule
