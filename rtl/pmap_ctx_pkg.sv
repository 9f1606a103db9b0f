package pmap_ctx_pkg;

  import pmap_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_crc_pkg::CRC_END_BYTES;

  // stages of the engine
  localparam int unsigned CTX_FIRST_STAGE = 20;
  localparam int unsigned CTX_READ_STAGE = 21;
  localparam int unsigned CTX_DATA_STAGE = 23;
  localparam int unsigned CTX_LOOP_STAGE = 24;
  localparam int unsigned CTX_WRITE_STAGE = 25;
  localparam int unsigned CTX_LAST_STAGE = 28;
  localparam int unsigned CTX_FORWARD_DEPTH = CTX_LAST_STAGE - CTX_WRITE_STAGE;

  // state word
  localparam int unsigned CTX_STATE_W = CTX_STATE_WORDS * 32;
  localparam int unsigned CTX_VALUE_W = 16;
  localparam int unsigned CTX_TS_W = 32;
  localparam int unsigned CTX_REPEAT_W = 5;
  localparam int unsigned CTX_FAILURE_W = 8;
  localparam int unsigned CTX_UNACK_W = 14;
  localparam int unsigned CTX_ACK_COUNT_W = 8;
  localparam int unsigned CTX_TAG_W = FB_INCARNATION_W;
  localparam int unsigned CTX_UNACK_LIMIT = (1 << CTX_UNACK_W) - 1;
  localparam int unsigned CTX_STASH_FLAG_BIT = CTX_ID_W - 1;

  // Widths at which the decompressor loop decodes SN and TS_scaled and holds its references.
  // The narrow proof build shrinks them for the forwarding proof and keeps the word layout.
`ifdef PMAP_PROOF_NARROW
  localparam int unsigned CTX_SN_FIELD_W = 4;
  localparam int unsigned CTX_TS_FIELD_W = 8;
`else
  localparam int unsigned CTX_SN_FIELD_W = SN_W;
  localparam int unsigned CTX_TS_FIELD_W = TS_W;
`endif
  localparam logic [SN_W-1:0] CTX_SN_FIELD_MASK = SN_W'((64'(1) << CTX_SN_FIELD_W) - 64'(1));
  localparam logic [TS_W-1:0] CTX_TS_FIELD_MASK = TS_W'((64'(1) << CTX_TS_FIELD_W) - 64'(1));

  // speculation rows
  localparam int unsigned CTX_DECOMP_ROWS = 5;
  localparam int unsigned CTX_ROW_KEEP = 4;
  localparam int unsigned CTX_COMP_ROWS = 3;

  // crc column fields in the order of the image
  localparam int unsigned CTX_COLUMN_SN = 0;
  localparam int unsigned CTX_COLUMN_DTS = 1;
  localparam int unsigned CTX_COLUMN_DID = 2;
  localparam int unsigned CTX_COLUMN_TS_HIGH = 3;
  localparam int unsigned CTX_COLUMN_TS_LOW = 4;

  // The start state of a master sequence holds last SN 0xFFFF, so the packet that
  // starts it gets SN 0 from the same rule as every later packet.
  localparam logic [CTX_VALUE_W-1:0] CTX_START_LAST_SN = '1;

  typedef logic [CTX_VALUE_W-1:0] ctx_value_t;
  typedef logic [CTX_TS_W-1:0] ctx_ts_t;
  typedef logic [CTX_STATE_W-1:0] ctx_word_t;
  typedef logic [CTX_REPEAT_W-1:0] ctx_repeat_t;
  typedef logic [CTX_KEY_WORDS*32-1:0] ctx_key_t;

  typedef enum logic [2:0] {
    CTX_OP_IDLE        = 3'd0,
    CTX_OP_COMPRESS    = 3'd1,
    CTX_OP_DECOMP_IR   = 3'd2,
    CTX_OP_DECOMP_DYN  = 3'd3,
    CTX_OP_DECOMP_COMP = 3'd4,
    CTX_OP_INSERT      = 3'd5,
    CTX_OP_READOUT     = 3'd6,
    CTX_OP_FEEDBACK    = 3'd7
  } ctx_op_e;

  typedef enum logic [1:0] {
    MACHINE_NONE     = 2'd0,
    MACHINE_STATIC   = 2'd1,
    MACHINE_FULL     = 2'd2,
    MACHINE_RESERVED = 2'd3
  } ctx_machine_e;

  // decompressor verdict; a pass names its candidate
  typedef enum logic [2:0] {
    VERDICT_PASS_PRIMARY = 3'd0,
    VERDICT_PASS_WRAP    = 3'd1,
    VERDICT_PASS_PREV    = 3'd2,
    VERDICT_PASS_STRIDE  = 3'd3,
    VERDICT_FAIL         = 3'd4,
    VERDICT_KEEP         = 3'd5
  } ctx_verdict_e;

  // one operation as the engine sees it at every stage
  typedef struct packed {
    ctx_op_e              op;
    logic                 learned;
    logic                 read;
    logic                 write;
    ctx_id_t              ctx_id;
    logic                 bank;
    logic [PROFILE_W-1:0] profile;
    logic                 comp_key;
  } ctx_slot_t;

  typedef ctx_slot_t [CTX_LAST_STAGE:CTX_FIRST_STAGE] ctx_slots_t;

  // the loop whose final state an operation writes
  typedef struct packed {
    logic comp;
    logic decomp;
  } ctx_final_select_t;

  // an insert of a decompression key writes zeros from neither loop
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_final_select_t final_select(input ctx_slot_t slot);
    ctx_final_select_t select;
    ctx_op_e           op;
    op = slot.op;
    select.comp = (op == CTX_OP_COMPRESS) || (op == CTX_OP_FEEDBACK) ||
        ((op == CTX_OP_INSERT) && slot.comp_key);
    select.decomp = (op == CTX_OP_DECOMP_IR) || (op == CTX_OP_DECOMP_DYN) ||
        (op == CTX_OP_DECOMP_COMP);
    return select;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // profile fields the engine reads
  typedef struct packed {
    logic [1:0]          kind;
    logic                ipv6;
    ctx_repeat_t         loss_window;
    logic [3:0]          failure_limit;
    ctx_value_t          refresh_packets;
    ctx_value_t          refresh_time;
    logic [FORMAT_W-1:0] ir_format;
    logic [FORMAT_W-1:0] ir_dyn_format;
    logic [FORMATS-1:0]  format_mask;
    logic [4:0]          sn_width_min;
    logic [4:0]          ts_width_min;
    fb_mode_e            mode;
    logic [7:0]          ack_interval;
  } ctx_profile_t;

  // compressor state word
  typedef struct packed {
    ctx_value_t high;
    ctx_value_t low;
  } ctx_window_t;

  // the fields a packet's type decides
  typedef struct packed {
    ctx_machine_e state;
    ctx_repeat_t  update_repeat;
    ctx_repeat_t  offset_repeat;
    ctx_value_t   refresh_time;
  } ctx_comp_typed_t;

  // anchor minus each window end, anchor minus the conservative range ends, and its span
  typedef struct packed {
    ctx_value_t current_low;
    ctx_value_t current_high;
    ctx_value_t previous_low;
    ctx_value_t previous_high;
    ctx_value_t low;
    ctx_value_t high;
    ctx_value_t span;
  } ctx_gaps_t;

  typedef struct packed {
    ctx_window_t current;
    ctx_window_t previous;
    ctx_gaps_t   gaps;
  } ctx_track_t;

  // the same for TS_scaled, whose windows hold the whole 32-bit value
  typedef struct packed {
    ctx_ts_t high;
    ctx_ts_t low;
  } ctx_ts_window_t;

  typedef struct packed {
    ctx_ts_t current_low;
    ctx_ts_t current_high;
    ctx_ts_t previous_low;
    ctx_ts_t previous_high;
    ctx_ts_t low;
    ctx_ts_t high;
    ctx_ts_t span;
  } ctx_ts_gaps_t;

  typedef struct packed {
    ctx_ts_window_t current;
    ctx_ts_window_t previous;
    ctx_ts_gaps_t   gaps;
  } ctx_ts_track_t;

  // every field a packet's type does not decide, with the derived gaps
  typedef struct packed {
    ctx_repeat_t   block_count;
    logic          df;
    logic          padding;
    logic          checksum_present;
    logic [6:0]    payload_type;
    ctx_value_t    refresh_count;
    ctx_track_t    sn;
    ctx_ts_track_t ts;
    ctx_value_t    dts;
    ctx_value_t    did;
    ctx_value_t    residue;
    logic [7:0]    tos;
    logic [7:0]    ttl;
    ctx_value_t    ip_id_next;
    fb_mode_e      mode;
    logic [CTX_TAG_W-1:0] tag;
    ctx_value_t    pending;
    logic [CTX_UNACK_W-1:0] unack;
    ctx_value_t    sent_high;
  } ctx_comp_body_t;

  // decompressor state word
  localparam int unsigned CTX_FEEDBACK_WORD = 8;
  localparam int unsigned CTX_ACK_MISMATCH_COUNT = 16;
  localparam logic [CTX_FAILURE_W-1:0] CTX_FAILURE_WRAP = CTX_FAILURE_W'(240);

  typedef struct packed {
    ctx_machine_e                state;
    logic [CTX_FAILURE_W-1:0]    failures;
    fb_mode_e                    seen_mode;
    logic [FB_INCARNATION_W-1:0] seen_tag;
    logic [CTX_ACK_COUNT_W-1:0]  ack_count;
  } ctx_decomp_ctrl_t;

  // the control a packet leaves on each outcome, made before its verdict is known
  typedef struct packed {
    ctx_decomp_ctrl_t found;
    ctx_decomp_ctrl_t failed;
    ctx_decomp_ctrl_t passed;
    logic             ack;
    logic             repeat_due;
  } ctx_decomp_next_t;

  // the element a decompressor context decides at S25, without its CID and carrier
  typedef struct packed {
    logic                        valid;
    fb_kind_e                    kind;
    fb_mode_e                    mode;
    logic [FB_INCARNATION_W-1:0] incarnation;
    logic [FB_SN_W-1:0]          sn;
  } ctx_decomp_feedback_t;

  typedef struct packed {
    decomp_refs_t refs;
    logic         df;
    logic         padding;
    logic         checksum_present;
    logic [6:0]   payload_type;
    logic [31:0]  residue;
    ctx_value_t   stride;
    logic [7:0]   tos;
    logic [7:0]   ttl;
  } ctx_decomp_row_t;

  // dynamic fields of a decompressor context, resolved before the loop
  typedef struct packed {
    logic        df;
    logic        padding;
    logic        checksum_present;
    logic [6:0]  payload_type;
    logic [31:0] residue;
    ctx_value_t  stride;
    logic [7:0]  tos;
    logic [7:0]  ttl;
  } ctx_dynamic_t;

  // last bytes of a CRC image, indexed by distance from its end
  typedef logic [CRC_END_BYTES-1:0][7:0] ctx_image_end_t;

  // a final state as it is forwarded from S26 to S28
  typedef struct packed {
    ctx_word_t    word;
    ctx_gaps_t    sn_gaps;
    ctx_ts_gaps_t ts_gaps;
    ctx_value_t   ip_id_next;
  } ctx_final_t;


  // what an operation of the compressor loop did besides its next body
  typedef struct packed {
    logic                 reliable;
    logic                 limit;
    logic                 unconfirmed;
    logic                 stale;
    logic                 mode_change;
    logic                 confirm;
    logic                 nack;
    logic                 static_nack;
    logic [CTX_TAG_W-1:0] tag_next;
  } ctx_comp_events_t;

  // compressor packet record from S24 on, prepared at S23
  typedef struct packed {
    logic                     master;
    logic                     ipv6;
    ctx_repeat_t              loss_window;
    ctx_value_t               refresh_packets;
    ctx_value_t               refresh_last;
    logic                     refresh_timed;
    logic [FORMAT_W-1:0]      ir_format;
    logic [FORMAT_W-1:0]      ir_dyn_format;
    logic [FORMATS-1:0]       static_ok;
    logic [FORMATS-1:0]       carries_offsets;
    logic [FORMATS-1:0][4:0]  sn_width;
    logic [FORMATS-1:0][5:0]  ts_width;
    ctx_value_t [FORMATS-1:0] sn_offset;
    ctx_ts_t [FORMATS-1:0]    ts_offset;
    ctx_value_t               sn;
    ctx_ts_t                  ts;
    ctx_value_t               sn_negated;
    ctx_ts_t                  ts_negated;
    ctx_value_t               dts;
    ctx_value_t               did;
    ctx_value_t               ip_id;
    ctx_value_t               ip_id_before;
    ctx_value_t               ip_id_after;
    ctx_value_t               residue;
    logic [7:0]               tos;
    logic [7:0]               ttl;
    logic                     df;
    logic                     checksum_present;
    logic                     padding;
    logic [6:0]               payload_type;
    logic [FORMATS-1:0]       growth_format;
    logic                     growth_ir;
    logic                     growth_ir_dyn;
    ctx_value_t               now;
    logic [CTX_VALUE_W:0]     now_less_period;
    logic                     due_after_ahead;
    logic                     feedback;
    logic                     insert;
    logic                     insert_comp;
    fb_kind_e                 element_kind;
    fb_mode_e                 element_mode;
    logic [CTX_TAG_W-1:0]     element_tag;
    ctx_value_t               element_sn;
    logic                     loss_zero;
    logic [CTX_REPEAT_W:0]    unconfirmed_last;
  } ctx_comp_packet_t;

  // (now - last) mod 2^16 >= period, given now - period as a signed 17-bit value
  function automatic logic period_due(input logic [CTX_VALUE_W:0] now_less_period,
                                      input ctx_value_t now, input ctx_value_t last);
    logic [CTX_VALUE_W+1:0] balance;
    logic                   borrow;
    balance = {now_less_period[CTX_VALUE_W], now_less_period} - {2'b00, last};
    borrow  = now < last;
    return !balance[CTX_VALUE_W+1] || (borrow && balance[CTX_VALUE_W]);
  endfunction

  // table fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_profile_t profile_fields(input profile_raw_t raw);
    ctx_profile_t profile;
    profile.kind            = raw[1:0];
    profile.ipv6            = raw[2];
    profile.loss_window     = raw[8+:CTX_REPEAT_W];
    profile.failure_limit   = raw[16+:4];
    profile.refresh_packets = raw[32+:16];
    profile.refresh_time    = raw[48+:16];
    profile.ir_format       = raw[4*32+:FORMAT_W];
    profile.ir_dyn_format   = raw[4*32+4+:FORMAT_W];
    profile.format_mask     = raw[4*32+16+:FORMATS];
    profile.sn_width_min    = raw[5*32+:5];
    profile.ts_width_min    = raw[5*32+8+:5];
    profile.mode            = (fb_mode_e'(raw[2*32+:2]) == FB_MODE_RESERVED) ? FB_MODE_U :
        fb_mode_e'(raw[2*32+:2]);
    profile.ack_interval    = raw[2*32+8+:8];
    return profile;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // incarnation tags skip zero, which marks a decompressor word or no context
  function automatic logic [CTX_TAG_W-1:0] next_tag(input logic [CTX_TAG_W-1:0] tag);
    return ((tag == '0) || (tag == '1)) ? CTX_TAG_W'(1) : tag + 1'b1;
  endfunction

  // serial order: b is above a when (b - a) mod 2^16 is below 2^15
  function automatic logic above(input ctx_value_t difference);
    return !difference[CTX_VALUE_W-1];
  endfunction

  function automatic logic ts_above(input ctx_ts_t difference);
    return !difference[CTX_TS_W-1];
  endfunction

  // state word layouts; the derived gaps are not part of the word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_word_t comp_word(input ctx_comp_typed_t typed, input ctx_comp_body_t body);
    ctx_word_t word;
    word          = '0;
    word[1:0]     = typed.state;
    word[8:4]     = typed.update_repeat;
    word[13:9]    = typed.offset_repeat;
    word[18:14]   = body.block_count;
    word[22]      = body.df;
    word[23]      = body.padding;
    word[24]      = body.checksum_present;
    word[31:25]   = body.payload_type;
    word[32+:16]  = body.refresh_count;
    word[48+:16]  = typed.refresh_time;
    word[64+:32]  = body.sn.current;
    word[96+:32]  = body.sn.previous;
    word[128+:32] = body.ts.current.low;
    word[160+:32] = body.ts.current.high;
    word[192+:32] = body.ts.previous.low;
    word[224+:32] = body.ts.previous.high;
    word[256+:16] = body.dts;
    word[272+:16] = body.did;
    word[288+:16] = body.residue;
    word[304+:8]  = body.tos;
    word[312+:8]  = body.ttl;
    word[3:2]     = body.mode;
    word[21:20]   = body.unack[CTX_UNACK_W-1-:2];
    word[320+:16] = body.pending;
    word[336+:4]  = body.tag;
    word[340+:12] = body.unack[CTX_UNACK_W-3:0];
    word[352+:16] = body.sent_high;
    return word;
  endfunction

  function automatic ctx_comp_typed_t comp_typed(input ctx_word_t word);
    ctx_comp_typed_t typed;
    typed.state         = ctx_machine_e'(word[1:0]);
    typed.update_repeat = word[8:4];
    typed.offset_repeat = word[13:9];
    typed.refresh_time  = word[48+:16];
    return typed;
  endfunction

  // gaps of one field's windows against an anchor, from the window values
  function automatic ctx_gaps_t window_gaps(input ctx_window_t current, input ctx_window_t previous,
                                            input ctx_value_t anchor, input logic current_used);
    ctx_gaps_t  gaps;
    logic       low_current;
    logic       high_current;
    ctx_value_t span_previous;
    ctx_value_t span_high_previous;
    ctx_value_t span_low_previous;
    ctx_value_t span_current;
    gaps.current_low   = anchor - current.low;
    gaps.current_high  = anchor - current.high;
    gaps.previous_low  = anchor - previous.low;
    gaps.previous_high = anchor - previous.high;
    low_current        = current_used && !above(current.low - previous.low);
    high_current       = current_used && above(current.high - previous.high);
    span_previous      = previous.high - previous.low;
    span_high_previous = previous.high - current.low;
    span_low_previous  = current.high - previous.low;
    span_current       = current.high - current.low;
    gaps.low           = low_current ? gaps.current_low : gaps.previous_low;
    gaps.high          = high_current ? gaps.current_high : gaps.previous_high;
    if (high_current) begin
      gaps.span = low_current ? span_current : span_low_previous;
    end else begin
      gaps.span = low_current ? span_high_previous : span_previous;
    end
    return gaps;
  endfunction

  // TS_scaled gaps are taken against an anchor of zero, so each is a negated window end
  function automatic ctx_ts_gaps_t ts_window_gaps(
      input ctx_ts_window_t current, input ctx_ts_window_t previous, input logic current_used);
    ctx_ts_gaps_t gaps;
    logic         low_current;
    logic         high_current;
    ctx_ts_t      span_previous;
    ctx_ts_t      span_high_previous;
    ctx_ts_t      span_low_previous;
    ctx_ts_t      span_current;
    gaps.current_low   = -current.low;
    gaps.current_high  = -current.high;
    gaps.previous_low  = -previous.low;
    gaps.previous_high = -previous.high;
    low_current        = current_used && !ts_above(current.low - previous.low);
    high_current       = current_used && ts_above(current.high - previous.high);
    span_previous      = previous.high - previous.low;
    span_high_previous = previous.high - current.low;
    span_low_previous  = current.high - previous.low;
    span_current       = current.high - current.low;
    gaps.low           = low_current ? gaps.current_low : gaps.previous_low;
    gaps.high          = high_current ? gaps.current_high : gaps.previous_high;
    if (high_current) begin
      gaps.span = low_current ? span_current : span_low_previous;
    end else begin
      gaps.span = low_current ? span_high_previous : span_previous;
    end
    return gaps;
  endfunction

  // every field a type does not decide, with its gaps, from a word
  function automatic ctx_comp_body_t comp_body(input ctx_word_t word, input logic master);
    ctx_comp_body_t body;
    body.block_count = word[18:14];
    body.df = word[22];
    body.padding = word[23];
    body.checksum_present = word[24];
    body.payload_type = word[31:25];
    body.refresh_count = word[32+:16];
    body.sn.current = word[64+:32];
    body.sn.previous = word[96+:32];
    body.ts.current.low = word[128+:32];
    body.ts.current.high = word[160+:32];
    body.ts.previous.low = word[192+:32];
    body.ts.previous.high = word[224+:32];
    body.dts = word[256+:16];
    body.did = word[272+:16];
    body.residue = word[288+:16];
    body.tos = word[304+:8];
    body.ttl = word[312+:8];
    body.mode = fb_mode_e'(word[3:2]);
    body.unack = {word[21:20], word[340+:12]};
    body.pending = word[320+:16];
    body.tag = word[336+:4];
    body.sent_high = word[352+:16];
    body.sn.gaps = window_gaps(body.sn.current, body.sn.previous, master ? body.residue : '0,
                               body.block_count != '0);
    body.ts.gaps = ts_window_gaps(body.ts.current, body.ts.previous, body.block_count != '0);
    body.ip_id_next = body.residue + body.did + 1'b1;
    return body;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ctx_word_t decomp_word(input ctx_decomp_ctrl_t control,
                                            input ctx_decomp_row_t row);
    ctx_word_t word;
    word          = '0;
    word[1:0]     = control.state;
    word[11:4]    = control.failures;
    word[22]      = row.df;
    word[23]      = row.padding;
    word[24]      = row.checksum_present;
    word[31:25]   = row.payload_type;
    word[32+:16]  = row.refs.sn_ref;
    word[48+:16]  = row.refs.sn_ref_prev;
    word[64+:32]  = row.refs.ts_ref;
    word[96+:32]  = row.refs.ts_ref_prev;
    word[128+:16] = row.refs.dts;
    word[144+:16] = row.refs.did;
    word[160+:16] = row.refs.dts_prev;
    word[176+:16] = row.refs.did_prev;
    word[192+:32] = row.residue;
    word[224+:16] = row.stride;
    word[240+:8]  = row.tos;
    word[248+:8]  = row.ttl;

    word[CTX_FEEDBACK_WORD*32+:16] = {
      control.ack_count, control.seen_tag, 2'b00, control.seen_mode
    };
    return word;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_decomp_ctrl_t decomp_ctrl(input ctx_word_t word);
    ctx_decomp_ctrl_t control;
    control.state     = ctx_machine_e'(word[1:0]);
    control.failures  = word[11:4];
    control.seen_mode = fb_mode_e'(word[CTX_FEEDBACK_WORD*32+:2]);
    control.seen_tag  = word[CTX_FEEDBACK_WORD*32+4+:FB_INCARNATION_W];
    control.ack_count = word[CTX_FEEDBACK_WORD*32+8+:CTX_ACK_COUNT_W];
    return control;
  endfunction

  function automatic ctx_decomp_row_t decomp_row(input ctx_word_t word);
    ctx_decomp_row_t row;
    row.df               = word[22];
    row.padding          = word[23];
    row.checksum_present = word[24];
    row.payload_type     = word[31:25];
    row.refs.sn_ref      = word[32+:16] & CTX_SN_FIELD_MASK;
    row.refs.sn_ref_prev = word[48+:16] & CTX_SN_FIELD_MASK;
    row.refs.ts_ref      = word[64+:32] & CTX_TS_FIELD_MASK;
    row.refs.ts_ref_prev = word[96+:32] & CTX_TS_FIELD_MASK;
    row.refs.dts         = word[128+:16] & CTX_SN_FIELD_MASK;
    row.refs.did         = word[144+:16] & CTX_SN_FIELD_MASK;
    row.refs.dts_prev    = word[160+:16] & CTX_SN_FIELD_MASK;
    row.refs.did_prev    = word[176+:16] & CTX_SN_FIELD_MASK;
    row.residue          = word[192+:32];
    row.stride           = word[224+:16];
    row.tos              = word[240+:8];
    row.ttl              = word[248+:8];
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_dynamic_t decomp_dynamic(input ctx_word_t word);
    ctx_dynamic_t dynamic;
    dynamic.df               = word[22];
    dynamic.padding          = word[23];
    dynamic.checksum_present = word[24];
    dynamic.payload_type     = word[31:25];
    dynamic.residue          = word[192+:32];
    dynamic.stride           = word[224+:16];
    dynamic.tos              = word[240+:8];
    dynamic.ttl              = word[248+:8];
    return dynamic;
  endfunction

  function automatic ctx_dynamic_t sent_dynamic(input decomp_dynamic_t sent);
    ctx_dynamic_t dynamic;
    dynamic.df               = sent.df;
    dynamic.padding          = sent.padding;
    dynamic.checksum_present = sent.checksum_present;
    dynamic.payload_type     = sent.payload_type;
    dynamic.residue          = sent.residue;
    dynamic.stride           = sent.stride;
    dynamic.tos              = sent.tos;
    dynamic.ttl              = sent.ttl;
    return dynamic;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // UDP checksum and dynamic tail of an image; residue, stride and payload type only for
  // UDP-RTP, the checksum only for UDP kinds with the flag set
  function automatic ctx_image_end_t image_end(
      input ctx_dynamic_t dynamic, input logic [15:0] udp_checksum, input decomp_kind_e kind);
    ctx_image_end_t bytes;
    logic           rtp;
    logic           checksum;
    rtp = kind == KIND_RTP;
    checksum = dynamic.checksum_present && ((kind == KIND_UDP) || (kind == KIND_RTP));
    bytes[0] = {5'd0, dynamic.padding, dynamic.checksum_present, dynamic.df};
    bytes[1] = dynamic.ttl;
    bytes[2] = dynamic.tos;
    bytes[3] = rtp ? {1'b0, dynamic.payload_type} : '0;
    {bytes[5], bytes[4]} = rtp ? dynamic.stride : '0;
    {bytes[9], bytes[8], bytes[7], bytes[6]} = rtp ? dynamic.residue : '0;
    {bytes[11], bytes[10]} = checksum ? udp_checksum : '0;
    return bytes;
  endfunction

  // failure of every candidate
  function automatic ctx_decomp_ctrl_t failed(input ctx_decomp_ctrl_t control,
                                              input logic [3:0] failure_limit);
    ctx_decomp_ctrl_t next;
    next          = control;
    next.failures = (control.failures == '1) ? CTX_FAILURE_WRAP : control.failures + 1'b1;
    if ((failure_limit != '0) && (next.failures >= CTX_FAILURE_W'(failure_limit))) begin
      next.state = MACHINE_STATIC;
    end
    return next;
  endfunction

  // failure counts that send a NACK or STATIC-NACK: 1, 2, 4, 8 and every multiple of 16
  function automatic logic repeat_due(input logic [7:0] failures);
    return (failures == 8'd1) || (failures == 8'd2) || (failures == 8'd4) || (failures == 8'd8) ||
        ((failures[3:0] == '0) && (failures != '0));
  endfunction

  // Every outcome of one found control, so that the verdict only selects. An IR starts its
  // ACK count afresh, and an IR or IR-DYN that passes takes the mode and tag it carried.
  function automatic ctx_decomp_next_t decomp_next(
      input ctx_decomp_ctrl_t found, input logic sent, input logic ir, input fb_mode_e sent_mode,
      input logic [FB_INCARNATION_W-1:0] sent_tag, input fb_mode_e mode,
      input logic [CTX_ACK_COUNT_W-1:0] interval, input logic [3:0] failure_limit);
    ctx_decomp_next_t           next;
    logic [CTX_ACK_COUNT_W-1:0] count;
    logic [CTX_ACK_COUNT_W-1:0] passes;
    logic                       mismatch;
    next.found = found;
    next.failed = failed(found, failure_limit);
    next.repeat_due = repeat_due(next.failed.failures);
    next.passed.state = MACHINE_FULL;
    next.passed.failures = '0;
    next.passed.seen_mode = sent ? sent_mode : found.seen_mode;
    next.passed.seen_tag = sent ? sent_tag : found.seen_tag;
    count = ir ? '0 : found.ack_count;
    passes = (count == '1) ? count : count + 1'b1;
    mismatch = next.passed.seen_mode != mode;
    next.ack = (mismatch && (sent || (passes >= CTX_ACK_COUNT_W'(CTX_ACK_MISMATCH_COUNT)))) ||
        (sent && (mode != FB_MODE_U)) || (!sent && (mode == FB_MODE_R) && (passes >= interval));
    next.passed.ack_count = next.ack ? '0 : passes;
    return next;
  endfunction

  // references after a pass on one candidate
  function automatic ctx_decomp_row_t passed(
      input ctx_decomp_row_t row, input decomp_candidate_t candidate, input logic [1:0] moved);
    ctx_decomp_row_t next;
    next                  = row;
    next.refs.sn_ref      = candidate.sn;
    next.refs.sn_ref_prev = row.refs.sn_ref;
    next.refs.ts_ref      = candidate.ts_scaled;
    next.refs.ts_ref_prev = row.refs.ts_ref;
    next.refs.dts         = candidate.dts;
    next.refs.did         = candidate.did;
    next.refs.dts_prev    = moved[0] ? row.refs.dts : row.refs.dts_prev;
    next.refs.did_prev    = moved[1] ? row.refs.did : row.refs.did_prev;
    return next;
  endfunction

  // everything an IR or IR-DYN carries; the previous references equal the new ones
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_decomp_row_t sent_row(input decomp_fields_t fields);
    ctx_decomp_row_t row;
    row.refs.sn_ref      = fields.sn;
    row.refs.sn_ref_prev = fields.sn;
    row.refs.ts_ref      = fields.ts_scaled;
    row.refs.ts_ref_prev = fields.ts_scaled;
    row.refs.dts         = fields.dynamic.dts;
    row.refs.did         = fields.dynamic.did;
    row.refs.dts_prev    = fields.dynamic.dts;
    row.refs.did_prev    = fields.dynamic.did;
    row.df               = fields.dynamic.df;
    row.padding          = fields.dynamic.padding;
    row.checksum_present = fields.dynamic.checksum_present;
    row.payload_type     = fields.dynamic.payload_type;
    row.residue          = fields.dynamic.residue;
    row.stride           = fields.dynamic.stride;
    row.tos              = fields.dynamic.tos;
    row.ttl              = fields.dynamic.ttl;
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic crc_outcome_e verdict_outcome(input ctx_verdict_e verdict);
    case (verdict)
      VERDICT_PASS_PRIMARY: return CRC_PASS;
      VERDICT_PASS_WRAP:    return CRC_REPAIR_WRAP;
      VERDICT_PASS_PREV:    return CRC_REPAIR_PREV;
      VERDICT_PASS_STRIDE:  return CRC_REPAIR_STRIDE;
      VERDICT_FAIL:         return CRC_FAIL;
      VERDICT_KEEP:         return CRC_NOT_CHECKED;
      default:              return CRC_NOT_CHECKED;
    endcase
  endfunction

  function automatic logic verdict_pass(input ctx_verdict_e verdict);
    return (verdict == VERDICT_PASS_PRIMARY) || (verdict == VERDICT_PASS_WRAP) ||
        (verdict == VERDICT_PASS_PREV) || (verdict == VERDICT_PASS_STRIDE);
  endfunction

  // row a younger packet decodes against for this verdict
  function automatic logic [2:0] verdict_row(input ctx_verdict_e verdict);
    return verdict_pass(verdict) ? 3'(verdict) : 3'(CTX_ROW_KEEP);
  endfunction

endpackage
