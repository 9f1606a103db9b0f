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
    output logic                             compress_lookup_fit_s15,
    output logic                             fit_prepare_extension_s15
);

  localparam int unsigned BANKS = 2;

  // the ten header words sum below 2^20, so carries out of the top bit are dropped
  typedef struct packed {
    logic [CHECKSUM_SUM_W-1:0] sum;
    logic [CHECKSUM_SUM_W-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t compress_three(input logic [CHECKSUM_SUM_W-1:0] first,
                                                 input logic [CHECKSUM_SUM_W-1:0] second,
                                                 input logic [CHECKSUM_SUM_W-1:0] third);
    carry_save_t result;
    result.sum   = first ^ second ^ third;
    result.carry = ((first & second) | (first & third) | (second & third)) << 1;
    return result;
  endfunction

  typedef struct packed {
    logic ipv4_shape;
    logic ipv6;
    logic extension;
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

  // s13: layer shape and the IPv4 header words in carry-save form
  /* verilator lint_off UNUSEDSIGNAL */
  phv_t                                                  phv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [CHECKSUM_WORDS-1:0][CHECKSUM_SUM_W-1:0] header_word;
  logic         [CHECKSUM_SUM_W-1:0]                     save_sum;
  logic         [CHECKSUM_SUM_W-1:0]                     save_carry;
  layer_facts_t                                          facts;
  hdr_offset_t                                           ip_end;
  logic         [              15:0]                     ip_payload;

  assign phv = parser_class_phv_s12;

  // The ten words are reduced by 3:2 compressors and S14 does the only carry-propagate add,
  // because five ripple adds after the input delay miss the clock.
  always_comb begin
    carry_save_t level_one   [3];
    carry_save_t level_two   [2];
    carry_save_t level_three;
    carry_save_t level_four;
    carry_save_t level_five;

    header_word[0] = CHECKSUM_SUM_W'({IPV4_VERSION, phv.ip.ihl, phv.ip.tos});
    header_word[1] = CHECKSUM_SUM_W'(phv.ip.length);
    header_word[2] = CHECKSUM_SUM_W'(phv.ip.ip_id);
    header_word[3] = CHECKSUM_SUM_W'({phv.ip.flags, phv.ip.fragment});
    header_word[4] = CHECKSUM_SUM_W'({phv.ip.ttl, phv.ip.protocol});
    header_word[5] = CHECKSUM_SUM_W'(phv.ip.checksum);
    header_word[6] = CHECKSUM_SUM_W'(phv.ip.src_addr[31:16]);
    header_word[7] = CHECKSUM_SUM_W'(phv.ip.src_addr[15:0]);
    header_word[8] = CHECKSUM_SUM_W'(phv.ip.dst_addr[31:16]);
    header_word[9] = CHECKSUM_SUM_W'(phv.ip.dst_addr[15:0]);

    // ten operands down to seven, five, four, three and two
    for (int unsigned index = 0; index < 3; index++) begin
      level_one[index] =
          compress_three(header_word[3*index], header_word[3*index+1], header_word[3*index+2]);
    end
    level_two[0] = compress_three(level_one[0].sum, level_one[0].carry, level_one[1].sum);
    level_two[1] = compress_three(level_one[1].carry, level_one[2].sum, level_one[2].carry);
    level_three = compress_three(level_two[0].sum, level_two[0].carry, level_two[1].sum);
    level_four = compress_three(level_three.sum, level_three.carry, level_two[1].carry);
    level_five = compress_three(level_four.sum, level_four.carry, header_word[9]);
    save_sum = level_five.sum;
    save_carry = level_five.carry;

    ip_end = phv.ip_offset + hdr_offset_t'(phv.ip.version6 ? IPV6_BYTES : IPV4_BYTES);
    ip_payload = phv.ip.version6 ? phv.ip.length : phv.ip.length - 16'(IPV4_BYTES);

    facts.ipv4_shape = phv.ip_valid && !phv.ip.version6 && (phv.ip.ihl == IPV4_IHL) &&
        !phv.ip.flags[IPV4_RESERVED_BIT] && !phv.ip.flags[IPV4_MF_BIT] && (phv.ip.fragment == '0);
    facts.ipv6 = phv.ip_valid && phv.ip.version6;
    facts.extension = facts.ipv6 && ipv6_extension(phv.ip.protocol);
    facts.udp = phv.udp_valid && (phv.udp_offset == ip_end) && (phv.udp.length == ip_payload);
    facts.rtp = phv.rtp_valid && (phv.rtp_offset == phv.udp_offset + hdr_offset_t'(UDP_BYTES)) &&
        (phv.rtp.version == RTP_VERSION) && !phv.rtp.extension && (phv.rtp.csrc_count == '0);
  end

  logic         [CHECKSUM_SUM_W-1:0] save_sum_s13;
  logic         [CHECKSUM_SUM_W-1:0] save_carry_s13;
  layer_facts_t                      facts_s13;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      save_sum_s13   <= save_sum;
      save_carry_s13 <= save_carry;
      facts_s13      <= facts;
    end
  end

  // s14: whole sum
  logic         [CHECKSUM_SUM_W-1:0] sum_s14;
  layer_facts_t                      facts_s14;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      sum_s14   <= save_sum_s13 + save_carry_s13;
      facts_s14 <= facts_s13;
    end
  end

  // s15: one fold of the carries, then the fit of every kind and version. The fold can
  // carry out only when the low half is small, so one compare with 0xFFFF decides.
  logic     [16:0] folded;
  logic            checksum_good;
  fit_set_t        fit_set;
  fit_set_t        fit_set_s15;
  fit_set_t        extension_set;
  fit_set_t        extension_set_s15;

  always_comb begin
    folded = 17'(sum_s14[15:0]) + 17'(sum_s14[CHECKSUM_SUM_W-1:16]);
    checksum_good = folded == {1'b0, CHECKSUM_GOOD};
    extension_set = '0;
    for (int unsigned ipv6 = 0; ipv6 < 2; ipv6++) begin
      logic ip_good;
      ip_good = (ipv6 != 0) ? (facts_s14.ipv6 && !facts_s14.extension) :
          (facts_s14.ipv4_shape && checksum_good);
      fit_set[fit_index(COMP_KIND_IP, ipv6!=0)] = ip_good;
      fit_set[fit_index(COMP_KIND_UDP, ipv6!=0)] = ip_good && facts_s14.udp;
      fit_set[fit_index(COMP_KIND_RTP, ipv6!=0)] = ip_good && facts_s14.udp && facts_s14.rtp;
    end

    // an extension header passes an IPv6 profile ahead of the fit
    extension_set[fit_index(COMP_KIND_IP, 1'b1)]  = facts_s14.extension;
    extension_set[fit_index(COMP_KIND_UDP, 1'b1)] = facts_s14.extension;
    extension_set[fit_index(COMP_KIND_RTP, 1'b1)] = facts_s14.extension;
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      fit_set_s15       <= fit_set;
      extension_set_s15 <= extension_set;
    end
  end

  fit_set_t profile_select_s15;

  assign profile_select_s15 =
      profile_select_q[class_lookup_ctrl_s15.bank][class_lookup_ctrl_s15.profile];
  assign compress_lookup_fit_s15 = |(fit_set_s15 & profile_select_s15);
  assign fit_prepare_extension_s15 = |(extension_set_s15 & profile_select_s15);

endmodule
