// a checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pmap_lsb_roundtrip_checker
  import pmap_pkg::*;
  import pmap_format_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::low_mask;
  import pmap_compress_pkg::ctx_comp_prep_t;
  import pmap_compress_pkg::COMP_KIND_IP;
  import pmap_compress_pkg::COMP_KIND_RTP;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  master,
    input logic                  block_used,
    input logic [          15:0] sn_current_low,
    input logic [          15:0] sn_current_high,
    input logic [          15:0] sn_previous_low,
    input logic [          15:0] sn_previous_high,
    input logic [          31:0] ts_current_low,
    input logic [          31:0] ts_current_high,
    input logic [          31:0] ts_previous_low,
    input logic [          31:0] ts_previous_high,
    input logic [          15:0] sn_value,
    input logic [          31:0] ts_value,
    input logic [          15:0] ip_id,
    input logic [          15:0] sn_reference,
    input logic [          31:0] ts_reference,
    input logic [    K_SN_W-1:0] k_sn,
    input logic [OFFSET_P_W-1:0] p_sn,
    input logic [    K_TS_W-1:0] k_ts,
    input logic [OFFSET_P_W-1:0] p_ts,
    input logic                  carries_ip_id
);

  localparam int unsigned SN_WHOLE = 16;
  localparam int unsigned TS_WHOLE = 32;
  localparam int unsigned TS_IMPLIED_WIDTH = 16;
  localparam logic [31:0] TS_IMPLIED_OFFSET = 32'd32768;
  localparam int unsigned PROFILE_LOSS_LSB = 8;
  localparam int unsigned FORMAT_IP_ID_BIT = 6;
  localparam int unsigned FORMAT_K_SN_LSB = 8;
  localparam int unsigned FORMAT_K_TS_LSB = 16;
  localparam int unsigned FORMAT_P_SN_LSB = 32;
  localparam int unsigned FORMAT_P_TS_LSB = 40;

  function automatic logic [31:0] field_mask(input int unsigned width);
    return (width >= 32) ? 32'hffff_ffff : ((32'd1 << width) - 32'd1);
  endfunction

  // b is above a in serial order over the field's width
  function automatic logic above(input logic [31:0] b, input logic [31:0] a,
                                 input int unsigned width);
    logic [31:0] difference;
    difference = (b - a) & field_mask(width);
    return difference < (32'd1 << (width - 1));
  endfunction

  function automatic logic [31:0] offset_of(input logic [OFFSET_P_W-1:0] p);
    return {{(32 - OFFSET_P_W) {p[OFFSET_P_W-1]}}, p};
  endfunction

  // the width rule as specified
  function automatic logic fits(input logic [31:0] value, input logic [31:0] low,
                                input logic [31:0] high, input logic [31:0] p, input int unsigned k,
                                input int unsigned width);
    logic [31:0] a;
    logic [31:0] b;
    a = (value - high + p) & field_mask(width);
    b = (value - low + p) & field_mask(width);
    return (k >= width) || ((a <= b) && (b <= field_mask(k)));
  endfunction

  // The engine's preparation takes the format table two cycles and the packet and state
  // word one cycle before its output, so every case is held in two stages and checked when
  // it comes out.
  typedef struct packed {
    logic                  master;
    logic                  block_used;
    logic [15:0]           sn_current_low;
    logic [15:0]           sn_current_high;
    logic [15:0]           sn_previous_low;
    logic [15:0]           sn_previous_high;
    logic [31:0]           ts_current_low;
    logic [31:0]           ts_current_high;
    logic [31:0]           ts_previous_low;
    logic [31:0]           ts_previous_high;
    logic [15:0]           sn_value;
    logic [31:0]           ts_value;
    logic [15:0]           ip_id;
    logic [15:0]           sn_reference;
    logic [31:0]           ts_reference;
    logic [K_SN_W-1:0]     k_sn;
    logic [OFFSET_P_W-1:0] p_sn;
    logic [K_TS_W-1:0]     k_ts;
    logic [OFFSET_P_W-1:0] p_ts;
    logic                  carries_ip_id;
  } case_t;

  localparam int unsigned PRIMED = 3;

  case_t       case_in;
  case_t       case_s23;
  case_t       case_s24;
  logic  [1:0] primed_q;

  assign case_in = '{
          master: master,
          block_used: block_used,
          sn_current_low: sn_current_low,
          sn_current_high: sn_current_high,
          sn_previous_low: sn_previous_low,
          sn_previous_high: sn_previous_high,
          ts_current_low: ts_current_low,
          ts_current_high: ts_current_high,
          ts_previous_low: ts_previous_low,
          ts_previous_high: ts_previous_high,
          sn_value: sn_value,
          ts_value: ts_value,
          ip_id: ip_id,
          sn_reference: sn_reference,
          ts_reference: ts_reference,
          k_sn: k_sn,
          p_sn: p_sn,
          k_ts: k_ts,
          p_ts: p_ts,
          carries_ip_id: carries_ip_id
      };

  always_ff @(posedge clk) begin
    case_s23 <= case_in;
    case_s24 <= case_s23;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= '0;
    end else if (32'(primed_q) != PRIMED) begin
      primed_q <= primed_q + 1'b1;
    end
  end

  // compressor: every format entry of both banks holds the case's widths and offsets, the state
  // word holds its windows in the layout of the specification, and the fit is wired as in a row
  profile_raw_t     [        1:0][PROFILES-1:0] profile_table;
  format_raw_t      [        1:0][ FORMATS-1:0] format_table;
  ctx_slots_t                                   slots;
  ctx_comp_prep_t                               prep;
  ctx_word_t                                    word;
  ctx_comp_packet_t                             packet_s24;
  ctx_comp_typed_t                              typed_s24;
  ctx_comp_body_t                               body_s24;
  logic             [FORMATS-1:0]               fit;

  always_comb begin
    format_raw_t entry;
    entry = '0;
    entry[FORMAT_K_SN_LSB+:K_SN_W] = case_in.k_sn;
    entry[FORMAT_K_TS_LSB+:K_TS_W] = case_in.k_ts;
    entry[FORMAT_P_SN_LSB+:OFFSET_P_W] = case_in.p_sn;
    entry[FORMAT_P_TS_LSB+:OFFSET_P_W] = case_in.p_ts;
    entry[FORMAT_IP_ID_BIT] = case_in.carries_ip_id;
    profile_table = '0;
    format_table = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned profile = 0; profile < PROFILES; profile++) begin
        profile_table[bank][profile][PROFILE_LOSS_LSB+:5] = 5'd1;
      end
      for (int unsigned format = 0; format < FORMATS; format++) begin
        format_table[bank][format] = entry;
      end
    end
    slots = '0;
  end

  always_comb begin
    prep                 = '0;
    prep.valid           = 1'b1;
    prep.kind            = case_s23.master ? COMP_KIND_IP : COMP_KIND_RTP;
    prep.sn              = case_s23.sn_value;
    prep.ts_scaled       = case_s23.master ? '0 : case_s23.ts_value;
    prep.dts             = case_s23.master ? '0 : case_s23.ts_value[15:0] - case_s23.sn_value;
    prep.did             = case_s23.ip_id - case_s23.sn_value;
    prep.ip_id           = case_s23.ip_id;
    prep.format_eligible = '1;
    prep.format_offsets  = '1;

    word                 = '0;
    word[1:0]            = MACHINE_FULL;
    word[18:14]          = case_s23.block_used ? 5'd1 : 5'd0;
    word[64+:16]         = case_s23.sn_current_low;
    word[80+:16]         = case_s23.sn_current_high;
    word[96+:16]         = case_s23.sn_previous_low;
    word[112+:16]        = case_s23.sn_previous_high;
    word[128+:16]        = case_s23.ts_current_low[15:0];
    word[144+:16]        = case_s23.ts_current_high[15:0];
    word[160+:16]        = case_s23.ts_previous_low[15:0];
    word[176+:16]        = case_s23.ts_previous_high[15:0];
    word[192+:16]        = prep.dts;
    word[208+:16]        = prep.did;
    word[224+:16]        = case_s23.master ? case_s23.sn_value - 1'b1 : '0;
  end

  pmap_ctx_engine_comp_prep u_prep (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pipe_en              (1'b1),
      .engine_comp_slot     (slots),
      .ctrl_profile_table   (profile_table),
      .ctrl_format_table    (format_table),
      .compress_ctx_prep_s23(prep),
      .engine_comp_time_s23 ('0),
      .engine_comp_word_s23 (word),
      .prep_comp_packet_s24 (packet_s24),
      .prep_comp_typed_s24  (typed_s24),
      .prep_comp_body_s24   (body_s24)
  );

  pmap_ctx_engine_fit u_fit (
      .sn_gaps  (body_s24.sn.gaps),
      .ts_gaps  (body_s24.ts.gaps),
      .sn_offset(packet_s24.sn_offset),
      .ts_offset(packet_s24.ts_offset),
      .sn_width (packet_s24.sn_width),
      .ts_width (packet_s24.ts_width),
      .fit      (fit)
  );

  // conservative range of a field
  logic [15:0] sn_low;
  logic [15:0] sn_high;
  logic [31:0] ts_low;
  logic [31:0] ts_high;

  always_comb begin
    sn_low  = case_s24.sn_previous_low;
    sn_high = case_s24.sn_previous_high;
    ts_low  = case_s24.ts_previous_low;
    ts_high = case_s24.ts_previous_high;
    if (case_s24.block_used) begin
      if (!above(
              {16'd0, case_s24.sn_current_low}, {16'd0, case_s24.sn_previous_low}, SN_WHOLE
          )) begin
        sn_low = case_s24.sn_current_low;
      end
      if (above(
              {16'd0, case_s24.sn_current_high}, {16'd0, case_s24.sn_previous_high}, SN_WHOLE
          )) begin
        sn_high = case_s24.sn_current_high;
      end
      if (!above(case_s24.ts_current_low, case_s24.ts_previous_low, TS_WHOLE)) begin
        ts_low = case_s24.ts_current_low;
      end
      if (above(case_s24.ts_current_high, case_s24.ts_previous_high, TS_WHOLE)) begin
        ts_high = case_s24.ts_current_high;
      end
    end
  end

  // a reference the window allows lies in the conservative range
  logic sn_in_range;
  logic ts_in_range;
  logic format_valid;
  logic carries_ts;

  assign sn_in_range = (case_s24.sn_reference - sn_low) <= (sn_high - sn_low);
  assign ts_in_range = case_s24.master || ((case_s24.ts_reference - ts_low) <= (ts_high - ts_low));
  assign carries_ts = case_s24.k_ts != '0;
  assign format_valid = (case_s24.k_sn != '0) && (32'(case_s24.k_sn) <= SN_WHOLE) &&
      ((32'(case_s24.k_ts) <= 16) || (32'(case_s24.k_ts) == TS_WHOLE)) &&
      !(case_s24.master && carries_ts);

  // expected verdict of the width rule
  logic expect_fit;

  always_comb begin
    expect_fit = fits(
      {
        16'd0, case_s24.sn_value
      },
      {
        16'd0, sn_low
      },
      {
        16'd0, sn_high
      },
      offset_of(
        case_s24.p_sn
      ),
      32'(case_s24.k_sn),
      SN_WHOLE
    );
    if (!case_s24.master) begin
      if (carries_ts) begin
        expect_fit &= fits(
            case_s24.ts_value,
            ts_low,
            ts_high,
            offset_of(
                case_s24.p_ts
            ),
            32'(case_s24.k_ts),
            TS_WHOLE
        );
      end else begin
        expect_fit &=
            fits(case_s24.ts_value, ts_low, ts_high, TS_IMPLIED_OFFSET, TS_IMPLIED_WIDTH, TS_WHOLE);
      end
    end
  end

  // decompressor: the compressor's low bits of each field, decoded against the references
  // of a context whose offsets equal the packet's
  decomp_fields_t                      fields;
  decomp_decode_key_t                  decode_key;
  decomp_refs_t                        refs;
  decomp_candidate_t  [CANDIDATES-1:0] candidates;
  decomp_candidate_t                   primary;
  logic               [          15:0] dts;
  logic               [          15:0] did;

  assign dts = case_s24.master ? '0 : case_s24.ts_value[15:0] - case_s24.sn_value;
  assign did = case_s24.ip_id - case_s24.sn_value;

  always_comb begin
    fields               = '0;
    fields.packet_type   = PACKET_COMPRESSED;
    fields.k_sn          = case_s24.k_sn;
    fields.p_sn          = case_s24.p_sn;
    fields.k_ts          = case_s24.k_ts;
    fields.p_ts          = case_s24.p_ts;
    fields.carries_ts    = carries_ts;
    fields.carries_ip_id = case_s24.carries_ip_id;
    fields.sn            = 16'(32'(case_s24.sn_value) & low_mask(K_TS_W'(case_s24.k_sn)));
    fields.ts_scaled     = carries_ts ? (case_s24.ts_value & low_mask(case_s24.k_ts)) : '0;
    fields.ip_id         = case_s24.carries_ip_id ? case_s24.ip_id : '0;

    refs                 = '0;
    refs.sn_ref          = case_s24.sn_reference;
    refs.sn_ref_prev     = case_s24.sn_reference;
    refs.ts_ref          = case_s24.master ? '0 : case_s24.ts_reference;
    refs.ts_ref_prev     = refs.ts_ref;
    refs.dts             = dts;
    refs.did             = did;
    refs.dts_prev        = dts;
    refs.did_prev        = did;
  end

  pmap_decompress_prepare u_prepare (
      .decomp_prepare_fields(fields),
      .prepare_decode_key   (decode_key)
  );

  pmap_decompress_decode u_decode (
      .decode_key       (decode_key),
      .decode_refs      (refs),
      .decode_candidates(candidates)
  );

  assign primary = candidates[CANDIDATE_PRIMARY];

  // round trip of a packet the rule accepts, against a reference the window allows
  logic checked;
  logic returned;
  logic rule_agrees;

  logic check;

  assign check = rst_n && (32'(primed_q) == PRIMED);
  assign checked = check && format_valid && sn_in_range && ts_in_range && fit[0];
  assign returned = (primary.sn == case_s24.sn_value) &&
      (primary.sn + primary.did == case_s24.ip_id) &&
      (!case_s24.carries_ip_id || (primary.did == did)) && (case_s24.master ||
      ((primary.ts_scaled == case_s24.ts_value) && (primary.dts == dts)));
  assign rule_agrees = !check || !format_valid || (fit[0] == expect_fit);

  // edges of the interval and the timestamp's high half, for reach
  logic [15:0] sn_top;
  logic [15:0] sn_bottom;
  logic        sn_wrapped;

  assign sn_bottom = case_s24.sn_reference - 16'(offset_of(case_s24.p_sn));
  assign sn_top = sn_bottom + 16'(field_mask(32'(case_s24.k_sn)));
  assign sn_wrapped = !case_s24.master && (32'(case_s24.k_sn) < SN_WHOLE) &&
      (case_s24.sn_value < case_s24.sn_reference);

  // Each property is one expression, so the formal harness proves this same text.
  lsb_roundtrip :
  assert property (@(posedge clk) !checked || returned)
  else
    $error(
        "pmap_lsb_roundtrip: SN %h TS %h sent in k_sn %0d k_ts %0d decoded as SN %h TS %h",
        case_s24.sn_value,
        case_s24.ts_value,
        case_s24.k_sn,
        case_s24.k_ts,
        primary.sn,
        primary.ts_scaled
    );

  lsb_width_rule :
  assert property (@(posedge clk) rule_agrees)
  else
    $error(
        "pmap_lsb_roundtrip: width rule gave %0d for SN %h TS %h k_sn %0d k_ts %0d, expected %0d",
        fit[0],
        case_s24.sn_value,
        case_s24.ts_value,
        case_s24.k_sn,
        case_s24.k_ts,
        expect_fit
    );

  sn_wrap_at_top :
  cover property (@(posedge clk) checked && sn_wrapped && (case_s24.sn_value == sn_top));

  sn_wrap_at_bottom :
  cover property (@(posedge clk) checked && (32'(case_s24.k_sn) < SN_WHOLE) &&
                  (case_s24.sn_value == sn_bottom) && (case_s24.sn_value > case_s24.sn_reference));

  ts_high_half_moves :
  cover property (@(posedge clk) checked && !case_s24.master && carries_ts &&
                  (32'(case_s24.k_ts) <= 16) &&
                  (case_s24.ts_value[31:16] != case_s24.ts_reference[31:16]));

  ts_implied_high_half_moves :
  cover property (@(posedge clk) checked && !case_s24.master && !carries_ts &&
                  (case_s24.ts_value[31:16] != case_s24.ts_reference[31:16]));

  ip_id_implied :
  cover property (@(posedge clk) checked && !case_s24.carries_ip_id &&
                  (32'(case_s24.k_sn) < SN_WHOLE) && (case_s24.sn_value != case_s24.sn_reference));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
