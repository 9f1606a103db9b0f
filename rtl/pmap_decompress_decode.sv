module pmap_decompress_decode
  import pmap_decompress_pkg::*;
#(
    parameter int unsigned SN_WIDTH = SN_W,
    parameter int unsigned TS_WIDTH = TS_W
) (
    input  decomp_decode_key_t                  decode_key,
    input  decomp_refs_t                        decode_refs,
    output decomp_candidate_t  [CANDIDATES-1:0] decode_candidates
);

  localparam lsb_value_t SN_FIELD = width_mask(SN_WIDTH);

  typedef lsb_value_t [LSB_HIGH_ADDS-1:0] high_sums_t;
  typedef lsb_value_t [LSB_SELECTS-1:0][LSB_HIGH_ADDS-1:0] offset_sums_t;

  // a select never reaches 3, so the top sum of a set is only read one step up
  function automatic int unsigned pick(input lsb_select_t select, input int unsigned step);
    return ((select == 2'd3) ? 32'd2 : 32'(select)) + step;
  endfunction

  // masked references
  lsb_value_t sn_masked;
  lsb_value_t sn_masked_prev;
  lsb_value_t ts_masked;
  lsb_value_t ts_masked_prev;

  assign sn_masked = lsb_masked(SN_WIDTH, lsb_value_t'(decode_refs.sn_ref), decode_key.sn);
  assign sn_masked_prev = lsb_masked(
      SN_WIDTH, lsb_value_t'(decode_refs.sn_ref_prev), decode_key.sn
  );
  assign ts_masked = lsb_masked(TS_WIDTH, lsb_value_t'(decode_refs.ts_ref), decode_key.ts);
  assign ts_masked_prev = lsb_masked(
      TS_WIDTH, lsb_value_t'(decode_refs.ts_ref_prev), decode_key.ts
  );

  // selects
  lsb_select_t sn_select;
  lsb_select_t sn_select_prev;
  lsb_select_t ts_select;
  lsb_select_t ts_select_prev;

  assign sn_select = lsb_select(lsb_value_t'(decode_refs.sn_ref), decode_key.sn);
  assign sn_select_prev = lsb_select(lsb_value_t'(decode_refs.sn_ref_prev), decode_key.sn);
  assign ts_select = lsb_select(lsb_value_t'(decode_refs.ts_ref), decode_key.ts);
  assign ts_select_prev = lsb_select(lsb_value_t'(decode_refs.ts_ref_prev), decode_key.ts);

  // every sum of every select, side by side
  high_sums_t   sn_sum;
  high_sums_t   did_sum;
  high_sums_t   did_sum_prev;
  offset_sums_t dts_sum;
  offset_sums_t dts_sum_prev;
  high_sums_t   implied_sum;
  high_sums_t   implied_sum_prev;
  high_sums_t   implied_sum_stride;

  always_comb begin
    for (int unsigned index = 0; index < LSB_HIGH_ADDS; index++) begin
      sn_sum[index] = lsb_high(SN_WIDTH, sn_masked, decode_key.sn, index);
      did_sum[index] = (lsb_value_t'(decode_key.did_add[index]) - sn_masked) & SN_FIELD;
      did_sum_prev[index] = (lsb_value_t'(decode_key.did_add[index]) - sn_masked_prev) & SN_FIELD;
      implied_sum[index] = implied_ts(
        SN_WIDTH,
        TS_WIDTH,
        sn_masked,
        decode_key.sn.high_add[index],
        lsb_value_t'(decode_key.implied_add[index]),
        lsb_value_t'(decode_refs.dts),
        lsb_value_t'(decode_refs.ts_ref)
      );
      implied_sum_prev[index] = implied_ts(
        SN_WIDTH,
        TS_WIDTH,
        sn_masked_prev,
        decode_key.sn.high_add[index],
        lsb_value_t'(decode_key.implied_add[index]),
        lsb_value_t'(decode_refs.dts),
        lsb_value_t'(decode_refs.ts_ref_prev)
      );
      implied_sum_stride[index] = implied_ts(
        SN_WIDTH,
        TS_WIDTH,
        sn_masked,
        decode_key.sn.high_add[index],
        lsb_value_t'(decode_key.implied_add[index]),
        lsb_value_t'(decode_refs.dts_prev),
        lsb_value_t'(decode_refs.ts_ref)
      );
      for (int unsigned select = 0; select < LSB_SELECTS; select++) begin
        dts_sum[select][index] = (ts_masked - sn_masked +
            lsb_value_t'(decode_key.dts_add[select][index])) & SN_FIELD;
        dts_sum_prev[select][index] = (ts_masked_prev - sn_masked_prev +
            lsb_value_t'(decode_key.dts_add[select][index])) & SN_FIELD;
      end
    end
  end

  // candidates
  decomp_candidate_t primary;
  decomp_candidate_t wrap;
  decomp_candidate_t previous;
  decomp_candidate_t stride;

  always_comb begin
    primary.sn = SN_W'(lsb_decode(SN_WIDTH, lsb_value_t'(decode_refs.sn_ref), decode_key.sn));
    wrap.sn = SN_W'(sn_sum[pick(sn_select, 1)]);
    previous.sn = SN_W'(lsb_decode(SN_WIDTH, lsb_value_t'(decode_refs.sn_ref_prev), decode_key.sn));

    if (decode_key.carries_ts) begin
      primary.ts_scaled =
          TS_W'(lsb_decode(TS_WIDTH, lsb_value_t'(decode_refs.ts_ref), decode_key.ts));
      primary.dts = SN_W'(dts_sum[pick(ts_select, 0)][pick(sn_select, 0)]);
      wrap.ts_scaled = primary.ts_scaled;
      wrap.dts = SN_W'(dts_sum[pick(ts_select, 0)][pick(sn_select, 1)]);
      previous.ts_scaled =
          TS_W'(lsb_decode(TS_WIDTH, lsb_value_t'(decode_refs.ts_ref_prev), decode_key.ts));
      previous.dts = SN_W'(dts_sum_prev[pick(ts_select_prev, 0)][pick(sn_select_prev, 0)]);
    end else begin
      primary.ts_scaled = TS_W'(implied_sum[pick(sn_select, 0)]);
      primary.dts = decode_refs.dts;
      wrap.ts_scaled = TS_W'(implied_sum[pick(sn_select, 1)]);
      wrap.dts = decode_refs.dts;
      previous.ts_scaled = TS_W'(implied_sum_prev[pick(sn_select_prev, 0)]);
      previous.dts = decode_refs.dts;
    end

    if (decode_key.carries_ip_id) begin
      primary.did  = SN_W'(did_sum[pick(sn_select, 0)]);
      wrap.did     = SN_W'(did_sum[pick(sn_select, 1)]);
      previous.did = SN_W'(did_sum_prev[pick(sn_select_prev, 0)]);
    end else begin
      primary.did  = decode_refs.did;
      wrap.did     = decode_refs.did;
      previous.did = decode_refs.did;
    end

    // the stride candidate differs from the primary only in the offsets it implies with
    stride.sn = primary.sn;
    stride.ts_scaled = decode_key.carries_ts ? primary.ts_scaled :
        TS_W'(implied_sum_stride[pick(sn_select, 0)]);
    stride.dts = decode_key.carries_ts ? primary.dts : decode_refs.dts_prev;
    stride.did = decode_key.carries_ip_id ? primary.did : decode_refs.did_prev;
  end

  always_comb begin
    decode_candidates                    = '0;
    decode_candidates[CANDIDATE_PRIMARY] = primary;
    decode_candidates[CANDIDATE_WRAP]    = wrap;
    decode_candidates[CANDIDATE_PREV]    = previous;
    decode_candidates[CANDIDATE_STRIDE]  = stride;
  end

endmodule
