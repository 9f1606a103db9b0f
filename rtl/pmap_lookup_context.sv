module pmap_lookup_context
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  profile_raw_t          [1:0][PROFILES-1:0] ctrl_profile_table,
    input  logic                                      bank,
    // the checksum flag of an IR is not a length
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_decomp_length_t                     decomp_length,
    /* verilator lint_on UNUSEDSIGNAL */
    output lookup_verdict_set_t                       context_verdict_set
);

  // The checks of a decompressed packet depend on the context it hits, so they
  // are made here for every profile, kind, ip version and udp checksum flag,
  // and the hit only selects one result.
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_profile_t [PROFILES-1:0] profile;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned index = 0; index < PROFILES; index++) begin
      profile[index] = profile_fields(ctrl_profile_table[bank][index]);
    end
  end

  always_comb begin
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      for (int unsigned ipv6 = 0; ipv6 < 2; ipv6++) begin
        for (int unsigned checksum = 0; checksum < 2; checksum++) begin
          logic        [7:0] header_length;
          packet_len_t       packet_length;
          logic              format_pass;

          header_length = rebuilt_header_length(KIND_W'(kind), ipv6[0]);
          if (decomp_length.carried) begin
            packet_length = (ipv6 != 0) ?
                packet_len_t'(IPV6_HEADER_BYTES) + packet_len_t'(decomp_length.ip_length) :
                packet_len_t'(decomp_length.ip_length);
          end else if (checksum != 0) begin
            packet_length = packet_len_t'(header_length) +
                packet_len_t'(decomp_length.payload_length_checksum);
          end else begin
            packet_length = packet_len_t'(header_length) +
                packet_len_t'(decomp_length.payload_length);
          end

          format_pass = (checksum == 0) || !decomp_length.checksum_past_end;

          for (int unsigned index = 0; index < PROFILES; index++) begin
            context_verdict_set[index][kind][ipv6][checksum].format_pass = format_pass;
            context_verdict_set[index][kind][ipv6][checksum].pass = format_pass && length_fits(
                profile[index].max_header, profile[index].max_packet, header_length, packet_length);
          end
        end
      end
    end
  end

endmodule
