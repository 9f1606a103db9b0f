module pmap_ctx_engine_decomp
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    pipe_en,
    // the operation of S25 and the bank and profile of S24 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_slots_t                              engine_decomp_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    engine_decomp_pred_same_s24,
    input  profile_raw_t        [1:0][PROFILES-1:0] ctrl_profile_table,
    input  decomp_fields_t                          engine_decomp_fields_s23,
    input  decomp_fields_t                          engine_decomp_fields_s24,
    // the rebuild reads the rest of the record at S25
    /* verilator lint_off UNUSEDSIGNAL */
    input  decomp_fields_t                          engine_decomp_fields_s25,
    input  crc_columns_result_t                     crc_ctx_columns_result_s24,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_word_t                               engine_decomp_base_s24,
    input  ctx_image_end_t                          engine_decomp_image_end_s24,
    // the base term arrives with every slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  crc_result_t                             crc_decompress_base_result_s23,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    decomp_engine_dyn_pass_s23,
    output ctx_word_t                               decomp_engine_final_s25,
    output ctx_verdict_e                            decomp_engine_verdict_s25,
    output decomp_result_t                          ctx_decomp_result_s25,
    output ctx_word_t                               decomp_engine_found_s25
);

  typedef decomp_candidate_t [CANDIDATES-1:0] candidate_set_t;
  typedef logic [CANDIDATES-1:0][1:0] moved_set_t;

  localparam ctx_decomp_ctrl_t FULL_CTRL = '{state: MACHINE_FULL, failures: '0};

  ctx_op_e op_s25;

  assign op_s25 = engine_decomp_slot[CTX_WRITE_STAGE].op;

  function automatic crc_value_t width_mask(input decomp_crc_index_e index);
    return crc_value_t'((64'(1) << crc_bits(index)) - 64'(1));
  endfunction

  // s23: decode constants of the packet and the IR-DYN check, whose image is whole
  decomp_decode_key_t prepare_key_s23;
  decomp_decode_key_t decode_key_s24;
  crc_value_t         base_s24;
  logic               dyn_pass_s24;

  pmap_decompress_prepare u_prepare (
      .decomp_prepare_fields(engine_decomp_fields_s23),
      .prepare_decode_key   (prepare_key_s23)
  );

  assign decomp_engine_dyn_pass_s23 =
      ((crc_decompress_base_result_s23.value ^ engine_decomp_fields_s23.crc) &
       width_mask(
      engine_decomp_fields_s23.crc_index
  )) == '0;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      decode_key_s24 <= prepare_key_s23;
      base_s24       <= crc_decompress_base_result_s23.value;
      dyn_pass_s24   <= decomp_engine_dyn_pass_s23;
    end
  end

  // s25 registers of the packet ahead, read at s24 by the packet behind
  ctx_decomp_row_t    [  CTX_DECOMP_ROWS-1:0] row_s25;
  candidate_set_t     [  CTX_DECOMP_ROWS-1:0] candidate_s25;
  moved_set_t         [  CTX_DECOMP_ROWS-1:0] moved_s25;
  ctx_decomp_ctrl_t                           keep_ctrl_s25;
  ctx_decomp_ctrl_t                           fail_ctrl_s25;
  ctx_decomp_row_t                            sent_s25;
  logic                                       pred_same_s25;
  logic               [                  3:0] failure_limit_s25;
  crc_field_columns_t [CRC_COLUMN_FIELDS-1:0] columns_s25;
  crc_value_t                                 base_s25;
  logic                                       dyn_pass_s25;
  ctx_verdict_e                               verdict_s26;

  // s25 selection of the packet there, shared with its exits for the packet behind
  logic               [                  2:0] select_row_s25;
  ctx_decomp_ctrl_t                           found_ctrl_s25;
  logic                                       sent_op_s25;

  assign sent_op_s25 = (op_s25 == CTX_OP_DECOMP_IR) || (op_s25 == CTX_OP_DECOMP_DYN);
  assign select_row_s25 = pred_same_s25 ? verdict_row(verdict_s26) : 3'(CTX_ROW_KEEP);

  always_comb begin
    if (select_row_s25 != 3'(CTX_ROW_KEEP)) begin
      found_ctrl_s25 = FULL_CTRL;
    end else if (pred_same_s25 && (verdict_s26 == VERDICT_FAIL)) begin
      found_ctrl_s25 = fail_ctrl_s25;
    end else begin
      found_ctrl_s25 = keep_ctrl_s25;
    end
  end

  // s24: the five states the packet ahead can leave
  ctx_decomp_row_t  [CTX_DECOMP_ROWS-1:0] exit_row;
  ctx_decomp_ctrl_t                       exit_keep_ctrl;
  ctx_decomp_ctrl_t                       exit_fail_ctrl;

  always_comb begin
    for (int unsigned row = 0; row < CANDIDATES; row++) begin
      if (sent_op_s25) begin
        exit_row[row] = sent_s25;
      end else begin
        exit_row[row] = passed(
          row_s25[select_row_s25],
          candidate_s25[select_row_s25][row],
          moved_s25[select_row_s25][row]
        );
      end
    end
    exit_row[CTX_ROW_KEEP] = row_s25[select_row_s25];
    exit_keep_ctrl = found_ctrl_s25;
    exit_fail_ctrl = failed(found_ctrl_s25, failure_limit_s25);
    // an insert ahead leaves the none state with every field zero
    if (op_s25 == CTX_OP_INSERT) begin
      exit_row       = '0;
      exit_keep_ctrl = '0;
      exit_fail_ctrl = '0;
    end
  end

  // s24: rows of this packet, from the packet ahead or from the forwarded word
  ctx_decomp_row_t  [CTX_DECOMP_ROWS-1:0] row_s24;
  ctx_decomp_ctrl_t                       keep_ctrl_s24;
  ctx_decomp_ctrl_t                       fail_ctrl_s24;

  always_comb begin
    if (engine_decomp_pred_same_s24) begin
      row_s24       = exit_row;
      keep_ctrl_s24 = exit_keep_ctrl;
      fail_ctrl_s24 = exit_fail_ctrl;
    end else begin
      for (int unsigned row = 0; row < CTX_DECOMP_ROWS; row++) begin
        row_s24[row] = decomp_row(engine_decomp_base_s24);
      end
      keep_ctrl_s24 = decomp_ctrl(engine_decomp_base_s24);
      fail_ctrl_s24 = keep_ctrl_s24;
    end
  end

  // s24: the context's part of the image, folded into the base term before the compares
  crc_value_t context_term_s24;

  always_comb begin
    context_term_s24 = '0;
    for (int unsigned distance = 0; distance < CRC_END_BYTES; distance++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (engine_decomp_image_end_s24[distance][bit_index]) begin
          context_term_s24 ^= crc_ctx_columns_result_s24.end_columns[distance][bit_index];
        end
      end
    end
  end

  // s24: twenty decodes
  candidate_set_t [CTX_DECOMP_ROWS-1:0] candidate_s24;
  moved_set_t     [CTX_DECOMP_ROWS-1:0] moved_s24;

  for (genvar row = 0; row < CTX_DECOMP_ROWS; row++) begin : g_row
    pmap_decompress_decode u_decode (
        .decode_key       (decode_key_s24),
        .decode_refs      (row_s24[row].refs),
        .decode_candidates(candidate_s24[row])
    );

    for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_candidate
      assign moved_s24[row][candidate] = {
        candidate_s24[row][candidate].did != row_s24[row].refs.did,
        candidate_s24[row][candidate].dts != row_s24[row].refs.dts
      };
    end
  end

  // profile of the packet's context
  logic [3:0] failure_limit_s24;

  assign failure_limit_s24 = profile_fields(
      ctrl_profile_table[engine_decomp_slot[CTX_LOOP_STAGE].bank][engine_decomp_slot[CTX_LOOP_STAGE].profile]
  ).failure_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_same_s25 <= 1'b0;
    end else if (pipe_en) begin
      pred_same_s25 <= engine_decomp_pred_same_s24;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      row_s25           <= row_s24;
      candidate_s25     <= candidate_s24;
      moved_s25         <= moved_s24;
      keep_ctrl_s25     <= keep_ctrl_s24;
      fail_ctrl_s25     <= fail_ctrl_s24;
      sent_s25          <= sent_row(engine_decomp_fields_s24);
      failure_limit_s25 <= failure_limit_s24;
      columns_s25       <= crc_ctx_columns_result_s24.columns;
      base_s25          <= base_s24 ^ context_term_s24;
      dyn_pass_s25      <= dyn_pass_s24;
    end
  end

  // s25: twenty crc compares, each the base term and the candidate's own columns
  logic                                             image_ts_s25;
  crc_value_t                                       mask_s25;
  logic       [CTX_DECOMP_ROWS-1:0][CANDIDATES-1:0] pass_s25;

  assign image_ts_s25 = engine_decomp_fields_s25.carries_ts;
  assign mask_s25 = width_mask(engine_decomp_fields_s25.crc_index);

  function automatic crc_value_t field_term(input crc_field_columns_t columns,
                                            input logic [CRC_FIELD_W-1:0] value);
    crc_value_t term;
    term = '0;
    for (int unsigned bit_index = 0; bit_index < CRC_FIELD_W; bit_index++) begin
      if (value[bit_index]) begin
        term ^= columns[bit_index];
      end
    end
    return term;
  endfunction

  always_comb begin
    for (int unsigned row = 0; row < CTX_DECOMP_ROWS; row++) begin
      for (int unsigned candidate = 0; candidate < CANDIDATES; candidate++) begin
        decomp_candidate_t value;
        crc_value_t        term;
        value = candidate_s25[row][candidate];
        term = base_s25 ^ field_term(columns_s25[CTX_COLUMN_SN], value.sn) ^
            field_term(columns_s25[CTX_COLUMN_DTS], value.dts) ^
            field_term(columns_s25[CTX_COLUMN_DID], value.did);
        if (image_ts_s25) begin
          term ^= field_term(columns_s25[CTX_COLUMN_TS_HIGH], value.ts_scaled[31:16]) ^
              field_term(columns_s25[CTX_COLUMN_TS_LOW], value.ts_scaled[15:0]);
        end
        pass_s25[row][candidate] = ((term ^ engine_decomp_fields_s25.crc) & mask_s25) == '0;
      end
    end
  end

  // s25: verdict, selected by the registered verdict of the packet ahead
  logic         [CANDIDATES-1:0] row_pass_s25;
  ctx_verdict_e                  verdict_s25;

  assign row_pass_s25 = pass_s25[select_row_s25];

  always_comb begin
    verdict_s25 = VERDICT_KEEP;
    case (op_s25)
      CTX_OP_DECOMP_IR: verdict_s25 = VERDICT_PASS_PRIMARY;
      CTX_OP_DECOMP_DYN: verdict_s25 = dyn_pass_s25 ? VERDICT_PASS_PRIMARY : VERDICT_FAIL;
      CTX_OP_DECOMP_COMP: begin
        if (found_ctrl_s25.state != MACHINE_FULL) begin
          verdict_s25 = VERDICT_KEEP;
        end else if (row_pass_s25[CANDIDATE_PRIMARY]) begin
          verdict_s25 = VERDICT_PASS_PRIMARY;
        end else if (row_pass_s25[CANDIDATE_WRAP]) begin
          verdict_s25 = VERDICT_PASS_WRAP;
        end else if (row_pass_s25[CANDIDATE_PREV]) begin
          verdict_s25 = VERDICT_PASS_PREV;
        end else if (row_pass_s25[CANDIDATE_STRIDE]) begin
          verdict_s25 = VERDICT_PASS_STRIDE;
        end else begin
          verdict_s25 = VERDICT_FAIL;
        end
      end
      CTX_OP_IDLE, CTX_OP_COMPRESS, CTX_OP_INSERT, CTX_OP_READOUT: verdict_s25 = VERDICT_KEEP;
      default: verdict_s25 = VERDICT_KEEP;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_s26 <= VERDICT_KEEP;
    end else if (pipe_en) begin
      verdict_s26 <= verdict_s25;
    end
  end

  // s25: state after the packet
  ctx_decomp_row_t   found_row_s25;
  ctx_decomp_row_t   final_row_s25;
  ctx_decomp_ctrl_t  final_ctrl_s25;
  decomp_candidate_t winner_s25;

  assign found_row_s25 = row_s25[select_row_s25];

  always_comb begin
    winner_s25 = candidate_s25[select_row_s25][verdict_s25[1:0]];
    if (sent_op_s25) begin
      winner_s25.sn        = sent_s25.refs.sn_ref;
      winner_s25.ts_scaled = sent_s25.refs.ts_ref;
      winner_s25.dts       = sent_s25.refs.dts;
      winner_s25.did       = sent_s25.refs.did;
    end
  end

  always_comb begin
    final_row_s25  = found_row_s25;
    final_ctrl_s25 = found_ctrl_s25;
    if (verdict_pass(verdict_s25)) begin
      final_ctrl_s25 = FULL_CTRL;
      if (sent_op_s25) begin
        final_row_s25 = sent_s25;
      end else begin
        final_row_s25 =
            passed(found_row_s25, winner_s25, moved_s25[select_row_s25][verdict_s25[1:0]]);
      end
    end else if (verdict_s25 == VERDICT_FAIL) begin
      final_ctrl_s25 = failed(found_ctrl_s25, failure_limit_s25);
    end
  end

  assign decomp_engine_final_s25   = decomp_word(final_ctrl_s25, final_row_s25);
  assign decomp_engine_verdict_s25 = verdict_s25;
  assign decomp_engine_found_s25   = decomp_word(found_ctrl_s25, found_row_s25);

  // s25: fields the rebuild takes
  always_comb begin
    ctx_decomp_result_s25                  = '0;
    ctx_decomp_result_s25.rebuild          = verdict_pass(verdict_s25);
    ctx_decomp_result_s25.sn               = winner_s25.sn;
    ctx_decomp_result_s25.ts_scaled        = winner_s25.ts_scaled;
    ctx_decomp_result_s25.dts              = winner_s25.dts;
    ctx_decomp_result_s25.did              = winner_s25.did;
    ctx_decomp_result_s25.residue          = final_row_s25.residue;
    ctx_decomp_result_s25.stride           = final_row_s25.stride;
    ctx_decomp_result_s25.tos              = final_row_s25.tos;
    ctx_decomp_result_s25.ttl              = final_row_s25.ttl;
    ctx_decomp_result_s25.df               = final_row_s25.df;
    ctx_decomp_result_s25.padding          = final_row_s25.padding;
    ctx_decomp_result_s25.checksum_present = final_row_s25.checksum_present;
    ctx_decomp_result_s25.payload_type     = final_row_s25.payload_type;
  end

endmodule
