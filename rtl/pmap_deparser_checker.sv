module pmap_deparser_checker
  import pmap_pkg::*;
#(
    parameter int unsigned COUNT_W = HDR_OFFSET_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                pipe_en,
    input logic                packet_s34,
    input logic                drop_s34,
    input edit_e               kind_s34,
    input logic  [        6:0] comp_length_s34,
    input logic  [COUNT_W-1:0] replace_start_s34,
    input logic  [COUNT_W-1:0] replace_end_s34,
    input logic  [COUNT_W-1:0] insert_end_s34,
    input logic                request_valid,
    input logic                request_drop,
    input logic  [        7:0] request_new_length,
    input logic  [        7:0] request_source_skip,
    input logic  [  HDR_W-1:0] request_new_header
);

  localparam int MAX_GROWTH = MAX_GROWTH_BYTES;
  localparam int MAX_SHRINK = HDR_BYTES - 1;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic kept;
  int   request_shift;
  logic tail_clear;

  assign kept = packet_s34 && !drop_s34;
  assign request_shift = int'(request_new_length) - int'(request_source_skip);

  always_comb begin
    tail_clear = 1'b1;
    for (int unsigned index = 0; index < HDR_BYTES; index++) begin
      if ((index >= 32'(request_new_length)) && (request_new_header[8*index+:8] != '0)) begin
        tail_clear = 1'b0;
      end
    end
  end

  comp_length_bounded :
  assert property (pipe_en && kept && (kind_s34 == EDIT_COMPRESSED) |->
                   comp_length_s34 <= 7'(COMP_HDR_BYTES))
  else $error("pmap_deparser: compressed header of %0d bytes", comp_length_s34);

  replace_ordered :
  assert property (pipe_en && kept |-> replace_start_s34 <= replace_end_s34)
  else
    $error(
        "pmap_deparser: replaced region %0d to %0d reversed", replace_start_s34, replace_end_s34
    );

  insert_inside_window :
  assert property (pipe_en && kept |-> 32'(insert_end_s34) <= HDR_BYTES)
  else $error("pmap_deparser: new header ends at byte %0d, past the window", insert_end_s34);

  request_lengths :
  assert property (request_valid && !request_drop |->
                   (request_new_length <= 8'(HDR_BYTES)) && (request_source_skip <= 8'(HDR_BYTES)))
  else
    $error(
        "pmap_deparser: new_length %0d source_skip %0d past the window",
        request_new_length,
        request_source_skip
    );

  request_shift_range :
  assert property (request_valid && !request_drop |->
                   (request_shift <= MAX_GROWTH) && (request_shift >= -MAX_SHRINK))
  else $error("pmap_deparser: shift %0d outside the realigner's range", request_shift);

  request_header_clear :
  assert property (request_valid |-> tail_clear)
  else $error("pmap_deparser: new header bytes past new_length are not zero");

endmodule

bind pmap_deparser pmap_deparser_checker #(
    .COUNT_W(COUNT_W)
) u_pmap_deparser_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .pipe_en            (pipe_en),
    .packet_s34         (packet),
    .drop_s34           (action_deparser_ctrl_s34.drop),
    .kind_s34           (action_deparser_edit_s34.kind),
    .comp_length_s34    (action_deparser_edit_s34.comp_length),
    .replace_start_s34  (replace_start),
    .replace_end_s34    (replace_end),
    .insert_end_s34     (insert_end),
    .request_valid      (deparser_realigner_req_s41.valid),
    .request_drop       (deparser_realigner_req_s41.drop),
    .request_new_length (deparser_realigner_req_s41.new_length),
    .request_source_skip(deparser_realigner_req_s41.source_skip),
    .request_new_header (deparser_realigner_req_s41.new_header)
);
