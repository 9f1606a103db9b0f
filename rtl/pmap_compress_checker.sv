module pmap_compress_checker
  import pmap_pkg::*;
  import pmap_compress_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 pipe_en,
    // the checker reads each table's stride and the records' valid, type and tag fields
    /* verilator lint_off UNUSEDSIGNAL */
    input profile_raw_t     [1:0][PROFILES-1:0] ctrl_profile_table,
    input logic                                 ctrl_bank_active,
    input comp_reciprocal_t [1:0][PROFILES-1:0] reciprocal_table,
    input logic                                 reciprocal_busy,
    input pkt_ctrl_t                            ctrl_s25,
    input comp_side_t                           side_s25,
    input logic                                 side_valid_s25,
    input ctx_comp_result_t                     result_s25,
    input pkt_ctrl_t                            ctrl_s34,
    input edit_t                                edit_s34
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PACK_STAGES = 9;
  localparam int unsigned TYPE_BIT = 8 * 2 + 6;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  function automatic comp_reciprocal_t expected_reciprocal(input profile_raw_t raw);
    comp_reciprocal_t expected;
    logic [63:0] divisor;
    logic [63:0] quotient;
    divisor = 64'(profile_stride(raw));
    if (divisor == '0) begin
      divisor = 64'd1;
    end
    quotient = (64'd1 << RECIPROCAL_W) / divisor;
    expected.unit = quotient[RECIPROCAL_W];
    expected.multiplier = quotient[RECIPROCAL_W-1:0];
    return expected;
  endfunction

  // reciprocals

  reciprocal_before_flip :
  assert property ((ctrl_bank_active != $past(ctrl_bank_active)) |-> !$past(reciprocal_busy))
  else $error("pmap_compress: bank flipped while the reciprocals were still being made");

  for (genvar profile = 0; profile < PROFILES; profile++) begin : g_profile
    reciprocal_exact :
    assert property (!reciprocal_busy |->
                     (reciprocal_table[ctrl_bank_active][profile] ==
                      expected_reciprocal(
        ctrl_profile_table[ctrl_bank_active][profile]
    )))
    else
      $error(
          "pmap_compress: profile %0d reciprocal %h, stride %0d",
          profile,
          reciprocal_table[ctrl_bank_active][profile],
          profile_stride(
              ctrl_profile_table[ctrl_bank_active][profile]
          )
      );
  end

  // the loop's result against the packet it belongs to
  logic packet_s25;
  logic loop_packet_s25;

  assign packet_s25 = ctrl_s25.valid && (ctrl_s25.maint_op == MAINT_NONE);
  assign loop_packet_s25 = packet_s25 && !ctrl_s25.drop && (ctrl_s25.mode == MODE_COMPRESS) &&
      ctrl_s25.ctx_valid && side_s25.fit;

  side_in_step :
  assert property (ctrl_s25.valid |-> (side_s25.tag == ctrl_s25.tag))
  else
    $error("pmap_compress: preparation tag %0d meets packet tag %0d", side_s25.tag, ctrl_s25.tag);

  side_valid_in_step :
  assert property (side_valid_s25 |-> packet_s25 && side_s25.fit)
  else $error("pmap_compress: preparation record without its packet");

  extension_never_fits :
  assert property (ctrl_s25.valid |-> !(side_s25.extension && side_s25.fit))
  else $error("pmap_compress: tag %0d fits its profile with an extension header", ctrl_s25.tag);

  result_for_context :
  assert property (result_s25.valid == loop_packet_s25)
  else
    $error(
        "pmap_compress: loop result valid %0b for a packet that %0s one",
        result_s25.valid,
        loop_packet_s25 ? "needs" : "needs no"
    );

  no_compressed_from_none :
  assert property (result_s25.valid && (result_s25.state == COMP_STATE_NONE) |->
                   (result_s25.packet_type == COMP_TYPE_IR))
  else $error("pmap_compress: packet type %0d from the none state", result_s25.packet_type);

  compressed_needs_full :
  assert property (result_s25.valid && (result_s25.packet_type == COMP_TYPE_COMPRESSED) |->
                   (result_s25.state == COMP_STATE_FULL))
  else $error("pmap_compress: compressed format from state %0d", result_s25.state);

  result_type_known :
  assert property (result_s25.valid |-> (result_s25.packet_type != COMP_TYPE_UNUSED))
  else $error("pmap_compress: loop result of packet type 3");

  // the same rule where the packet leaves
  logic [PACK_STAGES-1:0] none_chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      none_chain <= '0;
    end else if (pipe_en) begin
      none_chain <= {
        none_chain[PACK_STAGES-2:0], result_s25.valid && (result_s25.state == COMP_STATE_NONE)
      };
    end
  end

  none_leaves_as_ir :
  assert property (ctrl_s34.valid && none_chain[PACK_STAGES-1] &&
                   (edit_s34.kind == EDIT_COMPRESSED) |->
                   (comp_type_e'(edit_s34.comp_bytes[TYPE_BIT+:2]) == COMP_TYPE_IR))
  else
    $error("pmap_compress: a none-state packet left as type %0d", edit_s34.comp_bytes[TYPE_BIT+:2]);

  // edits
  pass_keeps :
  assert property (ctrl_s34.valid && ((ctrl_s34.mode != MODE_COMPRESS) || ctrl_s34.drop ||
                                      (ctrl_s34.maint_op != MAINT_NONE)) |->
                   (edit_s34.kind == EDIT_KEEP))
  else
    $error(
        "pmap_compress: a packet in mode %0d leaves with edit %0d", ctrl_s34.mode, edit_s34.kind
    );

  compressed_edits :
  assert property (ctrl_s34.valid && (ctrl_s34.maint_op == MAINT_NONE) && !ctrl_s34.drop &&
                   (ctrl_s34.mode == MODE_COMPRESS) |->
                   (edit_s34.kind == EDIT_COMPRESSED) && ctrl_s34.ctx_valid &&
                   (edit_s34.comp_length != '0) &&
                   (32'(edit_s34.comp_length) <= COMP_HDR_BYTES))
  else
    $error(
        "pmap_compress: compressed packet with edit %0d of %0d bytes",
        edit_s34.kind,
        edit_s34.comp_length
    );

endmodule

bind pmap_compress pmap_compress_checker u_pmap_compress_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_en           (pipe_en),
    .ctrl_profile_table(ctrl_profile_table),
    .ctrl_bank_active  (ctrl_bank_active),
    .reciprocal_table  (reciprocal_prepare_table),
    .reciprocal_busy   (reciprocal_busy),
    .ctrl_s25          (ctx_compress_ctrl_s25),
    .side_s25          (prepare_pack_side_s25),
    .side_valid_s25    (side_valid_s25),
    .result_s25        (ctx_compress_result_s25),
    .ctrl_s34          (compress_action_ctrl_s34),
    .edit_s34          (compress_action_edit_s34)
);
