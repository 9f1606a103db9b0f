module pmap_decompress_rebuild
  import pmap_pkg::*;
  import pmap_decompress_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  pipe_en,
    input  pkt_ctrl_t                             ctx_decomp_ctrl_s25,
    input  phv_t                                  ctx_decomp_phv_s25,
    input  decomp_result_t                        ctx_decomp_result_s25,
    input  decomp_fields_t                        ctx_decomp_fields_s25,
    input  logic           [CTX_KEY_WORDS*32-1:0] ctx_decomp_key_s25,
    output pkt_ctrl_t                             decomp_action_ctrl_s34,
    output phv_t                                  decomp_action_phv_s34,
    output edit_t                                 decomp_action_edit_s34
);

  localparam int unsigned FIRST_STAGE = 25;
  localparam int unsigned LAST_STAGE = 34;
  localparam int unsigned WORK_STAGES = 4;
  localparam int unsigned PAD_STAGES = LAST_STAGE - FIRST_STAGE - WORK_STAGES;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned NEW_LENGTH_W = FRAME_LEN_W + 1;

  typedef logic [NEW_LENGTH_W-1:0] new_length_t;

  // everything that travels with the packet through the work stages
  typedef struct packed {
    pkt_ctrl_t       ctrl;
    phv_t            phv;
    decomp_result_t  result;
    decomp_static_t  fields;
    decomp_carried_t carried;
    logic            rebuild;
    logic            ir;
    decomp_kind_e    kind;
    logic            ipv6;
    logic [6:0]      header_bytes;
    logic [6:0]      replace_bytes;
    logic [6:0]      replace_checksum_bytes;
  } slot_t;

  // s25: packet kind and the replaced lengths
  decomp_static_t  static_s25;
  decomp_carried_t carried_s25;
  slot_t           slot_s25;

  assign static_s25  = static_fields(ctx_decomp_key_s25);
  assign carried_s25 = carried_fields(ctx_decomp_fields_s25);

  always_comb begin
    slot_s25 = '0;
    slot_s25.ctrl = ctx_decomp_ctrl_s25;
    slot_s25.phv = ctx_decomp_phv_s25;
    slot_s25.result = ctx_decomp_result_s25;
    slot_s25.fields = static_s25;
    slot_s25.carried = carried_s25;
    slot_s25.rebuild = ctx_decomp_ctrl_s25.valid && (ctx_decomp_ctrl_s25.maint_op == MAINT_NONE)
        && ctx_decomp_result_s25.rebuild;
    slot_s25.ir = carried_s25.packet_type == PACKET_IR;

    // an IR states its own kind, every other packet takes the context's
    if (slot_s25.ir) begin
      slot_s25.kind = carried_s25.kind;
      slot_s25.ipv6 = carried_s25.ipv6;
    end else begin
      slot_s25.kind = static_s25.kind;
      slot_s25.ipv6 = static_s25.ipv6;
    end
    slot_s25.header_bytes = rebuilt_length(slot_s25.kind, slot_s25.ipv6);
    slot_s25.replace_bytes = carried_s25.length;
    slot_s25.replace_checksum_bytes = carried_s25.length + 7'(CHECKSUM_FIELD_BYTES);
  end

  // The loop result settles late in S25, so it is registered before any arithmetic.
  logic  valid_s26;
  slot_t slot_s26;

  pmap_pipe_delay #(
      .STAGES(1),
      .WIDTH ($bits(slot_t))
  ) u_result_register (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (ctx_decomp_ctrl_s25.valid),
      .in_data  (slot_s25),
      .out_valid(valid_s26),
      .out_data (slot_s26)
  );

  // s26: IP ID, replaced region, payload length and timestamp products
  logic        [15:0] ip_id_s26;
  logic        [ 6:0] replace_bytes_s26;
  hdr_offset_t        replace_end_s26;
  frame_len_t         payload_s26;
  logic        [31:0] product_low_s26;
  logic        [15:0] product_high_s26;
  logic        [31:0] addend_low_s26;
  logic        [15:0] addend_high_s26;

  always_comb begin
    ip_id_s26 = slot_s26.result.sn + slot_s26.result.did;
    replace_bytes_s26 = ((slot_s26.carried.packet_type == PACKET_COMPRESSED) &&
                         slot_s26.result.checksum_present) ?
        slot_s26.replace_checksum_bytes : slot_s26.replace_bytes;
    replace_end_s26 = slot_s26.phv.comp_offset + hdr_offset_t'(replace_bytes_s26);
    payload_s26 = slot_s26.ctrl.frame_length - frame_len_t'(slot_s26.phv.comp_offset) -
        frame_len_t'(replace_bytes_s26);
  end

  assign product_low_s26  = 32'(slot_s26.result.stride) * 32'(slot_s26.result.ts_scaled[15:0]);
  assign product_high_s26 = slot_s26.result.stride * slot_s26.result.ts_scaled[31:16];

  always_comb begin
    if (slot_s26.result.stride == '0) begin
      addend_low_s26  = slot_s26.result.ts_scaled;
      addend_high_s26 = '0;
    end else begin
      addend_low_s26  = product_low_s26;
      addend_high_s26 = product_high_s26;
    end
  end

  // s27
  logic               valid_s27;
  slot_t              slot_s27;
  logic        [15:0] ip_id_s27;
  logic        [31:0] addend_low_s27;
  logic        [15:0] addend_high_s27;
  logic        [ 6:0] replace_bytes_s27;
  hdr_offset_t        replace_end_s27;
  frame_len_t         payload_s27;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s27 <= 1'b0;
    end else if (pipe_en) begin
      valid_s27 <= valid_s26;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s27          <= slot_s26;
      ip_id_s27         <= ip_id_s26;
      addend_low_s27    <= addend_low_s26;
      addend_high_s27   <= addend_high_s26;
      replace_bytes_s27 <= replace_bytes_s26;
      replace_end_s27   <= replace_end_s26;
      payload_s27       <= payload_s26;
    end
  end

  // s27: timestamp, length fields, carried or inferred, and the rebuilt frame length
  logic [31:0] timestamp_s27;

  assign timestamp_s27 = slot_s27.result.residue + addend_low_s27 + {addend_high_s27, 16'd0};

  logic [15:0] ip_length_s27;
  logic [15:0] udp_length_s27;
  new_length_t new_length_s27;

  always_comb begin
    if (slot_s27.carried.carries_length) begin
      ip_length_s27 = slot_s27.carried.ip_length;
      udp_length_s27 = slot_s27.ipv6 ? slot_s27.carried.ip_length :
          slot_s27.carried.ip_length - 16'(IPV4_BYTES);
    end else if (slot_s27.ipv6) begin
      ip_length_s27  = 16'(slot_s27.header_bytes) - 16'(IPV6_BYTES) + 16'(payload_s27);
      udp_length_s27 = ip_length_s27;
    end else begin
      ip_length_s27  = 16'(slot_s27.header_bytes) + 16'(payload_s27);
      udp_length_s27 = 16'(slot_s27.header_bytes) - 16'(IPV4_BYTES) + 16'(payload_s27);
    end
    new_length_s27 = new_length_t'(slot_s27.ctrl.frame_length) +
        new_length_t'(slot_s27.header_bytes) - new_length_t'(replace_bytes_s27);
  end

  // s28; the lengths in the slot were consumed at s27
  logic               valid_s28;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t              slot_s28;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [15:0] ip_id_s28;
  logic        [31:0] timestamp_s28;
  hdr_offset_t        replace_end_s28;
  logic        [15:0] ip_length_s28;
  logic        [15:0] udp_length_s28;
  new_length_t        new_length_s28;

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
      ip_id_s28       <= ip_id_s27;
      timestamp_s28   <= timestamp_s27;
      replace_end_s28 <= replace_end_s27;
      ip_length_s28   <= ip_length_s27;
      udp_length_s28  <= udp_length_s27;
      new_length_s28  <= new_length_s27;
    end
  end

  // s28: growth check and the header vector for the deparser
  logic growth_s28;
  logic udp_kind_s28;
  logic rtp_kind_s28;
  phv_t phv_s28;
  edit_t edit_s28;
  pkt_ctrl_t ctrl_s28;

  assign udp_kind_s28 = (slot_s28.kind == KIND_UDP) || (slot_s28.kind == KIND_RTP);
  assign rtp_kind_s28 = slot_s28.kind == KIND_RTP;

  // only a frame that ended inside the window has a reservation that can run short
  assign growth_s28 = slot_s28.ctrl.length_known &&
      (new_length_s28 > (new_length_t'(slot_s28.ctrl.reserved_beats) << BEAT_SHIFT));

  always_comb begin
    phv_s28  = slot_s28.phv;
    edit_s28 = '0;
    ctrl_s28 = slot_s28.ctrl;

    if (slot_s28.rebuild) begin
      phv_s28.ip_valid = 1'b1;
      phv_s28.udp_valid = udp_kind_s28;
      phv_s28.rtp_valid = rtp_kind_s28;
      phv_s28.ip_offset = slot_s28.phv.comp_offset;
      phv_s28.udp_offset = slot_s28.phv.comp_offset +
          (slot_s28.ipv6 ? hdr_offset_t'(IPV6_BYTES) : hdr_offset_t'(IPV4_BYTES));
      phv_s28.rtp_offset = phv_s28.udp_offset + hdr_offset_t'(UDP_BYTES);
      phv_s28.header_length = replace_end_s28;

      // an IR already holds its original headers, parsed behind the prefix
      if (!slot_s28.ir) begin
        phv_s28.ip          = '0;
        phv_s28.ip.version6 = slot_s28.ipv6;
        phv_s28.ip.tos      = slot_s28.result.tos;
        phv_s28.ip.ttl      = slot_s28.result.ttl;
        phv_s28.ip.protocol = slot_s28.fields.protocol;
        phv_s28.ip.length   = ip_length_s28;
        phv_s28.ip.src_addr = slot_s28.fields.src_addr;
        phv_s28.ip.dst_addr = slot_s28.fields.dst_addr;
        if (slot_s28.ipv6) begin
          phv_s28.ip.flow_label = slot_s28.fields.flow_label;
        end else begin
          phv_s28.ip.ihl = IPV4_IHL;
          phv_s28.ip.ip_id = ip_id_s28;
          phv_s28.ip.flags[IPV4_DF_BIT] = slot_s28.result.df;
        end

        phv_s28.udp = '0;
        if (udp_kind_s28) begin
          phv_s28.udp.src_port = slot_s28.fields.src_port;
          phv_s28.udp.dst_port = slot_s28.fields.dst_port;
          phv_s28.udp.length = udp_length_s28;
          phv_s28.udp.checksum = slot_s28.result.checksum_present ?
              slot_s28.carried.udp_checksum : '0;
        end

        phv_s28.rtp = '0;
        if (rtp_kind_s28) begin
          phv_s28.rtp.version         = RTP_VERSION;
          phv_s28.rtp.padding         = slot_s28.result.padding;
          phv_s28.rtp.marker          = slot_s28.carried.marker;
          phv_s28.rtp.payload_type    = slot_s28.result.payload_type;
          phv_s28.rtp.sequence_number = slot_s28.result.sn;
          phv_s28.rtp.timestamp       = timestamp_s28;
          phv_s28.rtp.ssrc            = slot_s28.fields.ssrc;
        end
      end

      if (growth_s28) begin
        phv_s28              = slot_s28.phv;
        ctrl_s28.mode        = MODE_PASS;
        ctrl_s28.reason      = REASON_PASS_GROWTH;
        ctrl_s28.format      = '0;
        ctrl_s28.crc_outcome = CRC_NOT_CHECKED;
      end else begin
        edit_s28.kind = EDIT_REBUILD;
      end
    end
  end

  // s29, then padding to s34 so every packet spends the same stages here
  typedef struct packed {
    pkt_ctrl_t ctrl;
    phv_t      phv;
    edit_t     edit;
  } out_t;

  out_t out_s28;
  out_t out_s34;
  logic valid_s34;

  assign out_s28 = '{ctrl: ctrl_s28, phv: phv_s28, edit: edit_s28};

  pmap_pipe_delay #(
      .STAGES(PAD_STAGES + 1),
      .WIDTH ($bits(out_t))
  ) u_pad (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .in_valid (valid_s28),
      .in_data  (out_s28),
      .out_valid(valid_s34),
      .out_data (out_s34)
  );

  always_comb begin
    decomp_action_ctrl_s34       = out_s34.ctrl;
    decomp_action_ctrl_s34.valid = valid_s34;
    decomp_action_phv_s34        = out_s34.phv;
    decomp_action_edit_s34       = out_s34.edit;
  end

endmodule
