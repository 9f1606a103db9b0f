module pmap_compress_pack_checker
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_format_pkg::*;
  import pmap_compress_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pipe_en,
    // s26 request and packet
    input logic                                request_valid_s26,
    input logic           [  CRC_LENGTH_W-1:0] request_length_s26,
    input tag_t                                tag_s26,
    input logic                                valid_s26,
    input logic                                encode_s26,
    input comp_type_e                          type_s26,
    input logic           [        K_SN_W-1:0] k_sn_s26,
    input logic           [        K_TS_W-1:0] k_ts_s26,
    input logic                                carries_ip_id_s26,
    input crc_select_e                         crc_select_s26,
    input field_bits_t                         sn_part,
    input field_bits_t                         ts_part,
    input field_bits_t                         ip_id_part,
    // s27 growth against the preparation's own answer
    input logic                                valid_s27,
    input logic                                encode_s27,
    input comp_type_e                          type_s27,
    input logic           [      FORMAT_W-1:0] format_s27,
    // the checker reads the growth answers of the preparation record
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_comp_prep_t                      prep_s27,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                growth_fail,
    input logic           [ COMP_LENGTH_W-1:0] comp_length_s27,
    // s29 CRC insertion
    input logic                                valid_s29,
    input logic                                encode_s29,
    input tag_t                                tag_s29,
    input crc_result_t                         crc_result_s29,
    input header_bits_t                        header_s29,
    input header_bits_t                        header_final,
    input logic           [HEADER_SHIFT_W-1:0] crc_shift_s29,
    input crc_select_e                         crc_select_s29
);

  localparam int unsigned LANE_STAGES = 3;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // bits [first, first + width) of the bit field, counted from its first bit
  function automatic field_bits_t span(input int unsigned first, input int unsigned width);
    field_bits_t bits;
    bits = '0;
    for (int unsigned index = 0; index < FIELD_BITS; index++) begin
      if ((index >= first) && (index < first + width)) begin
        bits[FIELD_BITS-1-index] = 1'b1;
      end
    end
    return bits;
  endfunction

  function automatic header_bits_t crc_mask(input crc_select_e select);
    return (header_bits_t'(1) << crc_bits(select)) - header_bits_t'(1);
  endfunction

  logic compressed_s26;
  int unsigned sn_width;
  int unsigned ts_width;
  int unsigned ip_id_width;

  assign compressed_s26 = valid_s26 && encode_s26 && (type_s26 == COMP_TYPE_COMPRESSED);
  assign sn_width = 32'(k_sn_s26);
  assign ts_width = 32'(k_ts_s26);
  assign ip_id_width = carries_ip_id_s26 ? IP_ID_BITS : 0;

  // the image fits the CRC lane
  image_within_lane :
  assert property (request_valid_s26 |-> (request_length_s26 != '0) &&
                   (32'(request_length_s26) <= CRC_IMAGE_BYTES))
  else $error("pmap_compress_pack: CRC image of %0d bytes", request_length_s26);

  // the loop must pick an entry the table allows
  chosen_format_valid :
  assert property (compressed_s26 |-> (k_sn_s26 != '0) && (k_sn_s26 <= K_SN_W'(K_SN_MAX)) &&
                   ((k_ts_s26 <= K_TS_W'(K_TS_MAX_PART)) || (k_ts_s26 == K_TS_W'(K_TS_WHOLE))))
  else $error("pmap_compress_pack: format with k_sn %0d and k_ts %0d", k_sn_s26, k_ts_s26);

  // every field inside its own bits
  sn_in_width :
  assert property (compressed_s26 |-> ((sn_part & ~span(0, sn_width)) == '0))
  else $error("pmap_compress_pack: SN bits outside its %0d-bit field", sn_width);

  ts_in_width :
  assert property (compressed_s26 |-> ((ts_part & ~span(sn_width, ts_width)) == '0))
  else $error("pmap_compress_pack: TS_scaled bits outside its %0d-bit field", ts_width);

  ip_id_in_width :
  assert property (compressed_s26 |-> ((ip_id_part & ~span(
      sn_width + ts_width, ip_id_width
  )) == '0))
  else $error("pmap_compress_pack: IP ID bits outside its field");

  field_within_header :
  assert property (compressed_s26 |-> (sn_width + ts_width + ip_id_width + 32'(crc_bits(
      crc_select_s26
  )) <= 8 * (COMP_HDR_BYTES - COMMON_BYTES - LENGTH_FIELD_BYTES - CHECKSUM_FIELD_BYTES)))
  else $error("pmap_compress_pack: bit field too long");

  // growth as the preparation told the loop
  logic expected_growth;

  always_comb begin
    case (type_s27)
      COMP_TYPE_IR:         expected_growth = prep_s27.growth_ir;
      COMP_TYPE_IR_DYN:     expected_growth = prep_s27.growth_ir_dyn;
      COMP_TYPE_COMPRESSED: expected_growth = prep_s27.growth_format[format_s27];
      COMP_TYPE_UNUSED:     expected_growth = 1'b0;
      default:              expected_growth = 1'b0;
    endcase
  end

  growth_as_prepared :
  assert property (valid_s27 && encode_s27 |-> (growth_fail == expected_growth))
  else
    $error("pmap_compress_pack: growth %0b, the loop was told %0b", growth_fail, expected_growth);

  header_length_bound :
  assert property (valid_s27 && encode_s27 |-> (comp_length_s27 != '0) &&
                   (32'(comp_length_s27) <= COMP_HDR_BYTES))
  else $error("pmap_compress_pack: header of %0d bytes", comp_length_s27);

  // the CRC that comes back is the one asked for by this packet
  logic [LANE_STAGES-1:0] request_chain;
  tag_t [LANE_STAGES-1:0] tag_chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_chain <= '0;
    end else if (pipe_en) begin
      request_chain <= {request_chain[LANE_STAGES-2:0], request_valid_s26};
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      tag_chain[0] <= tag_s26;
      for (int unsigned stage = 1; stage < LANE_STAGES; stage++) begin
        tag_chain[stage] <= tag_chain[stage-1];
      end
    end
  end

  crc_follows_request :
  assert property (crc_result_s29.valid == request_chain[LANE_STAGES-1])
  else $error("pmap_compress_pack: CRC result without its request");

  crc_for_this_packet :
  assert property (crc_result_s29.valid |-> valid_s29 && encode_s29 &&
                   (tag_chain[LANE_STAGES-1] == tag_s29))
  else
    $error(
        "pmap_compress_pack: CRC of tag %0d met packet tag %0d", tag_chain[LANE_STAGES-1], tag_s29
    );

  crc_place_free :
  assert property (valid_s29 && encode_s29 |-> (((header_s29 >> crc_shift_s29) & crc_mask(
      crc_select_s29
  )) == '0))
  else $error("pmap_compress_pack: header bits under the CRC are not clear");

  crc_inserted :
  assert property (valid_s29 && encode_s29 |-> (((header_final >> crc_shift_s29) & crc_mask(
      crc_select_s29
  )) == header_bits_t'(crc_result_s29.value)))
  else $error("pmap_compress_pack: inserted CRC differs from the lane's %h", crc_result_s29.value);

endmodule

bind pmap_compress_pack pmap_compress_pack_checker u_pmap_compress_pack_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_en           (pipe_en),
    .request_valid_s26 (request_valid_s26),
    .request_length_s26(request_length_s26),
    .tag_s26           (slot_s26.ctrl.tag),
    .valid_s26         (valid_s26),
    .encode_s26        (slot_s26.encode),
    .type_s26          (slot_s26.packet_type),
    .k_sn_s26          (slot_s26.k_sn),
    .k_ts_s26          (slot_s26.k_ts),
    .carries_ip_id_s26 (slot_s26.carries_ip_id),
    .crc_select_s26    (slot_s26.crc_select),
    .sn_part           (sn_part),
    .ts_part           (ts_part),
    .ip_id_part        (ip_id_part),
    .valid_s27         (valid_s27),
    .encode_s27        (slot_s27.encode),
    .type_s27          (slot_s27.packet_type),
    .format_s27        (slot_s27.format_sent),
    .prep_s27          (slot_s27.side.prep),
    .growth_fail       (growth_fail),
    .comp_length_s27   (comp_length_s27),
    .valid_s29         (valid_s29),
    .encode_s29        (slot_s29.encode),
    .tag_s29           (slot_s29.ctrl.tag),
    .crc_result_s29    (crc_compress_out_result_s29),
    .header_s29        (header_s29),
    .header_final      (header_final),
    .crc_shift_s29     (crc_shift_s29),
    .crc_select_s29    (slot_s29.crc_select)
);
