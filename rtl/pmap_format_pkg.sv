package pmap_format_pkg;
  import pmap_pkg::*;
  import pmap_crc_pkg::*;

  // format entry field widths
  localparam int unsigned K_SN_W = 5;
  localparam int unsigned K_TS_W = 6;
  localparam int unsigned OFFSET_P_W = 8;

  typedef enum logic [1:0] {
    FORMAT_COMPRESSED = 2'd0,
    FORMAT_IR_DYN     = 2'd1,
    FORMAT_IR         = 2'd2,
    FORMAT_UNUSED     = 2'd3
  } format_type_e;

  // format entry, words 0 and 1
  typedef struct packed {
    format_type_e          packet_type;
    crc_select_e           crc_select;
    logic                  carries_length;
    logic                  carries_marker;
    logic                  carries_ip_id;
    logic [K_SN_W-1:0]     k_sn;
    logic [K_TS_W-1:0]     k_ts;
    logic [OFFSET_P_W-1:0] p_sn;
    logic [OFFSET_P_W-1:0] p_ts;
  } format_entry_t;

  // reserved and unused entry bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic format_entry_t format_fields(input format_raw_t raw);
    format_entry_t entry;
    entry.packet_type    = format_type_e'(raw[1:0]);
    entry.crc_select     = crc_select_e'(raw[3:2]);
    entry.carries_length = raw[4];
    entry.carries_marker = raw[5];
    entry.carries_ip_id  = raw[6];
    entry.k_sn           = raw[12:8];
    entry.k_ts           = raw[21:16];
    entry.p_sn           = raw[32+:OFFSET_P_W];
    entry.p_ts           = raw[40+:OFFSET_P_W];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CRC image, byte 0 first
  typedef logic [CRC_IMAGE_BYTES-1:0][7:0] image_bytes_t;

  // the fields of an image that sit at places fixed by kind and version
  typedef struct packed {
    logic [1:0]   kind;
    logic         ipv6;
    logic [7:0]   protocol;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [19:0]  flow_label;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [31:0]  ssrc;
    logic         marker;
  } image_static_t;

  function automatic int unsigned image_static_length(input logic udp, input logic rtp,
                                                      input logic ipv6);
    int unsigned length;
    length = ipv6 ? 2 + 32 + 3 : 2 + 8;
    if (udp) begin
      length += 4;
    end
    if (rtp) begin
      length += 5;
    end
    return length;
  endfunction

  // Called with constant layer flags and version, so every byte lands at a fixed place. The
  // kind byte is taken from the fields, so a kind laid out as another keeps its own code.
  function automatic image_bytes_t image_static(input logic udp, input logic rtp, input logic ipv6,
                                                input image_static_t fields);
    image_bytes_t image;
    int unsigned  at;
    image = '0;
    image[0] = {fields.kind, fields.ipv6, 5'd0};
    image[1] = fields.protocol;
    at = 2;
    if (ipv6) begin
      for (int unsigned index = 0; index < 16; index++) begin
        image[at+index]    = fields.src_addr[8*(15-index)+:8];
        image[at+16+index] = fields.dst_addr[8*(15-index)+:8];
      end
      at += 32;
      image[at]   = {4'd0, fields.flow_label[19:16]};
      image[at+1] = fields.flow_label[15:8];
      image[at+2] = fields.flow_label[7:0];
      at += 3;
    end else begin
      for (int unsigned index = 0; index < 4; index++) begin
        image[at+index]   = fields.src_addr[8*(3-index)+:8];
        image[at+4+index] = fields.dst_addr[8*(3-index)+:8];
      end
      at += 8;
    end
    if (udp) begin
      image[at]   = fields.src_port[15:8];
      image[at+1] = fields.src_port[7:0];
      image[at+2] = fields.dst_port[15:8];
      image[at+3] = fields.dst_port[7:0];
      at += 4;
    end
    if (rtp) begin
      for (int unsigned index = 0; index < 4; index++) begin
        image[at+index] = fields.ssrc[8*(3-index)+:8];
      end
      image[at+4] = {7'd0, fields.marker};
    end
    return image;
  endfunction

  // mode and incarnation tag, as IR-DYN byte 7 and the image of an IR or IR-DYN hold them
  function automatic logic [7:0] mode_byte(input fb_mode_e mode,
                                           input logic [FB_INCARNATION_W-1:0] incarnation);
    return {2'd0, mode, incarnation};
  endfunction

  // the static part followed by the rest of the image
  function automatic image_bytes_t image_join(input logic udp, input logic rtp, input logic ipv6,
                                              input image_static_t fields,
                                              input image_bytes_t tail);
    return image_static(udp, rtp, ipv6, fields) |
        (tail << (8 * image_static_length(udp, rtp, ipv6)));
  endfunction

endpackage
