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

  crc_columns_request_t ctx_crc_columns_request_s23;
  pkt_ctrl_t            ctx_compress_ctrl_s25;
  phv_t                 ctx_compress_phv_s25;
  ctx_comp_result_t     ctx_compress_result_s25;
  pkt_ctrl_t            ctx_decomp_ctrl_s25;
  phv_t                 ctx_decomp_phv_s25;
  decomp_result_t       ctx_decomp_result_s25;
  decomp_fields_t       ctx_decomp_fields_s25;
  ctx_key_t             ctx_decomp_key_s25;
  logic                 ctx_ctrl_readout_valid;
  ctx_key_t             ctx_ctrl_readout_key;
  ctx_word_t            ctx_ctrl_readout_state;
  logic                 ctx_ctrl_readout_error;

  // Fields and CRC columns at the proof widths, with SN, DTS, DID and IP ID of CTX_SN_FIELD_W bits
  // and TS_scaled of CTX_TS_FIELD_W bits. The narrow build checks CRC-3 alone over those fields and
  // the first bytes of the image end, so every other column is zero.
  localparam int unsigned PROOF_END_BYTES = 2;
  localparam crc_value_t CRC_PROOF_MASK = crc_value_t'((64'(1) << CRC_WIDTH_BITS[0]) - 64'(1));

  function automatic int unsigned column_bits(input int unsigned field);
    case (field)
      CTX_COLUMN_SN, CTX_COLUMN_DTS, CTX_COLUMN_DID: return CTX_SN_FIELD_W;
      CTX_COLUMN_TS_LOW: return (CTX_TS_FIELD_W > 16) ? 16 : CTX_TS_FIELD_W;
      default: return (CTX_TS_FIELD_W > 16) ? CTX_TS_FIELD_W - 16 : 0;
    endcase
  endfunction

  function automatic decomp_fields_t proof_fields(input decomp_fields_t fields);
    decomp_fields_t narrow;
    narrow             = fields;
    narrow.sn          = fields.sn & CTX_SN_FIELD_MASK;
    narrow.ts_scaled   = fields.ts_scaled & CTX_TS_FIELD_MASK;
    narrow.ip_id       = fields.ip_id & CTX_SN_FIELD_MASK;
    narrow.dynamic.dts = fields.dynamic.dts & CTX_SN_FIELD_MASK;
    narrow.dynamic.did = fields.dynamic.did & CTX_SN_FIELD_MASK;
`ifdef PMAP_PROOF_NARROW
    narrow.crc_index = CRC_INDEX_3;
    narrow.crc       = fields.crc & CRC_PROOF_MASK;
`endif
    return narrow;
  endfunction

  function automatic crc_columns_result_t proof_columns(input crc_columns_result_t result);
    crc_columns_result_t narrow;
    narrow = result;
    for (int unsigned field = 0; field < CRC_COLUMN_FIELDS; field++) begin
      for (int unsigned bit_index = 0; bit_index < CRC_FIELD_W; bit_index++) begin
        if (bit_index >= column_bits(field)) begin
          narrow.columns[field][bit_index] = '0;
        end
`ifdef PMAP_PROOF_NARROW
        narrow.columns[field][bit_index] &= CRC_PROOF_MASK;
`endif
      end
    end
`ifdef PMAP_PROOF_NARROW
    for (int unsigned distance = 0; distance < CRC_END_BYTES; distance++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        narrow.end_columns[distance][bit_index] &= CRC_PROOF_MASK;
        if (distance >= PROOF_END_BYTES) begin
          narrow.end_columns[distance][bit_index] = '0;
        end
      end
    end
`endif
    return narrow;
  endfunction

  decomp_fields_t      proof_fields_s15;
  crc_result_t         proof_base_s23;
  crc_columns_result_t proof_columns_s24;

  assign proof_fields_s15  = proof_fields(decomp_ctx_fields_s15);
  assign proof_columns_s24 = proof_columns(crc_ctx_columns_result_s24);

  always_comb begin
    proof_base_s23 = crc_decompress_base_result_s23;
`ifdef PMAP_PROOF_NARROW
    proof_base_s23.value &= CRC_PROOF_MASK;
`endif
  end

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
      .decomp_ctx_fields_s15         (proof_fields_s15),
      .lookup_ctx_ctrl_s20           (lookup_ctx_ctrl_s20),
      .lookup_ctx_phv_s20            (lookup_ctx_phv_s20),
      .lookup_ctx_result_s20         (lookup_ctx_result_s20),
      .compress_ctx_prep_s23         (compress_ctx_prep_s23),
      .crc_decompress_base_result_s23(proof_base_s23),
      .ctx_crc_columns_request_s23   (ctx_crc_columns_request_s23),
      .crc_ctx_columns_result_s24    (proof_columns_s24),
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

  // a format sends SN in 1 to all of its bits, and TS_scaled in up to half or all of its bits
  function automatic logic widths_legal(input decomp_fields_t fields);
    return (32'(fields.k_sn) >= 1) && (32'(fields.k_sn) <= CTX_SN_FIELD_W) &&
        ((32'(fields.k_ts) <= CTX_TS_FIELD_W / 2) || (32'(fields.k_ts) == CTX_TS_FIELD_W)) &&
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
    assume (ctx_decomp_fields_s25 == proof_fields(ctx_decomp_fields_s25));
  end

endmodule
