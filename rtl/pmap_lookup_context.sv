module pmap_lookup_context
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  profile_raw_t          [          1:0][PROFILES-1:0] ctrl_profile_table,
    input  logic                                                bank,
    input  logic                  [PROFILE_W-1:0]               profile_index,
    input  logic                  [   KIND_W-1:0]               kind,
    input  logic                                                ipv6,
    input  lookup_decomp_length_t                               decomp_length,
    output lookup_context_t                                     context_info
);

  // profile and length check of the context a decompressed packet hits
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_profile_t       profile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [7:0] header_length;
  packet_len_t           packet_length;

  assign profile = profile_fields(ctrl_profile_table[bank][profile_index]);
  assign header_length = rebuilt_header_length(kind, ipv6);

  always_comb begin
    if (decomp_length.carried) begin
      packet_length = ipv6 ?
          packet_len_t'(IPV6_HEADER_BYTES) + packet_len_t'(decomp_length.ip_length) :
          packet_len_t'(decomp_length.ip_length);
    end else begin
      packet_length = packet_len_t'(header_length) + packet_len_t'(decomp_length.payload_length);
    end
  end

  assign context_info.length_pass = length_fits(
      profile.max_header, profile.max_packet, header_length, packet_length
  );
  assign context_info.timeout = profile.timeout;

endmodule
