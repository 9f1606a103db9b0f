module pmap_decompress_prepare
  import pmap_decompress_pkg::*;
(
    input  decomp_fields_t     decomp_prepare_fields,
    output decomp_decode_key_t prepare_decode_key
);

  assign prepare_decode_key = fields_decode_key(decomp_prepare_fields);

endmodule
