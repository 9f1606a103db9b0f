module pmap_decompress_image_checker
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pipe_en,
    // the checker reads the packet's validity and type, and the key word's kind
    /* verilator lint_off UNUSEDSIGNAL */
    input pkt_ctrl_t                       ctrl_s15,
    input decomp_fields_t                  fields_s15,
    input crc_request_t                    ir_request_s16,
    input crc_result_t                     ir_result_s19,
    input logic                            ir_fail_s19,
    input pmap_lookup_pkg::lookup_result_t result_s20,
    input crc_request_t                    base_request_s21
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned IR_CHECK_STAGES = 3;
  localparam int unsigned BASE_STAGES = 5;
  localparam int unsigned IMAGE_MIN_BYTES = 28;
  localparam int unsigned IMAGE_MAX_BYTES = 71;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic decomp_packet;
  logic ir_packet;
  logic other_packet;

  assign decomp_packet = ctrl_s15.valid && (ctrl_s15.maint_op == MAINT_NONE) && !ctrl_s15.drop &&
      (ctrl_s15.mode == MODE_DECOMPRESS) && fields_s15.valid && !fields_s15.format_error;
  assign ir_packet = decomp_packet && (fields_s15.packet_type == PACKET_IR);
  assign other_packet = decomp_packet && ((fields_s15.packet_type == PACKET_IR_DYN) ||
                                          (fields_s15.packet_type == PACKET_COMPRESSED));

  // own view of the stages
  logic                       ir_s16;
  logic [                7:0] ir_kind_byte_s16;
  logic                       ir_crc32_s16;
  logic [IR_CHECK_STAGES-1:0] ir_chain;
  logic [    BASE_STAGES-1:0] other_chain;
  logic                       base_s21;
  logic [                7:0] base_kind_byte_s21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_s16      <= 1'b0;
      ir_chain    <= '0;
      other_chain <= '0;
      base_s21    <= 1'b0;
    end else if (pipe_en) begin
      ir_s16      <= ir_packet;
      ir_chain    <= {ir_chain[IR_CHECK_STAGES-2:0], ir_s16};
      other_chain <= {other_chain[BASE_STAGES-2:0], other_packet};
      base_s21    <= other_chain[BASE_STAGES-1] && result_s20.ctx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      ir_kind_byte_s16   <= {fields_s15.dynamic.kind, fields_s15.dynamic.ipv6, 5'd0};
      ir_crc32_s16       <= fields_s15.crc_index == CRC_INDEX_32;
      base_kind_byte_s21 <= {result_s20.key[22:21], result_s20.key[23], 5'd0};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic image_in_length(input crc_request_t request);
    logic [CRC_IMAGE_W-1:0] above;
    above = request.image >> {request.length, 3'b000};
    return (32'(request.length) >= IMAGE_MIN_BYTES) && (32'(request.length) <= IMAGE_MAX_BYTES) &&
        (above == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic ir_length_good;
  logic base_length_good;
  logic ir_image_good;
  logic base_image_good;

  assign ir_length_good = image_in_length(ir_request_s16);
  assign base_length_good = image_in_length(base_request_s21);
  assign ir_image_good = ir_length_good && (ir_request_s16.image[7:0] == ir_kind_byte_s16);
  assign base_image_good = base_length_good && (base_request_s21.image[7:0] == base_kind_byte_s21);

  ir_request_only_for_ir :
  assert property (ir_request_s16.valid == ir_s16)
  else
    $error(
        "pmap_decompress_image: IR request valid %0b for an IR %0b", ir_request_s16.valid, ir_s16
    );

  ir_request_width :
  assert property (ir_request_s16.valid |->
                   (ir_request_s16.select == (ir_crc32_s16 ? CRC_SELECT_32 : CRC_SELECT_8)))
  else $error("pmap_decompress_image: IR request of width index %0d", ir_request_s16.select);

  ir_request_image :
  assert property (ir_request_s16.valid |-> ir_image_good)
  else
    $error(
        "pmap_decompress_image: IR image of %0d bytes or kind byte %h",
        ir_request_s16.length,
        ir_request_s16.image[7:0]
    );

  ir_result_present :
  assert property (ir_chain[IR_CHECK_STAGES-1] |-> ir_result_s19.valid)
  else $error("pmap_decompress_image: IR verdict without the lane's result");

  ir_fail_only_for_ir :
  assert property (ir_fail_s19 |-> ir_chain[IR_CHECK_STAGES-1])
  else $error("pmap_decompress_image: IR failure outside an IR");

  base_request_only_with_context :
  assert property (base_request_s21.valid == base_s21)
  else
    $error(
        "pmap_decompress_image: base request valid %0b for a packet with a context %0b",
        base_request_s21.valid,
        base_s21
    );

  base_request_image :
  assert property (base_request_s21.valid |-> base_image_good)
  else
    $error(
        "pmap_decompress_image: base image of %0d bytes or kind byte %h",
        base_request_s21.length,
        base_request_s21.image[7:0]
    );

endmodule

bind pmap_decompress_image pmap_decompress_image_checker u_pmap_decompress_image_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pipe_en         (pipe_en),
    .ctrl_s15        (class_lookup_ctrl_s15),
    .fields_s15      (decomp_ctx_fields_s15),
    .ir_request_s16  (decompress_crc_ir_request_s16),
    .ir_result_s19   (crc_decompress_ir_result_s19),
    .ir_fail_s19     (decomp_lookup_ir_fail_s19),
    .result_s20      (lookup_decomp_result_s20),
    .base_request_s21(decompress_crc_base_request_s21)
);
