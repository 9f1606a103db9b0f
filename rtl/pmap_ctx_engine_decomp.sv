module pmap_ctx_engine_decomp
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     rst_n_sample,
    input  logic                                     pipe_en,
    // only the operation of S24 and the next operation of S23 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_slots_t                               engine_decomp_slot,
    input  ctx_slot_t                                engine_decomp_slot_next_s23,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     engine_decomp_pred_same_s23,
    input  logic                                     engine_decomp_pred_same_s24,
    input  logic                                     engine_decomp_refused_s23,
    input  profile_raw_t         [1:0][PROFILES-1:0] ctrl_profile_table,
    input  decomp_fields_t                           engine_decomp_fields_s23,
    input  decomp_fields_t                           engine_decomp_fields_s24,
    // the rebuild reads the rest of the record at S25
    /* verilator lint_off UNUSEDSIGNAL */
    input  decomp_fields_t                           engine_decomp_fields_s25,
    input  crc_columns_result_t                      crc_ctx_columns_result_s24,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_word_t                                engine_decomp_base_s24,
    input  ctx_image_end_t                           engine_decomp_image_end_s24,
    // the base term arrives with every slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  crc_result_t                              crc_decompress_base_result_s23,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     decomp_engine_dyn_pass_s23,
    output ctx_word_t                                decomp_engine_final_s25,
    output ctx_verdict_e                             decomp_engine_verdict_s25,
    output decomp_result_t                           ctx_decomp_result_s25,
    output ctx_word_t                                decomp_engine_found_s25,
    output ctx_decomp_feedback_t                     decomp_engine_feedback_s25
);

  typedef decomp_candidate_t [CANDIDATES-1:0] candidate_set_t;
  typedef logic [CANDIDATES-1:0][1:0] moved_set_t;

  // the candidates of one row and the offsets each of them changes
  typedef struct packed {
    candidate_set_t candidates;
    moved_set_t     moved;
  } decoded_t;

  // row a packet takes at S25, and whether the packet ahead of it failed
  typedef struct packed {
    logic                       failed;
    logic [CTX_DECOMP_ROWS-1:0] row;
  } select_t;

  // Sets a packet at S24 chooses from: one per row the packet ahead may take, the
  // forwarded word, and the fields an IR or IR-DYN ahead sent. The pass rows and the
  // unchanged row choose apart, because a sent packet ahead leaves its own fields only in
  // the pass rows. No choice at all leaves the zeros of an insert.
  localparam int unsigned PICK_OPTIONS = CTX_DECOMP_ROWS + 2;
  localparam int unsigned PICK_BASE = CTX_DECOMP_ROWS;
  localparam int unsigned PICK_SENT = CTX_DECOMP_ROWS + 1;
  localparam int unsigned PASS_ROWS = CANDIDATES;
  localparam int unsigned DECODES = CTX_DECOMP_ROWS + 2;

  typedef logic [PICK_OPTIONS-1:0] choice_t;

  typedef struct packed {
    choice_t pass;
    choice_t keep;
  } pick_t;

  typedef ctx_decomp_row_t [CTX_DECOMP_ROWS-1:0] row_set_t;
  typedef decoded_t [CTX_DECOMP_ROWS-1:0] decoded_set_t;
  typedef ctx_decomp_row_t [PASS_ROWS-1:0] pass_rows_t;
  typedef decoded_t [PASS_ROWS-1:0] pass_decoded_t;

  localparam select_t KEEP_SELECT = '{failed: 1'b0, row: CTX_DECOMP_ROWS'(1) << CTX_ROW_KEEP};
  localparam choice_t BASE_CHOICE = PICK_OPTIONS'(1) << PICK_BASE;
  localparam choice_t SENT_CHOICE = PICK_OPTIONS'(1) << PICK_SENT;
  localparam pick_t BASE_PICK = '{pass: BASE_CHOICE, keep: BASE_CHOICE};

  // Each group of select inputs has its own copy of the select register, at most
  // SELECT_LOADS inputs per copy, because a single register would drive thousands.
  localparam int unsigned SELECT_LOADS = 48;
  localparam int unsigned PASS_DECODED_W = $bits(pass_decoded_t);
  localparam int unsigned PASS_ROWS_W = $bits(pass_rows_t);
  localparam int unsigned KEEP_DECODED_W = $bits(decoded_t);
  localparam int unsigned KEEP_ROW_W = $bits(ctx_decomp_row_t);
  localparam int unsigned FOUND_W = $bits(ctx_decomp_row_t);
  localparam int unsigned WINNER_W = $bits(decoded_t);
  localparam int unsigned PASS_DECODED_COPIES = (PASS_DECODED_W + SELECT_LOADS - 1) / SELECT_LOADS;
  localparam int unsigned PASS_ROWS_COPIES = (PASS_ROWS_W + SELECT_LOADS - 1) / SELECT_LOADS;
  localparam int unsigned KEEP_DECODED_COPIES = (KEEP_DECODED_W + SELECT_LOADS - 1) / SELECT_LOADS;
  localparam int unsigned KEEP_ROW_COPIES = (KEEP_ROW_W + SELECT_LOADS - 1) / SELECT_LOADS;
  localparam int unsigned FOUND_COPIES = (FOUND_W + SELECT_LOADS - 1) / SELECT_LOADS;
  localparam int unsigned WINNER_COPIES = (WINNER_W + SELECT_LOADS - 1) / SELECT_LOADS;
  localparam int unsigned PICK_PASS_DECODED = 0;
  localparam int unsigned PICK_PASS_ROWS = PICK_PASS_DECODED + PASS_DECODED_COPIES;
  localparam int unsigned PICK_KEEP_DECODED = PICK_PASS_ROWS + PASS_ROWS_COPIES;
  localparam int unsigned PICK_KEEP_ROW = PICK_KEEP_DECODED + KEEP_DECODED_COPIES;
  localparam int unsigned PICK_CONTROL = PICK_KEEP_ROW + KEEP_ROW_COPIES;
  localparam int unsigned PICK_COPIES = PICK_CONTROL + 1;
  localparam int unsigned COPY_FOUND = 0;
  localparam int unsigned COPY_WINNER = COPY_FOUND + FOUND_COPIES;
  localparam int unsigned COPY_VERDICT = COPY_WINNER + WINNER_COPIES;
  localparam int unsigned COPY_CONTROL = COPY_VERDICT + 1;
  localparam int unsigned SELECT_COPIES = COPY_CONTROL + 1;

  // Own copies of the operation fields, registered from the stage before, so the loop
  // does not load the engine's slot registers. They hold the complement, so that the
  // slot register with the same inputs cannot be merged into them.
  typedef struct packed {
    logic [$bits(ctx_op_e)-1:0] op_s24;
    logic                       bank_s24;
    logic [PROFILE_W-1:0]       profile_s24;
    logic [$bits(ctx_op_e)-1:0] op_s25;
  } operation_t;

  operation_t operation_n;
  ctx_op_e    op_s24;
  ctx_op_e    op_s25;

  // cleared by the sampled reset, because it reaches the state write pins
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n_sample) begin
      operation_n <= '1;
    end else if (pipe_en) begin
      operation_n <= ~operation_t'{
          op_s24: engine_decomp_slot_next_s23.op,
          bank_s24: engine_decomp_slot_next_s23.bank,
          profile_s24: engine_decomp_slot_next_s23.profile,
          op_s25: engine_decomp_slot[CTX_LOOP_STAGE].op
      };
    end
  end

  assign op_s24 = ctx_op_e'(~operation_n.op_s24);
  assign op_s25 = ctx_op_e'(~operation_n.op_s25);

  // a packet refused before the loop keeps its state, or counts a failure outside U
  logic refused_s24;
  logic refused_s25;

  // cleared by the sampled reset, because it reaches the state write pins
  always_ff @(posedge clk) begin
    if (!rst_n_sample) begin
      refused_s24 <= 1'b0;
      refused_s25 <= 1'b0;
    end else if (pipe_en) begin
      refused_s24 <= engine_decomp_refused_s23;
      refused_s25 <= refused_s24;
    end
  end

  function automatic crc_value_t width_mask(input decomp_crc_index_e index);
    return crc_value_t'((64'(1) << crc_bits(index)) - 64'(1));
  endfunction

  // s23: decode constants of the packet and the IR-DYN check, whose image is whole
  decomp_decode_key_t               prepare_key_s23;
  decomp_decode_key_t [DECODES-1:0] decode_key_s24;
  crc_value_t                       base_s24;
  logic                             dyn_pass_s24;

  pmap_decompress_prepare #(
      .SN_WIDTH(CTX_SN_FIELD_W),
      .TS_WIDTH(CTX_TS_FIELD_W)
  ) u_prepare (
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
      base_s24     <= crc_decompress_base_result_s23.value;
      dyn_pass_s24 <= decomp_engine_dyn_pass_s23;
    end
  end

  // one copy of the decode constants per group of decodes
  for (genvar copy = 0; copy < DECODES; copy++) begin : g_key
    (* keep *)
    always_ff @(posedge clk) begin
      if (pipe_en) begin
        decode_key_s24[copy] <= prepare_key_s23;
      end
    end
  end

  // s25 registers of the packet ahead, read at s24 by the packet behind; rows and
  // candidates are kept for every row the packet ahead may take
  row_set_t                                   row_s25;
  decoded_set_t                               decoded_s25;
  ctx_decomp_ctrl_t                           keep_ctrl_s25;
  ctx_decomp_ctrl_t                           fail_ctrl_s25;
  ctx_decomp_ctrl_t                           pass_ctrl_s25;
  fb_mode_e                                   mode_s25;
  logic               [  CTX_ACK_COUNT_W-1:0] interval_s25;
  logic                                       counting_s25;
  ctx_decomp_row_t                            sent_s25;
  logic               [                  3:0] failure_limit_s25;
  crc_field_columns_t [CRC_COLUMN_FIELDS-1:0] columns_s25;
  crc_value_t                                 base_s25;
  logic                                       dyn_pass_s25;
  logic                                       sent_op_s25;

  assign sent_op_s25 = (op_s25 == CTX_OP_DECOMP_IR) || (op_s25 == CTX_OP_DECOMP_DYN);

  // select of the packet at S25, registered from the outcome of the packet ahead of it
  ctx_verdict_e                     verdict_s25;
  select_t                          select_next;
  select_t      [SELECT_COPIES-1:0] select_s25;

  always_comb begin
    select_next = KEEP_SELECT;
    if (engine_decomp_pred_same_s24) begin
      select_next.row = CTX_DECOMP_ROWS'(1'b1) << verdict_row(verdict_s25);
      select_next.failed = (verdict_s25 == VERDICT_FAIL) ||
          ((verdict_s25 == VERDICT_KEEP) && counting_s25);
    end
  end

  for (genvar copy = 0; copy < SELECT_COPIES; copy++) begin : g_select
    // cleared by the sampled reset, because it reaches the state write pins
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n_sample) begin
        select_s25[copy] <= KEEP_SELECT;
      end else if (pipe_en) begin
        select_s25[copy] <= select_next;
      end
    end
  end

  // choice of the packet at S24, which is the select of the packet ahead when both have
  // one context
  pick_t pick_next;
  pick_t [PICK_COPIES-1:0] pick_s24;

  always_comb begin
    pick_next = BASE_PICK;
    if (engine_decomp_pred_same_s23) begin
      if (op_s24 == CTX_OP_INSERT) begin
        pick_next = '0;
      end else begin
        pick_next.keep = {2'b00, select_next.row};
        pick_next.pass = ((op_s24 == CTX_OP_DECOMP_IR) || (op_s24 == CTX_OP_DECOMP_DYN)) ?
            SENT_CHOICE : {2'b00, select_next.row};
      end
    end
  end

  for (genvar copy = 0; copy < PICK_COPIES; copy++) begin : g_pick
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_s24[copy] <= BASE_PICK;
      end else if (pipe_en) begin
        pick_s24[copy] <= pick_next;
      end
    end
  end

  // s25: every outcome of the control the packet there found, for each select
  ctx_decomp_next_t next_pass_s25;
  ctx_decomp_next_t next_fail_s25;
  ctx_decomp_next_t next_keep_s25;
  logic             full_fail_s25;
  logic             full_keep_s25;
  ctx_decomp_next_t next_s25;
  ctx_decomp_ctrl_t found_ctrl_s25;
  ctx_decomp_ctrl_t failed_ctrl_s25;
  logic             found_full_s25;
  logic             sent_ir_s25;

  assign sent_ir_s25 = op_s25 == CTX_OP_DECOMP_IR;
  assign next_pass_s25 = decomp_next(
      pass_ctrl_s25,
      sent_op_s25,
      sent_ir_s25,
      engine_decomp_fields_s25.dynamic.mode,
      engine_decomp_fields_s25.dynamic.incarnation,
      mode_s25,
      interval_s25,
      failure_limit_s25
  );
  assign next_fail_s25 = decomp_next(
      fail_ctrl_s25,
      sent_op_s25,
      sent_ir_s25,
      engine_decomp_fields_s25.dynamic.mode,
      engine_decomp_fields_s25.dynamic.incarnation,
      mode_s25,
      interval_s25,
      failure_limit_s25
  );
  assign next_keep_s25 = decomp_next(
      keep_ctrl_s25,
      sent_op_s25,
      sent_ir_s25,
      engine_decomp_fields_s25.dynamic.mode,
      engine_decomp_fields_s25.dynamic.incarnation,
      mode_s25,
      interval_s25,
      failure_limit_s25
  );
  assign full_fail_s25 = fail_ctrl_s25.state == MACHINE_FULL;
  assign full_keep_s25 = keep_ctrl_s25.state == MACHINE_FULL;

  always_comb begin
    select_t control;
    control = select_s25[COPY_CONTROL];
    if (!control.row[CTX_ROW_KEEP]) begin
      next_s25 = next_pass_s25;
    end else if (control.failed) begin
      next_s25 = next_fail_s25;
    end else begin
      next_s25 = next_keep_s25;
    end
  end

  assign found_ctrl_s25  = next_s25.found;
  assign failed_ctrl_s25 = next_s25.failed;

  always_comb begin
    select_t verdict_select;
    verdict_select = select_s25[COPY_VERDICT];
    found_full_s25 = !verdict_select.row[CTX_ROW_KEEP] ||
        (verdict_select.failed ? full_fail_s25 : full_keep_s25);
  end

  // s24: every state the packet ahead can leave, for each row it may take
  row_set_t [CTX_DECOMP_ROWS-1:0] exit_row;

  for (genvar ahead = 0; ahead < CTX_DECOMP_ROWS; ahead++) begin : g_exit
    for (genvar row = 0; row < PASS_ROWS; row++) begin : g_pass
      assign exit_row[ahead][row] = passed(
          row_s25[ahead], decoded_s25[ahead].candidates[row], decoded_s25[ahead].moved[row]
      );
    end

    assign exit_row[ahead][CTX_ROW_KEEP] = row_s25[ahead];
  end

  // s24: decodes of every exit row, and of the forwarded word
  function automatic decoded_t moved_offsets(input logic [SN_W-1:0] dts, input logic [SN_W-1:0] did,
                                             input candidate_set_t candidates);
    decoded_t decoded;
    decoded.candidates = candidates;
    for (int unsigned candidate = 0; candidate < CANDIDATES; candidate++) begin
      decoded.moved[candidate] = {
        candidates[candidate].did != did, candidates[candidate].dts != dts
      };
    end
    return decoded;
  endfunction

  decoded_set_t    [CTX_DECOMP_ROWS-1:0] exit_decoded;
  ctx_decomp_row_t                       base_row_s24;
  candidate_set_t                        base_candidates_s24;
  decoded_t                              base_decoded_s24;
  candidate_set_t                        sent_candidates_s24;
  decoded_t                              sent_decoded_s24;

  for (genvar ahead = 0; ahead < CTX_DECOMP_ROWS; ahead++) begin : g_ahead
    for (genvar row = 0; row < CTX_DECOMP_ROWS; row++) begin : g_row
      candidate_set_t candidates;

      pmap_decompress_decode #(
          .SN_WIDTH(CTX_SN_FIELD_W),
          .TS_WIDTH(CTX_TS_FIELD_W)
      ) u_decode (
          .decode_key       (decode_key_s24[ahead]),
          .decode_refs      (exit_row[ahead][row].refs),
          .decode_candidates(candidates)
      );

      assign exit_decoded[ahead][row] = moved_offsets(
          exit_row[ahead][row].refs.dts, exit_row[ahead][row].refs.did, candidates
      );
    end
  end

  assign base_row_s24 = decomp_row(engine_decomp_base_s24);

  pmap_decompress_decode #(
      .SN_WIDTH(CTX_SN_FIELD_W),
      .TS_WIDTH(CTX_TS_FIELD_W)
  ) u_base_decode (
      .decode_key       (decode_key_s24[PICK_BASE]),
      .decode_refs      (base_row_s24.refs),
      .decode_candidates(base_candidates_s24)
  );

  assign base_decoded_s24 = moved_offsets(
      base_row_s24.refs.dts, base_row_s24.refs.did, base_candidates_s24
  );

  pmap_decompress_decode #(
      .SN_WIDTH(CTX_SN_FIELD_W),
      .TS_WIDTH(CTX_TS_FIELD_W)
  ) u_sent_decode (
      .decode_key       (decode_key_s24[PICK_SENT]),
      .decode_refs      (sent_s25.refs),
      .decode_candidates(sent_candidates_s24)
  );

  assign sent_decoded_s24 = moved_offsets(
      sent_s25.refs.dts, sent_s25.refs.did, sent_candidates_s24
  );

  // s24: rows of this packet, from the packet ahead or from the forwarded word, by a select
  // and no arithmetic
  logic [PICK_OPTIONS-1:0][PASS_DECODED_COPIES*SELECT_LOADS-1:0] pass_decoded_options;
  logic [PICK_OPTIONS-1:0][PASS_ROWS_COPIES*SELECT_LOADS-1:0] pass_rows_options;
  logic [PICK_OPTIONS-1:0][KEEP_DECODED_COPIES*SELECT_LOADS-1:0] keep_decoded_options;
  logic [PICK_OPTIONS-1:0][KEEP_ROW_COPIES*SELECT_LOADS-1:0] keep_row_options;
  logic [PASS_DECODED_COPIES*SELECT_LOADS-1:0] pass_decoded_picked;
  logic [PASS_ROWS_COPIES*SELECT_LOADS-1:0] pass_rows_picked;
  logic [KEEP_DECODED_COPIES*SELECT_LOADS-1:0] keep_decoded_picked;
  logic [KEEP_ROW_COPIES*SELECT_LOADS-1:0] keep_row_picked;
  row_set_t row_s24;
  decoded_set_t decoded_s24;
  ctx_decomp_ctrl_t keep_ctrl_s24;
  ctx_decomp_ctrl_t fail_ctrl_s24;
  ctx_decomp_ctrl_t pass_ctrl_s24;

  always_comb begin
    for (int unsigned choice = 0; choice < PICK_OPTIONS; choice++) begin
      pass_decoded_options[choice] = '0;
      keep_decoded_options[choice] = '0;
    end
    for (int unsigned ahead = 0; ahead < CTX_DECOMP_ROWS; ahead++) begin
      pass_decoded_options[ahead][PASS_DECODED_W-1:0] = PASS_DECODED_W'(exit_decoded[ahead][PASS_ROWS-1:0]);
      keep_decoded_options[ahead][KEEP_DECODED_W-1:0] = exit_decoded[ahead][CTX_ROW_KEEP];
    end
    pass_decoded_options[PICK_BASE][PASS_DECODED_W-1:0] = {PASS_ROWS{base_decoded_s24}};
    keep_decoded_options[PICK_BASE][KEEP_DECODED_W-1:0] = base_decoded_s24;
    pass_decoded_options[PICK_SENT][PASS_DECODED_W-1:0] = {PASS_ROWS{sent_decoded_s24}};
  end

  always_comb begin
    for (int unsigned choice = 0; choice < PICK_OPTIONS; choice++) begin
      pass_rows_options[choice] = '0;
      keep_row_options[choice]  = '0;
    end
    for (int unsigned ahead = 0; ahead < CTX_DECOMP_ROWS; ahead++) begin
      pass_rows_options[ahead][PASS_ROWS_W-1:0] = PASS_ROWS_W'(exit_row[ahead][PASS_ROWS-1:0]);
      keep_row_options[ahead][KEEP_ROW_W-1:0]   = exit_row[ahead][CTX_ROW_KEEP];
    end
    pass_rows_options[PICK_BASE][PASS_ROWS_W-1:0] = {PASS_ROWS{base_row_s24}};
    keep_row_options[PICK_BASE][KEEP_ROW_W-1:0]   = base_row_s24;
    pass_rows_options[PICK_SENT][PASS_ROWS_W-1:0] = {PASS_ROWS{sent_s25}};
  end

  always_comb begin
    pass_decoded_picked = '0;
    keep_decoded_picked = '0;
    for (int unsigned copy = 0; copy < PASS_DECODED_COPIES; copy++) begin
      for (int unsigned choice = 0; choice < PICK_OPTIONS; choice++) begin
        pass_decoded_picked[copy*SELECT_LOADS+:SELECT_LOADS] |=
            pass_decoded_options[choice][copy*SELECT_LOADS+:SELECT_LOADS] &
            {SELECT_LOADS{pick_s24[PICK_PASS_DECODED+copy].pass[choice]}};
      end
    end
    for (int unsigned copy = 0; copy < KEEP_DECODED_COPIES; copy++) begin
      for (int unsigned choice = 0; choice < PICK_OPTIONS; choice++) begin
        keep_decoded_picked[copy*SELECT_LOADS+:SELECT_LOADS] |=
            keep_decoded_options[choice][copy*SELECT_LOADS+:SELECT_LOADS] &
            {SELECT_LOADS{pick_s24[PICK_KEEP_DECODED+copy].keep[choice]}};
      end
    end
  end

  always_comb begin
    pass_rows_picked = '0;
    keep_row_picked  = '0;
    for (int unsigned copy = 0; copy < PASS_ROWS_COPIES; copy++) begin
      for (int unsigned choice = 0; choice < PICK_OPTIONS; choice++) begin
        pass_rows_picked[copy*SELECT_LOADS+:SELECT_LOADS] |=
            pass_rows_options[choice][copy*SELECT_LOADS+:SELECT_LOADS] &
            {SELECT_LOADS{pick_s24[PICK_PASS_ROWS+copy].pass[choice]}};
      end
    end
    for (int unsigned copy = 0; copy < KEEP_ROW_COPIES; copy++) begin
      for (int unsigned choice = 0; choice < PICK_OPTIONS; choice++) begin
        keep_row_picked[copy*SELECT_LOADS+:SELECT_LOADS] |=
            keep_row_options[choice][copy*SELECT_LOADS+:SELECT_LOADS] &
            {SELECT_LOADS{pick_s24[PICK_KEEP_ROW+copy].keep[choice]}};
      end
    end
  end

  assign decoded_s24 = decoded_set_t'({
    decoded_t'(keep_decoded_picked[KEEP_DECODED_W-1:0]),
    pass_decoded_t'(pass_decoded_picked[PASS_DECODED_W-1:0])
  });
  assign row_s24 = row_set_t'({
    ctx_decomp_row_t'(keep_row_picked[KEEP_ROW_W-1:0]),
    pass_rows_t'(pass_rows_picked[PASS_ROWS_W-1:0])
  });

  always_comb begin
    if (pick_s24[PICK_CONTROL].keep[PICK_BASE]) begin
      keep_ctrl_s24 = decomp_ctrl(engine_decomp_base_s24);
      fail_ctrl_s24 = keep_ctrl_s24;
      pass_ctrl_s24 = keep_ctrl_s24;
    end else if (op_s25 == CTX_OP_INSERT) begin
      keep_ctrl_s24 = '0;
      fail_ctrl_s24 = '0;
      pass_ctrl_s24 = '0;
    end else begin
      keep_ctrl_s24 = found_ctrl_s25;
      fail_ctrl_s24 = failed_ctrl_s25;
      pass_ctrl_s24 = next_s25.passed;
    end
  end

  // s24: context term of the image, folded into the base term before the compares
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

  // profile of the packet's context, of which only the feedback fields and failure limit are read
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_profile_t profile_s24;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         counting_s24;

  assign profile_s24 = profile_fields(
      ctrl_profile_table[!operation_n.bank_s24][~operation_n.profile_s24]
  );
  assign counting_s24 = (profile_s24.mode != FB_MODE_U) &&
      ((op_s24 == CTX_OP_DECOMP_DYN) || (op_s24 == CTX_OP_DECOMP_COMP));

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      row_s25 <= row_s24;
      decoded_s25 <= decoded_s24;
      keep_ctrl_s25 <= keep_ctrl_s24;
      fail_ctrl_s25 <= fail_ctrl_s24;
      pass_ctrl_s25 <= pass_ctrl_s24;
      mode_s25 <= profile_s24.mode;
      interval_s25      <= (profile_s24.ack_interval == '0) ? CTX_ACK_COUNT_W'(1) :
          profile_s24.ack_interval;
      counting_s25 <= counting_s24;
      sent_s25 <= sent_row(engine_decomp_fields_s24);
      failure_limit_s25 <= profile_s24.failure_limit;
      columns_s25 <= crc_ctx_columns_result_s24.columns;
      base_s25 <= base_s24 ^ context_term_s24;
      dyn_pass_s25 <= dyn_pass_s24;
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
        value = decoded_s25[row].candidates[candidate];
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

  // s25: verdict, selected by the outcome of the packet ahead
  logic [CANDIDATES-1:0] row_pass_s25;

  always_comb begin
    row_pass_s25 = '0;
    for (int unsigned row = 0; row < CTX_DECOMP_ROWS; row++) begin
      row_pass_s25 |= pass_s25[row] & {CANDIDATES{select_s25[COPY_VERDICT].row[row]}};
    end
  end

  always_comb begin
    verdict_s25 = VERDICT_KEEP;
    case (op_s25)
      CTX_OP_DECOMP_IR: verdict_s25 = VERDICT_PASS_PRIMARY;
      CTX_OP_DECOMP_DYN: begin
        if (refused_s25) begin
          verdict_s25 = VERDICT_KEEP;
        end else begin
          verdict_s25 = dyn_pass_s25 ? VERDICT_PASS_PRIMARY : VERDICT_FAIL;
        end
      end
      CTX_OP_DECOMP_COMP: begin
        if (!found_full_s25 || refused_s25) begin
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
      CTX_OP_IDLE, CTX_OP_COMPRESS, CTX_OP_INSERT, CTX_OP_READOUT, CTX_OP_FEEDBACK:
      verdict_s25 = VERDICT_KEEP;
      default: verdict_s25 = VERDICT_KEEP;
    endcase
  end

  // s25: found row and the candidates of the winner's row
  logic [           CTX_DECOMP_ROWS-1:0][ FOUND_COPIES*SELECT_LOADS-1:0] found_options;
  logic [           CTX_DECOMP_ROWS-1:0][WINNER_COPIES*SELECT_LOADS-1:0] winner_options;
  logic [ FOUND_COPIES*SELECT_LOADS-1:0]                                 found_picked;
  logic [WINNER_COPIES*SELECT_LOADS-1:0]                                 winner_picked;

  always_comb begin
    for (int unsigned row = 0; row < CTX_DECOMP_ROWS; row++) begin
      found_options[row]                = '0;
      winner_options[row]               = '0;
      found_options[row][FOUND_W-1:0]   = row_s25[row];
      winner_options[row][WINNER_W-1:0] = decoded_s25[row];
    end
    found_picked  = '0;
    winner_picked = '0;
    for (int unsigned copy = 0; copy < FOUND_COPIES; copy++) begin
      for (int unsigned row = 0; row < CTX_DECOMP_ROWS; row++) begin
        found_picked[copy*SELECT_LOADS+:SELECT_LOADS] |=
            found_options[row][copy*SELECT_LOADS+:SELECT_LOADS] &
            {SELECT_LOADS{select_s25[COPY_FOUND+copy].row[row]}};
      end
    end
    for (int unsigned copy = 0; copy < WINNER_COPIES; copy++) begin
      for (int unsigned row = 0; row < CTX_DECOMP_ROWS; row++) begin
        winner_picked[copy*SELECT_LOADS+:SELECT_LOADS] |=
            winner_options[row][copy*SELECT_LOADS+:SELECT_LOADS] &
            {SELECT_LOADS{select_s25[COPY_WINNER+copy].row[row]}};
      end
    end
  end

  // s25: state after the packet
  ctx_decomp_row_t   found_row_s25;
  decoded_t          winner_row_s25;
  ctx_decomp_row_t   final_row_s25;
  ctx_decomp_ctrl_t  final_ctrl_s25;
  decomp_candidate_t winner_s25;

  assign found_row_s25  = ctx_decomp_row_t'(found_picked[FOUND_W-1:0]);
  assign winner_row_s25 = decoded_t'(winner_picked[WINNER_W-1:0]);

  always_comb begin
    winner_s25 = winner_row_s25.candidates[verdict_s25[1:0]];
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
      final_ctrl_s25 = next_s25.passed;
      if (sent_op_s25) begin
        final_row_s25 = sent_s25;
      end else begin
        final_row_s25 = passed(found_row_s25, winner_s25, winner_row_s25.moved[verdict_s25[1:0]]);
      end
    end else if ((verdict_s25 == VERDICT_FAIL) || counting_s25) begin
      final_ctrl_s25 = failed_ctrl_s25;
    end
  end

  assign decomp_engine_final_s25   = decomp_word(final_ctrl_s25, final_row_s25);
  assign decomp_engine_verdict_s25 = verdict_s25;
  assign decomp_engine_found_s25   = decomp_word(found_ctrl_s25, found_row_s25);

  // s25: feedback element, whose kind and fields the verdict selects
  logic decomp_op_s25;

  assign decomp_op_s25 = sent_op_s25 || (op_s25 == CTX_OP_DECOMP_COMP);

  always_comb begin
    decomp_engine_feedback_s25      = '0;
    decomp_engine_feedback_s25.mode = mode_s25;
    if (verdict_pass(verdict_s25)) begin
      decomp_engine_feedback_s25.valid       = decomp_op_s25 && next_s25.ack;
      decomp_engine_feedback_s25.kind        = FB_ACK;
      decomp_engine_feedback_s25.incarnation = next_s25.passed.seen_tag;
      decomp_engine_feedback_s25.sn          = winner_s25.sn;
    end else begin
      decomp_engine_feedback_s25.valid = decomp_op_s25 && counting_s25 && next_s25.repeat_due;
      decomp_engine_feedback_s25.kind = (op_s25 == CTX_OP_DECOMP_DYN) ? FB_STATIC_NACK : FB_NACK;
      decomp_engine_feedback_s25.incarnation = found_ctrl_s25.seen_tag;
      decomp_engine_feedback_s25.sn = found_row_s25.refs.sn_ref;
    end
  end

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
