module pmap_ctx_engine_none_formal
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                pipe_en,
    input profile_raw_t                    [1:0][PROFILES-1:0] ctrl_profile_table,
    input format_raw_t                     [1:0][ FORMATS-1:0] ctrl_format_table,
    input decomp_fields_t                                      decomp_ctx_fields_s15,
    input pkt_ctrl_t                                           lookup_ctx_ctrl_s19,
    input phv_t                                                lookup_ctx_phv_s19,
    input pmap_lookup_pkg::lookup_result_t                     lookup_ctx_result_s19,
    input ctx_comp_prep_t                                      compress_ctx_prep_s23,
    input crc_result_t                                         crc_decompress_base_result_s23,
    input crc_columns_result_t                                 crc_ctx_columns_result_s24
);

  localparam int unsigned SLOTS = CONTEXTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef logic [SLOT_W-1:0] slot_index_t;

  // Operation classes as the ghost sees them. Every decompression packet counts as a
  // decompressor write, even one whose type the engine ignores, which only narrows the
  // compression packets the environment may send after it.
  typedef struct packed {
    logic        compress;
    logic        learned;
    logic        insert;
    logic        decompress;
    slot_index_t index;
  } ghost_op_t;

  crc_columns_request_t            ctx_crc_columns_request_s23;
  pkt_ctrl_t                       ctx_compress_ctrl_s25;
  phv_t                            ctx_compress_phv_s25;
  ctx_comp_result_t                ctx_compress_result_s25;
  pkt_ctrl_t                       ctx_decomp_ctrl_s25;
  phv_t                            ctx_decomp_phv_s25;
  decomp_result_t                  ctx_decomp_result_s25;
  decomp_fields_t                  ctx_decomp_fields_s25;
  ctx_key_t                        ctx_decomp_key_s25;
  logic                            ctx_ctrl_readout_valid;
  ctx_key_t                        ctx_ctrl_readout_key;
  ctx_word_t                       ctx_ctrl_readout_state;
  logic                            ctx_ctrl_readout_error;

  // the lookup's S20 output registers
  pkt_ctrl_t                       lookup_ctx_ctrl_s20;
  phv_t                            lookup_ctx_phv_s20;
  pmap_lookup_pkg::lookup_result_t lookup_ctx_result_s20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_ctx_ctrl_s20   <= '0;
      lookup_ctx_result_s20 <= '0;
    end else if (pipe_en) begin
      lookup_ctx_ctrl_s20   <= lookup_ctx_ctrl_s19;
      lookup_ctx_result_s20 <= lookup_ctx_result_s19;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      lookup_ctx_phv_s20 <= lookup_ctx_phv_s19;
    end
  end

  // the reset as the top's reset wrapper samples it for the state writes, low from power-up
  logic rst_n_sample = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_sample <= rst_n;
  end

  pmap_ctx_engine u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .rst_n_sample                  (rst_n_sample),
      .pipe_en                       (pipe_en),
      .ctrl_profile_table            (ctrl_profile_table),
      .ctrl_format_table             (ctrl_format_table),
      .decomp_ctx_fields_s15         (decomp_ctx_fields_s15),
      .lookup_ctx_ctrl_s20           (lookup_ctx_ctrl_s20),
      .lookup_ctx_phv_s20            (lookup_ctx_phv_s20),
      .lookup_ctx_result_s20         (lookup_ctx_result_s20),
      .compress_ctx_prep_s23         (compress_ctx_prep_s23),
      .crc_decompress_base_result_s23(crc_decompress_base_result_s23),
      .ctx_crc_columns_request_s23   (ctx_crc_columns_request_s23),
      .crc_ctx_columns_result_s24    (crc_ctx_columns_result_s24),
      .ctx_compress_ctrl_s25         (ctx_compress_ctrl_s25),
      .ctx_compress_phv_s25          (ctx_compress_phv_s25),
      .ctx_compress_result_s25       (ctx_compress_result_s25),
      .ctx_decomp_ctrl_s25           (ctx_decomp_ctrl_s25),
      .ctx_decomp_phv_s25            (ctx_decomp_phv_s25),
      .ctx_decomp_result_s25         (ctx_decomp_result_s25),
      .ctx_decomp_fields_s25         (ctx_decomp_fields_s25),
      .ctx_decomp_key_s25            (ctx_decomp_key_s25),
      .ctx_ctrl_readout_valid        (ctx_ctrl_readout_valid),
      .ctx_ctrl_readout_key          (ctx_ctrl_readout_key),
      .ctx_ctrl_readout_state        (ctx_ctrl_readout_state),
      .ctx_ctrl_readout_error        (ctx_ctrl_readout_error)
  );

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the operation at S19, classified from the engine's inputs
  ctx_id_t   ctx_id_s19;
  ghost_op_t op_s19;
  logic      packet_s19;

  assign ctx_id_s19 = lookup_ctx_result_s19.ctx_id;
  assign packet_s19 = lookup_ctx_ctrl_s19.valid && (lookup_ctx_ctrl_s19.maint_op == MAINT_NONE) &&
      !lookup_ctx_ctrl_s19.drop && lookup_ctx_result_s19.ctx_valid;

  always_comb begin
    op_s19 = '0;
    op_s19.index      = ctx_id_s19[CTX_STASH_FLAG_BIT] ? SLOT_W'(TABLE_LOCATIONS) :
        SLOT_W'(ctx_id_s19[LOCATION_W-1:0]);
    op_s19.learned = lookup_ctx_result_s19.learned;
    op_s19.compress = packet_s19 && (lookup_ctx_ctrl_s19.mode == MODE_COMPRESS);
    op_s19.decompress = packet_s19 && (lookup_ctx_ctrl_s19.mode == MODE_DECOMPRESS);
    op_s19.insert     = lookup_ctx_ctrl_s19.valid && (lookup_ctx_ctrl_s19.maint_op == MAINT_INSERT) &&
        lookup_ctx_result_s19.ctx_valid;
  end

  // Issue-order knowledge per context: learned or inserted since reset and not taken over by a
  // decompression operation. A lookup hit on any other context would return a key word that was
  // never written, so the environment sends no such packet.
  logic [SLOTS-1:0] known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (pipe_en) begin
      if ((op_s19.compress && op_s19.learned) || op_s19.insert) begin
        known_q[op_s19.index] <= 1'b1;
      end else if (op_s19.decompress) begin
        known_q[op_s19.index] <= 1'b0;
      end
    end
  end

  // a learning compression packet on its way to S23
  localparam int unsigned PREP_DELAY = CTX_DATA_STAGE - CTX_FIRST_STAGE + 1;

  logic [PREP_DELAY-1:0] learning_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learning_q <= '0;
    end else if (pipe_en) begin
      learning_q <= {learning_q[PREP_DELAY-2:0], op_s19.compress && op_s19.learned};
    end
  end

  // the property is the bound checker's, without its decompressor reference
  defparam u_dut.u_pmap_ctx_engine_formal_checker.CHECK_FORWARD = 1'b0;

  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end

    // five contexts: four table locations and one stash entry
    assume (ctx_id_s19[CTX_STASH_FLAG_BIT-1:LOCATION_W] == '0);
    if (ctx_id_s19[CTX_STASH_FLAG_BIT]) begin
      assume (ctx_id_s19[LOCATION_W-1:0] == '0);
    end

    if (op_s19.compress && !op_s19.learned) begin
      assume (known_q[op_s19.index]);
    end

    // a packet that learns its entry belongs to a profile
    if (learning_q[PREP_DELAY-1]) begin
      assume (compress_ctx_prep_s23.valid);
    end
  end

endmodule
