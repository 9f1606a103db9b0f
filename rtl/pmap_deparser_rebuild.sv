module pmap_deparser_rebuild
  import pmap_pkg::*;
#(
    parameter  int unsigned REBUILD_BYTES = 64,
    localparam int unsigned LENGTH_W      = $clog2(REBUILD_BYTES) + 1
) (
    input  logic                          clk,
    input  logic                          pipe_en,
    input  phv_t                          action_rebuild_phv_s34,
    output logic [     LENGTH_W-1:0]      rebuild_length_s34,
    output logic [REBUILD_BYTES-1:0][7:0] rebuild_header_s36
);

  localparam int unsigned IPV4_BYTES = 20;
  localparam int unsigned IPV6_BYTES = 40;
  localparam int unsigned UDP_BYTES = 8;
  localparam int unsigned RTP_BYTES = 12;
  localparam int unsigned IPV4_CHECKSUM_BYTE = 10;
  localparam int unsigned IPV4_SRC_BYTE = 12;
  localparam int unsigned IPV4_DST_BYTE = 16;
  localparam int unsigned IPV6_SRC_BYTE = 8;
  localparam int unsigned IPV6_DST_BYTE = 24;
  localparam int unsigned IPV4_ADDR_BYTES = 4;
  localparam int unsigned IPV6_ADDR_BYTES = 16;
  localparam int unsigned CHECKSUM_WORDS = 9;
  localparam logic [7:0] IPV4_VERSION_IHL = 8'h45;
  localparam logic [3:0] IPV6_VERSION = 4'h6;

  typedef logic [REBUILD_BYTES-1:0][7:0] rebuild_bytes_t;
  typedef logic [15:0] word_t;

  // 3:2 compressor with the carry wrapped around, as one's-complement sums allow
  function automatic logic [31:0] compress(input word_t a, input word_t b, input word_t c);
    word_t sum;
    word_t carry;
    sum   = a ^ b ^ c;
    carry = (a & b) | (a & c) | (b & c);
    return {sum, carry[14:0], carry[15]};
  endfunction

  // offsets and the compressed header are not part of the rebuild
  /* verilator lint_off UNUSEDSIGNAL */
  phv_t phv;
  /* verilator lint_on UNUSEDSIGNAL */
  assign phv = action_rebuild_phv_s34;

  // layer lengths
  logic [LENGTH_W-1:0] ip_length;
  logic [LENGTH_W-1:0] udp_length;
  logic [LENGTH_W-1:0] rtp_length;

  always_comb begin
    ip_length = '0;
    if (phv.ip_valid) begin
      ip_length = phv.ip.version6 ? LENGTH_W'(IPV6_BYTES) : LENGTH_W'(IPV4_BYTES);
    end
    udp_length = phv.udp_valid ? LENGTH_W'(UDP_BYTES) : '0;
    rtp_length = phv.rtp_valid ? LENGTH_W'(RTP_BYTES) : '0;
  end

  // layer images
  rebuild_bytes_t ipv4_image;
  rebuild_bytes_t ipv6_image;
  rebuild_bytes_t udp_image;
  rebuild_bytes_t rtp_image;
  rebuild_bytes_t header_image;

  always_comb begin
    ipv4_image    = '0;
    ipv4_image[0] = IPV4_VERSION_IHL;
    ipv4_image[1] = phv.ip.tos;
    ipv4_image[2] = phv.ip.length[15:8];
    ipv4_image[3] = phv.ip.length[7:0];
    ipv4_image[4] = phv.ip.ip_id[15:8];
    ipv4_image[5] = phv.ip.ip_id[7:0];
    ipv4_image[6] = {phv.ip.flags, phv.ip.fragment[12:8]};
    ipv4_image[7] = phv.ip.fragment[7:0];
    ipv4_image[8] = phv.ip.ttl;
    ipv4_image[9] = phv.ip.protocol;
    for (int unsigned index = 0; index < IPV4_ADDR_BYTES; index++) begin
      ipv4_image[IPV4_SRC_BYTE+index] = phv.ip.src_addr[8*(IPV4_ADDR_BYTES-1-index)+:8];
      ipv4_image[IPV4_DST_BYTE+index] = phv.ip.dst_addr[8*(IPV4_ADDR_BYTES-1-index)+:8];
    end

    ipv6_image    = '0;
    ipv6_image[0] = {IPV6_VERSION, phv.ip.tos[7:4]};
    ipv6_image[1] = {phv.ip.tos[3:0], phv.ip.flow_label[19:16]};
    ipv6_image[2] = phv.ip.flow_label[15:8];
    ipv6_image[3] = phv.ip.flow_label[7:0];
    ipv6_image[4] = phv.ip.length[15:8];
    ipv6_image[5] = phv.ip.length[7:0];
    ipv6_image[6] = phv.ip.protocol;
    ipv6_image[7] = phv.ip.ttl;
    for (int unsigned index = 0; index < IPV6_ADDR_BYTES; index++) begin
      ipv6_image[IPV6_SRC_BYTE+index] = phv.ip.src_addr[8*(IPV6_ADDR_BYTES-1-index)+:8];
      ipv6_image[IPV6_DST_BYTE+index] = phv.ip.dst_addr[8*(IPV6_ADDR_BYTES-1-index)+:8];
    end

    udp_image    = '0;
    udp_image[0] = phv.udp.src_port[15:8];
    udp_image[1] = phv.udp.src_port[7:0];
    udp_image[2] = phv.udp.dst_port[15:8];
    udp_image[3] = phv.udp.dst_port[7:0];
    udp_image[4] = phv.udp.length[15:8];
    udp_image[5] = phv.udp.length[7:0];
    udp_image[6] = phv.udp.checksum[15:8];
    udp_image[7] = phv.udp.checksum[7:0];

    rtp_image = '0;
    rtp_image[0] = {phv.rtp.version, phv.rtp.padding, phv.rtp.extension, phv.rtp.csrc_count};
    rtp_image[1] = {phv.rtp.marker, phv.rtp.payload_type};
    rtp_image[2] = phv.rtp.sequence_number[15:8];
    rtp_image[3] = phv.rtp.sequence_number[7:0];
    for (int unsigned index = 0; index < 4; index++) begin
      rtp_image[4+index] = phv.rtp.timestamp[8*(3-index)+:8];
      rtp_image[8+index] = phv.rtp.ssrc[8*(3-index)+:8];
    end
  end

  // layers packed back to back
  always_comb begin
    header_image = '0;
    if (phv.ip_valid) begin
      header_image = phv.ip.version6 ? ipv6_image : ipv4_image;
    end
    if (phv.udp_valid) begin
      header_image = header_image | (udp_image << (8 * ip_length));
    end
    if (phv.rtp_valid) begin
      header_image = header_image | (rtp_image << (8 * (ip_length + udp_length)));
    end
  end

  // checksum words, the checksum field itself taken as zero
  word_t [CHECKSUM_WORDS-1:0] checksum_word;
  logic  [              31:0] level1_a;
  logic  [              31:0] level1_b;
  logic  [              31:0] level1_c;
  logic  [              31:0] level2_a;
  logic  [              31:0] level2_b;
  logic  [              31:0] level3;
  logic  [              31:0] level4;

  always_comb begin
    checksum_word[0] = {IPV4_VERSION_IHL, phv.ip.tos};
    checksum_word[1] = phv.ip.length;
    checksum_word[2] = phv.ip.ip_id;
    checksum_word[3] = {phv.ip.flags, phv.ip.fragment};
    checksum_word[4] = {phv.ip.ttl, phv.ip.protocol};
    checksum_word[5] = phv.ip.src_addr[31:16];
    checksum_word[6] = phv.ip.src_addr[15:0];
    checksum_word[7] = phv.ip.dst_addr[31:16];
    checksum_word[8] = phv.ip.dst_addr[15:0];

    level1_a = compress(checksum_word[0], checksum_word[1], checksum_word[2]);
    level1_b = compress(checksum_word[3], checksum_word[4], checksum_word[5]);
    level1_c = compress(checksum_word[6], checksum_word[7], checksum_word[8]);
    level2_a = compress(level1_a[31:16], level1_a[15:0], level1_b[31:16]);
    level2_b = compress(level1_b[15:0], level1_c[31:16], level1_c[15:0]);
    level3 = compress(level2_a[31:16], level2_a[15:0], level2_b[31:16]);
    level4 = compress(level3[31:16], level3[15:0], level2_b[15:0]);
  end

  assign rebuild_length_s34 = ip_length + udp_length + rtp_length;

  // s35
  logic           checksum_insert_s35;
  word_t          checksum_sum_s35;
  word_t          checksum_carry_s35;
  rebuild_bytes_t header_image_s35;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      checksum_insert_s35 <= phv.ip_valid && !phv.ip.version6;
      checksum_sum_s35    <= level4[31:16];
      checksum_carry_s35  <= level4[15:0];
      header_image_s35    <= header_image;
    end
  end

  // end-around carry add
  logic  [16:0] checksum_total;
  word_t        checksum_folded;
  word_t        checksum;

  always_comb begin
    checksum_total  = {1'b0, checksum_sum_s35} + {1'b0, checksum_carry_s35};
    checksum_folded = checksum_total[15:0] + word_t'(checksum_total[16]);
    checksum        = ~checksum_folded;
  end

  // s36
  always_ff @(posedge clk) begin
    if (pipe_en) begin
      rebuild_header_s36 <= header_image_s35;
      if (checksum_insert_s35) begin
        rebuild_header_s36[IPV4_CHECKSUM_BYTE]   <= checksum[15:8];
        rebuild_header_s36[IPV4_CHECKSUM_BYTE+1] <= checksum[7:0];
      end
    end
  end

endmodule
