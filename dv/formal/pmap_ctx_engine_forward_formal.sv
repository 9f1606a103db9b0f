module pmap_ctx_engine_forward_formal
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

  pmap_ctx_engine u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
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

  // tables hold still, as between two commits
  profile_raw_t [1:0][PROFILES-1:0] profile_table_q;

  always_ff @(posedge clk) begin
    profile_table_q <= ctrl_profile_table;
  end

  // the property is the bound checker's, without the none-state ghost
  defparam u_dut.u_pmap_ctx_engine_formal_checker.CHECK_NONE = 1'b0;

  function automatic logic widths_legal(input decomp_fields_t fields);
    return (32'(fields.k_sn) >= 1) && (32'(fields.k_sn) <= 16) &&
        ((32'(fields.k_ts) <= 16) || (32'(fields.k_ts) == 32)) &&
        (fields.carries_ts == (fields.k_ts != '0));
  endfunction

  // environment
  ctx_id_t ctx_id_s19;

  assign ctx_id_s19 = lookup_ctx_result_s19.ctx_id;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (ctrl_profile_table == profile_table_q);
    end

    // five contexts: four table locations and one stash entry
    assume (ctx_id_s19[CTX_STASH_FLAG_BIT-1:LOCATION_W] == '0);
    if (ctx_id_s19[CTX_STASH_FLAG_BIT]) begin
      assume (ctx_id_s19[LOCATION_W-1:0] == '0);
    end

    // Widths a format entry can give, also on the fields that fill the engine's stages before
    // the first enabled cycles, which reach S25 with no input behind them.
    assume (widths_legal(decomp_ctx_fields_s15));
    assume (widths_legal(ctx_decomp_fields_s25));
  end

endmodule
