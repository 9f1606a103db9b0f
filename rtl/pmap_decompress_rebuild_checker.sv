module pmap_decompress_rebuild_checker
  import pmap_pkg::*;
  import pmap_decompress_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      pipe_en,
    input logic      valid_s25,
    // the checker reads the valid bit, reason, layers, region and edit kind
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_ctrl_t ctrl_s34,
    input phv_t      phv_s34,
    input edit_t     edit_s34
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned REBUILD_STAGES = 9;
  localparam int unsigned REPLACE_MAX_BYTES = IR_PREFIX_BYTES + IPV6_BYTES + UDP_BYTES + RTP_BYTES;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic [REBUILD_STAGES-1:0] valid_chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_chain <= '0;
    end else if (pipe_en) begin
      valid_chain <= {valid_chain[REBUILD_STAGES-2:0], valid_s25};
    end
  end

  logic rebuilt;
  assign rebuilt = ctrl_s34.valid && (edit_s34.kind == EDIT_REBUILD);

  fixed_latency :
  assert property (ctrl_s34.valid == valid_chain[REBUILD_STAGES-1])
  else $error("pmap_decompress_rebuild: output valid does not follow its input nine stages on");

  edit_kinds :
  assert property (ctrl_s34.valid |-> (edit_s34.kind == EDIT_REBUILD) ||
                   (edit_s34.kind == EDIT_KEEP))
  else $error("pmap_decompress_rebuild: edit kind %0d", edit_s34.kind);

  rebuild_region :
  assert property (rebuilt |-> phv_s34.ip_valid &&
                   (phv_s34.header_length > phv_s34.comp_offset) &&
                   (32'(phv_s34.header_length) - 32'(phv_s34.comp_offset) <= REPLACE_MAX_BYTES))
  else
    $error(
        "pmap_decompress_rebuild: replaced region %0d to %0d",
        phv_s34.comp_offset,
        phv_s34.header_length
    );

  rebuild_layers :
  assert property (rebuilt |-> (!phv_s34.rtp_valid || phv_s34.udp_valid) &&
                   (phv_s34.ip_offset == phv_s34.comp_offset))
  else $error("pmap_decompress_rebuild: layer set or offset out of order");

  growth_kept :
  assert property (ctrl_s34.valid && (ctrl_s34.reason == REASON_PASS_GROWTH) |->
                   (edit_s34.kind == EDIT_KEEP))
  else $error("pmap_decompress_rebuild: a growth pass carries an edit");

endmodule

bind pmap_decompress_rebuild pmap_decompress_rebuild_checker u_pmap_decompress_rebuild_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .pipe_en  (pipe_en),
    .valid_s25(ctx_decomp_ctrl_s25.valid),
    .ctrl_s34 (decomp_action_ctrl_s34),
    .phv_s34  (decomp_action_phv_s34),
    .edit_s34 (decomp_action_edit_s34)
);
