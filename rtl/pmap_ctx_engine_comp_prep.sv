module pmap_ctx_engine_comp_prep
  import pmap_pkg::*;
  import pmap_format_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::ctx_comp_prep_t;
  import pmap_compress_pkg::COMP_KIND_RTP;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 pipe_en,
    // only the bank and profile of S21 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_slots_t                           engine_comp_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  profile_raw_t     [1:0][PROFILES-1:0] ctrl_profile_table,
    input  format_raw_t      [1:0][ FORMATS-1:0] ctrl_format_table,
    input  ctx_comp_prep_t                       compress_ctx_prep_s23,
    input  ctx_value_t                           engine_comp_time_s23,
    input  ctx_word_t                            engine_comp_word_s23,
    // the carrier and reserved bits of an element are not the loop's
    /* verilator lint_off UNUSEDSIGNAL */
    input  fb_element_t                          engine_comp_element_s23,
    /* verilator lint_on UNUSEDSIGNAL */
    output ctx_comp_packet_t                     prep_comp_packet_s24,
    output ctx_comp_typed_t                      prep_comp_typed_s24,
    output ctx_comp_body_t                       prep_comp_body_s24
);

  localparam int unsigned PROFILE_STAGE = 22;

  // s22: one-hot table selects, registered from S21 with one copy per group of at most
  // 64 select inputs, so that the slot's bank and profile do not drive the whole table
  // multiplexers. The copies hold the complement, so that no register holding the bank
  // itself can be merged into one of them.
  localparam int unsigned PROFILE_W_BITS = $bits(ctx_profile_t);
  localparam int unsigned PROFILE_COPIES = (PROFILE_W_BITS + 63) / 64;
  localparam int unsigned FORMAT_GROUP = 2;
  localparam int unsigned FORMAT_COPIES = FORMATS / FORMAT_GROUP;
  localparam int unsigned TS_IMPLIED_WIDTH = 16;
  localparam ctx_ts_t TS_IMPLIED_OFFSET = 32'h0000_8000;

  typedef logic [1:0][PROFILES-1:0] profile_select_t;
  typedef logic [1:0] bank_select_t;

  profile_select_t [PROFILE_COPIES-1:0] profile_select_n_s22;
  bank_select_t    [ FORMAT_COPIES-1:0] bank_select_n_s22;
  profile_select_t                      profile_select_s21;
  bank_select_t                         bank_select_s21;

  always_comb begin
    profile_select_s21 = '0;
    profile_select_s21[engine_comp_slot[PROFILE_STAGE-1].bank][engine_comp_slot[PROFILE_STAGE-1].profile] = 1'b1;
    bank_select_s21 = '0;
    bank_select_s21[engine_comp_slot[PROFILE_STAGE-1].bank] = 1'b1;
  end

  for (genvar copy = 0; copy < PROFILE_COPIES; copy++) begin : g_profile_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        profile_select_n_s22[copy] <= ~profile_select_t'(1);
      end else if (pipe_en) begin
        profile_select_n_s22[copy] <= ~profile_select_s21;
      end
    end
  end

  for (genvar copy = 0; copy < FORMAT_COPIES; copy++) begin : g_bank_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_select_n_s22[copy] <= ~bank_select_t'(1);
      end else if (pipe_en) begin
        bank_select_n_s22[copy] <= ~bank_select_s21;
      end
    end
  end

  // s22: profile and format table of the packet's bank; the format checks that need
  // no window come with the preparation record
  ctx_profile_t profile_s22;

  always_comb begin
    logic [PROFILE_W_BITS-1:0] entry;
    logic [PROFILE_W_BITS-1:0] picked;
    picked = '0;
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned profile = 0; profile < PROFILES; profile++) begin
        entry = profile_fields(ctrl_profile_table[bank][profile]);
        for (int unsigned index = 0; index < PROFILE_W_BITS; index++) begin
          picked[index] |=
              !profile_select_n_s22[index*PROFILE_COPIES/PROFILE_W_BITS][bank][profile] &&
              entry[index];
        end
      end
    end
    profile_s22 = picked;
  end

  logic [FORMATS-1:0][4:0] sn_width_s22;
  logic [FORMATS-1:0][5:0] ts_width_s22;
  ctx_value_t [FORMATS-1:0] sn_p_s22;
  ctx_ts_t [FORMATS-1:0] ts_p_s22;

  always_comb begin
    for (int unsigned format = 0; format < FORMATS; format++) begin
      // only the widths and interval offsets of an entry are the loop's
      /* verilator lint_off UNUSEDSIGNAL */
      format_raw_t   raw;
      format_entry_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      raw = '0;
      for (int unsigned bank = 0; bank < 2; bank++) begin
        raw |= {$bits(format_raw_t) {!bank_select_n_s22[format/FORMAT_GROUP][bank]}} &
            ctrl_format_table[bank][format];
      end
      entry = format_fields(raw);
      sn_width_s22[format] = entry.k_sn;
      ts_width_s22[format] = entry.k_ts;
      sn_p_s22[format] = {{(CTX_VALUE_W - OFFSET_P_W) {entry.p_sn[OFFSET_P_W-1]}}, entry.p_sn};
      ts_p_s22[format] = {{(CTX_TS_W - OFFSET_P_W) {entry.p_ts[OFFSET_P_W-1]}}, entry.p_ts};
    end
  end

  // the kind, limits and the windows' table fields come from the record of S22 only
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_profile_t                    profile_s23;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [FORMATS-1:0][4:0] sn_width_s23;
  logic         [FORMATS-1:0][5:0] ts_width_s23;
  ctx_value_t   [FORMATS-1:0]      sn_p_s23;
  ctx_ts_t      [FORMATS-1:0]      ts_p_s23;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      profile_s23  <= profile_s22;
      sn_width_s23 <= sn_width_s22;
      ts_width_s23 <= ts_width_s22;
      sn_p_s23     <= sn_p_s22;
      ts_p_s23     <= ts_p_s22;
    end
  end

  // s23: packet constants, one add each
  // the marker and length facts are already in the eligible formats, and validity is
  // the slot's
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_comp_prep_t   prep;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_comp_packet_t packet_s23;
  ctx_value_t       time_s24;
  logic             master_s23;

  assign prep = compress_ctx_prep_s23;

  // an element or insert has no preparation record, so its kind is the profile's
  ctx_op_e op_s23;

  assign op_s23 = engine_comp_slot[CTX_DATA_STAGE].op;
  logic no_prep_s23;

  assign no_prep_s23 = (op_s23 == CTX_OP_FEEDBACK) || (op_s23 == CTX_OP_INSERT);
  assign master_s23 = no_prep_s23 ? (profile_s23.kind != 2'(COMP_KIND_RTP)) :
      (prep.kind != COMP_KIND_RTP);

  always_comb begin
    ctx_value_t sn_delta;
    packet_s23                 = '0;
    packet_s23.master          = master_s23;
    packet_s23.ipv6            = no_prep_s23 ? profile_s23.ipv6 : prep.ipv6;
    packet_s23.loss_window     = profile_s23.loss_window;
    packet_s23.refresh_packets = profile_s23.refresh_packets;
    packet_s23.refresh_last    = profile_s23.refresh_packets - 1'b1;
    packet_s23.refresh_timed   = profile_s23.refresh_time != '0;
    packet_s23.ir_format       = profile_s23.ir_format;
    packet_s23.ir_dyn_format   = profile_s23.ir_dyn_format;
    packet_s23.carries_offsets = prep.format_offsets;
    packet_s23.sn_width        = sn_width_s23;
    packet_s23.static_ok       = prep.format_eligible;

    // a master sequence moves its anchor with every packet, so its step is one
    packet_s23.sn              = master_s23 ? '0 : prep.sn;
    packet_s23.ts              = master_s23 ? '0 : prep.ts_scaled;
    sn_delta                   = master_s23 ? ctx_value_t'(1) : prep.sn;
    for (int unsigned format = 0; format < FORMATS; format++) begin
      logic implied;
      implied = !master_s23 && (ts_width_s23[format] == '0);
      packet_s23.sn_offset[format] = sn_delta + sn_p_s23[format];

      // a timestamp left out is decoded from SN + DTS with p = 32,768 and must fit there
      packet_s23.ts_width[format] = implied ? 6'(TS_IMPLIED_WIDTH) : ts_width_s23[format];
      packet_s23.ts_offset[format] = packet_s23.ts +
          (implied ? TS_IMPLIED_OFFSET : ts_p_s23[format]);
    end
    packet_s23.sn_negated = master_s23 ? '1 : -prep.sn;
    packet_s23.ts_negated = -packet_s23.ts;

    packet_s23.dts = master_s23 ? '0 : prep.dts;
    packet_s23.ip_id = prep.ipv6 ? '0 : prep.ip_id;
    packet_s23.did = (master_s23 || prep.ipv6) ? '0 : prep.did;
    packet_s23.ip_id_before = prep.ip_id - 1'b1;
    packet_s23.ip_id_after = prep.ipv6 ? '0 : prep.ip_id + 1'b1;
    packet_s23.residue = master_s23 ? '0 : prep.residue;

    packet_s23.tos = prep.dynamic.tos;
    packet_s23.ttl = prep.dynamic.ttl;
    packet_s23.df = prep.dynamic.df;
    packet_s23.checksum_present = prep.dynamic.checksum_present;
    packet_s23.padding = prep.dynamic.padding;
    packet_s23.payload_type = prep.dynamic.payload_type;
    packet_s23.growth_format = prep.growth_format;
    packet_s23.growth_ir = prep.growth_ir;
    packet_s23.growth_ir_dyn = prep.growth_ir_dyn;

    packet_s23.now = engine_comp_time_s23;
    packet_s23.now_less_period = {1'b0, engine_comp_time_s23} - {1'b0, profile_s23.refresh_time};
    // the packet at S24 is the one ahead at S25 next cycle; its time is the last
    // refresh time if it turns out to be an IR of this context
    packet_s23.due_after_ahead = packet_s23.refresh_timed &&
        period_due(packet_s23.now_less_period, engine_comp_time_s23, time_s24);

    packet_s23.feedback = op_s23 == CTX_OP_FEEDBACK;
    packet_s23.insert = op_s23 == CTX_OP_INSERT;
    packet_s23.insert_comp = engine_comp_slot[CTX_DATA_STAGE].comp_key;
    packet_s23.element_kind = engine_comp_element_s23.kind;
    packet_s23.element_mode = engine_comp_element_s23.mode;
    packet_s23.element_tag = engine_comp_element_s23.incarnation;
    packet_s23.element_sn = engine_comp_element_s23.sn;
    packet_s23.loss_zero = profile_s23.loss_window == '0;
    packet_s23.unconfirmed_last = {profile_s23.loss_window, 1'b0} - 1'b1;
  end

  // s23: the word read from the state memory, with its gaps
  always_ff @(posedge clk) begin
    if (pipe_en) begin
      prep_comp_packet_s24 <= packet_s23;
      prep_comp_typed_s24  <= comp_typed(engine_comp_word_s23);
      prep_comp_body_s24   <= comp_body(engine_comp_word_s23, master_s23);
      time_s24             <= engine_comp_time_s23;
    end
  end

endmodule
