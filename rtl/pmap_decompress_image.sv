module pmap_decompress_image
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_format_pkg::*;
  import pmap_decompress_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            pipe_en,
    // the image reads the packet's validity, mode and bank, and the IR's embedded headers
    /* verilator lint_off UNUSEDSIGNAL */
    input  pkt_ctrl_t                       class_lookup_ctrl_s15,
    input  phv_t                            class_lookup_phv_s15,
    input  decomp_fields_t                  decomp_ctx_fields_s15,
    /* verilator lint_on UNUSEDSIGNAL */
    output crc_request_t                    decompress_crc_ir_request_s16,
    // the result's valid bit is the checker's
    /* verilator lint_off UNUSEDSIGNAL */
    input  crc_result_t                     crc_decompress_ir_result_s19,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            decomp_lookup_ir_fail_s19,
    input  logic                            lookup_decomp_bank_s20,
    // only the context and key word of the result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pmap_lookup_pkg::lookup_result_t lookup_decomp_result_s20,
    /* verilator lint_on UNUSEDSIGNAL */
    output crc_request_t                    decompress_crc_base_request_s21
);

  localparam int unsigned SEQUENCE_BYTES = 6;
  localparam int unsigned TS_BYTES = 4;
  localparam int unsigned MODE_BYTES = 1;
  localparam int unsigned DYNAMIC_BYTES = 10;
  localparam int unsigned TRAILER_FIXED_BYTES = SEQUENCE_BYTES + CHECKSUM_FIELD_BYTES + DYNAMIC_BYTES;
  localparam int unsigned TRAILER_BYTES = TRAILER_FIXED_BYTES + TS_BYTES + LENGTH_FIELD_BYTES +
      MODE_BYTES;
  localparam int unsigned TRAILER_LENGTH_W = $clog2(TRAILER_BYTES + 1);
  localparam int unsigned BASE_DELAY_STAGES = 5;
  localparam int unsigned CHECK_DELAY_STAGES = 3;
  localparam int unsigned FLAG_DF_BIT = 0;
  localparam int unsigned FLAG_CHECKSUM_BIT = 1;
  localparam int unsigned FLAG_PADDING_BIT = 2;

  typedef logic [TRAILER_BYTES-1:0][7:0] trailer_bytes_t;
  typedef logic [CRC_LENGTH_W-1:0] image_length_t;
  typedef logic [TRAILER_LENGTH_W-1:0] trailer_length_t;

  // the image after the static fields and the marker
  typedef struct packed {
    logic [SN_W-1:0] sn;
    logic [15:0]     dts;
    logic [15:0]     did;
    logic            carries_ts;
    logic [TS_W-1:0] ts_scaled;
    logic            carries_length;
    logic [15:0]     ip_length;
    logic            carries_mode;
    logic [7:0]      mode_tag;
    logic [15:0]     udp_checksum;
    logic [31:0]     residue;
    logic [15:0]     stride;
    logic [6:0]      payload_type;
    logic [7:0]      tos;
    logic [7:0]      ttl;
    logic [7:0]      flags;
  } trailer_fields_t;

  typedef struct packed {
    trailer_bytes_t  bytes;
    trailer_length_t length;
  } trailer_t;

  // packet part of a base request, carried to the lookup result
  typedef struct packed {
    decomp_crc_index_e crc_index;
    logic              marker;
    trailer_t          trailer;
  } base_part_t;

  // expected CRC of an IR, carried to the lane's result
  typedef struct packed {
    crc_value_t expected;
    crc_value_t mask;
  } ir_check_t;

  function automatic logic udp_kind(input decomp_kind_e kind);
    return (kind == KIND_UDP) || (kind == KIND_RTP);
  endfunction

  function automatic trailer_t trailer_image(input trailer_fields_t fields);
    trailer_t    trailer;
    int unsigned at;
    trailer.bytes = '0;
    {trailer.bytes[0], trailer.bytes[1]} = fields.sn;
    {trailer.bytes[2], trailer.bytes[3]} = fields.dts;
    {trailer.bytes[4], trailer.bytes[5]} = fields.did;
    at = SEQUENCE_BYTES;
    if (fields.carries_ts) begin
      {trailer.bytes[at], trailer.bytes[at+1], trailer.bytes[at+2], trailer.bytes[at+3]} =
          fields.ts_scaled;
      at += TS_BYTES;
    end
    if (fields.carries_length) begin
      {trailer.bytes[at], trailer.bytes[at+1]} = fields.ip_length;
      at += LENGTH_FIELD_BYTES;
    end
    if (fields.carries_mode) begin
      trailer.bytes[at] = fields.mode_tag;
      at += MODE_BYTES;
    end
    {trailer.bytes[at], trailer.bytes[at+1]} = fields.udp_checksum;
    {trailer.bytes[at+2], trailer.bytes[at+3], trailer.bytes[at+4], trailer.bytes[at+5]} =
        fields.residue;
    {trailer.bytes[at+6], trailer.bytes[at+7]} = fields.stride;
    trailer.bytes[at+8] = {1'b0, fields.payload_type};
    trailer.bytes[at+9] = fields.tos;
    trailer.bytes[at+10] = fields.ttl;
    trailer.bytes[at+11] = fields.flags;
    trailer.length = TRAILER_LENGTH_W'(at + CHECKSUM_FIELD_BYTES + DYNAMIC_BYTES);
    return trailer;
  endfunction

  // an invalid kind is laid out as IP-only and keeps its own kind byte
  function automatic image_bytes_t whole_image(input decomp_static_t fields, input logic marker,
                                               input trailer_bytes_t trailer);
    image_static_t image_fields;
    image_bytes_t  tail;
    image_bytes_t  image;
    image_fields            = '0;
    image_fields.kind       = fields.kind;
    image_fields.ipv6       = fields.ipv6;
    image_fields.protocol   = fields.protocol;
    image_fields.src_addr   = fields.src_addr;
    image_fields.dst_addr   = fields.dst_addr;
    image_fields.flow_label = fields.flow_label;
    image_fields.src_port   = fields.src_port;
    image_fields.dst_port   = fields.dst_port;
    image_fields.ssrc       = fields.ssrc;
    image_fields.marker     = marker;
    tail                    = image_bytes_t'(trailer);
    if (fields.kind == KIND_RTP) begin
      image = fields.ipv6 ? image_join(1'b1, 1'b1, 1'b1, image_fields, tail) :
          image_join(1'b1, 1'b1, 1'b0, image_fields, tail);
    end else if (fields.kind == KIND_UDP) begin
      image = fields.ipv6 ? image_join(1'b1, 1'b0, 1'b1, image_fields, tail) :
          image_join(1'b1, 1'b0, 1'b0, image_fields, tail);
    end else begin
      image = fields.ipv6 ? image_join(1'b0, 1'b0, 1'b1, image_fields, tail) :
          image_join(1'b0, 1'b0, 1'b0, image_fields, tail);
    end
    return image;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic image_length_t whole_length(input decomp_static_t fields,
                                                 input trailer_length_t trailer_length);
    return image_length_t'(image_static_length(udp_kind(fields.kind), fields.kind == KIND_RTP,
                                               fields.ipv6)) + image_length_t'(trailer_length);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic crc_value_t crc_mask(input decomp_crc_index_e index);
    case (index)
      CRC_INDEX_3:  return crc_value_t'(32'h0000_0007);
      CRC_INDEX_7:  return crc_value_t'(32'h0000_007F);
      CRC_INDEX_8:  return crc_value_t'(32'h0000_00FF);
      CRC_INDEX_32: return crc_value_t'(32'hFFFF_FFFF);
      default:      return crc_value_t'(32'hFFFF_FFFF);
    endcase
  endfunction

  // s15: which packets ask, and the packet part of their images
  logic            decomp_packet_s15;
  logic            ir_s15;
  logic            base_s15;
  logic            rtp_s15;
  trailer_fields_t trailer_fields_s15;
  trailer_t        trailer_s15;
  decomp_static_t  ir_static_s15;
  image_bytes_t    ir_image_s15;
  image_length_t   ir_length_s15;
  ir_check_t       ir_check_s15;
  base_part_t      base_part_s15;

  assign decomp_packet_s15 = class_lookup_ctrl_s15.valid &&
      (class_lookup_ctrl_s15.maint_op == MAINT_NONE) && !class_lookup_ctrl_s15.drop &&
      (class_lookup_ctrl_s15.mode == MODE_DECOMPRESS) && decomp_ctx_fields_s15.valid &&
      !decomp_ctx_fields_s15.format_error;
  assign ir_s15 = decomp_packet_s15 && (decomp_ctx_fields_s15.packet_type == PACKET_IR);
  assign base_s15 = decomp_packet_s15 &&
      ((decomp_ctx_fields_s15.packet_type == PACKET_IR_DYN) ||
       (decomp_ctx_fields_s15.packet_type == PACKET_COMPRESSED));
  assign rtp_s15 = decomp_ctx_fields_s15.dynamic.kind == KIND_RTP;

  // A compressed packet leaves the sequence fields, the checksum and the tail at zero,
  // because the engine adds them from its candidates and the context state.
  always_comb begin
    trailer_fields_s15 = '0;
    if (decomp_ctx_fields_s15.packet_type == PACKET_COMPRESSED) begin
      trailer_fields_s15.carries_ts = decomp_ctx_fields_s15.carries_ts;
      trailer_fields_s15.carries_length = decomp_ctx_fields_s15.carries_length;
      if (decomp_ctx_fields_s15.carries_length) begin
        trailer_fields_s15.ip_length = decomp_ctx_fields_s15.ip_length;
      end
    end else begin
      trailer_fields_s15.sn = decomp_ctx_fields_s15.sn;
      trailer_fields_s15.dts = decomp_ctx_fields_s15.dynamic.dts;
      trailer_fields_s15.did = decomp_ctx_fields_s15.dynamic.did;
      trailer_fields_s15.carries_ts = 1'b1;
      trailer_fields_s15.ts_scaled = decomp_ctx_fields_s15.ts_scaled;
      trailer_fields_s15.carries_length = 1'b1;
      trailer_fields_s15.ip_length = decomp_ctx_fields_s15.ip_length;
      trailer_fields_s15.carries_mode = 1'b1;
      trailer_fields_s15.mode_tag =
          mode_byte(decomp_ctx_fields_s15.dynamic.mode, decomp_ctx_fields_s15.dynamic.incarnation);
      if (udp_kind(
              decomp_ctx_fields_s15.dynamic.kind
          ) && decomp_ctx_fields_s15.dynamic.checksum_present) begin
        trailer_fields_s15.udp_checksum = decomp_ctx_fields_s15.udp_checksum;
      end
      if (rtp_s15) begin
        trailer_fields_s15.residue = decomp_ctx_fields_s15.dynamic.residue;
        trailer_fields_s15.stride = decomp_ctx_fields_s15.dynamic.stride;
        trailer_fields_s15.payload_type = decomp_ctx_fields_s15.dynamic.payload_type;
      end
      trailer_fields_s15.tos = decomp_ctx_fields_s15.dynamic.tos;
      trailer_fields_s15.ttl = decomp_ctx_fields_s15.dynamic.ttl;
      trailer_fields_s15.flags[FLAG_DF_BIT] = decomp_ctx_fields_s15.dynamic.df;
      trailer_fields_s15.flags[FLAG_CHECKSUM_BIT] = decomp_ctx_fields_s15.dynamic.checksum_present;
      trailer_fields_s15.flags[FLAG_PADDING_BIT] = decomp_ctx_fields_s15.dynamic.padding;
    end
  end

  assign trailer_s15 = trailer_image(trailer_fields_s15);

  // IR static fields from its embedded headers
  always_comb begin
    ir_static_s15 = '0;
    ir_static_s15.kind = decomp_ctx_fields_s15.dynamic.kind;
    ir_static_s15.ipv6 = decomp_ctx_fields_s15.dynamic.ipv6;
    ir_static_s15.protocol = class_lookup_phv_s15.ip.protocol;
    ir_static_s15.src_addr = class_lookup_phv_s15.ip.src_addr;
    ir_static_s15.dst_addr = class_lookup_phv_s15.ip.dst_addr;
    ir_static_s15.flow_label = class_lookup_phv_s15.ip.flow_label;
    ir_static_s15.src_port = class_lookup_phv_s15.udp.src_port;
    ir_static_s15.dst_port = class_lookup_phv_s15.udp.dst_port;
    ir_static_s15.ssrc = class_lookup_phv_s15.rtp.ssrc;
  end

  assign ir_image_s15 = whole_image(ir_static_s15, decomp_ctx_fields_s15.marker, trailer_s15.bytes);
  assign ir_length_s15 = whole_length(ir_static_s15, trailer_s15.length);
  assign ir_check_s15.mask = crc_mask(decomp_ctx_fields_s15.crc_index);
  assign ir_check_s15.expected = decomp_ctx_fields_s15.crc & ir_check_s15.mask;

  assign base_part_s15.crc_index = decomp_ctx_fields_s15.crc_index;
  assign base_part_s15.marker = decomp_ctx_fields_s15.marker;
  assign base_part_s15.trailer = trailer_s15;

  // s16: IR request
  logic          ir_valid_s16;
  logic          ir_bank_s16;
  crc_select_e   ir_select_s16;
  image_length_t ir_length_s16;
  image_bytes_t  ir_image_s16;
  ir_check_t     ir_check_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_valid_s16 <= 1'b0;
    end else if (pipe_en) begin
      ir_valid_s16 <= ir_s15;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      ir_bank_s16   <= class_lookup_ctrl_s15.bank;
      ir_select_s16 <= crc_select_e'(decomp_ctx_fields_s15.crc_index);
      ir_length_s16 <= ir_length_s15;
      ir_image_s16  <= ir_image_s15;
      ir_check_s16  <= ir_check_s15;
    end
  end

  assign decompress_crc_ir_request_s16.valid  = ir_valid_s16;
  assign decompress_crc_ir_request_s16.bank   = ir_bank_s16;
  assign decompress_crc_ir_request_s16.select = ir_select_s16;
  assign decompress_crc_ir_request_s16.length = ir_length_s16;
  assign decompress_crc_ir_request_s16.image  = CRC_IMAGE_W'(ir_image_s16);

  // s19: IR verdict against the lane's registered result
  logic      ir_s19;
  ir_check_t ir_check_s19;

  pmap_pipe_delay #(
      .STAGES(CHECK_DELAY_STAGES),
      .WIDTH ($bits(ir_check_t))
  ) u_check_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (ir_valid_s16),
      .in_data  (ir_check_s16),
      .out_valid(ir_s19),
      .out_data (ir_check_s19)
  );

  assign decomp_lookup_ir_fail_s19 = ir_s19 &&
      (((crc_decompress_ir_result_s19.value ^ ir_check_s19.expected) & ir_check_s19.mask) != '0);

  // s20: base image from the key word of the context
  logic           base_candidate_s20;
  base_part_t     base_part_s20;
  logic           base_s20;
  decomp_static_t key_static_s20;
  image_bytes_t   base_image_s20;
  image_length_t  base_length_s20;

  pmap_pipe_delay #(
      .STAGES(BASE_DELAY_STAGES),
      .WIDTH ($bits(base_part_t))
  ) u_base_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (base_s15),
      .in_data  (base_part_s15),
      .out_valid(base_candidate_s20),
      .out_data (base_part_s20)
  );

  assign base_s20 = base_candidate_s20 && lookup_decomp_result_s20.ctx_valid;
  assign key_static_s20 = static_fields(lookup_decomp_result_s20.key);
  assign base_image_s20 = whole_image(
      key_static_s20, base_part_s20.marker, base_part_s20.trailer.bytes
  );
  assign base_length_s20 = whole_length(key_static_s20, base_part_s20.trailer.length);

  // s21: base request
  logic          base_valid_s21;
  logic          base_bank_s21;
  crc_select_e   base_select_s21;
  image_length_t base_length_s21;
  image_bytes_t  base_image_s21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid_s21 <= 1'b0;
    end else if (pipe_en) begin
      base_valid_s21 <= base_s20;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      base_bank_s21   <= lookup_decomp_bank_s20;
      base_select_s21 <= crc_select_e'(base_part_s20.crc_index);
      base_length_s21 <= base_length_s20;
      base_image_s21  <= base_image_s20;
    end
  end

  assign decompress_crc_base_request_s21.valid  = base_valid_s21;
  assign decompress_crc_base_request_s21.bank   = base_bank_s21;
  assign decompress_crc_base_request_s21.select = base_select_s21;
  assign decompress_crc_base_request_s21.length = base_length_s21;
  assign decompress_crc_base_request_s21.image  = CRC_IMAGE_W'(base_image_s21);

endmodule
