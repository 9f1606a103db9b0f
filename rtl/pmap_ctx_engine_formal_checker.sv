// a checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pmap_ctx_engine_formal_checker
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::ctx_comp_prep_t;
  import pmap_compress_pkg::ctx_comp_result_t;
  import pmap_compress_pkg::format_set_t;
  import pmap_compress_pkg::COMP_TYPE_IR;
  import pmap_compress_pkg::COMP_TYPE_IR_DYN;
  import pmap_compress_pkg::COMP_TYPE_COMPRESSED;
#(
    parameter bit CHECK_NONE    = 1'b1,
    parameter bit CHECK_FORWARD = 1'b1
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                pipe_en,
    input profile_raw_t                    [1:0][PROFILES-1:0] ctrl_profile_table,
    input pkt_ctrl_t                                           lookup_ctx_ctrl_s20,
    input pmap_lookup_pkg::lookup_result_t                     lookup_ctx_result_s20,
    input ctx_comp_prep_t                                      compress_ctx_prep_s23,
    input crc_result_t                                         crc_decompress_base_result_s23,
    input crc_columns_result_t                                 crc_ctx_columns_result_s24,
    input ctx_comp_result_t                                    ctx_compress_result_s25,
    input pkt_ctrl_t                                           ctx_decomp_ctrl_s25,
    input decomp_result_t                                      ctx_decomp_result_s25,
    input decomp_fields_t                                      ctx_decomp_fields_s25,
    input logic                                                ctx_ctrl_readout_valid,
    input ctx_word_t                                           ctx_ctrl_readout_state,
    input logic                                                ctx_ctrl_readout_error,
    input logic                                                ctx_feedback_valid,
    input fb_element_t                                         ctx_feedback_element
);

  localparam int unsigned INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned KEY_PROFILE_LSB = 16;
  localparam int unsigned KEY_KIND_LSB = 21;
  localparam int unsigned KEY_IPV6_BIT = 23;
  localparam int unsigned KEY_CHECKSUM_BIT = 24;
  localparam int unsigned KEY_MODE_LSB = 19;
  localparam int unsigned PROFILE_FAILURE_LSB = 16;
  localparam int unsigned PROFILE_MODE_LSB = 64;
  localparam int unsigned PROFILE_INTERVAL_LSB = 72;

  typedef logic [INDEX_W-1:0] index_t;

  // one operation as the specification classifies it at S19
  typedef struct packed {
    logic                 compress;
    logic                 learned;
    logic                 insert;
    logic                 comp_state;
    logic                 decompress;
    logic                 readout;
    logic                 readout_error;
    logic                 bank;
    logic [PROFILE_W-1:0] profile;
    decomp_kind_e         key_kind;
    logic                 key_ipv6;
    logic                 key_checksum;
    index_t               index;
  } operation_t;

  // decompressor state word fields
  typedef struct packed {
    logic [1:0]  state;
    logic [7:0]  failures;
    logic        df;
    logic        padding;
    logic        checksum_present;
    logic [6:0]  payload_type;
    logic [15:0] sn_ref;
    logic [15:0] sn_ref_prev;
    logic [31:0] ts_ref;
    logic [31:0] ts_ref_prev;
    logic [15:0] dts;
    logic [15:0] did;
    logic [15:0] dts_prev;
    logic [15:0] did_prev;
    logic [31:0] residue;
    logic [15:0] stride;
    logic [7:0]  tos;
    logic [7:0]  ttl;
    logic [1:0]  seen_mode;
    logic [3:0]  seen_tag;
    logic [7:0]  ack_count;
  } held_t;

  function automatic ctx_word_t pack_held(input held_t held);
    ctx_word_t word;
    word          = '0;
    word[1:0]     = held.state;
    word[11:4]    = held.failures;
    word[22]      = held.df;
    word[23]      = held.padding;
    word[24]      = held.checksum_present;
    word[31:25]   = held.payload_type;
    word[47:32]   = held.sn_ref;
    word[63:48]   = held.sn_ref_prev;
    word[95:64]   = held.ts_ref;
    word[127:96]  = held.ts_ref_prev;
    word[143:128] = held.dts;
    word[159:144] = held.did;
    word[175:160] = held.dts_prev;
    word[191:176] = held.did_prev;
    word[223:192] = held.residue;
    word[239:224] = held.stride;
    word[247:240] = held.tos;
    word[255:248] = held.ttl;
    word[257:256] = held.seen_mode;
    word[263:260] = held.seen_tag;
    word[271:264] = held.ack_count;
    return word;
  endfunction

  function automatic held_t unpack_held(input ctx_word_t word);
    held_t held;
    held.state            = word[1:0];
    held.failures         = word[11:4];
    held.df               = word[22];
    held.padding          = word[23];
    held.checksum_present = word[24];
    held.payload_type     = word[31:25];
    held.sn_ref           = word[47:32];
    held.sn_ref_prev      = word[63:48];
    held.ts_ref           = word[95:64];
    held.ts_ref_prev      = word[127:96];
    held.dts              = word[143:128];
    held.did              = word[159:144];
    held.dts_prev         = word[175:160];
    held.did_prev         = word[191:176];
    held.residue          = word[223:192];
    held.stride           = word[239:224];
    held.tos              = word[247:240];
    held.ttl              = word[255:248];
    held.seen_mode        = word[257:256];
    held.seen_tag         = word[263:260];
    held.ack_count        = word[271:264];
    return held;
  endfunction

  function automatic logic [31:0] low_mask(input int unsigned width);
    return (width >= 32) ? 32'hffff_ffff : ((32'd1 << width) - 32'd1);
  endfunction

  // the one value of the interpretation interval whose low k bits were received
  function automatic logic [31:0] interval_decode(
      input logic [31:0] reference, input int unsigned k, input logic [31:0] p,
      input logic [31:0] received, input int unsigned n);
    logic [31:0] low_end;
    logic [31:0] offset;
    if (k >= n) begin
      return received & low_mask(n);
    end
    low_end = (reference - p) & low_mask(n);
    offset  = (received - low_end) & low_mask(k);
    return (low_end + offset) & low_mask(n);
  endfunction

  function automatic logic [31:0] offset_of(input logic [7:0] p);
    return {{24{p[7]}}, p};
  endfunction

  // candidates in repair order
  function automatic decomp_candidate_t candidate(input held_t held, input decomp_fields_t fields,
                                                  input int unsigned which);
    decomp_candidate_t result;
    logic [15:0] sn_reference;
    logic [31:0] ts_reference;
    logic [15:0] dts_offset;
    logic [15:0] did_offset;
    sn_reference = (which == 2) ? held.sn_ref_prev : held.sn_ref;
    ts_reference = (which == 2) ? held.ts_ref_prev : held.ts_ref;
    dts_offset = (which == 3) ? held.dts_prev : held.dts;
    did_offset = (which == 3) ? held.did_prev : held.did;
    result.sn = 16'(interval_decode(
        {
          16'd0, sn_reference
        },
        32'(fields.k_sn),
        offset_of(
            fields.p_sn
        ),
        {
          16'd0, fields.sn
        },
        CTX_SN_FIELD_W
    ));
    if (which == 1) begin
      result.sn = (result.sn + 16'(32'd1 << fields.k_sn)) & CTX_SN_FIELD_MASK;
    end
    if (fields.carries_ts) begin
      result.ts_scaled = interval_decode(ts_reference, 32'(fields.k_ts), offset_of(fields.p_ts),
                                         fields.ts_scaled, CTX_TS_FIELD_W);
      result.dts = (result.ts_scaled[15:0] - result.sn) & CTX_SN_FIELD_MASK;
    end else begin
      result.ts_scaled = interval_decode(
          ts_reference,
          CTX_SN_FIELD_W,
          32'd1 << (CTX_SN_FIELD_W - 1),
          {
            16'd0, (result.sn + dts_offset) & CTX_SN_FIELD_MASK
          },
          CTX_TS_FIELD_W
      );
      result.dts = dts_offset;
    end
    result.did = fields.carries_ip_id ? ((fields.ip_id - result.sn) & CTX_SN_FIELD_MASK) :
        did_offset;
    return result;
  endfunction

  function automatic crc_value_t field_term(input crc_field_columns_t columns,
                                            input logic [15:0] value);
    crc_value_t term;
    term = '0;
    for (int unsigned index = 0; index < 16; index++) begin
      if (value[index]) begin
        term ^= columns[index];
      end
    end
    return term;
  endfunction

  // the context's last twelve image bytes, flags byte at distance zero
  function automatic crc_value_t context_term(input held_t held, input decomp_kind_e kind,
                                              input logic [15:0] udp_checksum,
                                              input crc_columns_result_t columns);
    logic [CRC_END_BYTES-1:0][7:0] tail;
    crc_value_t term;
    logic rtp;
    logic checksum;
    rtp      = kind == KIND_RTP;
    checksum = held.checksum_present && ((kind == KIND_UDP) || rtp);
    tail     = '0;
    tail[0]  = {5'd0, held.padding, held.checksum_present, held.df};
    tail[1]  = held.ttl;
    tail[2]  = held.tos;
    if (rtp) begin
      tail[3]   = {1'b0, held.payload_type};
      tail[5:4] = held.stride;
      tail[9:6] = held.residue;
    end
    if (checksum) begin
      tail[11:10] = udp_checksum;
    end
    term = '0;
    for (int unsigned distance = 0; distance < CRC_END_BYTES; distance++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        if (tail[distance][bit_index]) begin
          term ^= columns.end_columns[distance][bit_index];
        end
      end
    end
    return term;
  endfunction

  // The terms are summed in the engine's order. The sum does not depend on it, but a solver
  // compares two XOR trees of the same shape far faster than two of different shapes.
  function automatic crc_value_t candidate_crc(
      input crc_value_t base_term, input decomp_candidate_t values, input logic carries_ts,
      input crc_columns_result_t columns);
    crc_value_t term;
    term = base_term ^ field_term(columns.columns[CTX_COLUMN_SN], values.sn) ^
        field_term(columns.columns[CTX_COLUMN_DTS], values.dts) ^
        field_term(columns.columns[CTX_COLUMN_DID], values.did);
    if (carries_ts) begin
      term ^= field_term(columns.columns[CTX_COLUMN_TS_HIGH], values.ts_scaled[31:16]) ^
          field_term(columns.columns[CTX_COLUMN_TS_LOW], values.ts_scaled[15:0]);
    end
    return term;
  endfunction

  function automatic logic crc_match(input crc_value_t value, input crc_value_t received,
                                     input decomp_crc_index_e index);
    return ((value ^ received) & low_mask(32'(crc_bits(index)))) == '0;
  endfunction

  function automatic held_t sent_held(input decomp_fields_t fields);
    held_t held;
    held.state            = MACHINE_FULL;
    held.failures         = '0;
    held.df               = fields.dynamic.df;
    held.padding          = fields.dynamic.padding;
    held.checksum_present = fields.dynamic.checksum_present;
    held.payload_type     = fields.dynamic.payload_type;
    held.sn_ref           = fields.sn;
    held.sn_ref_prev      = fields.sn;
    held.ts_ref           = fields.ts_scaled;
    held.ts_ref_prev      = fields.ts_scaled;
    held.dts              = fields.dynamic.dts;
    held.did              = fields.dynamic.did;
    held.dts_prev         = fields.dynamic.dts;
    held.did_prev         = fields.dynamic.did;
    held.residue          = fields.dynamic.residue;
    held.stride           = fields.dynamic.stride;
    held.tos              = fields.dynamic.tos;
    held.ttl              = fields.dynamic.ttl;
    held.seen_mode        = fields.dynamic.mode;
    held.seen_tag         = fields.dynamic.incarnation;
    held.ack_count        = '0;
    return held;
  endfunction

  function automatic held_t failed_held(input held_t held, input logic [3:0] limit);
    held_t next;
    next = held;
    next.failures = (next.failures == 8'd255) ? 8'd240 : next.failures + 8'd1;
    if ((limit != '0) && (next.failures >= 8'(limit))) begin
      next.state = MACHINE_STATIC;
    end
    return next;
  endfunction

  // ACK count after a pass, and whether the pass draws an ACK
  function automatic logic pass_acks(input held_t after, input logic sent, input logic [1:0] mode,
                                     input logic [7:0] interval);
    logic [7:0] passes;
    passes = (after.ack_count == 8'd255) ? 8'd255 : after.ack_count + 8'd1;
    return ((after.seen_mode != mode) && (sent || (passes >= 8'd16))) || (sent && (mode != 2'd0)) ||
        (!sent && (mode == 2'd2) && (passes >= interval));
  endfunction

  function automatic held_t pass_counted(input held_t after, input logic ack);
    held_t next;
    next = after;
    next.ack_count = ack ? 8'd0 : ((after.ack_count == 8'd255) ? 8'd255 : after.ack_count + 8'd1);
    return next;
  endfunction

  // s20: classification from the engine's inputs
  operation_t op_s20;
  ctx_id_t    ctx_id_s20;
  logic       packet_s20;

  assign ctx_id_s20 = lookup_ctx_result_s20.ctx_id;
  assign packet_s20 = lookup_ctx_ctrl_s20.valid && (lookup_ctx_ctrl_s20.maint_op == MAINT_NONE) &&
      !lookup_ctx_ctrl_s20.drop && lookup_ctx_result_s20.ctx_valid;

  always_comb begin
    op_s20 = '0;
    op_s20.index         = ctx_id_s20[CTX_STASH_FLAG_BIT] ?
        index_t'(TABLE_LOCATIONS + 32'(ctx_id_s20[STASH_W-1:0])) :
        index_t'(ctx_id_s20[LOCATION_W-1:0]);
    op_s20.learned = lookup_ctx_result_s20.learned;
    op_s20.compress = packet_s20 && (lookup_ctx_ctrl_s20.mode == MODE_COMPRESS);
    op_s20.decompress = packet_s20 && (lookup_ctx_ctrl_s20.mode == MODE_DECOMPRESS);
    op_s20.insert        = lookup_ctx_ctrl_s20.valid &&
        (lookup_ctx_ctrl_s20.maint_op == MAINT_INSERT) && lookup_ctx_result_s20.ctx_valid;
    // a compression insert or an applied element writes a compressor state
    op_s20.comp_state = lookup_ctx_ctrl_s20.valid && lookup_ctx_result_s20.ctx_valid &&
        (((lookup_ctx_ctrl_s20.maint_op == MAINT_INSERT) &&
          (mode_e'(lookup_ctx_result_s20.key[KEY_MODE_LSB+:2]) == MODE_COMPRESS)) ||
         (lookup_ctx_ctrl_s20.maint_op == MAINT_FEEDBACK));
    op_s20.readout = lookup_ctx_ctrl_s20.valid && (lookup_ctx_ctrl_s20.maint_op == MAINT_READOUT);
    op_s20.readout_error = lookup_ctx_result_s20.readout_error;
    op_s20.bank = lookup_ctx_ctrl_s20.bank;
    op_s20.profile = lookup_ctx_result_s20.key[KEY_PROFILE_LSB+:PROFILE_W];
    op_s20.key_kind = decomp_kind_e'(lookup_ctx_result_s20.key[KEY_KIND_LSB+:KIND_W]);
    op_s20.key_ipv6 = lookup_ctx_result_s20.key[KEY_IPV6_BIT];
    op_s20.key_checksum = lookup_ctx_result_s20.key[KEY_CHECKSUM_BIT];
  end

  // s20 to s25, with the inputs each later stage takes
  operation_t          [CTX_WRITE_STAGE:CTX_FIRST_STAGE] op_q;
  operation_t          [ CTX_WRITE_STAGE:CTX_READ_STAGE] op_r;
  logic                [ CTX_WRITE_STAGE:CTX_LOOP_STAGE] prep_valid_q;
  logic                [ CTX_WRITE_STAGE:CTX_LOOP_STAGE] growth_ir_q;
  logic                [ CTX_WRITE_STAGE:CTX_LOOP_STAGE] growth_ir_dyn_q;
  format_set_t         [ CTX_WRITE_STAGE:CTX_LOOP_STAGE] growth_format_q;
  crc_value_t          [ CTX_WRITE_STAGE:CTX_LOOP_STAGE] base_q;
  crc_columns_result_t                                   columns_s25;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r <= '0;
    end else if (pipe_en) begin
      op_r <= op_q[CTX_WRITE_STAGE-1:CTX_FIRST_STAGE];
    end
  end

  assign op_q[CTX_FIRST_STAGE] = op_s20;
  assign op_q[CTX_WRITE_STAGE:CTX_READ_STAGE] = op_r;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      prep_valid_q    <= {prep_valid_q[CTX_LOOP_STAGE], compress_ctx_prep_s23.valid};
      growth_ir_q     <= {growth_ir_q[CTX_LOOP_STAGE], compress_ctx_prep_s23.growth_ir};
      growth_ir_dyn_q <= {growth_ir_dyn_q[CTX_LOOP_STAGE], compress_ctx_prep_s23.growth_ir_dyn};
      growth_format_q <= {growth_format_q[CTX_LOOP_STAGE], compress_ctx_prep_s23.growth_format};
      base_q          <= {base_q[CTX_LOOP_STAGE], crc_decompress_base_result_s23.value};
      columns_s25     <= crc_ctx_columns_result_s24;
    end
  end

  operation_t     op_s25;
  operation_t     op_s26_q;
  decomp_fields_t fields_s25;
  logic           check_s25;

  assign op_s25     = op_q[CTX_WRITE_STAGE];
  // The unpacked fields are read where the engine hands them on, because its field registers
  // hold no reset and a copy of them here would differ in the cycles after power-up.
  assign fields_s25 = ctx_decomp_fields_s25;
  assign check_s25  = rst_n && pipe_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s26_q <= '0;
    end else if (pipe_en) begin
      op_s26_q <= op_s25;
    end
  end

  // none-state ghost: the compressor wrote the context since it was learned or inserted
  logic [CONTEXTS-1:0] written_q;
  logic                comp_op_s25;
  logic                applied_s25;
  logic                fresh_s25;

  assign comp_op_s25 = op_s25.compress && prep_valid_q[CTX_WRITE_STAGE];
  assign fresh_s25   = op_s25.learned || !written_q[op_s25.index];

  always_comb begin
    case (ctx_compress_result_s25.packet_type)
      COMP_TYPE_IR: applied_s25 = !growth_ir_q[CTX_WRITE_STAGE];
      COMP_TYPE_IR_DYN: applied_s25 = !growth_ir_dyn_q[CTX_WRITE_STAGE];
      COMP_TYPE_COMPRESSED:
      applied_s25 = !growth_format_q[CTX_WRITE_STAGE][ctx_compress_result_s25.format];
      default: applied_s25 = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (pipe_en) begin
      if (comp_op_s25) begin
        written_q[op_s25.index] <= applied_s25 || (written_q[op_s25.index] && !op_s25.learned);
      end else if (op_s25.insert || op_s25.decompress) begin
        written_q[op_s25.index] <= 1'b0;
      end
    end
  end

  // sequential decompressor reference, one operation at a time at S25
  logic              [CONTEXTS-1:0] known_q;
  ctx_word_t         [CONTEXTS-1:0] word_q;

  held_t                            held;
  logic                             held_known;
  logic              [         3:0] failure_limit;
  logic              [         1:0] profile_mode;
  logic              [         7:0] ack_interval;
  logic                             pass_ack;
  decomp_candidate_t                candidates      [CANDIDATES];
  logic                             passes          [CANDIDATES];
  crc_value_t                       base_term;
  logic                             mismatch;
  logic                             decomp_op_s25;

  // expected outcome
  logic                             expect_write;
  logic                             expect_known;
  held_t                            expect_held;
  logic                             expect_checked;
  logic                             expect_drop;
  reason_e                          expect_reason;
  logic                             outcome_checked;
  crc_outcome_e                     expect_outcome;
  logic                             expect_rebuild;
  decomp_candidate_t                expect_winner;

  assign held = unpack_held(word_q[op_s25.index]);
  assign held_known = known_q[op_s25.index];
  assign failure_limit = ctrl_profile_table[op_s25.bank][op_s25.profile][PROFILE_FAILURE_LSB+:4];
  assign profile_mode = (ctrl_profile_table[op_s25.bank][op_s25.profile][PROFILE_MODE_LSB+:2] ==
                         2'd3) ? 2'd0 :
      ctrl_profile_table[op_s25.bank][op_s25.profile][PROFILE_MODE_LSB+:2];
  assign ack_interval =
      (ctrl_profile_table[op_s25.bank][op_s25.profile][PROFILE_INTERVAL_LSB+:8] == '0) ? 8'd1 :
      ctrl_profile_table[op_s25.bank][op_s25.profile][PROFILE_INTERVAL_LSB+:8];
  assign decomp_op_s25 = op_s25.decompress && (fields_s25.packet_type != PACKET_UNUSED);

  always_comb begin
    base_term = base_q[CTX_WRITE_STAGE] ^
        context_term(held, op_s25.key_kind, fields_s25.udp_checksum, columns_s25);
    for (int unsigned which = 0; which < CANDIDATES; which++) begin
      candidates[which] = candidate(held, fields_s25, which);
      passes[which] = crc_match(
        candidate_crc(
          base_term, candidates[which], fields_s25.carries_ts, columns_s25
        ),
        fields_s25.crc,
        fields_s25.crc_index
      );
    end
  end

  always_comb begin
    expect_write    = 1'b0;
    expect_known    = held_known;
    expect_held     = held;
    expect_checked  = 1'b0;
    expect_drop     = 1'b0;
    expect_reason   = REASON_NONE;
    outcome_checked = 1'b0;
    expect_outcome  = CRC_NOT_CHECKED;
    expect_rebuild  = 1'b0;
    expect_winner   = '0;
    mismatch        = 1'b0;
    pass_ack        = 1'b0;

    if (op_s25.comp_state) begin
      expect_known = 1'b0;
    end else if (op_s25.insert) begin
      expect_write = 1'b1;
      expect_known = 1'b1;
      expect_held  = unpack_held('0);
    end else if (op_s25.compress) begin
      expect_known = 1'b0;
    end else if (decomp_op_s25) begin
      case (fields_s25.packet_type)
        PACKET_IR: begin
          expect_write = 1'b1;
          expect_known = 1'b1;
          expect_held = sent_held(fields_s25);
          pass_ack = pass_acks(expect_held, 1'b1, profile_mode, ack_interval);
          expect_held = pass_counted(expect_held, pass_ack);
          expect_checked = 1'b1;
          outcome_checked = 1'b1;
          expect_outcome = CRC_PASS;
          expect_rebuild = 1'b1;
          expect_winner = {
            fields_s25.sn, fields_s25.ts_scaled, fields_s25.dynamic.dts, fields_s25.dynamic.did
          };
        end
        PACKET_IR_DYN: begin
          mismatch = (fields_s25.dynamic.kind != op_s25.key_kind) ||
              (fields_s25.dynamic.ipv6 != op_s25.key_ipv6) ||
              (fields_s25.dynamic.checksum_present != op_s25.key_checksum);
          expect_checked = 1'b1;
          if (mismatch) begin
            expect_drop   = 1'b1;
            expect_reason = REASON_DROP_CTX_STATE;
            if (profile_mode != 2'd0) begin
              expect_write = 1'b1;
              expect_held  = failed_held(held, failure_limit);
            end
          end else if (crc_match(
                  base_q[CTX_WRITE_STAGE], fields_s25.crc, fields_s25.crc_index
              )) begin
            expect_write = 1'b1;
            expect_known = held_known;
            expect_held = sent_held(fields_s25);
            expect_held.ack_count = held.ack_count;
            pass_ack = pass_acks(expect_held, 1'b1, profile_mode, ack_interval);
            expect_held = pass_counted(expect_held, pass_ack);
            outcome_checked = 1'b1;
            expect_outcome = CRC_PASS;
            expect_rebuild = 1'b1;
            expect_winner = {
              fields_s25.sn, fields_s25.ts_scaled, fields_s25.dynamic.dts, fields_s25.dynamic.did
            };
          end else begin
            expect_write    = 1'b1;
            expect_held     = failed_held(held, failure_limit);
            outcome_checked = 1'b1;
            expect_outcome  = CRC_FAIL;
            expect_drop     = 1'b1;
            expect_reason   = REASON_DROP_CRC;
          end
        end
        default: begin
          mismatch = ((fields_s25.carries_ts || fields_s25.carries_marker) &&
                      (op_s25.key_kind != KIND_RTP)) ||
              (fields_s25.carries_ip_id && op_s25.key_ipv6);
          expect_checked = held_known || mismatch ||
              (fields_s25.checksum_end_error && op_s25.key_checksum);
          if (fields_s25.checksum_end_error && op_s25.key_checksum) begin
            expect_drop   = 1'b1;
            expect_reason = REASON_DROP_FORMAT;
          end else if (mismatch) begin
            expect_drop   = 1'b1;
            expect_reason = REASON_DROP_CTX_STATE;
            if (profile_mode != 2'd0) begin
              expect_write = 1'b1;
              expect_held  = failed_held(held, failure_limit);
            end
          end else if (held.state != MACHINE_FULL) begin
            expect_write    = 1'b1;
            outcome_checked = 1'b1;
            expect_outcome  = CRC_NOT_CHECKED;
            expect_drop     = 1'b1;
            expect_reason   = REASON_DROP_CTX_STATE;
            if (profile_mode != 2'd0) begin
              expect_held = failed_held(held, failure_limit);
            end
          end else begin
            expect_write    = 1'b1;
            outcome_checked = 1'b1;
            if (passes[0] || passes[1] || passes[2] || passes[3]) begin
              expect_rebuild = 1'b1;
              expect_winner  = passes[0] ? candidates[0] : passes[1] ? candidates[1] :
                  passes[2] ? candidates[2] : candidates[3];
              expect_outcome = passes[0] ? CRC_PASS : passes[1] ? CRC_REPAIR_WRAP :
                  passes[2] ? CRC_REPAIR_PREV : CRC_REPAIR_STRIDE;
              expect_held.sn_ref_prev = held.sn_ref;
              expect_held.ts_ref_prev = held.ts_ref;
              expect_held.sn_ref = expect_winner.sn;
              expect_held.ts_ref = expect_winner.ts_scaled;
              if (expect_winner.dts != held.dts) begin
                expect_held.dts_prev = held.dts;
                expect_held.dts      = expect_winner.dts;
              end
              if (expect_winner.did != held.did) begin
                expect_held.did_prev = held.did;
                expect_held.did      = expect_winner.did;
              end
              expect_held.failures = '0;
              pass_ack = pass_acks(expect_held, 1'b0, profile_mode, ack_interval);
              expect_held = pass_counted(expect_held, pass_ack);
            end else begin
              expect_held    = failed_held(held, failure_limit);
              expect_outcome = CRC_FAIL;
              expect_drop    = 1'b1;
              expect_reason  = REASON_DROP_CRC;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (pipe_en) begin
      known_q[op_s25.index] <= expect_known;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en && expect_write) begin
      word_q[op_s25.index] <= pack_held(expect_held);
    end
  end

  // element the reference decides at S25, compared where the engine offers it at S26
  logic        element_checked;
  logic        element_failed;
  logic        element_due;
  fb_element_t element_expected;
  logic        element_valid;
  logic        element_checked_q;
  fb_element_t element_expected_q;
  logic        element_valid_q;
  logic        element_match;
  logic        element_agrees;

  always_comb begin
    element_checked = decomp_op_s25 && expect_checked &&
        (held_known || (fields_s25.packet_type == PACKET_IR));
    element_failed = expect_drop && ((expect_reason == REASON_DROP_CRC) ||
                                     ((expect_reason == REASON_DROP_CTX_STATE) &&
                                      (profile_mode != 2'd0)));
    element_due = (expect_held.failures == 8'd1) || (expect_held.failures == 8'd2) ||
        (expect_held.failures == 8'd4) || (expect_held.failures == 8'd8) ||
        ((expect_held.failures[3:0] == 4'd0) && (expect_held.failures != 8'd0));
    element_expected = '0;
    element_expected.cid = fields_s25.cid;
    element_expected.mode = fb_mode_e'(profile_mode);
    element_valid = 1'b0;
    if (expect_rebuild) begin
      element_valid = pass_ack;
      element_expected.kind = FB_ACK;
      element_expected.incarnation = expect_held.seen_tag;
      element_expected.sn = expect_winner.sn;
    end else if (element_failed) begin
      element_valid = (profile_mode != 2'd0) && element_due;
      element_expected.kind = (fields_s25.packet_type == PACKET_IR_DYN) ? FB_STATIC_NACK : FB_NACK;
      element_expected.incarnation = held.seen_tag;
      element_expected.sn = held.sn_ref & CTX_SN_FIELD_MASK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_checked_q <= 1'b0;
    end else if (pipe_en) begin
      element_checked_q <= element_checked;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      element_expected_q <= element_expected;
      element_valid_q    <= element_valid;
    end
  end

  assign element_match = (ctx_feedback_element.cid == element_expected_q.cid) &&
      (ctx_feedback_element.kind == element_expected_q.kind) &&
      (ctx_feedback_element.mode == element_expected_q.mode) &&
      (ctx_feedback_element.incarnation == element_expected_q.incarnation) &&
      (ctx_feedback_element.sn == element_expected_q.sn);
  assign element_agrees = !element_checked_q ||
      ((ctx_feedback_valid == element_valid_q) && (!element_valid_q || element_match));

  // results the engine gives at S25
  logic result_agrees;
  logic readout_agrees;
  logic none_holds;

  always_comb begin
    result_agrees = 1'b1;
    if (expect_checked) begin
      result_agrees = (ctx_decomp_ctrl_s25.drop == expect_drop) &&
          (!expect_drop || (ctx_decomp_ctrl_s25.reason == expect_reason)) &&
          (!outcome_checked || (ctx_decomp_ctrl_s25.crc_outcome == expect_outcome));
      if (outcome_checked) begin
        result_agrees &= ctx_decomp_result_s25.rebuild == expect_rebuild;
        if (expect_rebuild) begin
          result_agrees &= (ctx_decomp_result_s25.sn == expect_winner.sn) &&
              (ctx_decomp_result_s25.ts_scaled == expect_winner.ts_scaled) &&
              (ctx_decomp_result_s25.dts == expect_winner.dts) &&
              (ctx_decomp_result_s25.did == expect_winner.did) &&
              (ctx_decomp_result_s25.residue == expect_held.residue) &&
              (ctx_decomp_result_s25.stride == expect_held.stride) &&
              (ctx_decomp_result_s25.tos == expect_held.tos) &&
              (ctx_decomp_result_s25.ttl == expect_held.ttl) &&
              (ctx_decomp_result_s25.df == expect_held.df) &&
              (ctx_decomp_result_s25.padding == expect_held.padding) &&
              (ctx_decomp_result_s25.checksum_present == expect_held.checksum_present) &&
              (ctx_decomp_result_s25.payload_type == expect_held.payload_type);
        end
      end
    end

    readout_agrees = ctx_ctrl_readout_valid == op_s25.readout;
    if (op_s25.readout) begin
      readout_agrees &= ctx_ctrl_readout_error == op_s25.readout_error;
      if (op_s25.readout_error) begin
        readout_agrees &= ctx_ctrl_readout_state == '0;
      end else if (held_known) begin
        readout_agrees &= ctx_ctrl_readout_state == word_q[op_s25.index];
      end
    end

    none_holds = !comp_op_s25 ||
        (ctx_compress_result_s25.valid &&
         (!fresh_s25 || (ctx_compress_result_s25.packet_type == COMP_TYPE_IR)));
  end

  // Each property is one expression, so the formal harness proves this same text.
  if (CHECK_NONE) begin : g_none
    nothing_from_none :
    assert property (@(posedge clk) !check_s25 || none_holds)
    else
      $error(
          "pmap_ctx_engine: context %0d compressed from a state its compressor did not write",
          op_s25.index
      );

    none_cover :
    cover property (@(posedge clk) check_s25 && comp_op_s25 && !fresh_s25 &&
                    (ctx_compress_result_s25.packet_type == COMP_TYPE_COMPRESSED));
  end

  if (CHECK_FORWARD) begin : g_forward
    decompress_sequential :
    assert property (@(posedge clk) !check_s25 || result_agrees)
    else
      $error(
          "pmap_ctx_engine: context %0d result differs from sequential processing", op_s25.index
      );

    readout_sequential :
    assert property (@(posedge clk) !check_s25 || readout_agrees)
    else
      $error(
          "pmap_ctx_engine: readout of context %0d differs from sequential processing", op_s25.index
      );

    feedback_sequential :
    assert property (@(posedge clk) !check_s25 || element_agrees)
    else $error("pmap_ctx_engine: feedback element differs from sequential processing");

    repair_cover :
    cover property (@(posedge clk) check_s25 && decomp_op_s25 && held_known &&
                    expect_rebuild && (expect_outcome != CRC_PASS) && op_s26_q.decompress &&
                    (op_s26_q.index == op_s25.index));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pmap_ctx_engine pmap_ctx_engine_formal_checker u_pmap_ctx_engine_formal_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .pipe_en                       (pipe_en),
    .ctrl_profile_table            (ctrl_profile_table),
    .lookup_ctx_ctrl_s20           (lookup_ctx_ctrl_s20),
    .lookup_ctx_result_s20         (lookup_ctx_result_s20),
    .compress_ctx_prep_s23         (compress_ctx_prep_s23),
    .crc_decompress_base_result_s23(crc_decompress_base_result_s23),
    .crc_ctx_columns_result_s24    (crc_ctx_columns_result_s24),
    .ctx_compress_result_s25       (ctx_compress_result_s25),
    .ctx_decomp_ctrl_s25           (ctx_decomp_ctrl_s25),
    .ctx_decomp_result_s25         (ctx_decomp_result_s25),
    .ctx_decomp_fields_s25         (ctx_decomp_fields_s25),
    .ctx_ctrl_readout_valid        (ctx_ctrl_readout_valid),
    .ctx_ctrl_readout_state        (ctx_ctrl_readout_state),
    .ctx_ctrl_readout_error        (ctx_ctrl_readout_error),
    .ctx_feedback_valid            (ctx_feedback_valid),
    .ctx_feedback_element          (ctx_feedback_element)
);
