module pmap_compress_pack
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_format_pkg::*;
  import pmap_compress_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                pipe_en,
    input  format_raw_t      [1:0][FORMATS-1:0] ctrl_format_table,
    input  pkt_ctrl_t                           ctx_compress_ctrl_s25,
    input  phv_t                                ctx_compress_phv_s25,
    input  ctx_comp_result_t                    ctx_compress_result_s25,
    input  comp_side_t                          prepare_pack_side_s25,
    output crc_request_t                        compress_crc_out_request_s26,
    input  crc_result_t                         crc_compress_out_result_s29,
    output pkt_ctrl_t                           compress_action_ctrl_s34,
    output phv_t                                compress_action_phv_s34,
    output edit_t                               compress_action_edit_s34
);

  localparam int unsigned FIRST_STAGE = 25;
  localparam int unsigned LAST_STAGE = 34;
  localparam int unsigned WORK_STAGES = 5;
  localparam int unsigned PAD_STAGES = LAST_STAGE - FIRST_STAGE - WORK_STAGES;
  localparam int unsigned FIELD_BYTES_W = 4;
  localparam int unsigned FIELD_SHIFT = HEADER_BITS - FIELD_BITS - 8 * COMMON_BYTES;

  // what travels with a packet through the work stages
  typedef struct packed {
    pkt_ctrl_t                   ctrl;
    phv_t                        phv;
    comp_side_t                  side;
    logic                        encode;
    logic                        profile_pass;
    comp_type_e                  packet_type;
    logic [FORMAT_W-1:0]         format_sent;
    crc_select_e                 crc_select;
    logic [K_SN_W-1:0]           k_sn;
    logic [K_TS_W-1:0]           k_ts;
    logic                        carries_ip_id;
    logic                        carries_length;
    logic                        carries_marker;
    logic [SN_W-1:0]             sn;
    fb_mode_e                    mode;
    logic [FB_INCARNATION_W-1:0] incarnation;
  } slot_t;

  // the longest image is an IPv6 UDP-RTP IR or IR-DYN
  if (image_static_length(1'b1, 1'b1, 1'b1) + TAIL_BYTES > CRC_IMAGE_BYTES) begin : g_image_fits
    $fatal(1, "pmap_compress_pack: CRC image longer than the lane");
  end

  // s26: packet type, format entry and the CRC image
  pkt_ctrl_t              ctrl;
  phv_t                   phv;
  // the loop's state is for the checker, the interval offsets are the loop's
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_comp_result_t       result;
  format_entry_t          entry;
  /* verilator lint_on UNUSEDSIGNAL */
  comp_side_t             side;
  logic                   packet;
  slot_t                  slot;
  image_static_t          static_fields;
  image_tail_t            tail_fields;
  tail_bytes_t            tail;
  image_bytes_t           image;
  logic             [6:0] image_length;

  assign ctrl = ctx_compress_ctrl_s25;
  assign phv = ctx_compress_phv_s25;
  assign result = ctx_compress_result_s25;
  assign side = prepare_pack_side_s25;
  assign entry = format_fields(ctrl_format_table[ctrl.bank][result.format]);
  assign packet = ctrl.valid && (ctrl.maint_op == MAINT_NONE) && !ctrl.drop &&
      (ctrl.mode == MODE_COMPRESS);

  always_comb begin
    logic rtp;
    rtp = side.prep.kind == COMP_KIND_RTP;

    slot = '0;
    slot.ctrl = ctrl;
    slot.phv = phv;
    slot.side = side;
    slot.profile_pass = packet && !side.fit;
    slot.encode = packet && side.fit && ctrl.ctx_valid && result.valid;
    slot.packet_type = result.packet_type;
    slot.sn = result.sn;
    slot.mode = result.mode;
    slot.incarnation = result.incarnation;

    tail_fields = '0;
    tail_fields.sn = result.sn;
    tail_fields.dts = side.prep.dts;
    tail_fields.did = result.did;
    tail_fields.ts_scaled = rtp ? side.prep.ts_scaled : '0;
    tail_fields.ip_length = phv.ip.length;
    tail_fields.mode = result.mode;
    tail_fields.incarnation = result.incarnation;
    tail_fields.dynamic = side.prep.dynamic;
    if (side.prep.dynamic.checksum_present) begin
      tail_fields.udp_checksum = phv.udp.checksum;
    end
    if (rtp) begin
      tail_fields.residue = side.prep.residue;
      tail_fields.stride  = side.stride;
    end else begin
      tail_fields.dynamic.payload_type = '0;
    end

    case (result.packet_type)
      COMP_TYPE_IR: begin
        slot.format_sent = side.ir_format;
        slot.crc_select = side.ir_crc;
        tail_fields.carries_ts = 1'b1;
        tail_fields.carries_length = 1'b1;
        tail_fields.carries_mode = 1'b1;
      end
      COMP_TYPE_IR_DYN: begin
        slot.format_sent = side.ir_dyn_format;
        slot.crc_select = side.ir_dyn_crc;
        tail_fields.carries_ts = 1'b1;
        tail_fields.carries_length = 1'b1;
        tail_fields.carries_mode = 1'b1;
      end
      COMP_TYPE_COMPRESSED, COMP_TYPE_UNUSED: begin
        slot.format_sent = result.format;
        slot.crc_select = entry.crc_select;
        slot.k_sn = entry.k_sn;
        slot.k_ts = entry.k_ts;
        slot.carries_ip_id = entry.carries_ip_id;
        slot.carries_length = entry.carries_length;
        slot.carries_marker = entry.carries_marker;
        tail_fields.carries_ts = entry.k_ts != '0;
        tail_fields.carries_length = entry.carries_length;
      end
      default: begin
      end
    endcase

    static_fields = '0;
    static_fields.kind = side.prep.kind;
    static_fields.ipv6 = side.prep.ipv6;
    static_fields.protocol = phv.ip.protocol;
    static_fields.src_addr = phv.ip.src_addr;
    static_fields.dst_addr = phv.ip.dst_addr;
    static_fields.flow_label = phv.ip.flow_label;
    static_fields.src_port = phv.udp.src_port;
    static_fields.dst_port = phv.udp.dst_port;
    static_fields.ssrc = phv.rtp.ssrc;
    static_fields.marker = side.prep.marker;

    // the sequence part follows the static part, whose length depends on the kind only
    tail = image_tail(tail_fields);
    case (side.prep.kind)
      COMP_KIND_IP: begin
        if (side.prep.ipv6) begin
          image = image_join(1'b0, 1'b0, 1'b1, static_fields, image_bytes_t'(tail));
          image_length = 7'(image_static_length(1'b0, 1'b0, 1'b1));
        end else begin
          image = image_join(1'b0, 1'b0, 1'b0, static_fields, image_bytes_t'(tail));
          image_length = 7'(image_static_length(1'b0, 1'b0, 1'b0));
        end
      end
      COMP_KIND_UDP: begin
        if (side.prep.ipv6) begin
          image = image_join(1'b1, 1'b0, 1'b1, static_fields, image_bytes_t'(tail));
          image_length = 7'(image_static_length(1'b1, 1'b0, 1'b1));
        end else begin
          image = image_join(1'b1, 1'b0, 1'b0, static_fields, image_bytes_t'(tail));
          image_length = 7'(image_static_length(1'b1, 1'b0, 1'b0));
        end
      end
      COMP_KIND_RTP, COMP_KIND_INVALID: begin
        if (side.prep.ipv6) begin
          image = image_join(1'b1, 1'b1, 1'b1, static_fields, image_bytes_t'(tail));
          image_length = 7'(image_static_length(1'b1, 1'b1, 1'b1));
        end else begin
          image = image_join(1'b1, 1'b1, 1'b0, static_fields, image_bytes_t'(tail));
          image_length = 7'(image_static_length(1'b1, 1'b1, 1'b0));
        end
      end
      default: begin
        image = '0;
        image_length = '0;
      end
    endcase
    image_length = image_length + 7'(image_tail_length(tail_fields));
  end

  logic                            valid_s26;
  slot_t                           slot_s26;

  logic                            request_valid_s26;
  logic                            request_bank_s26;
  crc_select_e                     request_select_s26;
  logic         [CRC_LENGTH_W-1:0] request_length_s26;
  image_bytes_t                    request_image_s26;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s26 <= 1'b0;
      request_valid_s26 <= 1'b0;
    end else if (pipe_en) begin
      valid_s26 <= ctrl.valid;
      request_valid_s26 <= slot.encode;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s26 <= slot;
      request_bank_s26 <= ctrl.bank;
      request_select_s26 <= slot.crc_select;
      request_length_s26 <= image_length;
      request_image_s26 <= image;
    end
  end

  assign compress_crc_out_request_s26.valid  = request_valid_s26;
  assign compress_crc_out_request_s26.bank   = request_bank_s26;
  assign compress_crc_out_request_s26.select = request_select_s26;
  assign compress_crc_out_request_s26.length = request_length_s26;
  assign compress_crc_out_request_s26.image  = CRC_IMAGE_W'(request_image_s26);

  // s27: bit field of a compressed format, header length and the CRC place
  field_bits_t                      sn_part;
  field_bits_t                      ts_part;
  field_bits_t                      ip_id_part;
  logic        [ FIELD_COUNT_W-1:0] crc_offset;
  logic        [               5:0] crc_width;
  logic        [ FIELD_BYTES_W-1:0] field_bytes;
  logic        [ COMP_LENGTH_W-1:0] comp_length;
  logic        [HEADER_SHIFT_W-1:0] crc_shift;

  always_comb begin
    logic [FIELD_COUNT_W-1:0] sn_end;
    logic [FIELD_COUNT_W-1:0] ts_end;
    logic [COMP_LENGTH_W-1:0] checksum_bytes;
    logic [HEADER_SHIFT_W-1:0] crc_end;
    logic [31:0] sn_masked;
    logic [31:0] ts_masked;

    sn_end = FIELD_COUNT_W'(slot_s26.k_sn);
    ts_end = sn_end + FIELD_COUNT_W'(slot_s26.k_ts);
    crc_offset = ts_end + (slot_s26.carries_ip_id ? FIELD_COUNT_W'(IP_ID_BITS) : '0);
    crc_width = crc_bits(slot_s26.crc_select);

    sn_masked = 32'(slot_s26.sn) & low_mask(K_TS_W'(slot_s26.k_sn));
    ts_masked = slot_s26.side.prep.ts_scaled & low_mask(slot_s26.k_ts);
    sn_part = field_bits_t'(sn_masked) << (FIELD_COUNT_W'(FIELD_BITS) - sn_end);
    ts_part = field_bits_t'(ts_masked) << (FIELD_COUNT_W'(FIELD_BITS) - ts_end);
    ip_id_part = slot_s26.carries_ip_id ?
        field_bits_t'(slot_s26.side.prep.ip_id) << (FIELD_COUNT_W'(FIELD_BITS) - crc_offset) : '0;

    field_bytes = FIELD_BYTES_W'((crc_offset + FIELD_COUNT_W'(crc_width) + 7'd7) >> 3);
    checksum_bytes = slot_s26.side.prep.dynamic.checksum_present ?
        COMP_LENGTH_W'(CHECKSUM_FIELD_BYTES) : '0;

    case (slot_s26.packet_type)
      COMP_TYPE_IR: begin
        comp_length = COMP_LENGTH_W'(IR_PREFIX_BYTES);
        crc_end = HEADER_SHIFT_W'(8 * IR_CRC_END_BYTE);
      end
      COMP_TYPE_IR_DYN: begin
        comp_length = COMP_LENGTH_W'(DYN_FIXED_BYTES) + checksum_bytes +
            COMP_LENGTH_W'(crc_width >> 3);
        crc_end = HEADER_SHIFT_W'(8 * DYN_FIXED_BYTES) + HEADER_SHIFT_W'({checksum_bytes, 3'd0}) +
            HEADER_SHIFT_W'(crc_width);
      end
      COMP_TYPE_COMPRESSED, COMP_TYPE_UNUSED: begin
        comp_length = COMP_LENGTH_W'(COMMON_BYTES) + COMP_LENGTH_W'(field_bytes) +
            (slot_s26.carries_length ? COMP_LENGTH_W'(LENGTH_FIELD_BYTES) : '0) + checksum_bytes;
        crc_end = HEADER_SHIFT_W'(8 * COMMON_BYTES) + HEADER_SHIFT_W'(crc_offset) +
            HEADER_SHIFT_W'(crc_width);
      end
      default: begin
        comp_length = '0;
        crc_end = '0;
      end
    endcase
    crc_shift = HEADER_SHIFT_W'(HEADER_BITS) - crc_end;
  end

  logic                             valid_s27;
  slot_t                            slot_s27;
  field_bits_t                      field_s27;
  logic        [ FIELD_BYTES_W-1:0] field_bytes_s27;
  logic        [ COMP_LENGTH_W-1:0] comp_length_s27;
  logic        [HEADER_SHIFT_W-1:0] crc_shift_s27;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s27 <= 1'b0;
    end else if (pipe_en) begin
      valid_s27 <= valid_s26;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s27        <= slot_s26;
      field_s27       <= sn_part | ts_part | ip_id_part;
      field_bytes_s27 <= field_bytes;
      comp_length_s27 <= comp_length;
      crc_shift_s27   <= crc_shift;
    end
  end

  // s28: header bytes without the CRC, and the growth check
  header_bits_t header;
  logic         growth_fail;

  always_comb begin
    // the header reads the packet's dynamic fields; the loop's inputs are done with
    /* verilator lint_off UNUSEDSIGNAL */
    comp_side_t        slot_side;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [7:0] type_byte;
    logic        [7:0] dynamic_byte;
    logic        [1:0] type_flags;
    int unsigned       length_at;
    int unsigned       checksum_at;

    slot_side   = slot_s27.side;
    length_at   = 0;
    checksum_at = 0;
    // an IR has no marker bit and sends the mode in byte 2 bits 5:4
    case (slot_s27.packet_type)
      COMP_TYPE_IR: type_flags = slot_s27.mode;
      COMP_TYPE_IR_DYN: type_flags = {slot_side.prep.marker, 1'b0};
      COMP_TYPE_COMPRESSED, COMP_TYPE_UNUSED:
      type_flags = {slot_s27.carries_marker && slot_side.prep.marker, 1'b0};
      default: type_flags = 2'd0;
    endcase
    type_byte = {slot_s27.packet_type, type_flags, slot_s27.format_sent};
    dynamic_byte = {
      slot_side.prep.kind,
      slot_side.prep.ipv6,
      slot_side.prep.dynamic.checksum_present,
      slot_side.prep.dynamic.padding,
      slot_side.prep.dynamic.df,
      2'd0
    };

    header = header_byte(0, {1'b1, slot_s27.ctrl.ctx_id[CTX_ID_W-1:8]}) |
        header_byte(1, slot_s27.ctrl.ctx_id[7:0]) | header_byte(2, type_byte);

    case (slot_s27.packet_type)
      COMP_TYPE_IR: begin
        header |= header_byte(
            3, {slot_side.prep.kind, slot_side.prep.ipv6, 1'b0, slot_s27.incarnation}
        );
        header |= header_byte(IR_SN_BYTE, slot_s27.sn[15:8]);
        header |= header_byte(IR_SN_BYTE + 1, slot_s27.sn[7:0]);
        header |= header_byte(IR_STRIDE_BYTE, slot_side.stride[15:8]);
        header |= header_byte(IR_STRIDE_BYTE + 1, slot_side.stride[7:0]);
        for (int unsigned index = 0; index < 4; index++) begin
          header |= header_byte(IR_TS_BYTE + index, slot_side.prep.ts_scaled[8*(3-index)+:8]);
        end
      end
      COMP_TYPE_IR_DYN: begin
        header |= header_byte(3, dynamic_byte);
        header |= header_byte(DYN_TOS_BYTE, slot_side.prep.dynamic.tos);
        header |= header_byte(DYN_TTL_BYTE, slot_side.prep.dynamic.ttl);
        header |= header_byte(DYN_PT_BYTE, {1'b0, slot_side.prep.dynamic.payload_type});
        header |= header_byte(DYN_MODE_BYTE, mode_byte(slot_s27.mode, slot_s27.incarnation));
        header |= header_byte(DYN_SN_BYTE, slot_s27.sn[15:8]);
        header |= header_byte(DYN_SN_BYTE + 1, slot_s27.sn[7:0]);
        header |= header_byte(DYN_IP_ID_BYTE, slot_side.prep.ip_id[15:8]);
        header |= header_byte(DYN_IP_ID_BYTE + 1, slot_side.prep.ip_id[7:0]);
        header |= header_byte(DYN_STRIDE_BYTE, slot_side.stride[15:8]);
        header |= header_byte(DYN_STRIDE_BYTE + 1, slot_side.stride[7:0]);
        header |= header_byte(DYN_RESIDUE_BYTE + 2, slot_side.prep.residue[15:8]);
        header |= header_byte(DYN_RESIDUE_BYTE + 3, slot_side.prep.residue[7:0]);
        header |= header_byte(DYN_LENGTH_BYTE, slot_s27.phv.ip.length[15:8]);
        header |= header_byte(DYN_LENGTH_BYTE + 1, slot_s27.phv.ip.length[7:0]);
        for (int unsigned index = 0; index < 4; index++) begin
          header |= header_byte(DYN_TS_BYTE + index, slot_side.prep.ts_scaled[8*(3-index)+:8]);
        end
        if (slot_side.prep.dynamic.checksum_present) begin
          header |= header_byte(DYN_CHECKSUM_BYTE, slot_s27.phv.udp.checksum[15:8]);
          header |= header_byte(DYN_CHECKSUM_BYTE + 1, slot_s27.phv.udp.checksum[7:0]);
        end
      end
      COMP_TYPE_COMPRESSED, COMP_TYPE_UNUSED: begin
        header |= header_bits_t'(field_s27) << FIELD_SHIFT;
        length_at   = COMMON_BYTES + 32'(field_bytes_s27);
        checksum_at = length_at + (slot_s27.carries_length ? LENGTH_FIELD_BYTES : 0);
        for (int unsigned index = COMMON_BYTES; index < COMP_HDR_BYTES - 1; index++) begin
          if (slot_s27.carries_length && (index == length_at)) begin
            header |= header_byte(index, slot_s27.phv.ip.length[15:8]);
            header |= header_byte(index + 1, slot_s27.phv.ip.length[7:0]);
          end
          if (slot_side.prep.dynamic.checksum_present && (index == checksum_at)) begin
            header |= header_byte(index, slot_s27.phv.udp.checksum[15:8]);
            header |= header_byte(index + 1, slot_s27.phv.udp.checksum[7:0]);
          end
        end
      end
      default: begin
      end
    endcase

    if (slot_s27.packet_type == COMP_TYPE_IR) begin
      growth_fail = slot_side.length_known && (slot_side.room_insert < room_t'(comp_length_s27));
    end else begin
      growth_fail = slot_side.length_known && (slot_side.room_replace < room_t'(comp_length_s27));
    end
  end

  logic                              valid_s28;
  slot_t                             slot_s28;
  header_bits_t                      header_s28;
  logic                              growth_fail_s28;
  logic         [ COMP_LENGTH_W-1:0] comp_length_s28;
  logic         [HEADER_SHIFT_W-1:0] crc_shift_s28;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s28 <= 1'b0;
    end else if (pipe_en) begin
      valid_s28 <= valid_s27;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s28        <= slot_s27;
      header_s28      <= header;
      growth_fail_s28 <= growth_fail;
      comp_length_s28 <= comp_length_s27;
      crc_shift_s28   <= crc_shift_s27;
    end
  end

  // s29: waits for the CRC lane; the bit-field fields of the slot were used at s27
  logic                              valid_s29;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                             slot_s29;
  /* verilator lint_on UNUSEDSIGNAL */
  header_bits_t                      header_s29;
  logic                              growth_fail_s29;
  logic         [ COMP_LENGTH_W-1:0] comp_length_s29;
  logic         [HEADER_SHIFT_W-1:0] crc_shift_s29;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s29 <= 1'b0;
    end else if (pipe_en) begin
      valid_s29 <= valid_s28;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s29        <= slot_s28;
      header_s29      <= header_s28;
      growth_fail_s29 <= growth_fail_s28;
      comp_length_s29 <= comp_length_s28;
      crc_shift_s29   <= crc_shift_s28;
    end
  end

  // s30: CRC in place, then the control, header vector and edit
  header_bits_t crc_part;
  header_bits_t header_final;
  pkt_ctrl_t    ctrl_out;
  phv_t         phv_out;
  edit_t        edit_out;

  assign crc_part = crc_compress_out_result_s29.valid ?
      header_bits_t'(crc_compress_out_result_s29.value) << crc_shift_s29 : '0;
  assign header_final = header_s29 | crc_part;

  always_comb begin
    ctrl_out = slot_s29.ctrl;
    phv_out = slot_s29.phv;
    edit_out = '0;
    edit_out.kind = EDIT_KEEP;

    if (slot_s29.profile_pass) begin
      ctrl_out.mode = MODE_PASS;
      ctrl_out.reason = slot_s29.side.extension ? REASON_PASS_EXTENSION : REASON_PASS_PROFILE;
      ctrl_out.drop = 1'b0;
      ctrl_out.format = '0;
      ctrl_out.ctx_valid = 1'b0;
      ctrl_out.ctx_id = '0;
      ctrl_out.crc_outcome = CRC_NOT_CHECKED;
    end else if (slot_s29.encode && growth_fail_s29) begin
      ctrl_out.mode = MODE_PASS;
      ctrl_out.reason = REASON_PASS_GROWTH;
      ctrl_out.format = '0;
      ctrl_out.crc_outcome = CRC_NOT_CHECKED;
    end else if (slot_s29.encode) begin
      ctrl_out.reason = REASON_NONE;
      ctrl_out.format = slot_s29.format_sent;
      ctrl_out.crc_outcome = CRC_NOT_CHECKED;
      // an IR is inserted in front of the original headers, the others replace the region
      phv_out.header_length = slot_s29.phv.ip_offset;
      if (slot_s29.packet_type != COMP_TYPE_IR) begin
        phv_out.header_length = slot_s29.phv.ip_offset + hdr_offset_t'(slot_s29.side.region_bytes);
      end
      edit_out.kind = EDIT_COMPRESSED;
      edit_out.comp_length = comp_length_s29;
      for (int unsigned index = 0; index < COMP_HDR_BYTES; index++) begin
        edit_out.comp_bytes[8*index+:8] = header_final[HEADER_BITS-1-8*index-:8];
      end
    end
  end

  logic      valid_s30;
  pkt_ctrl_t ctrl_s30;
  phv_t      phv_s30;
  edit_t     edit_s30;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s30 <= 1'b0;
    end else if (pipe_en) begin
      valid_s30 <= valid_s29;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      ctrl_s30 <= ctrl_out;
      phv_s30  <= phv_out;
      edit_s30 <= edit_out;
    end
  end

  // s31 to s34: pad to the fixed stage count
  logic      valid_s34;
  pkt_ctrl_t ctrl_s34;

  pmap_pipe_delay #(
      .STAGES(PAD_STAGES),
      .WIDTH ($bits(pkt_ctrl_t) + $bits(phv_t) + $bits(edit_t))
  ) u_pad (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (valid_s30),
      .in_data  ({ctrl_s30, phv_s30, edit_s30}),
      .out_valid(valid_s34),
      .out_data ({ctrl_s34, compress_action_phv_s34, compress_action_edit_s34})
  );

  always_comb begin
    compress_action_ctrl_s34 = ctrl_s34;
    compress_action_ctrl_s34.valid = valid_s34;
  end

endmodule
