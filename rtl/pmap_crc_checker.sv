module pmap_crc_checker
  import pmap_crc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pipe_en,
    input logic                        ctrl_bank_active,
    input logic                        ctrl_crc_generate_start,
    input logic                        crc_ctrl_generate_done,
    input logic        [CRC_LANES-1:0] request_valid,
    input logic        [CRC_LANES-1:0] request_bank,
    input logic                        columns_request_valid,
    input logic                        columns_request_bank,
    input crc_select_e                 columns_request_select,
    input logic                        columns_result_valid
);

  localparam int unsigned LAST = CRC_LANE_STAGES - 1;
  localparam int unsigned BASE_LANE = 1;

  function automatic int unsigned lane_stages(input int unsigned lane);
    return (lane == BASE_LANE) ? CRC_BASE_LANE_STAGES : CRC_LANE_STAGES;
  endfunction

  logic [CRC_LANES-1:0][CRC_LANE_STAGES-1:0] valid_q;
  logic [CRC_LANES-1:0][CRC_LANE_STAGES-1:0] bank_q;
  logic                                      columns_valid_q;
  logic                                      columns_bank_q;
  logic                                      generating_q;
  logic                                      target_q;
  logic                                      target_in_use;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // bank being generated, from the start pulse until done returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generating_q <= 1'b0;
      target_q     <= 1'b0;
    end else if (ctrl_crc_generate_start) begin
      generating_q <= 1'b1;
      target_q     <= !ctrl_bank_active;
    end else if (crc_ctrl_generate_done) begin
      generating_q <= 1'b0;
    end
  end

  // requests in flight per lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      columns_valid_q <= 1'b0;
    end else if (pipe_en) begin
      for (int unsigned lane = 0; lane < CRC_LANES; lane++) begin
        valid_q[lane] <= {valid_q[lane][LAST-1:0], request_valid[lane]};
      end
      columns_valid_q <= columns_request_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      for (int unsigned lane = 0; lane < CRC_LANES; lane++) begin
        bank_q[lane] <= {bank_q[lane][LAST-1:0], request_bank[lane]};
      end
      columns_bank_q <= columns_request_bank;
    end
  end

  always_comb begin
    target_in_use = columns_request_valid && (columns_request_bank == target_q);
    target_in_use = target_in_use || (columns_valid_q && (columns_bank_q == target_q));
    for (int unsigned lane = 0; lane < CRC_LANES; lane++) begin
      target_in_use = target_in_use || (request_valid[lane] && (request_bank[lane] == target_q));
      for (int unsigned stage = 0; stage < lane_stages(lane); stage++) begin
        target_in_use = target_in_use ||
            (valid_q[lane][stage] && (bank_q[lane][stage] == target_q));
      end
    end
  end

  generated_bank_unused :
  assert property (generating_q |-> !target_in_use)
  else $error("pmap_crc: bank %0d read while its constants are being generated", target_q);

  columns_select_in_range :
  assert property (columns_request_valid |->
                   columns_request_select inside {CRC_SELECT_3, CRC_SELECT_7,
                                                              CRC_SELECT_8, CRC_SELECT_32})
  else $error("pmap_crc: column width select %0d", columns_request_select);

  columns_follow_request :
  assert property (columns_result_valid == columns_valid_q)
  else
    $error(
        "pmap_crc: column result valid %0b, request %0d enabled cycle ago valid %0b",
        columns_result_valid,
        CRC_COLUMN_STAGES,
        columns_valid_q
    );

endmodule

bind pmap_crc pmap_crc_checker u_pmap_crc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_en(pipe_en),
    .ctrl_bank_active(ctrl_bank_active),
    .ctrl_crc_generate_start(ctrl_crc_generate_start),
    .crc_ctrl_generate_done(crc_ctrl_generate_done),
    .request_valid({
      compress_crc_out_request_s26.valid,
      decompress_crc_base_request_s21.valid,
      decompress_crc_ir_request_s16.valid
    }),
    .request_bank({
      compress_crc_out_request_s26.bank,
      decompress_crc_base_request_s21.bank,
      decompress_crc_ir_request_s16.bank
    }),
    .columns_request_valid(ctx_crc_columns_request_s23.valid),
    .columns_request_bank(ctx_crc_columns_request_s23.bank),
    .columns_request_select(ctx_crc_columns_request_s23.select),
    .columns_result_valid(crc_ctx_columns_result_s24.valid)
);
