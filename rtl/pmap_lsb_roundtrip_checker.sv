// a checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pmap_lsb_roundtrip_checker
  import pmap_pkg::*;
  import pmap_format_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::low_mask;
(
    input logic                  clk,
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

  // conservative range of a field
  logic [15:0] sn_low;
  logic [15:0] sn_high;
  logic [31:0] ts_low;
  logic [31:0] ts_high;

  always_comb begin
    sn_low  = sn_previous_low;
    sn_high = sn_previous_high;
    ts_low  = ts_previous_low;
    ts_high = ts_previous_high;
    if (block_used) begin
      if (!above({16'd0, sn_current_low}, {16'd0, sn_previous_low}, SN_WHOLE)) begin
        sn_low = sn_current_low;
      end
      if (above({16'd0, sn_current_high}, {16'd0, sn_previous_high}, SN_WHOLE)) begin
        sn_high = sn_current_high;
      end
      if (!above(ts_current_low, ts_previous_low, TS_WHOLE)) begin
        ts_low = ts_current_low;
      end
      if (above(ts_current_high, ts_previous_high, TS_WHOLE)) begin
        ts_high = ts_current_high;
      end
    end
  end

  // a reference the window allows lies in the conservative range
  logic sn_in_range;
  logic ts_in_range;
  logic format_valid;
  logic carries_ts;

  assign sn_in_range = (sn_reference - sn_low) <= (sn_high - sn_low);
  assign ts_in_range = master || ((ts_reference - ts_low) <= (ts_high - ts_low));
  assign carries_ts = k_ts != '0;
  assign format_valid = (k_sn != '0) && (32'(k_sn) <= SN_WHOLE) &&
      ((32'(k_ts) <= 16) || (32'(k_ts) == TS_WHOLE)) && !(master && carries_ts);

  // expected verdict of the width rule
  logic expect_fit;

  always_comb begin
    expect_fit = fits({16'd0, sn_value}, {16'd0, sn_low}, {16'd0, sn_high}, offset_of(p_sn),
                      32'(k_sn), SN_WHOLE);
    if (!master) begin
      if (carries_ts) begin
        expect_fit &= fits(ts_value, ts_low, ts_high, offset_of(p_ts), 32'(k_ts), TS_WHOLE);
      end else begin
        expect_fit &=
            fits(ts_value, ts_low, ts_high, TS_IMPLIED_OFFSET, TS_IMPLIED_WIDTH, TS_WHOLE);
      end
    end
  end

  // compressor: the windows and packet terms as the engine forms them; a master sequence
  // is anchored on the last SN and steps by one, and has no timestamp
  ctx_window_t                    sn_current;
  ctx_window_t                    sn_previous;
  ctx_window_t                    ts_current;
  ctx_window_t                    ts_previous;
  ctx_gaps_t                      sn_gaps;
  ctx_gaps_t                      ts_gaps;
  ctx_value_t                     sn_anchor;
  ctx_value_t                     sn_delta;
  ctx_value_t                     ts_packet;
  ctx_value_t  [FORMATS-1:0]      sn_offset;
  ctx_value_t  [FORMATS-1:0]      ts_offset;
  logic        [FORMATS-1:0][4:0] sn_width;
  logic        [FORMATS-1:0][5:0] ts_width;
  logic        [FORMATS-1:0]      fit;

  always_comb begin
    sn_current  = '{high: sn_current_high, low: sn_current_low};
    sn_previous = '{high: sn_previous_high, low: sn_previous_low};
    ts_current  = master ? '0 : '{high: ts_current_high[15:0], low: ts_current_low[15:0]};
    ts_previous = master ? '0 : '{high: ts_previous_high[15:0], low: ts_previous_low[15:0]};
    sn_anchor   = master ? sn_value - 1'b1 : '0;
    sn_delta    = master ? ctx_value_t'(1) : sn_value;
    ts_packet   = master ? '0 : ts_value[15:0];
    sn_gaps     = window_gaps(sn_current, sn_previous, sn_anchor, block_used);
    ts_gaps     = window_gaps(ts_current, ts_previous, '0, block_used);
    for (int unsigned format = 0; format < FORMATS; format++) begin
      sn_offset[format] = sn_delta + ctx_value_t'(offset_of(p_sn));
      ts_offset[format] = ts_packet + ctx_value_t'(offset_of(p_ts));
      sn_width[format]  = k_sn;
      ts_width[format]  = k_ts;
    end
  end

  pmap_ctx_engine_fit u_fit (
      .sn_gaps  (sn_gaps),
      .ts_gaps  (ts_gaps),
      .sn_offset(sn_offset),
      .ts_offset(ts_offset),
      .sn_width (sn_width),
      .ts_width (ts_width),
      .fit      (fit)
  );

  // decompressor: the compressor's low bits of each field, decoded against the references
  // of a context whose offsets equal the packet's
  decomp_fields_t                      fields;
  decomp_decode_key_t                  decode_key;
  decomp_refs_t                        refs;
  decomp_candidate_t  [CANDIDATES-1:0] candidates;
  decomp_candidate_t                   primary;
  logic               [          15:0] dts;
  logic               [          15:0] did;

  assign dts = master ? '0 : ts_value[15:0] - sn_value;
  assign did = ip_id - sn_value;

  always_comb begin
    fields               = '0;
    fields.packet_type   = PACKET_COMPRESSED;
    fields.k_sn          = k_sn;
    fields.p_sn          = p_sn;
    fields.k_ts          = k_ts;
    fields.p_ts          = p_ts;
    fields.carries_ts    = carries_ts;
    fields.carries_ip_id = carries_ip_id;
    fields.sn            = 16'(32'(sn_value) & low_mask(K_TS_W'(k_sn)));
    fields.ts_scaled     = carries_ts ? (ts_value & low_mask(k_ts)) : '0;
    fields.ip_id         = carries_ip_id ? ip_id : '0;

    refs                 = '0;
    refs.sn_ref          = sn_reference;
    refs.sn_ref_prev     = sn_reference;
    refs.ts_ref          = master ? '0 : ts_reference;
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

  assign checked = format_valid && sn_in_range && ts_in_range && fit[0];
  assign returned = (primary.sn == sn_value) && (primary.sn + primary.did == ip_id) &&
      (!carries_ip_id || (primary.did == did)) &&
      (master || ((primary.ts_scaled == ts_value) && (primary.dts == dts)));
  assign rule_agrees = !format_valid || (fit[0] == expect_fit);

  // edges of the interval and the timestamp's high half, for reach
  logic [15:0] sn_top;
  logic [15:0] sn_bottom;
  logic        sn_wrapped;

  assign sn_bottom  = sn_reference - 16'(offset_of(p_sn));
  assign sn_top     = sn_bottom + 16'(field_mask(32'(k_sn)));
  assign sn_wrapped = !master && (32'(k_sn) < SN_WHOLE) && (sn_value < sn_reference);

  // Each property is one expression, so the formal harness proves this same text.
  lsb_roundtrip :
  assert property (@(posedge clk) !checked || returned)
  else
    $error(
        "pmap_lsb_roundtrip: SN %h TS %h sent in k_sn %0d k_ts %0d decoded as SN %h TS %h",
        sn_value,
        ts_value,
        k_sn,
        k_ts,
        primary.sn,
        primary.ts_scaled
    );

  lsb_width_rule :
  assert property (@(posedge clk) rule_agrees)
  else
    $error(
        "pmap_lsb_roundtrip: width rule gave %0d for SN %h TS %h k_sn %0d k_ts %0d, expected %0d",
        fit[0],
        sn_value,
        ts_value,
        k_sn,
        k_ts,
        expect_fit
    );

  sn_wrap_at_top :
  cover property (@(posedge clk) checked && sn_wrapped && (sn_value == sn_top));

  sn_wrap_at_bottom :
  cover property (@(posedge clk) checked && (32'(k_sn) < SN_WHOLE) && (sn_value == sn_bottom) &&
                  (sn_value > sn_reference));

  ts_high_half_moves :
  cover property (@(posedge clk) checked && !master && carries_ts && (32'(k_ts) <= 16) &&
                  (ts_value[31:16] != ts_reference[31:16]));

  ts_implied_high_half_moves :
  cover property (@(posedge clk) checked && !master && !carries_ts &&
                  (ts_value[31:16] != ts_reference[31:16]));

  ip_id_implied :
  cover property (@(posedge clk) checked && !carries_ip_id && (32'(k_sn) < SN_WHOLE) &&
                  (sn_value != sn_reference));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
