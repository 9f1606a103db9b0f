module pmap_compress_fit
  import pmap_pkg::*;
  import pmap_compress_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             pipe_en,
    input  profile_raw_t [1:0][PROFILES-1:0] ctrl_profile_table,
    input  format_raw_t  [1:0][ FORMATS-1:0] ctrl_format_table,
    // the fit reads the layers, offsets and the fields the checks name
    /* verilator lint_off UNUSEDSIGNAL */
    input  phv_t                             parser_class_phv_s12,
    input  pkt_ctrl_t                        class_lookup_ctrl_s15,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             compress_lookup_fit_s15
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned PARTIAL_SUM_W = CHECKSUM_SUM_W - 1;

  typedef struct packed {
    logic ipv4_shape;
    logic ipv6;
    logic udp;
    logic rtp;
  } layer_facts_t;

  // Profile validity and its (kind, version) select follow the tables one cycle late.
  // A packet's bank is never written while the packet is in flight, so the delay is
  // never seen, and the lookup's S15 path is left with one small multiplexer.
  fit_set_t [BANKS-1:0][PROFILES-1:0] profile_select_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar profile = 0; profile < PROFILES; profile++) begin : g_profile
      // validity reads the kind, version, loss window and the two full-header entries
      /* verilator lint_off UNUSEDSIGNAL */
      comp_profile_t fields;
      /* verilator lint_on UNUSEDSIGNAL */
      comp_format_t  ir_entry;
      comp_format_t  ir_dyn_entry;
      logic          valid;

      assign fields = profile_fields(ctrl_profile_table[bank][profile]);
      assign ir_entry = format_fields(ctrl_format_table[bank][fields.ir_format]);
      assign ir_dyn_entry = format_fields(ctrl_format_table[bank][fields.ir_dyn_format]);
      assign valid = (fields.kind != COMP_KIND_INVALID) && (fields.loss_window != '0) &&
          full_header_entry(
          ir_entry, COMP_TYPE_IR
      ) && full_header_entry(
          ir_dyn_entry, COMP_TYPE_IR_DYN
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          profile_select_q[bank][profile] <= '0;
        end else begin
          profile_select_q[bank][profile] <= valid ?
              fit_set_t'(1) << fit_index(fields.kind, fields.ipv6) : '0;
        end
      end
    end
  end

  // s13: layer shape and the two halves of the IPv4 header sum
  /* verilator lint_off UNUSEDSIGNAL */
  phv_t                                    phv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [CHECKSUM_WORDS-1:0][15:0] header_word;
  logic         [ PARTIAL_SUM_W-1:0]       sum_first;
  logic         [ PARTIAL_SUM_W-1:0]       sum_second;
  layer_facts_t                            facts;
  hdr_offset_t                             ip_end;
  logic         [              15:0]       ip_payload;

  assign phv = parser_class_phv_s12;

  always_comb begin
    header_word[0] = {IPV4_VERSION, phv.ip.ihl, phv.ip.tos};
    header_word[1] = phv.ip.length;
    header_word[2] = phv.ip.ip_id;
    header_word[3] = {phv.ip.flags, phv.ip.fragment};
    header_word[4] = {phv.ip.ttl, phv.ip.protocol};
    header_word[5] = phv.ip.checksum;
    header_word[6] = phv.ip.src_addr[31:16];
    header_word[7] = phv.ip.src_addr[15:0];
    header_word[8] = phv.ip.dst_addr[31:16];
    header_word[9] = phv.ip.dst_addr[15:0];
    sum_first = '0;
    sum_second = '0;
    for (int unsigned index = 0; index < CHECKSUM_HALF; index++) begin
      sum_first  = sum_first + PARTIAL_SUM_W'(header_word[index]);
      sum_second = sum_second + PARTIAL_SUM_W'(header_word[CHECKSUM_HALF+index]);
    end

    ip_end = phv.ip_offset + hdr_offset_t'(phv.ip.version6 ? IPV6_BYTES : IPV4_BYTES);
    ip_payload = phv.ip.version6 ? phv.ip.length : phv.ip.length - 16'(IPV4_BYTES);

    facts.ipv4_shape = phv.ip_valid && !phv.ip.version6 && (phv.ip.ihl == IPV4_IHL) &&
        !phv.ip.flags[IPV4_RESERVED_BIT] && !phv.ip.flags[IPV4_MF_BIT] && (phv.ip.fragment == '0);
    facts.ipv6 = phv.ip_valid && phv.ip.version6;
    facts.udp = phv.udp_valid && (phv.udp_offset == ip_end) && (phv.udp.length == ip_payload);
    facts.rtp = phv.rtp_valid && (phv.rtp_offset == phv.udp_offset + hdr_offset_t'(UDP_BYTES)) &&
        (phv.rtp.version == RTP_VERSION) && !phv.rtp.extension && (phv.rtp.csrc_count == '0);
  end

  logic         [PARTIAL_SUM_W-1:0] sum_first_s13;
  logic         [PARTIAL_SUM_W-1:0] sum_second_s13;
  layer_facts_t                     facts_s13;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      sum_first_s13  <= sum_first;
      sum_second_s13 <= sum_second;
      facts_s13      <= facts;
    end
  end

  // s14: whole sum
  logic         [CHECKSUM_SUM_W-1:0] sum_s14;
  layer_facts_t                      facts_s14;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      sum_s14   <= CHECKSUM_SUM_W'(sum_first_s13) + CHECKSUM_SUM_W'(sum_second_s13);
      facts_s14 <= facts_s13;
    end
  end

  // s15: one fold of the carries, then the fit of every kind and version. The fold can
  // carry out only when the low half is small, so one compare with 0xFFFF decides.
  logic     [16:0] folded;
  logic            checksum_good;
  fit_set_t        fit_set;
  fit_set_t        fit_set_s15;

  always_comb begin
    folded = 17'(sum_s14[15:0]) + 17'(sum_s14[CHECKSUM_SUM_W-1:16]);
    checksum_good = folded == {1'b0, CHECKSUM_GOOD};
    for (int unsigned ipv6 = 0; ipv6 < 2; ipv6++) begin
      logic ip_good;
      ip_good = (ipv6 != 0) ? facts_s14.ipv6 : (facts_s14.ipv4_shape && checksum_good);
      fit_set[fit_index(COMP_KIND_IP, ipv6!=0)] = ip_good;
      fit_set[fit_index(COMP_KIND_UDP, ipv6!=0)] = ip_good && facts_s14.udp;
      fit_set[fit_index(COMP_KIND_RTP, ipv6!=0)] = ip_good && facts_s14.udp && facts_s14.rtp;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      fit_set_s15 <= fit_set;
    end
  end

  assign compress_lookup_fit_s15 =
      |(fit_set_s15 & profile_select_q[class_lookup_ctrl_s15.bank][class_lookup_ctrl_s15.profile]);

endmodule
