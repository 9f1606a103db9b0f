module pmap_classifier
  import pmap_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   pipe_en,
    input  pkt_ctrl_t                              parser_class_ctrl_s12,
    input  phv_t                                   parser_class_phv_s12,
    input  maint_t                                 parser_class_maint_s12,
    input  parse_status_e                          parser_class_status_s12,
    input  class_entry_t  [1:0][CLASS_ENTRIES-1:0] ctrl_class_table,
    output pkt_ctrl_t                              class_lookup_ctrl_s15,
    output phv_t                                   class_lookup_phv_s15,
    output maint_t                                 class_lookup_maint_s15,
    output class_key_t                             class_lookup_key_s15
);

  typedef struct packed {
    mode_e                mode;
    logic [PROFILE_W-1:0] profile;
  } flow_choice_t;

  localparam int unsigned CHOICE_W = $bits(flow_choice_t);

  // result words of both banks, the reserved bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  class_result_t [1:0][CLASS_ENTRIES-1:0] table_result;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned entry = 0; entry < CLASS_ENTRIES; entry++) begin
        table_result[bank][entry] = class_result_t'(ctrl_class_table[bank][entry].result);
      end
    end
  end

  // flow key
  class_key_t match_key_s12;

  always_comb begin
    match_key_s12           = '0;
    match_key_s12.carrier   = parser_class_ctrl_s12.user.carrier;
    match_key_s12.port      = parser_class_ctrl_s12.port;
    match_key_s12.direction = parser_class_ctrl_s12.user.direction;
    if (parser_class_phv_s12.ip_valid) begin
      match_key_s12.ip_version6  = parser_class_phv_s12.ip.version6;
      match_key_s12.protocol     = parser_class_phv_s12.ip.protocol;
      match_key_s12.src_addr_low = parser_class_phv_s12.ip.src_addr[31:0];
      match_key_s12.dst_addr_low = parser_class_phv_s12.ip.dst_addr[31:0];
    end
    if (parser_class_phv_s12.udp_valid) begin
      match_key_s12.src_port = parser_class_phv_s12.udp.src_port;
      match_key_s12.dst_port = parser_class_phv_s12.udp.dst_port;
    end
  end

  // S13 ternary match against the packet's bank
  class_entry_t [CLASS_ENTRIES-1:0] match_entries_s12;
  logic [CLASS_ENTRIES-1:0][CLASS_KEY_W-1:0] match_entry_key_s12;
  logic [CLASS_ENTRIES-1:0][CLASS_KEY_W-1:0] match_entry_mask_s12;
  logic [CLASS_ENTRIES-1:0] match_entry_valid_s12;
  logic [CLASS_ENTRIES-1:0] match_vector_s12;

  assign match_entries_s12 = ctrl_class_table[parser_class_ctrl_s12.bank];

  always_comb begin
    for (int unsigned entry = 0; entry < CLASS_ENTRIES; entry++) begin
      match_entry_key_s12[entry]   = match_entries_s12[entry].key[CLASS_KEY_W-1:0];
      match_entry_mask_s12[entry]  = match_entries_s12[entry].mask[CLASS_KEY_W-1:0];
      match_entry_valid_s12[entry] = table_result[parser_class_ctrl_s12.bank][entry].valid;
    end
  end

  pmap_tcam_match #(
      .KEY_W  (CLASS_KEY_W),
      .ENTRIES(CLASS_ENTRIES)
  ) u_match (
      .entry_key  (match_entry_key_s12),
      .entry_mask (match_entry_mask_s12),
      .entry_valid(match_entry_valid_s12),
      .key        (match_key_s12),
      .match      (match_vector_s12)
  );

  pkt_ctrl_t                         match_pick_ctrl_s13;
  phv_t                              match_pick_phv_s13;
  maint_t                            match_pick_maint_s13;
  parse_status_e                     match_pick_status_s13;
  class_key_t                        match_pick_key_s13;
  logic          [CLASS_ENTRIES-1:0] match_pick_vector_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_pick_ctrl_s13   <= '0;
      match_pick_status_s13 <= PARSE_OK;
      match_pick_vector_s13 <= '0;
    end else if (pipe_en) begin
      match_pick_ctrl_s13   <= parser_class_ctrl_s12;
      match_pick_status_s13 <= parser_class_status_s12;
      match_pick_vector_s13 <= match_vector_s12;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      match_pick_phv_s13   <= parser_class_phv_s12;
      match_pick_maint_s13 <= parser_class_maint_s12;
      match_pick_key_s13   <= match_key_s12;
    end
  end

  // S14 priority pick
  logic [CLASS_ENTRIES-1:0][CHOICE_W-1:0] pick_entry_choice_s13;
  logic                                   pick_hit_s13;
  logic [     CHOICE_W-1:0]               pick_choice_s13;

  always_comb begin
    for (int unsigned entry = 0; entry < CLASS_ENTRIES; entry++) begin
      flow_choice_t choice;
      choice.mode                  = table_result[match_pick_ctrl_s13.bank][entry].mode;
      choice.profile               = table_result[match_pick_ctrl_s13.bank][entry].profile;
      pick_entry_choice_s13[entry] = choice;
    end
  end

  pmap_tcam_pick #(
      .ENTRIES (CLASS_ENTRIES),
      .RESULT_W(CHOICE_W)
  ) u_pick (
      .match       (match_pick_vector_s13),
      .entry_result(pick_entry_choice_s13),
      .hit         (pick_hit_s13),
      .result      (pick_choice_s13)
  );

  pkt_ctrl_t     pick_decide_ctrl_s14;
  phv_t          pick_decide_phv_s14;
  maint_t        pick_decide_maint_s14;
  parse_status_e pick_decide_status_s14;
  class_key_t    pick_decide_key_s14;
  logic          pick_decide_hit_s14;
  flow_choice_t  pick_decide_choice_s14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_decide_ctrl_s14   <= '0;
      pick_decide_status_s14 <= PARSE_OK;
      pick_decide_hit_s14    <= 1'b0;
    end else if (pipe_en) begin
      pick_decide_ctrl_s14   <= match_pick_ctrl_s13;
      pick_decide_status_s14 <= match_pick_status_s13;
      pick_decide_hit_s14    <= pick_hit_s13;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      pick_decide_phv_s14    <= match_pick_phv_s13;
      pick_decide_maint_s14  <= match_pick_maint_s13;
      pick_decide_key_s14    <= match_pick_key_s13;
      pick_decide_choice_s14 <= flow_choice_t'(pick_choice_s13);
    end
  end

  // S15 decision
  logic      decide_packet_s14;
  logic      decide_carrier_pass_s14;
  pkt_ctrl_t decide_ctrl_s14;

  assign decide_packet_s14 = pick_decide_ctrl_s14.valid &&
      (pick_decide_ctrl_s14.maint_op == MAINT_NONE);
  assign decide_carrier_pass_s14 = !pick_decide_ctrl_s14.carrier_cfg.enable ||
      (pick_decide_ctrl_s14.carrier_cfg.mode == MODE_PASS) ||
      (pick_decide_ctrl_s14.carrier_cfg.mode == MODE_RESERVED);

  always_comb begin
    decide_ctrl_s14 = pick_decide_ctrl_s14;
    if (decide_packet_s14) begin
      decide_ctrl_s14.drop    = 1'b0;
      decide_ctrl_s14.reason  = REASON_NONE;
      decide_ctrl_s14.mode    = pick_decide_ctrl_s14.carrier_cfg.mode;
      decide_ctrl_s14.profile = pick_decide_ctrl_s14.carrier_cfg.profile;
      if (decide_carrier_pass_s14) begin
        decide_ctrl_s14.mode = MODE_PASS;
      end else if (pick_decide_status_s14 == PARSE_TRUNCATED) begin
        decide_ctrl_s14.drop   = 1'b1;
        decide_ctrl_s14.reason = REASON_DROP_TRUNC;
      end else if (pick_decide_status_s14 != PARSE_OK) begin
        decide_ctrl_s14.drop   = 1'b1;
        decide_ctrl_s14.reason = REASON_DROP_PARSE;
      end else if (pick_decide_hit_s14) begin
        decide_ctrl_s14.mode    = pick_decide_choice_s14.mode;
        decide_ctrl_s14.profile = pick_decide_choice_s14.profile;
      end
      // the reserved mode acts as pass and never leaves the block
      if (!decide_ctrl_s14.drop &&
          ((decide_ctrl_s14.mode == MODE_PASS) || (decide_ctrl_s14.mode == MODE_RESERVED))) begin
        decide_ctrl_s14.mode   = MODE_PASS;
        decide_ctrl_s14.reason = REASON_PASS_CONFIG;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_lookup_ctrl_s15 <= '0;
    end else if (pipe_en) begin
      class_lookup_ctrl_s15 <= decide_ctrl_s14;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      class_lookup_phv_s15   <= pick_decide_phv_s14;
      class_lookup_maint_s15 <= pick_decide_maint_s14;
      class_lookup_key_s15   <= pick_decide_key_s14;
    end
  end

endmodule
