module pmap_ctx_engine_comp_forward_formal
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::*;
#(
    parameter bit          RTP_FLOWS     = 1'b1,
    parameter int unsigned TRIED_FORMATS = 4
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                pipe_en,
    input profile_raw_t                    [1:0][PROFILES-1:0] ctrl_profile_table,
    input format_raw_t                     [1:0][ FORMATS-1:0] ctrl_format_table,
    input decomp_fields_t                                      decomp_ctx_fields_s15,
    input pkt_ctrl_t                                           lookup_ctx_ctrl_s19,
    input phv_t                                                lookup_ctx_phv_s19,
    input pmap_lookup_pkg::lookup_result_t                     lookup_ctx_result_s19,
    input maint_t                                              lookup_ctx_maint_s19,
    input ctx_comp_prep_t                                      compress_ctx_prep_s23,
    input crc_result_t                                         crc_decompress_base_result_s23,
    input crc_columns_result_t                                 crc_ctx_columns_result_s24
);

  localparam int unsigned INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned PREP_DELAY = CTX_DATA_STAGE - CTX_FIRST_STAGE + 1;
  localparam int unsigned PROFILE_LOSS_LSB = 8;
  localparam int unsigned FORMAT_K_SN_LSB = 8;
  localparam int unsigned FORMAT_K_TS_LSB = 16;
  localparam int unsigned FORMAT_IP_ID_BIT = 6;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic                 compress;
    logic                 learned;
    logic                 bank;
    logic [PROFILE_W-1:0] profile;
  } issue_t;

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
  global_count_mask_t              ctx_ctrl_fb_count;

  // the lookup's S20 output registers
  pkt_ctrl_t                       lookup_ctx_ctrl_s20;
  phv_t                            lookup_ctx_phv_s20;
  pmap_lookup_pkg::lookup_result_t lookup_ctx_result_s20;
  maint_t                          lookup_ctx_maint_s20;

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
      lookup_ctx_maint_s20 <= lookup_ctx_maint_s19;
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
      .lookup_ctx_maint_s20          (lookup_ctx_maint_s20),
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
      .ctx_ctrl_readout_error        (ctx_ctrl_readout_error),
      .ctx_ctrl_fb_count             (ctx_ctrl_fb_count)
  );

  // start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the operation at S19, classified from the engine's inputs
  ctx_id_t ctx_id_s19;
  index_t  index_s19;
  logic    packet_s19;
  logic    compress_s19;
  logic    insert_s19;
  logic    delete_s19;
  issue_t  issue_s19;

  assign ctx_id_s19 = lookup_ctx_result_s19.ctx_id;
  assign index_s19 = ctx_id_s19[CTX_STASH_FLAG_BIT] ? index_t'(TABLE_LOCATIONS) :
      index_t'(ctx_id_s19[LOCATION_W-1:0]);
  assign packet_s19 = lookup_ctx_ctrl_s19.valid && (lookup_ctx_ctrl_s19.maint_op == MAINT_NONE) &&
      !lookup_ctx_ctrl_s19.drop && lookup_ctx_result_s19.ctx_valid;
  assign compress_s19 = packet_s19 && (lookup_ctx_ctrl_s19.mode == MODE_COMPRESS);
  assign insert_s19 = lookup_ctx_ctrl_s19.valid && (lookup_ctx_ctrl_s19.maint_op == MAINT_INSERT) &&
      lookup_ctx_result_s19.ctx_valid;
  assign delete_s19 = lookup_ctx_ctrl_s19.valid &&
      ((lookup_ctx_ctrl_s19.maint_op == MAINT_DELETE) ||
       (lookup_ctx_ctrl_s19.maint_op == MAINT_INVALIDATE)) && lookup_ctx_result_s19.ctx_valid;
  assign issue_s19 = '{
          compress: compress_s19,
          learned: lookup_ctx_result_s19.learned,
          bank: lookup_ctx_ctrl_s19.bank,
          profile: lookup_ctx_result_s19.key[16+:PROFILE_W]
      };

  // Issue-order knowledge per context: learned or inserted since reset and not deleted since,
  // with the profile of its key and the bank it was learned in, because no commit is made here. A lookup hit on any other context would return a key word
  // that was never written, so the environment sends no such packet.
  logic [CONTEXTS-1:0]                known_q;
  logic [CONTEXTS-1:0][PROFILE_W-1:0] profile_q;
  logic [CONTEXTS-1:0]                bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q   <= '0;
      profile_q <= '0;
      bank_q    <= '0;
    end else if (pipe_en) begin
      if ((compress_s19 && issue_s19.learned) || insert_s19) begin
        known_q[index_s19]   <= 1'b1;
        profile_q[index_s19] <= issue_s19.profile;
        bank_q[index_s19]    <= issue_s19.bank;
      end else if (delete_s19) begin
        known_q[index_s19] <= 1'b0;
      end
    end
  end

  // the operation whose preparation arrives at S23
  issue_t [PREP_DELAY-1:0] issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (pipe_en) begin
      issue_q <= {issue_q[PREP_DELAY-2:0], issue_s19};
    end
  end

  // tables hold still, as between commits
  profile_raw_t [1:0][PROFILES-1:0] profile_table_q;
  format_raw_t  [1:0][ FORMATS-1:0] format_table_q;

  always_ff @(posedge clk) begin
    profile_table_q <= ctrl_profile_table;
    format_table_q  <= ctrl_format_table;
  end

  // the preparation as the compressor's front end forms it
  issue_t         issue_s23;
  profile_raw_t   profile_s23;
  ctx_comp_prep_t prep;

  assign issue_s23 = issue_q[PREP_DELAY-1];
  assign profile_s23 = ctrl_profile_table[issue_s23.bank][issue_s23.profile];
  assign prep = compress_ctx_prep_s23;

  // the decompressor's own proof covers decompression, so its operations are left out here
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (ctrl_profile_table == profile_table_q);
      assume (ctrl_format_table == format_table_q);
    end

    // five contexts: four table locations and one stash entry
    assume (ctx_id_s19[CTX_STASH_FLAG_BIT-1:LOCATION_W] == '0);
    if (ctx_id_s19[CTX_STASH_FLAG_BIT]) begin
      assume (ctx_id_s19[LOCATION_W-1:0] == '0);
    end

    if (lookup_ctx_ctrl_s19.valid && (lookup_ctx_ctrl_s19.maint_op == MAINT_NONE)) begin
      assume (lookup_ctx_ctrl_s19.mode != MODE_DECOMPRESS);
    end
    if (compress_s19 && !issue_s19.learned) begin
      assume (known_q[index_s19]);
      assume (issue_s19.profile == profile_q[index_s19]);
      assume (issue_s19.bank == bank_q[index_s19]);
    end

    // every profile has a loss window
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned profile = 0; profile < PROFILES; profile++) begin
        assume (ctrl_profile_table[bank][profile][PROFILE_LOSS_LSB+:5] != '0);
      end
    end

    if (issue_s23.compress) begin
      // a packet that learns its entry belongs to a profile
      if (issue_s23.learned) begin
        assume (prep.valid);
      end

      // kind and version are the profile's, and the offsets follow the packet's fields
      assume (prep.kind == comp_kind_e'(profile_s23[1:0]));
      assume (prep.kind != COMP_KIND_INVALID);
      if (!RTP_FLOWS) begin
        assume (prep.kind != COMP_KIND_RTP);
      end
      assume (prep.ipv6 == profile_s23[2]);
      if (prep.kind == COMP_KIND_RTP) begin
        assume (prep.dts == prep.ts_scaled[15:0] - prep.sn);
        assume (prep.did == (prep.ipv6 ? 16'd0 : prep.ip_id - prep.sn));
      end

      // eligible formats suit the kind, and the offsets a format carries are its own
      for (int unsigned format = 0; format < FORMATS; format++) begin
        format_raw_t       raw;
        logic        [4:0] k_sn;
        logic        [5:0] k_ts;
        logic              carries_ts;
        logic              carries_ip_id;
        raw = ctrl_format_table[issue_s23.bank][format];
        k_sn = raw[FORMAT_K_SN_LSB+:5];
        k_ts = raw[FORMAT_K_TS_LSB+:6];
        carries_ts = k_ts != '0;
        carries_ip_id = raw[FORMAT_IP_ID_BIT];
        assume (prep.format_offsets[format] ==
                (((prep.kind != COMP_KIND_RTP) || carries_ts) && (prep.ipv6 || carries_ip_id)));
        // the rule is the same for every index, so the proof tries the first few
        if (format >= TRIED_FORMATS) begin
          assume (!prep.format_eligible[format]);
        end
        if (prep.format_eligible[format]) begin
          assume ((raw[1:0] == '0) && (k_sn != '0) && (k_sn <= 5'd16) &&
                  ((k_ts <= 6'd16) || (k_ts == 6'd32)));
          assume ((prep.kind == COMP_KIND_RTP) || !carries_ts);
          assume (!prep.ipv6 || !carries_ip_id);
        end
      end
    end
  end

endmodule
