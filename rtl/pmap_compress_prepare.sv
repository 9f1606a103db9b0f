module pmap_compress_prepare
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_compress_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pipe_en,
    input  profile_raw_t     [1:0][PROFILES-1:0] ctrl_profile_table,
    input  format_raw_t      [1:0][ FORMATS-1:0] ctrl_format_table,
    input  comp_reciprocal_t [1:0][PROFILES-1:0] reciprocal_prepare_table,
    // the preparation reads the packet's own fields, its frame facts and its profile
    /* verilator lint_off UNUSEDSIGNAL */
    input  pkt_ctrl_t                            class_lookup_ctrl_s15,
    input  phv_t                                 class_lookup_phv_s15,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 fit_prepare_fit_s15,
    input  logic                                 fit_prepare_extension_s15,
    output ctx_comp_prep_t                       compress_ctx_prep_s23,
    output comp_side_t                           prepare_pack_side_s23
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned PRODUCT_W = 2 * HALF_W;
  localparam int unsigned LOW_W = STRIDE_W + 1;
  localparam int unsigned FIELD_BITS_W = 7;
  localparam int unsigned FORMAT_BYTES_W = 5;

  // everything a packet carries from S16 to S23
  typedef struct packed {
    comp_side_t                             side;
    logic                                   unit;
    logic [RECIPROCAL_W-1:0]                multiplier;
    logic [STRIDE_W-1:0]                    divisor;
    logic [TS_W-1:0]                        timestamp;
    format_set_t                            format_mask;
    logic [MIN_WIDTH_W-1:0]                 min_sn;
    logic [MIN_WIDTH_W-1:0]                 min_ts;
    logic                                   inferable;
    logic                                   bank;
    logic [FORMATS-1:0][FIELD_BITS_W-1:0]   field_bits;
    logic [FORMATS-1:0][FORMAT_BYTES_W-1:0] format_bytes;
    logic [FORMAT_BYTES_W-1:0]              ir_dyn_bytes;
    format_set_t                            carries_length;
  } slot_t;

  // s16: profile, reciprocal and the packet's own fields
  // aliases of the inputs; the loss window is the fit's
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_ctrl_t            ctrl;
  phv_t                 phv;
  comp_profile_t        profile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 packet;
  logic                 rtp;
  logic                 udp_kind;
  logic          [15:0] frame_from_ip;
  logic          [15:0] ip_length_stated;
  slot_t                slot;

  assign ctrl = class_lookup_ctrl_s15;
  assign phv = class_lookup_phv_s15;
  assign profile = profile_fields(ctrl_profile_table[ctrl.bank][ctrl.profile]);
  assign packet = ctrl.valid && (ctrl.maint_op == MAINT_NONE) && !ctrl.drop &&
      (ctrl.mode == MODE_COMPRESS);
  assign rtp = profile.kind == COMP_KIND_RTP;
  assign udp_kind = (profile.kind == COMP_KIND_UDP) || rtp;

  always_comb begin
    comp_reciprocal_t reciprocal;
    reciprocal = reciprocal_prepare_table[ctrl.bank][ctrl.profile];

    slot = '0;
    slot.side.fit = fit_prepare_fit_s15;
    slot.side.extension = fit_prepare_extension_s15;
    slot.side.tag = ctrl.tag;
    slot.side.prep.valid = packet && fit_prepare_fit_s15;
    slot.side.prep.kind = profile.kind;
    slot.side.prep.ipv6 = profile.ipv6;
    if (rtp) begin
      slot.side.prep.sn = phv.rtp.sequence_number;
      slot.side.prep.marker = phv.rtp.marker;
      slot.side.prep.dynamic.padding = phv.rtp.padding;
      slot.side.prep.dynamic.payload_type = phv.rtp.payload_type;
      slot.timestamp = phv.rtp.timestamp;
      slot.side.stride = profile.stride;
    end
    if (!profile.ipv6) begin
      slot.side.prep.ip_id = phv.ip.ip_id;
      slot.side.prep.dynamic.df = phv.ip.flags[IPV4_DF_BIT];
    end
    if (rtp && !profile.ipv6) begin
      slot.side.prep.did = phv.ip.ip_id - phv.rtp.sequence_number;
    end
    slot.side.prep.dynamic.tos = phv.ip.tos;
    slot.side.prep.dynamic.ttl = phv.ip.ttl;
    slot.side.prep.dynamic.checksum_present = udp_kind && (phv.udp.checksum != '0);

    slot.side.ir_format = profile.ir_format;
    slot.side.ir_dyn_format = profile.ir_dyn_format;
    slot.side.region_bytes = region_length(profile.kind, profile.ipv6);
    slot.side.length_known = ctrl.length_known;
    slot.side.room_insert = room_t'({ctrl.reserved_beats, BEAT_SHIFT'(0)}) -
        room_t'(ctrl.frame_length);

    // a zero stride leaves the timestamp unscaled
    slot.unit = reciprocal.unit;
    slot.multiplier = reciprocal.multiplier;
    slot.divisor = (profile.stride == '0) ? STRIDE_W'(1) : profile.stride;

    slot.format_mask = profile.format_mask;
    slot.min_sn = profile.min_sn;
    slot.min_ts = profile.min_ts;
    slot.bank = ctrl.bank;
    slot.inferable = ctrl.length_known && (frame_from_ip == ip_length_stated);
    slot.side.prep.lengths_inferable = slot.inferable;
  end

  // the far end infers the frame from the IP header on; both sides are formed in parallel
  always_comb begin
    frame_from_ip = 16'(ctrl.frame_length) - 16'(phv.ip_offset);
    ip_length_stated = phv.ip.length + (profile.ipv6 ? 16'(IPV6_BYTES) : '0);
  end

  logic  valid_s16;
  slot_t slot_s16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s16 <= 1'b0;
    end else if (pipe_en) begin
      valid_s16 <= packet;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s16 <= slot;
    end
  end

  // s17: partial products of TS x reciprocal; per-format tests on packet data
  logic        [        3:0][PRODUCT_W-1:0] product;
  slot_t                                    slot_next_s16;
  format_raw_t [FORMATS-1:0]                format_row;

  localparam int unsigned PRODUCT_LL = 0;
  localparam int unsigned PRODUCT_LH = 1;
  localparam int unsigned PRODUCT_HL = 2;
  localparam int unsigned PRODUCT_HH = 3;

  assign format_row = ctrl_format_table[slot_s16.bank];

  always_comb begin
    logic rtp_s16;
    logic ipv6_s16;
    logic marker_s16;

    product[PRODUCT_LL] = PRODUCT_W'(slot_s16.timestamp[HALF_W-1:0]) *
        PRODUCT_W'(slot_s16.multiplier[HALF_W-1:0]);
    product[PRODUCT_LH] = PRODUCT_W'(slot_s16.timestamp[HALF_W-1:0]) *
        PRODUCT_W'(slot_s16.multiplier[RECIPROCAL_W-1:HALF_W]);
    product[PRODUCT_HL] = PRODUCT_W'(slot_s16.timestamp[TS_W-1:HALF_W]) *
        PRODUCT_W'(slot_s16.multiplier[HALF_W-1:0]);
    product[PRODUCT_HH] = PRODUCT_W'(slot_s16.timestamp[TS_W-1:HALF_W]) *
        PRODUCT_W'(slot_s16.multiplier[RECIPROCAL_W-1:HALF_W]);

    slot_next_s16 = slot_s16;
    rtp_s16 = slot_s16.side.prep.kind == COMP_KIND_RTP;
    ipv6_s16 = slot_s16.side.prep.ipv6;
    marker_s16 = slot_s16.side.prep.marker;

    for (int unsigned index = 0; index < FORMATS; index++) begin
      comp_format_t entry;
      logic         carries_ts;
      logic         valid;
      logic         kind_good;
      logic         width_good;
      entry = format_fields(format_row[index]);
      carries_ts = entry.k_ts != '0;
      valid = compressed_entry(entry) && slot_s16.format_mask[index];
      kind_good = (rtp_s16 || (!carries_ts && !entry.carries_marker)) &&
          (!ipv6_s16 || !entry.carries_ip_id);
      width_good = (entry.k_sn >= slot_s16.min_sn) &&
          (!carries_ts || (entry.k_ts == K_TS_W'(K_TS_WHOLE)) ||
           (entry.k_ts >= K_TS_W'(slot_s16.min_ts)));
      slot_next_s16.side.prep.format_eligible[index] = valid && kind_good && width_good &&
          (!marker_s16 || entry.carries_marker) &&
          (entry.carries_length || slot_s16.inferable);
      slot_next_s16.side.prep.format_offsets[index] = (!rtp_s16 || carries_ts) &&
          (ipv6_s16 || entry.carries_ip_id);
      slot_next_s16.field_bits[index] = FIELD_BITS_W'(entry.k_sn) + FIELD_BITS_W'(entry.k_ts) +
          (entry.carries_ip_id ? FIELD_BITS_W'(IP_ID_BITS) : '0) +
          FIELD_BITS_W'(crc_bits(entry.crc_select));
      slot_next_s16.carries_length[index] = entry.carries_length;
    end

    slot_next_s16.side.ir_crc = format_fields(format_row[slot_s16.side.ir_format]).crc_select;
    slot_next_s16.side.ir_dyn_crc =
        format_fields(format_row[slot_s16.side.ir_dyn_format]).crc_select;
    slot_next_s16.side.room_replace = slot_s16.side.room_insert +
        room_t'(slot_s16.side.region_bytes);
  end

  logic                       valid_s17;
  slot_t                      slot_s17;
  logic  [3:0][PRODUCT_W-1:0] product_s17;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s17 <= 1'b0;
    end else if (pipe_en) begin
      valid_s17 <= valid_s16;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s17    <= slot_next_s16;
      product_s17 <= product;
    end
  end

  // s18: middle sum; compressed header length of every format
  logic  [PRODUCT_W:0] middle;
  slot_t               slot_next_s17;

  assign middle = (PRODUCT_W + 1)'(product_s17[PRODUCT_LH]) +
      (PRODUCT_W + 1)'(product_s17[PRODUCT_HL]);

  always_comb begin
    logic [FORMAT_BYTES_W-1:0] checksum_bytes;
    slot_next_s17 = slot_s17;
    checksum_bytes = slot_s17.side.prep.dynamic.checksum_present ?
        FORMAT_BYTES_W'(CHECKSUM_FIELD_BYTES) : '0;
    for (int unsigned index = 0; index < FORMATS; index++) begin
      slot_next_s17.format_bytes[index] = FORMAT_BYTES_W'(COMMON_BYTES) +
          FORMAT_BYTES_W'((slot_s17.field_bits[index] + 7'd7) >> 3) +
          (slot_s17.carries_length[index] ? FORMAT_BYTES_W'(LENGTH_FIELD_BYTES) : '0) +
          checksum_bytes;
    end
    slot_next_s17.ir_dyn_bytes = FORMAT_BYTES_W'(DYN_FIXED_BYTES) + checksum_bytes +
        ((slot_s17.side.ir_dyn_crc == CRC_SELECT_32) ?
         FORMAT_BYTES_W'(CRC32_BYTES) : FORMAT_BYTES_W'(CRC8_BYTES));
  end

  logic                  valid_s18;
  slot_t                 slot_s18;
  logic  [PRODUCT_W-1:0] product_low_s18;
  logic  [PRODUCT_W-1:0] product_high_s18;
  logic  [  PRODUCT_W:0] middle_s18;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s18 <= 1'b0;
    end else if (pipe_en) begin
      valid_s18 <= valid_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s18         <= slot_next_s17;
      product_low_s18  <= product_s17[PRODUCT_LL];
      product_high_s18 <= product_s17[PRODUCT_HH];
      middle_s18       <= middle;
    end
  end

  // s19: carry out of the low half; growth of every packet type
  logic  [PRODUCT_W:0] low_sum;
  slot_t               slot_next_s18;

  assign low_sum = (PRODUCT_W + 1)'(product_low_s18) +
      (PRODUCT_W + 1)'({middle_s18[HALF_W-1:0], HALF_W'(0)});

  always_comb begin
    logic known;
    slot_next_s18 = slot_s18;
    known = slot_s18.side.length_known;
    slot_next_s18.side.prep.growth_ir = known &&
        (slot_s18.side.room_insert < room_t'(IR_PREFIX_BYTES));
    slot_next_s18.side.prep.growth_ir_dyn = known &&
        (slot_s18.side.room_replace < room_t'(slot_s18.ir_dyn_bytes));
    for (int unsigned index = 0; index < FORMATS; index++) begin
      slot_next_s18.side.prep.growth_format[index] = known &&
          (slot_s18.side.room_replace < room_t'(slot_s18.format_bytes[index]));
    end
  end

  logic                       valid_s19;
  slot_t                      slot_s19;
  logic                       carry_s19;
  logic  [     PRODUCT_W-1:0] product_high_s19;
  logic  [PRODUCT_W-HALF_W:0] middle_high_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s19 <= 1'b0;
    end else if (pipe_en) begin
      valid_s19 <= valid_s18;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s19         <= slot_next_s18;
      carry_s19        <= low_sum[PRODUCT_W];
      product_high_s19 <= product_high_s18;
      middle_high_s19  <= middle_s18[PRODUCT_W:HALF_W];
    end
  end

  // s20: quotient estimate, the high word of the product; it is the quotient or one less
  logic [TS_W-1:0] estimate;

  assign estimate = slot_s19.unit ? slot_s19.timestamp :
      product_high_s19 + TS_W'(middle_high_s19) + TS_W'(carry_s19);

  logic             valid_s20;
  slot_t            slot_s20;
  logic  [TS_W-1:0] estimate_s20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s20 <= 1'b0;
    end else if (pipe_en) begin
      valid_s20 <= valid_s19;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s20     <= slot_s19;
      estimate_s20 <= estimate;
    end
  end

  // s21: low bits of estimate x stride', enough for a residue below 2 stride', and
  // TS - stride' beside it so the correction needs no second subtraction in series
  logic [LOW_W-1:0] estimate_low;
  logic [LOW_W-1:0] timestamp_less;

  assign estimate_low   = estimate_s20[LOW_W-1:0] * LOW_W'(slot_s20.divisor);
  assign timestamp_less = slot_s20.timestamp[LOW_W-1:0] - LOW_W'(slot_s20.divisor);

  logic              valid_s21;
  // only the side and the timestamp are read from here on
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t             slot_s21;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [ TS_W-1:0] estimate_s21;
  logic  [LOW_W-1:0] estimate_low_s21;
  logic  [LOW_W-1:0] timestamp_less_s21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s21 <= 1'b0;
    end else if (pipe_en) begin
      valid_s21 <= valid_s20;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_s21           <= slot_s20;
      estimate_s21       <= estimate_s20;
      estimate_low_s21   <= estimate_low;
      timestamp_less_s21 <= timestamp_less;
    end
  end

  // s22: one-step correction; the slot ends here, only the side goes on. The residue
  // estimate lies in [0, 2 stride') and stride' is below 2^16, so both differences are
  // exact modulo 2^17 and bit 16 of the second one is the sign of estimate - stride'.
  logic       [RESIDUE_W-1:0] residue_estimate;
  logic       [    LOW_W-1:0] residue_over;
  logic                       correct_up;
  comp_side_t                 side_next_s21;

  always_comb begin
    residue_estimate = slot_s21.timestamp[RESIDUE_W-1:0] - estimate_low_s21[RESIDUE_W-1:0];
    residue_over = timestamp_less_s21 - estimate_low_s21;
    correct_up = !residue_over[LOW_W-1];
    side_next_s21 = slot_s21.side;
    side_next_s21.prep.ts_scaled = correct_up ? estimate_s21 + 1'b1 : estimate_s21;
    side_next_s21.prep.residue = correct_up ? residue_over[RESIDUE_W-1:0] : residue_estimate;
  end

  logic       valid_s22;
  comp_side_t side_s22;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s22 <= 1'b0;
    end else if (pipe_en) begin
      valid_s22 <= valid_s21;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      side_s22 <= side_next_s21;
    end
  end

  // s23: timestamp offset
  comp_side_t side_next_s22;

  always_comb begin
    side_next_s22 = side_s22;
    if (side_s22.prep.kind == COMP_KIND_RTP) begin
      side_next_s22.prep.dts = side_s22.prep.ts_scaled[OFFSET_W-1:0] - side_s22.prep.sn;
    end
  end

  logic       valid_s23;
  comp_side_t side_s23;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s23 <= 1'b0;
    end else if (pipe_en) begin
      valid_s23 <= valid_s22;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      side_s23 <= side_next_s22;
    end
  end

  // the valid chain follows compression packets; the record's own bit adds the fit
  always_comb begin
    prepare_pack_side_s23 = side_s23;
    prepare_pack_side_s23.prep.valid = valid_s23 && side_s23.prep.valid;
    compress_ctx_prep_s23 = prepare_pack_side_s23.prep;
  end

endmodule
