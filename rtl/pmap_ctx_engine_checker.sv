// a checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pmap_ctx_engine_checker
  import pmap_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::ctx_comp_result_t;
  import pmap_compress_pkg::COMP_TYPE_COMPRESSED;
  import pmap_compress_pkg::COMP_STATE_FULL;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   pipe_en,
    input ctx_slots_t                             slot,
    input logic                                   pred_same_s25,
    input logic             [CTX_FORWARD_DEPTH:0] forward_s24,
    input ctx_final_t                             final_s25,
    input ctx_word_t                              resolved_word_s25,
    input ctx_word_t                              comp_engine_found_s25,
    input logic                                   comp_engine_start_s25,
    input logic                                   comp_master_s25,
    input logic                                   comp_ipv6_s25,
    input ctx_word_t                              decomp_engine_found_s25,
    input ctx_word_t                              decomp_engine_final_s25,
    input ctx_verdict_e                           decomp_engine_verdict_s25,
    input logic                                   no_context_s25,
    input logic                                   element_valid_s26,
    input fb_element_t                            element_s26,
    input logic                                   ctx_feedback_valid,
    input ctx_comp_result_t                       ctx_compress_result_s25,
    input logic                                   decomp_result_rebuild_s25,
    input logic                                   ctx_ctrl_readout_valid,
    input logic                                   memory_write_s25,
    input logic                                   rst_n_sample,
    input logic                                   memory_write_any,
    input ctx_word_t        [    STASH_DEPTH-1:0] stash_state
);

  localparam int unsigned TAG_LSB = 336;
  localparam int unsigned UNACK_LSB = 340;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  ctx_slot_t slot_s25;
  logic      reader_s25;
  logic      comp_reader_s25;
  logic      decomp_reader_s25;

  assign slot_s25 = slot[CTX_WRITE_STAGE];
  assign reader_s25 = slot_s25.read;
  assign comp_reader_s25 = slot_s25.read &&
      (((slot_s25.op == CTX_OP_COMPRESS) && !slot_s25.learned) ||
       (slot_s25.op == CTX_OP_FEEDBACK) || (slot_s25.op == CTX_OP_INSERT));
  assign decomp_reader_s25 = slot_s25.read &&
      ((slot_s25.op == CTX_OP_DECOMP_DYN) || (slot_s25.op == CTX_OP_DECOMP_COMP));

  // Shadow of the last state each context was left with, in admission order. Every
  // older writer has passed S25 by the time a reader is there, so the state the reader
  // resolves must equal it whatever the mix of speculation, forwarding and memory. The
  // model updates with blocking assignments after its check in the same edge.
  ctx_word_t shadow[ctx_id_t];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else if (pipe_en) begin
      if (reader_s25 && shadow.exists(slot_s25.ctx_id)) begin
        sequential_state :
        assert (resolved_word_s25 == shadow[slot_s25.ctx_id])
        else
          $error(
              "pmap_ctx_engine: context %h resolved %h, sequential state %h",
              slot_s25.ctx_id,
              resolved_word_s25,
              shadow[slot_s25.ctx_id]
          );
      end
      if (slot_s25.write) begin
        shadow[slot_s25.ctx_id] = final_s25.word;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // A compression insert can find a location never written since power-up, and word 0
  // bit 19 of such a word is in no compressor field. Its row is compared with the resolved
  // word as the compressor layout reads it, and every other reader with the word itself.
  ctx_word_t comp_expected_s25;

  assign comp_expected_s25 = (slot_s25.op == CTX_OP_INSERT) ? comp_word(
      comp_typed(resolved_word_s25), comp_body(resolved_word_s25, comp_master_s25)
  ) : resolved_word_s25;

  // each loop used exactly the resolved state in the row it selected
  comp_row_used :
  assert property (pipe_en && comp_reader_s25 |-> comp_engine_found_s25 == comp_expected_s25)
  else
    $error(
        "pmap_ctx_engine: compressor row %h, resolved state %h",
        comp_engine_found_s25,
        resolved_word_s25
    );

  decomp_row_used :
  assert property (pipe_en && decomp_reader_s25 |-> decomp_engine_found_s25 == resolved_word_s25)
  else
    $error(
        "pmap_ctx_engine: decompressor row %h, resolved state %h",
        decomp_engine_found_s25,
        resolved_word_s25
    );

  // a learned packet starts afresh and takes only the tag of what its location held
  learned_starts :
  assert property (pipe_en && (slot_s25.op == CTX_OP_COMPRESS) && slot_s25.learned |->
                   comp_engine_start_s25 &&
                   (final_s25.word[TAG_LSB+:CTX_TAG_W] == next_tag(
      resolved_word_s25[TAG_LSB+:CTX_TAG_W]
  )))
  else $error("pmap_ctx_engine: learned packet of context %h took a wrong tag", slot_s25.ctx_id);

  // a compressor state written by a packet or element holds a tag
  comp_tag_set :
  assert property (pipe_en && ((slot_s25.op == CTX_OP_COMPRESS) ||
                               (slot_s25.op == CTX_OP_FEEDBACK)) |->
                   final_s25.word[TAG_LSB+:CTX_TAG_W] != '0)
  else $error("pmap_ctx_engine: context %h written with tag zero", slot_s25.ctx_id);

  // an element keeps the tag, and a packet counts up by one to the limit or restarts
  element_tag_kept :
  assert property (pipe_en && (slot_s25.op == CTX_OP_FEEDBACK) |->
                   final_s25.word[TAG_LSB+:CTX_TAG_W] == resolved_word_s25[TAG_LSB+:CTX_TAG_W])
  else $error("pmap_ctx_engine: element changed the tag of context %h", slot_s25.ctx_id);

  logic [CTX_UNACK_W-1:0] unack_found_s25;
  logic [CTX_UNACK_W-1:0] unack_final_s25;

  assign unack_found_s25 = {resolved_word_s25[21:20], resolved_word_s25[UNACK_LSB+:12]};
  assign unack_final_s25 = {final_s25.word[21:20], final_s25.word[UNACK_LSB+:12]};

  unack_counts :
  assert property (pipe_en && (slot_s25.op == CTX_OP_COMPRESS) && !slot_s25.learned |->
                   (unack_final_s25 <= CTX_UNACK_W'(1)) ||
                   (unack_final_s25 == unack_found_s25) ||
                   (unack_final_s25 == unack_found_s25 + 1'b1))
  else
    $error(
        "pmap_ctx_engine: unacknowledged count of context %h went from %0d to %0d",
        slot_s25.ctx_id,
        unack_found_s25,
        unack_final_s25
    );

  unack_saturates :
  assert property (pipe_en && (slot_s25.op == CTX_OP_COMPRESS) && !slot_s25.learned &&
                   (unack_found_s25 == CTX_UNACK_W'(CTX_UNACK_LIMIT)) |->
                   (unack_final_s25 == unack_found_s25) || (unack_final_s25 <= CTX_UNACK_W'(1)))
  else $error("pmap_ctx_engine: unacknowledged count of context %h wrapped", slot_s25.ctx_id);

  // an element never produces a packet result
  element_no_egress :
  assert property (pipe_en && (slot_s25.op == CTX_OP_FEEDBACK) |->
                   !ctx_compress_result_s25.valid && !decomp_result_rebuild_s25)
  else $error("pmap_ctx_engine: element of context %h reached the egress side", slot_s25.ctx_id);

  // nothing is compressed from the none or static-only state
  compressed_from_full :
  assert property (pipe_en && ctx_compress_result_s25.valid &&
                   (ctx_compress_result_s25.packet_type == COMP_TYPE_COMPRESSED) |->
                   (ctx_compress_result_s25.state == COMP_STATE_FULL))
  else $error("pmap_ctx_engine: compressed format sent from a state that is not full");

  // references move only on a pass
  refs_move_on_pass :
  assert property (pipe_en && (slot_s25.op == CTX_OP_DECOMP_COMP) && !verdict_pass(
      decomp_engine_verdict_s25
  ) |-> final_s25.word[CTX_STATE_W-1:32] == decomp_engine_found_s25[CTX_STATE_W-1:32])
  else $error("pmap_ctx_engine: references of context %h moved without a pass", slot_s25.ctx_id);

  // the gaps forwarded with a compressor state are those its windows give; the check is
  // made in the clocked process so it sees the word and its recomputation together, and
  // it skips the none state with no update to repeat, whose successor always restarts
  always @(posedge clk) begin
    if (rst_n && pipe_en &&
        ((slot_s25.op == CTX_OP_COMPRESS) || (slot_s25.op == CTX_OP_FEEDBACK)) &&
        (final_s25.word[CTX_REPEAT_W+3:0] != '0)) begin
      ctx_comp_body_t recomputed;
      recomputed = comp_body(final_s25.word, comp_master_s25);
      derived_gaps :
      assert ((final_s25.sn_gaps == recomputed.sn.gaps) &&
              (final_s25.ts_gaps == recomputed.ts.gaps) &&
              (!comp_master_s25 || comp_ipv6_s25 ||
               (final_s25.ip_id_next == recomputed.ip_id_next)))
      else $error("pmap_ctx_engine: gaps of context %h disagree with its windows", slot_s25.ctx_id);
    end
  end

  // one source of state per reader
  forward_one_hot :
  assert property (pipe_en && slot[CTX_LOOP_STAGE].read |-> $onehot(forward_s24))
  else $error("pmap_ctx_engine: forwarding select %b", forward_s24);

  writes_enabled :
  assert property (memory_write_s25 |-> pipe_en)
  else $error("pmap_ctx_engine: state memory written in a stalled cycle");

  // No state write fires while the sampled reset is low, nor on the first two edges after the
  // reset ends, because the write copies are cleared before the gate opens.
  writes_shut_in_reset :
  assert property (disable iff (1'b0) !rst_n_sample |-> !memory_write_any)
  else $error("pmap_ctx_engine: state memory written under the sampled reset");

  stash_kept_in_reset :
  assert property (disable iff (1'b0) !rst_n_sample |=> $stable(stash_state))
  else $error("pmap_ctx_engine: stash written under the sampled reset");

  // A simulation starts from random flop values, so the checks on the end of reset start
  // at the second edge.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  writes_shut_after_reset :
  assert property (disable iff (1'b0) clocked_q && $rose(
      rst_n
  ) |-> !memory_write_any ##1
                   !memory_write_any)
  else $error("pmap_ctx_engine: state memory written as the reset ended");

  stash_kept_after_reset :
  assert property (disable iff (1'b0) clocked_q && $rose(
      rst_n
  ) |=> $stable(
      stash_state
  ) ##1 $stable(
      stash_state
  ))
  else $error("pmap_ctx_engine: stash written as the reset ended");

  readout_known :
  assert property (ctx_ctrl_readout_valid |-> pipe_en && (slot_s25.op == CTX_OP_READOUT))
  else $error("pmap_ctx_engine: readout outside its slot");

  // feedback elements: one per packet at most, each at S26 in an enabled cycle, from a
  // decompression packet or a packet that found no context
  ctx_slot_t slot_s26;
  logic      no_context_s26;
  logic      decomp_s25;
  logic      decomp_s26;

  assign slot_s26 = slot[CTX_WRITE_STAGE+1];
  assign decomp_s25 = (slot_s25.op == CTX_OP_DECOMP_DYN) || (slot_s25.op == CTX_OP_DECOMP_COMP);
  assign decomp_s26 = (slot_s26.op == CTX_OP_DECOMP_IR) || (slot_s26.op == CTX_OP_DECOMP_DYN) ||
      (slot_s26.op == CTX_OP_DECOMP_COMP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_context_s26 <= 1'b0;
    end else if (pipe_en) begin
      no_context_s26 <= no_context_s25;
    end
  end

  element_enabled :
  assert property (ctx_feedback_valid |-> pipe_en)
  else $error("pmap_ctx_engine: feedback element offered in a stalled cycle");

  element_held :
  assert property (!pipe_en |=> $stable(element_valid_s26) && $stable(element_s26))
  else $error("pmap_ctx_engine: feedback element changed in a stalled cycle");

  element_of_packet :
  assert property (ctx_feedback_valid |-> decomp_s26 || no_context_s26)
  else $error("pmap_ctx_engine: feedback element at S26 without a decompression packet");

  element_not_compression :
  assert property (ctx_feedback_valid |-> slot_s26.op != CTX_OP_COMPRESS)
  else $error("pmap_ctx_engine: feedback element for a compression packet");

  // past 16 the failure count stays at 16 or more until a pass
  failures_stay_high :
  assert property (pipe_en && decomp_s25 && (decomp_engine_found_s25[11:4] >= 8'd16) &&
                   !verdict_pass(
      decomp_engine_verdict_s25
  ) |-> (decomp_engine_final_s25[11:4] >= 8'd16))
  else $error("pmap_ctx_engine: failure count of context %h fell below 16", slot_s25.ctx_id);

  cover property (ctx_feedback_valid && no_context_s26);
  cover property (ctx_feedback_valid && (slot_s26.op == CTX_OP_DECOMP_COMP) &&
                  (element_s26.kind == FB_NACK));

  // coverage of the paths
  cover property (pipe_en && reader_s25 && pred_same_s25 && (slot_s25.op == CTX_OP_DECOMP_COMP));
  cover property (pipe_en && reader_s25 && pred_same_s25 && (slot_s25.op == CTX_OP_COMPRESS));
  cover property (pipe_en && slot[CTX_LOOP_STAGE].read && forward_s24[0]);
  cover property (pipe_en && slot[CTX_LOOP_STAGE].read && forward_s24[1]);
  cover property (pipe_en && slot[CTX_LOOP_STAGE].read && forward_s24[2]);
  cover property (pipe_en && (decomp_engine_verdict_s25 == VERDICT_PASS_STRIDE));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pmap_ctx_engine pmap_ctx_engine_checker u_pmap_ctx_engine_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .pipe_en                  (pipe_en),
    .slot                     (slot),
    .pred_same_s25            (!readout_state_n_s25[0].pred_same),
    .forward_s24              (forward_s24),
    .final_s25                (final_s25),
    .resolved_word_s25        (resolved_word_s25),
    .comp_engine_found_s25    (comp_engine_found_s25),
    .comp_engine_start_s25    (comp_engine_start_s25),
    .comp_master_s25          (u_comp.packet_s25.master),
    .comp_ipv6_s25            (u_comp.packet_s25.ipv6),
    .decomp_engine_found_s25  (decomp_engine_found_s25),
    .decomp_engine_final_s25  (decomp_engine_final_s25),
    .decomp_engine_verdict_s25(decomp_engine_verdict_s25),
    .no_context_s25           (no_context_s25),
    .element_valid_s26        (element_valid_s26),
    .element_s26              (element_s26),
    .ctx_feedback_valid       (ctx_feedback_valid),
    .ctx_compress_result_s25  (ctx_compress_result_s25),
    .decomp_result_rebuild_s25(ctx_decomp_result_s25.rebuild),
    .ctx_ctrl_readout_valid   (ctx_ctrl_readout_valid),
    .memory_write_s25         (u_store.memory_write_en[0]),
    .rst_n_sample             (rst_n_sample),
    .memory_write_any         (|u_store.memory_write_en),
    .stash_state              (u_store.stash_state)
);
