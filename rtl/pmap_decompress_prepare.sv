module pmap_decompress_prepare
  import pmap_decompress_pkg::*;
#(
    parameter int unsigned SN_WIDTH = SN_W,
    parameter int unsigned TS_WIDTH = TS_W
) (
    // only the widths, offsets and low bits of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  decomp_fields_t     decomp_prepare_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    output decomp_decode_key_t prepare_decode_key
);

  assign prepare_decode_key = decode_prepare(
      SN_WIDTH,
      TS_WIDTH,
      decomp_prepare_fields.k_sn,
      decomp_prepare_fields.p_sn,
      decomp_prepare_fields.sn,
      decomp_prepare_fields.k_ts,
      decomp_prepare_fields.p_ts,
      decomp_prepare_fields.ts_scaled,
      decomp_prepare_fields.carries_ts,
      decomp_prepare_fields.carries_ip_id,
      decomp_prepare_fields.ip_id
  );

endmodule
