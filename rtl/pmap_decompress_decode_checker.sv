module pmap_decompress_decode_checker
  import pmap_decompress_pkg::*;
#(
    parameter int unsigned SN_WIDTH = SN_W,
    parameter int unsigned TS_WIDTH = TS_W
) (
    // the checker reads the received bits and the wrap step of the key
    /* verilator lint_off UNUSEDSIGNAL */
    input decomp_decode_key_t                  decode_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input decomp_candidate_t  [CANDIDATES-1:0] decode_candidates
);

  localparam lsb_value_t SN_FIELD = width_mask(SN_WIDTH);
  localparam lsb_value_t TS_FIELD = width_mask(TS_WIDTH);

  // A key holds no valid bit, so the properties apply only to keys shaped as a prepare
  // leaves them. Registers that have not yet held a packet are ignored that way.
  function automatic logic formed(input lsb_key_t key, input lsb_value_t field);
    logic shaped;
    if (key.select_bit == '0) begin
      shaped = (key.low_mask == field) && !key.select_high &&
          (key.select_threshold > LSB_SELECT_W'(field));
    end else begin
      shaped = ((key.select_bit & (key.select_bit - 1'b1)) == '0) &&
          (key.low_mask == key.select_bit - 1'b1) && ((key.select_bit & ~field) == '0) &&
          (key.select_threshold != '0) &&
          (key.select_threshold <= LSB_SELECT_W'(key.select_bit));
    end
    for (int unsigned index = 1; index < LSB_HIGH_ADDS; index++) begin
      shaped = shaped && (key.high_add[index] ==
                          ((key.high_add[0] + lsb_value_t'(index) * key.select_bit) & field));
    end
    return shaped && ((key.high_add[0] & ~field) == '0);
  endfunction

  logic sn_formed;
  logic ts_formed;
  assign sn_formed = formed(decode_key.sn, SN_FIELD);
  assign ts_formed = formed(decode_key.ts, TS_FIELD);

  // every candidate keeps the bits that were received, and the wrap is 2^k above the primary
  always_comb begin
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      received_sn_bits :
      assert final (!sn_formed ||
                    (lsb_value_t'(decode_candidates[index].sn) & decode_key.sn.low_mask) ==
                    (decode_key.sn.high_add[0] & decode_key.sn.low_mask))
      else $error("pmap_decompress_decode: candidate %0d lost its SN bits", index);

      received_ts_bits :
      assert final (!decode_key.carries_ts || !ts_formed ||
                    ((lsb_value_t'(decode_candidates[index].ts_scaled) &
                      decode_key.ts.low_mask) ==
                     (decode_key.ts.high_add[0] & decode_key.ts.low_mask)))
      else $error("pmap_decompress_decode: candidate %0d lost its timestamp bits", index);
    end

    wrap_step :
    assert final (!sn_formed ||
                  (((lsb_value_t'(decode_candidates[CANDIDATE_WRAP].sn) -
                     lsb_value_t'(decode_candidates[CANDIDATE_PRIMARY].sn)) & SN_FIELD) ==
                   (decode_key.sn.select_bit & SN_FIELD)))
    else $error("pmap_decompress_decode: wrap candidate is not 2^k above the primary");

    stride_timestamp :
    assert final (!decode_key.carries_ts ||
                  ((lsb_value_t'(decode_candidates[CANDIDATE_STRIDE].ts_scaled) & TS_FIELD) ==
                   (lsb_value_t'(decode_candidates[CANDIDATE_PRIMARY].ts_scaled) & TS_FIELD)))
    else $error("pmap_decompress_decode: stride candidate changed a carried timestamp");
  end

endmodule

bind pmap_decompress_decode pmap_decompress_decode_checker #(
    .SN_WIDTH(SN_WIDTH),
    .TS_WIDTH(TS_WIDTH)
) u_pmap_decompress_decode_checker (
    .decode_key       (decode_key),
    .decode_candidates(decode_candidates)
);
