module pmap_decompress_unpack_checker
  import pmap_pkg::*;
  import pmap_decompress_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           pipe_en,
    input logic           packet_s12,
    // the checker reads the verdict, widths and lengths of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input decomp_fields_t fields_s15
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned UNPACK_STAGES = 3;
  localparam int unsigned COMPRESSED_MAX_BYTES = 19;
  localparam int unsigned DYN_MAX_BYTES = 30;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // valid chain of the three stages
  logic [UNPACK_STAGES-1:0] packet_chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_chain <= '0;
    end else if (pipe_en) begin
      packet_chain <= {packet_chain[UNPACK_STAGES-2:0], packet_s12};
    end
  end

  logic good;
  logic compressed;
  assign good = fields_s15.valid && !fields_s15.format_error;
  assign compressed = fields_s15.packet_type == PACKET_COMPRESSED;

  record_follows_packet :
  assert property (fields_s15.valid == packet_chain[UNPACK_STAGES-1])
  else $error("pmap_decompress_unpack: record valid does not follow its packet");

  verdict_needs_packet :
  assert property (!fields_s15.valid |-> !fields_s15.format_error && !fields_s15.checksum_end_error)
  else $error("pmap_decompress_unpack: verdict on an empty slot");

  checksum_end_only_compressed :
  assert property (fields_s15.checksum_end_error |-> compressed)
  else
    $error("pmap_decompress_unpack: checksum bound on a packet type %0d", fields_s15.packet_type);

  good_type :
  assert property (good |-> fields_s15.packet_type != PACKET_UNUSED)
  else $error("pmap_decompress_unpack: type 3 passed");

  good_widths :
  assert property (good && compressed |->
                   (32'(fields_s15.k_sn) >= 1) && (32'(fields_s15.k_sn) <= K_SN_MAX) &&
                   ((32'(fields_s15.k_ts) <= K_TS_MAX_PART) ||
                    (32'(fields_s15.k_ts) == K_TS_WHOLE)))
  else
    $error(
        "pmap_decompress_unpack: widths k_sn %0d k_ts %0d passed", fields_s15.k_sn, fields_s15.k_ts
    );

  good_field_bits :
  assert property (good && compressed |->
                   ((32'(fields_s15.sn) >> fields_s15.k_sn) == 0) &&
                   ((32'(fields_s15.k_ts) == K_TS_WHOLE) ||
                    ((fields_s15.ts_scaled >> fields_s15.k_ts) == 0)))
  else $error("pmap_decompress_unpack: field bits above their width");

  good_length :
  assert property (good |-> (32'(fields_s15.length) <= COMPRESSED_MAX_BYTES) ||
                   (fields_s15.packet_type != PACKET_COMPRESSED))
  else $error("pmap_decompress_unpack: compressed header of %0d bytes", fields_s15.length);

  good_dyn_length :
  assert property (good && (fields_s15.packet_type == PACKET_IR_DYN) |->
                   (32'(fields_s15.length) <= DYN_MAX_BYTES) && (fields_s15.length >= 25))
  else $error("pmap_decompress_unpack: IR-DYN of %0d bytes", fields_s15.length);

  good_inside_vector :
  assert property (good |->
                   32'(fields_s15.embedded_offset) - IR_PREFIX_BYTES +
                   32'(fields_s15.length) <= HDR_BYTES)
  else $error("pmap_decompress_unpack: header past the header vector passed");

endmodule

bind pmap_decompress_unpack pmap_decompress_unpack_checker u_pmap_decompress_unpack_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pipe_en   (pipe_en),
    .packet_s12(packet_s12),
    .fields_s15(decomp_ctx_fields_s15)
);
