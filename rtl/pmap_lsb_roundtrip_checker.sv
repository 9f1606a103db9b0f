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

  function automatic ctx_word_t case_word(input case_t value);
    ctx_word_t result;
    result          = '0;
    result[1:0]     = MACHINE_FULL;
    result[18:14]   = value.block_used ? 5'd1 : 5'd0;
    result[64+:16]  = value.sn_current_low;
    result[80+:16]  = value.sn_current_high;
    result[96+:16]  = value.sn_previous_low;
    result[112+:16] = value.sn_previous_high;
    result[128+:32] = value.ts_current_low;
    result[160+:32] = value.ts_current_high;
    result[192+:32] = value.ts_previous_low;
    result[224+:32] = value.ts_previous_high;
    result[256+:16] = value.master ? '0 : value.ts_value[15:0] - value.sn_value;
    result[272+:16] = value.ip_id - value.sn_value;
    result[288+:16] = value.master ? value.sn_value - 1'b1 : '0;
    return result;
  endfunction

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
    word                 = case_word(case_s23);
  end

  pmap_ctx_engine_comp_prep u_prep (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (1'b1),
      .engine_comp_slot       (slots),
      .ctrl_profile_table     (profile_table),
      .ctrl_format_table      (format_table),
      .compress_ctx_prep_s23  (prep),
      .engine_comp_time_s23   ('0),
      .engine_comp_word_s23   (word),
      .engine_comp_element_s23('0),
      .prep_comp_packet_s24   (packet_s24),
      .prep_comp_typed_s24    (typed_s24),
      .prep_comp_body_s24     (body_s24)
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

  // The fit of each field alone is formed again from the case. The preparation must hand the
  // fit exactly these inputs, so the fit of a format is the two fits joined, and each field's
  // rule can be proved on its own.
  ctx_comp_body_t                    body_model;
  ctx_value_t     [FORMATS-1:0]      sn_offset_model;
  ctx_ts_t        [FORMATS-1:0]      ts_offset_model;
  logic           [FORMATS-1:0][4:0] sn_width_model;
  logic           [FORMATS-1:0][5:0] ts_width_model;
  logic           [FORMATS-1:0]      sn_fit;
  logic           [FORMATS-1:0]      ts_fit;

  always_comb begin
    logic implied;
    implied = !case_s24.master && (case_s24.k_ts == '0);
    body_model = comp_body(case_word(case_s24), case_s24.master);
    for (int unsigned format = 0; format < FORMATS; format++) begin
      sn_offset_model[format] = (case_s24.master ? 16'd1 : case_s24.sn_value) +
          16'(offset_of(case_s24.p_sn));
      ts_offset_model[format] = (case_s24.master ? '0 : case_s24.ts_value) +
          (implied ? TS_IMPLIED_OFFSET : offset_of(case_s24.p_ts));
      sn_width_model[format] = case_s24.k_sn;
      ts_width_model[format] = implied ? 6'(TS_IMPLIED_WIDTH) : case_s24.k_ts;
    end
  end

  // a width of zero passes a timestamp and one of 16 passes SN
  pmap_ctx_engine_fit u_sn_fit (
      .sn_gaps  (body_model.sn.gaps),
      .ts_gaps  ('0),
      .sn_offset(sn_offset_model),
      .ts_offset('0),
      .sn_width (sn_width_model),
      .ts_width ('0),
      .fit      (sn_fit)
  );

  pmap_ctx_engine_fit u_ts_fit (
      .sn_gaps  ('0),
      .ts_gaps  (body_model.ts.gaps),
      .sn_offset('0),
      .ts_offset(ts_offset_model),
      .sn_width ({FORMATS{5'(SN_WHOLE)}}),
      .ts_width (ts_width_model),
      .fit      (ts_fit)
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
  logic expect_sn;
  logic expect_ts;
  logic expect_fit;

  always_comb begin
    expect_sn = fits(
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
    if (case_s24.master) begin
      expect_ts = 1'b1;
    end else if (carries_ts) begin
      expect_ts = fits(case_s24.ts_value, ts_low, ts_high, offset_of(case_s24.p_ts),
                       32'(case_s24.k_ts), TS_WHOLE);
    end else begin
      expect_ts =
          fits(case_s24.ts_value, ts_low, ts_high, TS_IMPLIED_OFFSET, TS_IMPLIED_WIDTH, TS_WHOLE);
    end
    expect_fit = expect_sn && expect_ts;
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

  // The same two properties split by field, which together give both of the above. None of
  // them needs the widths of both fields fixed, so a proof can take one width at a time. An
  // implied timestamp is the value within 2^15 of the reference whose low half is SN + DTS.
  logic        fit_joined;
  logic        sn_rule_agrees;
  logic        ts_rule_agrees;
  logic        sn_returned;
  logic        ts_returned;
  logic        did_follows;
  logic        dts_follows;
  logic [15:0] implied_low;
  logic [15:0] implied_step;
  logic [31:0] implied_value;
  logic        implied_follows;
  logic [15:0] value_step;
  logic        implied_returns;

  assign fit_joined = !check || (fit[0] == (sn_fit[0] && ts_fit[0]));
  assign sn_rule_agrees = !check || !format_valid || (sn_fit[0] == expect_sn);
  assign ts_rule_agrees = !check || !format_valid || (ts_fit[0] == expect_ts);
  assign sn_returned = !(check && format_valid && sn_in_range && expect_sn) ||
      (primary.sn == case_s24.sn_value);
  assign ts_returned = !(check && format_valid && !case_s24.master && carries_ts && ts_in_range &&
      expect_ts) || (primary.ts_scaled == case_s24.ts_value);
  assign did_follows = !check || !format_valid ||
      (primary.did == (case_s24.carries_ip_id ? case_s24.ip_id - primary.sn : did));
  assign dts_follows = !check || !format_valid ||
      (primary.dts == (carries_ts ? primary.ts_scaled[15:0] - primary.sn : dts));

  assign implied_low = primary.sn + dts;
  assign implied_step = implied_low - case_s24.ts_reference[15:0];
  assign implied_value = case_s24.ts_reference + {{16{implied_step[15]}}, implied_step};
  assign implied_follows = !check || !format_valid || case_s24.master || carries_ts ||
      (primary.ts_scaled == implied_value);
  assign value_step = case_s24.ts_value[15:0] - case_s24.ts_reference[15:0];
  assign implied_returns = !(check && format_valid && !case_s24.master && !carries_ts &&
      ts_in_range && expect_ts) ||
      (case_s24.ts_reference + {{16{value_step[15]}}, value_step} == case_s24.ts_value);

  // edges of the interval and the timestamp's high half, for reach
  logic [15:0] sn_top;
  logic [15:0] sn_bottom;
  logic        sn_wrapped;

  assign sn_bottom = case_s24.sn_reference - 16'(offset_of(case_s24.p_sn));
  assign sn_top = sn_bottom + 16'(field_mask(32'(case_s24.k_sn)));
  assign sn_wrapped = !case_s24.master && (32'(case_s24.k_sn) < SN_WHOLE) &&
      (case_s24.sn_value < case_s24.sn_reference);

  // Each property is one expression, so the formal harness proves this same text. It proves the
  // first two through the split properties that follow them.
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

  lsb_fit_joined :
  assert property (@(posedge clk) fit_joined)
  else $error("pmap_lsb_roundtrip: fit %0d is not the SN fit and the TS fit joined", fit[0]);

  lsb_sn_width_rule :
  assert property (@(posedge clk) sn_rule_agrees)
  else
    $error(
        "pmap_lsb_roundtrip: SN fit %0d for SN %h k_sn %0d",
        sn_fit[0],
        case_s24.sn_value,
        case_s24.k_sn
    );

  lsb_ts_width_rule :
  assert property (@(posedge clk) ts_rule_agrees)
  else
    $error(
        "pmap_lsb_roundtrip: TS fit %0d for TS %h k_ts %0d",
        ts_fit[0],
        case_s24.ts_value,
        case_s24.k_ts
    );

  lsb_sn_roundtrip :
  assert property (@(posedge clk) sn_returned)
  else $error("pmap_lsb_roundtrip: SN %h decoded as %h", case_s24.sn_value, primary.sn);

  lsb_ts_roundtrip :
  assert property (@(posedge clk) ts_returned)
  else $error("pmap_lsb_roundtrip: TS %h decoded as %h", case_s24.ts_value, primary.ts_scaled);

  lsb_did_follows :
  assert property (@(posedge clk) did_follows)
  else $error("pmap_lsb_roundtrip: DID %h does not follow SN %h", primary.did, primary.sn);

  lsb_dts_follows :
  assert property (@(posedge clk) dts_follows)
  else $error("pmap_lsb_roundtrip: DTS %h does not follow SN %h", primary.dts, primary.sn);

  lsb_implied_follows :
  assert property (@(posedge clk) implied_follows)
  else $error("pmap_lsb_roundtrip: implied TS %h, expected %h", primary.ts_scaled, implied_value);

  lsb_implied_returns :
  assert property (@(posedge clk) implied_returns)
  else
    $error("pmap_lsb_roundtrip: TS %h is not the implied value of its low half", case_s24.ts_value);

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
