module pmap_ctx_engine_tb;
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_ctx_engine_ref_pkg::*;

  typedef pmap_compress_pkg::ctx_comp_prep_t prep_t;
  typedef pmap_compress_pkg::ctx_comp_result_t result_t;

  localparam int SLOTS_DEFAULT = 60000;
  localparam int WIDE_SLOTS_DEFAULT = 5000;
  localparam int WIDE_GAP = 8;
  localparam int WIDE_GOAL = 100;
  localparam int WIDE_NARROW_FORMATS = 6;
  localparam int SN_WHOLE = 16;
  localparam int PROFILE_IP_ONLY = 0;
  localparam int ERROR_LIMIT = 12;
  localparam int LOOP_DEPTH = 6;
  localparam int PRIOR_DEPTH = 4;
  localparam int POST_DEPTH = 4;
  localparam int POOL = 6;
  localparam int POOL_W = $clog2(POOL);
  localparam int MODE_FREE = 0;
  localparam int MODE_COMP = 1;
  localparam int MODE_DECOMP = 2;
  localparam int COVER_OUTCOMES = 8;
  localparam int OUTCOME_KEEP_INDEX = 6;
  localparam int OUTCOME_SENT_INDEX = 7;
  localparam int LIMIT_PACKETS = 16400;
  localparam int LATE_ACK_PROFILE = PROFILE_RTP;
  localparam bit LATE_ACK_BANK = 1'b1;
  localparam int LATE_ACK_WINDOW = 3;

  typedef logic [POOL_W-1:0] pool_t;

  // context ids: table locations and stash entries, few so that they meet often
  localparam ctx_id_t ID_POOL[POOL] = '{
      ctx_id_t'(1),
      ctx_id_t'(2),
      ctx_id_t'(TABLE_LOCATIONS - 1),
      ctx_id_t'(5),
      {1'b1, (CTX_ID_W - 1)'(0)},
      {1'b1, (CTX_ID_W - 1)'(STASH_DEPTH - 1)}
  };

  logic                                                clk;
  logic                                                rst_n;
  logic                                                rst_n_sample;
  logic                                                pipe_en;
  profile_raw_t                    [1:0][PROFILES-1:0] ctrl_profile_table;
  format_raw_t                     [1:0][ FORMATS-1:0] ctrl_format_table;
  decomp_fields_t                                      decomp_ctx_fields_s15;
  pkt_ctrl_t                                           lookup_ctx_ctrl_s20;
  phv_t                                                lookup_ctx_phv_s20;
  maint_t                                              lookup_ctx_maint_s20;
  global_count_mask_t                                  ctx_ctrl_fb_count;
  pmap_lookup_pkg::lookup_result_t                     lookup_ctx_result_s20;
  prep_t                                               compress_ctx_prep_s23;
  crc_result_t                                         crc_decompress_base_result_s23;
  crc_columns_request_t                                ctx_crc_columns_request_s23;
  crc_columns_result_t                                 crc_ctx_columns_result_s24;
  pkt_ctrl_t                                           ctx_compress_ctrl_s25;
  phv_t                                                ctx_compress_phv_s25;
  result_t                                             ctx_compress_result_s25;
  // the engine sets only the drop, reason, format and outcome of the control
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_ctrl_t                                           ctx_decomp_ctrl_s25;
  /* verilator lint_on UNUSEDSIGNAL */
  phv_t                                                ctx_decomp_phv_s25;
  decomp_result_t                                      ctx_decomp_result_s25;
  decomp_fields_t                                      ctx_decomp_fields_s25;
  ctx_key_t                                            ctx_decomp_key_s25;
  logic                                                ctx_ctrl_readout_valid;
  ctx_key_t                                            ctx_ctrl_readout_key;
  ctx_word_t                                           ctx_ctrl_readout_state;
  logic                                                ctx_ctrl_readout_error;
  logic                                                ctx_feedback_valid;
  fb_element_t                                         ctx_feedback_element;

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
      .ctx_feedback_valid            (ctx_feedback_valid),
      .ctx_feedback_element          (ctx_feedback_element),
      .ctx_ctrl_fb_count             (ctx_ctrl_fb_count)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // the reset as the top's reset wrapper samples it for the state writes
  always @(posedge clk) rst_n_sample <= rst_n;

  // ---------------------------------------------------------------- configuration

  profile_t                         profiles           [2][  PROFILES];
  format_t                          formats            [2][   FORMATS];
  crc_config_t                      crc_configs        [2][CRC_WIDTHS];
  crc_value_t                       column_table       [2][CRC_WIDTHS] [COLUMN_REACH][8];

  // tables of the whole-width phase, driven once the random phase has drained
  profile_raw_t [1:0][PROFILES-1:0] wide_profile_table;
  format_raw_t  [1:0][ FORMATS-1:0] wide_format_table;
  int                               wide_start;
  bit                               wide_phase;

  function automatic int pick(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic void make_tables();
    int kinds[PROFILES];
    bit ipv6s[PROFILES];
    for (int index = 0; index < PROFILES; index++) begin
      kinds[index] = index % 3;
      ipv6s[index] = 1'((index / 3) % 2);
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PROFILES; index++) begin
        profile_t profile;
        profile.kind = kinds[index];
        profile.ipv6 = ipv6s[index];
        profile.loss_window = chance(70) ? pick(1, 4) : pick(5, 31);
        profile.failure_limit = chance(30) ? 0 : pick(1, 4);
        profile.refresh_packets = chance(25) ? 0 : pick(1, 40);
        profile.refresh_time = chance(50) ? 0 : pick(1, 3);
        profile.ir_format = pick(0, 15);
        profile.ir_dyn_format = pick(0, 15);
        profile.format_mask = chance(20) ? pick(0, 65535) : (MASK16 & ~(1 << pick(0, 15)));
        profile.sn_width_min = pick(1, 6);
        profile.ts_width_min = pick(0, 6);
        profiles[bank][index] = profile;
        ctrl_profile_table[bank][index] = profile_raw(profile);
      end
      for (int index = 0; index < FORMATS; index++) begin
        format_t format;
        format.packet_type = chance(90) ? 0 : pick(1, 3);
        format.crc_index = pick(0, 3);
        format.carries_length = chance(40);
        format.carries_marker = chance(40);
        format.carries_ip_id = chance(40);
        format.k_sn = chance(90) ? pick(2, 9) : pick(10, 17);
        case (pick(
            0, 5
        ))
          0, 1: format.k_ts = 0;
          2, 3: format.k_ts = pick(1, 10);
          4: format.k_ts = chance(50) ? 16 : pick(11, 15);
          default: format.k_ts = chance(80) ? 32 : 20;
        endcase
        format.p_sn = chance(70) ? (pick(0, 4) - 1) & 32'hFF : pick(0, 255);
        format.p_ts = chance(70) ? (pick(0, 4) - 1) & 32'hFF : pick(0, 255);
        formats[bank][index] = format;
        ctrl_format_table[bank][index] = format_raw(format);
      end
      for (int select = 0; select < CRC_WIDTHS; select++) begin
        crc_config_t setting;
        setting.width = crc_width(select);
        setting.polynomial = $urandom() | 1;
        setting.initial_value = $urandom();
        setting.final_xor = chance(50) ? '0 : $urandom();
        setting.reflect_in = chance(50);
        setting.reflect_out = chance(50);
        if ((select == 3) && chance(50)) begin
          setting.polynomial = 32'h04C1_1DB7;
          setting.initial_value = '1;
          setting.final_xor = '1;
          setting.reflect_in = 1;
          setting.reflect_out = 1;
        end
        crc_configs[bank][select] = setting;
        for (int distance = 0; distance < COLUMN_REACH; distance++) begin
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            column_table[bank][select][distance][bit_index] =
                crc_column(setting, distance, bit_index);
          end
        end
      end
    end
  endfunction

  // Narrow formats come first and whole-width SN formats fill the rest, half of the profiles
  // admitting only the whole width. Every whole-width format has k_ts 0 or 32, so only its SN
  // decides, and most offsets are negative, which puts a above b even for a master sequence.
  function automatic void make_wide_tables();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PROFILES; index++) begin
        profile_t profile;
        profile.kind = index % 3;
        profile.ipv6 = 1'((index / 3) % 2);
        profile.loss_window = pick(1, 6);
        profile.failure_limit = pick(0, 4);
        profile.refresh_packets = chance(70) ? 0 : pick(20, 60);
        profile.refresh_time = 0;
        profile.ir_format = pick(0, 15);
        profile.ir_dyn_format = pick(0, 15);
        profile.format_mask = chance(60) ? MASK16 : (pick(0, 65535) | 32'hFFC0);
        profile.sn_width_min = chance(50) ? SN_WHOLE : pick(1, 4);
        profile.ts_width_min = 0;
        profiles[bank][index] = profile;
        wide_profile_table[bank][index] = profile_raw(profile);
      end
      for (int index = 0; index < FORMATS; index++) begin
        format_t format;
        bit      rtp_format;
        format.packet_type = 0;
        format.crc_index = pick(0, 3);
        format.carries_length = chance(85);
        format.p_ts = (pick(0, 4) - 1) & 32'hFF;
        if (index < WIDE_NARROW_FORMATS) begin
          rtp_format = chance(50);
          format.k_sn = pick(2, 10);
          format.p_sn = (pick(0, 4) - 1) & 32'hFF;
          format.carries_ip_id = chance(50);
        end else begin
          rtp_format = index[0];
          format.k_sn = SN_WHOLE;
          format.carries_ip_id = index[1];
          case (pick(
              0, 7
          ))
            0: format.p_sn = 32'hFE;
            1: format.p_sn = (-pick(3, 40)) & 32'hFF;
            2: format.p_sn = 32'h80;
            3: format.p_sn = (-pick(41, 127)) & 32'hFF;
            4: format.p_sn = chance(50) ? 32'hFF : 32'h00;
            5: format.p_sn = pick(1, 127);
            default: format.p_sn = pick(0, 255);
          endcase
        end
        format.carries_marker = rtp_format;
        format.k_ts = rtp_format ? 32 : 0;
        formats[bank][index] = format;
        wide_format_table[bank][index] = format_raw(format);
      end
    end
  endfunction

  // the column helper: a registered lookup of the columns of five 16-bit fields and of the
  // last twelve image bytes
  function automatic crc_columns_result_t columns_of(crc_columns_request_t request);
    crc_columns_result_t result;
    result.valid = request.valid;
    for (int field = 0; field < CRC_COLUMN_FIELDS; field++) begin
      for (int field_bit = 0; field_bit < CRC_FIELD_W; field_bit++) begin
        int distance;
        distance = int'(request.distance[field]) + field_bit / 8;
        result.columns[field][field_bit] = (distance < CRC_COLUMN_REACH_BYTES) ?
            column_table[request.bank][request.select][distance][field_bit%8] : '0;
      end
    end
    for (int distance = 0; distance < END_BYTES; distance++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        result.end_columns[distance][bit_index] =
            column_table[request.bank][request.select][distance][bit_index];
      end
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (pipe_en) crc_ctx_columns_result_s24 <= columns_of(ctx_crc_columns_request_s23);
  end

  // ---------------------------------------------------------------- slots

  // One operation in admission order with every input it presents and every output
  // and state write the sequential models expect of it.
  // Members are read through handles, which the unused-signal check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class slot_c;
    pkt_ctrl_t                       ctrl;
    phv_t                            phv;
    pmap_lookup_pkg::lookup_result_t result;
    maint_t                          maint;
    global_count_mask_t              expect_fb_count;
    decomp_fields_t                  fields;
    prep_t                           prep;
    crc_value_t                      base;
    ctx_op_e                         op;
    ctx_id_t                         id;
    bit                              expect_write;
    ctx_word_t                       expect_word;
    bit                              expect_readout;
    bit                              expect_readout_error;
    ctx_word_t                       expect_readout_state;
    comp_outcome_t                   comp;
    decomp_outcome_t                 decomp;
    ctx_word_t                       decomp_after;
    bit                              expect_element;
    fb_element_t                     element;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // bookkeeping of each context id, as the lookup would hold it
  typedef struct {
    int          mode;
    int          profile;
    int          kind;
    bit          ipv6;
    bit          known;
    word_t       word;
    // far-end flow of a compression or decompression context
    int          sn;
    logic [31:0] ts;
    int          ip_id;
    int          dts;
    int          did;
    int          tos;
    int          ttl;
    bit          df;
    bit          checksum_present;
    bit          key_checksum;
    bit          padding;
    int          payload_type;
    logic [31:0] residue;
    int          stride;
    int          now;
    int          swing;
  } context_t;

  slot_c    slots                  [             $];
  context_t contexts               [          POOL];
  pool_t    last_pool;
  int       errors;
  int       seed;

  // coverage
  int       cover_distance         [             3] [PRIOR_DEPTH+1];
  int       cover_ahead            [COVER_OUTCOMES];
  int       cover_outcome          [COVER_OUTCOMES];
  int       cover_types            [             3];
  int       cover_growth;
  int       cover_inverted;
  int       cover_whole_inverted;
  int       cover_late_refresh;
  int       cover_implied_miss;
  int       cover_high_half_miss;
  int       cover_restart;
  int       cover_learn_reuse;
  int       cover_readout;
  int       cover_insert;
  int       cover_repair_then_next;
  int       cover_stash;
  int       cover_elements;
  int       cover_confirm;
  int       cover_rotate;
  int       cover_rotate_refused;
  int       cover_mode_change;
  int       cover_stale;
  int       cover_zero_nack;
  int       cover_limit;
  int       cover_limit_element;
  int       cover_reliable;
  int       cover_element_behind;
  int       cover_packet_behind;
  int       cover_ignored;
  bit       last_was_element       [          POOL];
  int       last_write_slot        [          POOL];
  int       last_outcome           [          POOL];
  int       checked_slots;
  int       checked_writes;

  function automatic void report_error(string message);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR: %s", message);
  endfunction

  function automatic ctx_key_t key_word(pool_t pool, logic [1:0] mode);
    ctx_key_t key;
    key = '0;
    key[18:16] = 3'(contexts[pool].profile);
    key[20:19] = 2'(mode);
    key[22:21] = 2'(contexts[pool].kind);
    key[23] = contexts[pool].ipv6;
    key[24] = (mode == MODE_DECOMPRESS) && contexts[pool].key_checksum;
    key[31] = 1'b1;
    key[32+:32] = 32'(pool * 32'h0101_0101);
    return key;
  endfunction

  function automatic prep_t prep_noise();
    logic [$bits(prep_t)-1:0] noise;
    for (int index = 0; index < $bits(prep_t); index++) noise[index] = 1'($urandom());
    return prep_t'(noise);
  endfunction

  function automatic slot_c new_slot();
    slot_c slot;
    slot = new();
    slot.ctrl = '0;
    slot.phv = '0;
    slot.phv.ip.src_addr = {$urandom(), $urandom(), $urandom(), $urandom()};
    slot.phv.rtp.timestamp = $urandom();
    slot.result = '0;
    slot.maint = maint_t'({16{$urandom()}});
    slot.expect_fb_count = '0;
    slot.fields = '0;
    slot.fields.ts_scaled = $urandom();
    slot.prep = prep_noise();
    slot.base = $urandom();
    slot.op = CTX_OP_IDLE;
    slot.expect_write = 0;
    slot.expect_readout = 0;
    slot.expect_element = 0;
    slot.element = '0;
    slot.ctrl.bank = chance(50);
    slot.ctrl.user.carrier = CARRIER_W'($urandom());
    slot.ctrl.port = chance(50);
    slot.ctrl.tod_sample = {$urandom(), $urandom()};
    return slot;
  endfunction

  // distance to the last writer of the same context and its outcome
  function automatic void note_writer(pool_t pool, int mode, int outcome_index);
    int distance;
    distance = slots.size() - last_write_slot[pool];
    if ((last_write_slot[pool] >= 0) && (distance <= PRIOR_DEPTH) && (mode != MODE_FREE)) begin
      cover_distance[mode][distance]++;
      if ((distance == 1) && (mode == MODE_DECOMP)) begin
        cover_ahead[last_outcome[pool]]++;
        if ((last_outcome[pool] == OUTCOME_STRIDE) || (last_outcome[pool] == OUTCOME_PREV)) begin
          cover_repair_then_next++;
        end
      end
    end
    last_write_slot[pool] = slots.size();
    last_outcome[pool] = outcome_index;
  endfunction

  // an element and a packet of one context on consecutive slots, in either order
  function automatic void note_order(pool_t pool, bit element);
    if (slots.size() - last_write_slot[pool] == 1) begin
      if (element) cover_element_behind++;
      else if (last_was_element[pool]) cover_packet_behind++;
    end
    last_was_element[pool] = element;
  endfunction

  // ---------------------------------------------------------------- compressor slots

  bit steady_phase;
  int forced_profile;

  function automatic void start_comp_flow(pool_t pool);
    int profile;
    profile = (forced_profile >= 0) ? forced_profile : pick(0, PROFILES - 1);
    contexts[pool].mode = MODE_COMP;
    contexts[pool].profile = profile;
    contexts[pool].kind = profile % 3;
    contexts[pool].ipv6 = 1'((profile / 3) % 2);
    contexts[pool].sn = pick(0, 65535);
    contexts[pool].ts = $urandom();
    contexts[pool].ip_id = pick(0, 65535);
    contexts[pool].tos = pick(0, 255);
    contexts[pool].ttl = pick(0, 255);
    contexts[pool].df = chance(50);
    contexts[pool].checksum_present = (contexts[pool].kind != PROFILE_IP_ONLY) && chance(50);
    contexts[pool].padding = (contexts[pool].kind == PROFILE_RTP) && chance(20);
    contexts[pool].payload_type = (contexts[pool].kind == PROFILE_RTP) ? pick(0, 127) : 0;
    contexts[pool].residue = (contexts[pool].kind == PROFILE_RTP) ? pick(0, 159) : 0;
    contexts[pool].now = pick(0, 65535);
    contexts[pool].swing = 0;
  endfunction

  function automatic void advance_comp_flow(pool_t pool);
    int step;
    // swings near half the number space make windows whose serial span passes 2^15; the
    // steps 1, 2^15, 1, 2^15, 1 leave both range ends inside a small interval but inverted
    if ((contexts[pool].swing == 0) && (contexts[pool].kind == PROFILE_RTP) && chance(2)) begin
      contexts[pool].swing = 5;
    end
    if (contexts[pool].swing != 0) begin
      step = contexts[pool].swing[0] ? 1 : 32768;
      contexts[pool].swing--;
    end else if (chance(85)) step = 1;
    else if (chance(40)) step = pick(2, 40);
    else if (chance(70)) begin
      case (pick(
          0, 5
      ))
        0: step = 32767;
        1: step = 32768;
        2: step = 32769;
        3: step = 16384;
        4: step = 49152;
        default: step = 65535;
      endcase
    end else step = pick(0, 65535);
    contexts[pool].sn = (contexts[pool].sn + step) & MASK16;
    // a jump by whole multiples of 2^16 leaves the low 16 bits of TS_scaled and DTS as they were
    if (chance(85)) contexts[pool].ts += 32'(step);
    else if (chance(40)) contexts[pool].ts += 32'(step) + (32'(pick(1, 3)) << 16);
    else if (chance(50)) contexts[pool].ts += 32'(pick(0, 3));
    else contexts[pool].ts = $urandom();
    if (chance(88)) contexts[pool].ip_id = (contexts[pool].ip_id + step) & MASK16;
    else contexts[pool].ip_id = pick(0, 65535);
    if (chance(3)) contexts[pool].tos = pick(0, 255);
    if (chance(2)) contexts[pool].ttl = pick(0, 255);
    if (chance(1)) contexts[pool].df = !contexts[pool].df;
    if ((contexts[pool].kind != PROFILE_IP_ONLY) && chance(1)) begin
      contexts[pool].checksum_present = !contexts[pool].checksum_present;
    end
    if ((contexts[pool].kind == PROFILE_RTP) && chance(2)) contexts[pool].residue = pick(0, 159);
    if ((contexts[pool].kind == PROFILE_RTP) && chance(1))
      contexts[pool].payload_type = pick(0, 127);
    if (chance(8)) contexts[pool].now = (contexts[pool].now + pick(1, 3)) & MASK16;
  endfunction

  // SN steps back inside the range or jumps by a quarter to three quarters of the number space,
  // so that v - high + p passes v - low + p; TS and IP ID follow to keep the offsets unchanged
  function automatic void advance_wide_flow(pool_t pool);
    int step;
    case (pick(
        0, 9
    ))
      0, 1, 2, 3: step = 1;
      4, 5: step = 65536 - pick(1, 6);
      6: step = pick(2, 12);
      7: step = pick(16384, 32767);
      8: step = pick(32768, 49151);
      default: step = 32768;
    endcase
    contexts[pool].sn = (contexts[pool].sn + step) & MASK16;
    contexts[pool].ts += 32'(step);
    contexts[pool].ip_id = (contexts[pool].ip_id + step) & MASK16;
    if (chance(8)) contexts[pool].now = (contexts[pool].now + pick(1, 3)) & MASK16;
  endfunction

  function automatic void comp_slot(slot_c slot, pool_t pool, bit learned);
    comp_packet_t packet;
    profile_t     profile;
    word_t        found;
    bit           rtp;
    slot.op = CTX_OP_COMPRESS;
    if (learned) begin
      if (contexts[pool].known) cover_learn_reuse++;
      start_comp_flow(pool);
    end else if (steady_phase) begin
      contexts[pool].sn = (contexts[pool].sn + 1) & MASK16;
      contexts[pool].ts += 32'd1;
      contexts[pool].ip_id = (contexts[pool].ip_id + 1) & MASK16;
    end else if (wide_phase) begin
      advance_wide_flow(pool);
    end else begin
      advance_comp_flow(pool);
    end
    rtp = contexts[pool].kind == PROFILE_RTP;
    profile = profiles[slot.ctrl.bank][contexts[pool].profile];

    packet.sn = contexts[pool].sn;
    packet.ts_scaled = contexts[pool].ts;
    packet.ip_id = contexts[pool].ip_id;
    packet.residue = int'(contexts[pool].residue);
    packet.tos = contexts[pool].tos;
    packet.ttl = contexts[pool].ttl;
    packet.df = contexts[pool].df;
    packet.checksum_present = contexts[pool].checksum_present;
    packet.padding = contexts[pool].padding;
    packet.payload_type = contexts[pool].payload_type;
    packet.marker = rtp && chance(5);
    packet.lengths_inferable = chance(70);
    packet.now = contexts[pool].now;
    for (int index = 0; index < FORMATS + 2; index++) begin
      packet.growth_ok[index] = steady_phase || !chance(3);
    end

    // the preparation's record; fields it defines only for some kinds carry noise otherwise
    slot.prep.valid = 1'b1;
    slot.prep.kind  = pmap_compress_pkg::comp_kind_e'(contexts[pool].kind);
    slot.prep.ipv6  = profile.ipv6;
    if (rtp) begin
      slot.prep.sn = 16'(packet.sn);
      slot.prep.ts_scaled = packet.ts_scaled;
      slot.prep.dts = 16'(packet.ts_scaled[15:0] - 16'(packet.sn));
      slot.prep.residue = 16'(packet.residue);
      if (!profile.ipv6) slot.prep.did = 16'(packet.ip_id - packet.sn);
    end
    if (!profile.ipv6) slot.prep.ip_id = 16'(packet.ip_id);
    slot.prep.dynamic.tos = 8'(packet.tos);
    slot.prep.dynamic.ttl = 8'(packet.ttl);
    slot.prep.dynamic.df = packet.df;
    slot.prep.dynamic.checksum_present = packet.checksum_present;
    slot.prep.dynamic.padding = packet.padding;
    slot.prep.dynamic.payload_type = 7'(packet.payload_type);
    slot.prep.marker = packet.marker;
    slot.prep.lengths_inferable = packet.lengths_inferable;
    for (int index = 0; index < FORMATS; index++) begin
      format_t format;
      bit      carries_ts;
      format = formats[slot.ctrl.bank][index];
      carries_ts = format.k_ts != 0;
      slot.prep.format_eligible[index] = (format.packet_type == 0) && (format.k_sn >= 1) &&
          (format.k_sn <= 16) && ((format.k_ts <= 16) || (format.k_ts == 32)) &&
          profile.format_mask[index] && (rtp || (!carries_ts && !format.carries_marker)) &&
          (!profile.ipv6 || !format.carries_ip_id) && (format.k_sn >= profile.sn_width_min) &&
          (!carries_ts || (format.k_ts == 32) || (format.k_ts >= profile.ts_width_min)) &&
          (!packet.marker || format.carries_marker) &&
          (format.carries_length || packet.lengths_inferable);
      slot.prep.format_offsets[index] = (!rtp || carries_ts) &&
          (profile.ipv6 || format.carries_ip_id);
      slot.prep.growth_format[index] = !packet.growth_ok[index];
    end
    slot.prep.growth_ir = !packet.growth_ok[FORMATS];
    slot.prep.growth_ir_dyn = !packet.growth_ok[FORMATS+1];
    slot.ctrl.tod_sample[31:16] = 16'(packet.now);

    slot.ctrl.valid = 1'b1;
    slot.ctrl.mode = MODE_COMPRESS;
    slot.ctrl.profile = 3'(contexts[pool].profile);
    slot.result.valid = 1'b1;
    slot.result.ctx_valid = 1'b1;
    slot.result.learned = learned;
    slot.result.hit = !learned;
    slot.result.ctx_id = ID_POOL[pool];
    slot.result.key = key_word(pool, MODE_COMPRESS);

    found = contexts[pool].known ? contexts[pool].word : '0;
    slot.expect_write = 1;
    slot.expect_word =
        comp_step(found, learned, profile, formats[slot.ctrl.bank], packet, slot.comp);
    if (!learned && (comp_unpack(
            found
        ).state == STATE_NONE) && (comp_unpack(
            found
        ).update_repeat == 0)) begin
      cover_restart++;
    end
    if (slot.comp.growth) cover_growth++;
    if (slot.comp.inverted_window) cover_inverted++;
    if (slot.comp.whole_inverted) cover_whole_inverted++;
    if (slot.comp.late_refresh && !slot.comp.growth) cover_late_refresh++;
    if (slot.comp.implied_miss) cover_implied_miss++;
    if (slot.comp.high_half_miss) cover_high_half_miss++;
    cover_types[slot.comp.packet_type]++;
    if (slot.comp.limit) cover_limit++;
    if (comp_unpack(found).mode == MODE_R) cover_reliable++;
    note_order(pool, 0);
    contexts[pool].word  = slot.expect_word;
    contexts[pool].known = 1;
    note_writer(pool, MODE_COMP, 0);
  endfunction

  // ---------------------------------------------------------------- decompressor feedback

  localparam int FAIL_RUN = 300;
  localparam int FORCE_NONE = 0;
  localparam int FORCE_FAIL = 1;
  localparam int FORCE_PASS = 2;
  localparam int FEEDBACK_PROFILE = 0;

  // the far end's compressor of each decompression context
  int      far_mode            [          POOL];
  int      far_tag             [          POOL];
  ctx_id_t far_cid             [          POOL];
  int      decomp_force;

  int      cover_feedback      [             3] [3];
  int      cover_mismatch_ack;
  int      cover_interval_ack;
  int      cover_no_context;
  int      cover_repeat_high;
  int      cover_failure_wrap;
  int      cover_feedback_ahead[COVER_OUTCOMES];
  int      cover_refused_count;

  // Profile FEEDBACK_PROFILE is O in bank 0 and R in bank 1 with no failure limit, so a run of
  // failures on it counts up to the wrap; the others take any mode, reserved code included.
  function automatic void set_feedback_profiles();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < PROFILES; index++) begin
        profiles[bank][index].mode = pick(0, 3);
        profiles[bank][index].ack_interval = chance(20) ? 0 : pick(1, 6);
        if (index == FEEDBACK_PROFILE) begin
          profiles[bank][index].mode = bank + 1;
          profiles[bank][index].failure_limit = 0;
        end
        ctrl_profile_table[bank][index] = profile_raw(profiles[bank][index]);
      end
    end
  endfunction

  function automatic void start_far_end(pool_t pool);
    far_mode[pool] = pick(0, 2);
    far_tag[pool]  = pick(1, 15);
    far_cid[pool]  = ctx_id_t'($urandom());
  endfunction

  // the element a decompression slot draws, from its outcome
  function automatic void expect_feedback(slot_c slot, pool_t pool, int packet_type);
    feedback_t feedback;
    feedback = slot.decomp.feedback;
    slot.expect_element = feedback.valid;
    if (!feedback.valid) return;
    slot.element = '0;
    slot.element.cid = far_cid[pool];
    slot.element.carrier = slot.ctrl.user.carrier;
    slot.element.kind = fb_kind_e'(feedback.kind);
    slot.element.mode = fb_mode_e'(feedback.mode);
    slot.element.incarnation = 4'(feedback.incarnation);
    slot.element.sn = 16'(feedback.sn);
    cover_feedback[feedback.kind][feedback.mode]++;
    if ((feedback.kind == FEEDBACK_ACK) && (feedback.mode == FEEDBACK_MODE_U)) begin
      cover_mismatch_ack++;
    end
    if ((feedback.kind == FEEDBACK_ACK) && (packet_type == TYPE_COMPRESSED) &&
        (feedback.mode == FEEDBACK_MODE_R)) begin
      cover_interval_ack++;
    end
    if ((feedback.kind != FEEDBACK_ACK) && (decomp_unpack(slot.decomp_after).failures >= 16)) begin
      cover_repeat_high++;
    end
    if ((feedback.kind != FEEDBACK_ACK) && slot.decomp.dropped &&
        (slot.decomp.outcome != OUTCOME_FAIL)) begin
      cover_refused_count++;
    end
  endfunction

  // an IR-DYN or compressed packet whose CID names no context draws a STATIC-NACK with tag zero
  function automatic void no_context_slot(slot_c slot);
    int       packet_type;
    profile_t profile;
    slot.op = CTX_OP_IDLE;
    packet_type = pick(0, 3);
    slot.ctrl.valid = 1'b1;
    slot.ctrl.mode = MODE_DECOMPRESS;
    slot.ctrl.drop = 1'b1;
    slot.ctrl.reason = REASON_DROP_NO_CTX;
    slot.ctrl.profile = 3'(pick(0, PROFILES - 1));
    slot.result.valid = 1'b1;
    slot.fields.valid = 1'b1;
    slot.fields.packet_type = decomp_type_e'(packet_type);
    slot.fields.cid = cid_t'($urandom());
    slot.fields.sn = 16'($urandom());
    profile = profiles[slot.ctrl.bank][slot.ctrl.profile];
    slot.expect_element = ((packet_type == TYPE_IR_DYN) || (packet_type == TYPE_COMPRESSED)) &&
        (profile_mode(profile) != FEEDBACK_MODE_U);
    slot.element = '0;
    if (slot.expect_element) begin
      slot.element.cid = slot.fields.cid;
      slot.element.carrier = slot.ctrl.user.carrier;
      slot.element.kind = FB_STATIC_NACK;
      slot.element.mode = fb_mode_e'(profile_mode(profile));
      cover_no_context++;
    end
  endfunction

  // Long runs on one context of the feedback profile: failures past the wrap from 255 to 240,
  // then passes, each run back to back and started by an IR.
  function automatic void generate_feedback_slots();
    for (int run = 0; run < 2; run++) begin
      pool_t pool;
      pool = pool_t'(run);
      for (int index = 0; index < FAIL_RUN + 20; index++) begin
        slot_c slot;
        slot = new_slot();
        if (index == 0) begin
          decomp_force = FORCE_PASS;
          decomp_slot(slot, pool, TYPE_IR, 1);
        end else begin
          decomp_force = (index <= FAIL_RUN) ? FORCE_FAIL : FORCE_PASS;
          decomp_slot(slot, pool, (index % 37 == 0) ? TYPE_IR_DYN : TYPE_COMPRESSED, 0);
        end
        decomp_force = FORCE_NONE;
        slot.id = ID_POOL[pool];
        slots.push_back(slot);
      end
    end
  endfunction

  // ---------------------------------------------------------------- decompressor slots

  function automatic void fill_prefix(ref decomp_packet_t packet);
    packet.prefix_length = pick(8, PREFIX_MAX);
    for (int index = 0; index < PREFIX_MAX; index++) packet.prefix[index] = 8'($urandom());
  endfunction

  // the fields the unpack hands over at S15
  function automatic decomp_fields_t unpacked(decomp_packet_t packet,
                                              logic [FORMAT_W-1:0] format_index);
    decomp_fields_t fields;
    fields = '0;
    fields.valid = 1'b1;
    fields.packet_type = decomp_type_e'(packet.packet_type);
    fields.format = format_index;
    fields.crc_index = decomp_crc_index_e'(packet.crc_index);
    fields.carries_length = packet.carries_length;
    fields.carries_marker = packet.carries_marker;
    fields.carries_ip_id = packet.carries_ip_id;
    fields.carries_ts = packet.k_ts != 0;
    fields.k_sn = 5'(packet.k_sn);
    fields.k_ts = 6'(packet.k_ts);
    fields.p_sn = 8'(packet.p_sn);
    fields.p_ts = 8'(packet.p_ts);
    fields.sn = 16'(packet.sn);
    fields.ts_scaled = packet.ts_scaled;
    fields.ip_id = 16'(packet.ip_id);
    fields.crc = packet.crc;
    fields.checksum_end_error = packet.checksum_end_error;
    fields.ip_length = 16'($urandom());
    fields.udp_checksum = 16'($urandom());
    fields.dynamic.kind = decomp_kind_e'(packet.kind);
    fields.dynamic.ipv6 = packet.ipv6;
    fields.dynamic.checksum_present = packet.checksum_present;
    fields.dynamic.padding = packet.padding;
    fields.dynamic.df = packet.df;
    fields.dynamic.tos = 8'(packet.tos);
    fields.dynamic.ttl = 8'(packet.ttl);
    fields.dynamic.payload_type = 7'(packet.payload_type);
    fields.dynamic.stride = 16'(packet.stride);
    fields.dynamic.residue = packet.residue;
    fields.dynamic.dts = 16'(packet.dts);
    fields.dynamic.did = 16'(packet.did);
    fields.dynamic.mode = fb_mode_e'(packet.mode);
    fields.dynamic.incarnation = 4'(packet.incarnation);
    return fields;
  endfunction

  function automatic void sent_fields(ref decomp_packet_t packet, pool_t pool, int packet_type);
    bit rtp;
    rtp = contexts[pool].kind == PROFILE_RTP;
    packet.packet_type = packet_type;
    packet.kind = contexts[pool].kind;
    packet.ipv6 = contexts[pool].ipv6;
    packet.k_sn = 16;
    packet.k_ts = rtp ? 32 : 0;
    packet.p_sn = 0;
    packet.p_ts = 0;
    packet.carries_ip_id = !packet.ipv6;
    packet.carries_marker = 1;
    packet.carries_length = 1;
    packet.crc_index = pick(2, 3);
    packet.sn = contexts[pool].sn;
    packet.ts_scaled = rtp ? contexts[pool].ts : '0;
    packet.ip_id = packet.ipv6 ? 0 : contexts[pool].ip_id;
    packet.df = contexts[pool].df;
    packet.padding = contexts[pool].padding;
    packet.checksum_present = contexts[pool].checksum_present;
    packet.payload_type = contexts[pool].payload_type;
    packet.residue = contexts[pool].residue;
    packet.stride = contexts[pool].stride;
    packet.tos = contexts[pool].tos;
    packet.ttl = contexts[pool].ttl;
    packet.dts = rtp ? ((int'(packet.ts_scaled[15:0]) - packet.sn) & MASK16) : 0;
    packet.did = packet.ipv6 ? 0 : ((packet.ip_id - packet.sn) & MASK16);
    packet.checksum_end_error = 0;
  endfunction

  function automatic void start_decomp_flow(pool_t pool);
    int profile;
    profile = (decomp_force != FORCE_NONE) ? FEEDBACK_PROFILE : pick(0, PROFILES - 1);
    contexts[pool].mode = MODE_DECOMP;
    contexts[pool].profile = profile;
    contexts[pool].kind = pick(0, 2);
    contexts[pool].ipv6 = chance(40);
    contexts[pool].sn = pick(0, 65535);
    contexts[pool].ts = $urandom();
    contexts[pool].ip_id = pick(0, 65535);
    contexts[pool].tos = pick(0, 255);
    contexts[pool].ttl = pick(0, 255);
    contexts[pool].df = chance(50);
    contexts[pool].checksum_present = chance(50);
    contexts[pool].padding = chance(20);
    contexts[pool].payload_type = pick(0, 127);
    contexts[pool].residue = $urandom();
    contexts[pool].stride = pick(0, 65535);
  endfunction

  function automatic int outcome_index(decomp_outcome_t outcome, int packet_type);
    if ((packet_type != TYPE_COMPRESSED) && !outcome.dropped) return OUTCOME_SENT_INDEX;
    if (outcome.dropped && (outcome.outcome != OUTCOME_FAIL)) return OUTCOME_KEEP_INDEX;
    return outcome.outcome;
  endfunction

  function automatic void decomp_slot(slot_c slot, pool_t pool, int packet_type, bit learned);
    decomp_packet_t                packet;
    profile_t                      profile;
    crc_config_t                   setting;
    decomp_state_t                 held;
    word_t                         found;
    bit                            dyn_crc_ok;
    int                            ip_length;
    int                            udp_checksum;
    logic           [FORMAT_W-1:0] format_index;

    if (learned) begin
      if (contexts[pool].known) cover_learn_reuse++;
      start_decomp_flow(pool);
      start_far_end(pool);
    end
    fill_prefix(packet);
    packet.mode = pick(0, 3);
    packet.incarnation = pick(0, 15);
    found = contexts[pool].known ? contexts[pool].word : '0;
    held = decomp_unpack(found);
    format_index = FORMAT_W'(pick(0, FORMATS - 1));
    dyn_crc_ok = 1;

    if (packet_type == TYPE_COMPRESSED) begin
      bit                carries_ts;
      int                scenario;
      int                true_sn;
      logic       [31:0] true_ts;
      int                true_dts;
      int                true_did;
      candidate_t        truth;
      packet.packet_type = TYPE_COMPRESSED;
      packet.kind = contexts[pool].kind;
      packet.ipv6 = contexts[pool].ipv6;
      packet.k_sn = chance(85) ? pick(2, 8) : pick(9, 16);
      packet.k_ts = ((contexts[pool].kind == PROFILE_RTP) || chance(3)) && chance(50) ?
          (chance(80) ? pick(3, 16) : 32) : 0;
      packet.p_sn = chance(80) ? (pick(0, 3) - 1) & 32'hFF : pick(0, 255);
      packet.p_ts = chance(80) ? (pick(0, 3) - 1) & 32'hFF : pick(0, 255);
      packet.carries_ip_id = (!contexts[pool].ipv6 || chance(3)) && chance(50);
      packet.carries_marker = ((contexts[pool].kind == PROFILE_RTP) || chance(3)) && chance(30);
      packet.carries_length = chance(50);
      packet.crc_index = pick(0, 3);
      packet.checksum_end_error = chance(5);
      if (decomp_force != FORCE_NONE) begin
        packet.crc_index = 3;
        packet.checksum_end_error = 0;
        packet.carries_ip_id = packet.carries_ip_id && !contexts[pool].ipv6;
        packet.carries_marker = packet.carries_marker && (contexts[pool].kind == PROFILE_RTP);
        if (contexts[pool].kind != PROFILE_RTP) packet.k_ts = 0;
      end
      carries_ts = packet.k_ts != 0;

      // the far end's values, chosen against the decompressor's references so that each
      // repair candidate gets its turn
      scenario = pick(0, 99);
      true_sn = (held.sn_ref + pick(1, 3)) & MASK16;
      true_dts = held.dts;
      true_did = held.did;
      true_ts = carries_ts ? held.ts_ref + 32'(pick(0, 3)) :
          ts_from_sn(true_sn, true_dts, held.ts_ref);
      if (scenario < 12 && (packet.k_sn < 16)) begin
        true_sn = (held.sn_ref + 1 + (1 << packet.k_sn)) & MASK16;
        if (!carries_ts) true_ts = ts_from_sn(true_sn, true_dts, held.ts_ref);
      end else if (scenario < 24) begin
        true_sn = (held.sn_ref_prev - sign8(packet.p_sn)) & MASK16;
        true_ts = carries_ts ? held.ts_ref_prev : ts_from_sn(true_sn, true_dts, held.ts_ref_prev);
      end else if (scenario < 40) begin
        true_dts = held.dts_prev;
        true_did = held.did_prev;
        if (!carries_ts) true_ts = ts_from_sn(true_sn, true_dts, held.ts_ref);
      end else if (scenario < 52) begin
        true_did = pick(0, 65535);
      end
      if (carries_ts) true_dts = (int'(true_ts[15:0]) - true_sn) & MASK16;
      packet.sn = true_sn & ((1 << packet.k_sn) - 1);
      packet.ts_scaled = true_ts & field_mask(packet.k_ts);
      packet.ip_id = (true_sn + true_did) & MASK16;
      truth = '{true_sn, true_ts, true_dts, true_did};
      ip_length = pick(0, 65535);
      udp_checksum = pick(0, 65535);
      setting = crc_configs[slot.ctrl.bank][packet.crc_index];
      packet.crc = crc_compute(
          setting, comp_image(packet, contexts[pool].kind, truth, held, ip_length, udp_checksum));
      if (((scenario >= 92) && (decomp_force == FORCE_NONE)) || (decomp_force == FORCE_FAIL)) begin
        packet.crc ^= 32'(pick(1, 255));
      end
      slot.base = crc_compute(setting, base_image(packet, contexts[pool].kind, ip_length));
      slot.fields = unpacked(packet, format_index);
      slot.fields.ip_length = 16'(ip_length);
      slot.fields.udp_checksum = 16'(udp_checksum);
      slot.fields.cid = far_cid[pool];
      slot.op = CTX_OP_DECOMP_COMP;
    end else begin
      if (!learned) begin
        contexts[pool].sn = (contexts[pool].sn + pick(1, 300)) & MASK16;
        contexts[pool].ts += 32'(pick(0, 5000));
        contexts[pool].ip_id = pick(0, 65535);
        if (chance(30)) contexts[pool].checksum_present = !contexts[pool].checksum_present;
        if (chance(20)) contexts[pool].tos = pick(0, 255);
        if (chance(10)) contexts[pool].ttl = pick(0, 255);
        if (chance(10)) contexts[pool].df = !contexts[pool].df;
        if (chance(10)) contexts[pool].padding = !contexts[pool].padding;
        if (chance(10)) contexts[pool].payload_type = pick(0, 127);
        if (chance(10)) contexts[pool].residue = $urandom();
        if (chance(10)) contexts[pool].stride = pick(0, 65535);
      end
      sent_fields(packet, pool, packet_type);
      // the far end changes mode now and then, and a new occupant of its CID takes a new tag
      if (chance(10)) far_mode[pool] = pick(0, 2);
      if ((packet_type == TYPE_IR) && chance(5)) far_tag[pool] = pick(1, 15);
      packet.mode = far_mode[pool];
      packet.incarnation = far_tag[pool];
      // an IR-DYN must repeat the checksum flag of the key word, and a few do not
      if (packet_type == TYPE_IR_DYN) begin
        packet.checksum_present = chance(6) ? !contexts[pool].key_checksum :
            contexts[pool].key_checksum;
      end
      if ((packet_type == TYPE_IR_DYN) && chance(6)) begin
        packet.kind = pick(0, 2);
        packet.ipv6 = !packet.ipv6;
      end
      ip_length = pick(0, 65535);
      udp_checksum = pick(0, 65535);
      setting = crc_configs[slot.ctrl.bank][packet.crc_index];
      slot.base = crc_compute(setting, sent_image(packet, ip_length, udp_checksum));
      packet.crc = slot.base;
      if ((packet_type == TYPE_IR_DYN) && (chance(15) || (decomp_force == FORCE_FAIL))) begin
        packet.crc ^= 32'(pick(1, 255));
      end
      dyn_crc_ok = (packet.crc & width_mask(crc_width(packet.crc_index))) ==
          (slot.base & width_mask(crc_width(packet.crc_index)));
      slot.fields = unpacked(packet, format_index);
      slot.fields.ip_length = 16'(ip_length);
      slot.fields.udp_checksum = 16'(udp_checksum);
      slot.fields.cid = far_cid[pool];
      slot.op = (packet_type == TYPE_IR) ? CTX_OP_DECOMP_IR : CTX_OP_DECOMP_DYN;
      // an IR rewrites the key word with its own kind and version
      if (packet_type == TYPE_IR) begin
        contexts[pool].kind = packet.kind;
        contexts[pool].ipv6 = packet.ipv6;
        contexts[pool].key_checksum = packet.checksum_present;
      end
    end

    profile = profiles[slot.ctrl.bank][contexts[pool].profile];
    slot.ctrl.valid = 1'b1;
    slot.ctrl.mode = MODE_DECOMPRESS;
    slot.ctrl.profile = 3'(contexts[pool].profile);
    slot.result.valid = 1'b1;
    slot.result.ctx_valid = 1'b1;
    slot.result.learned = learned;
    slot.result.hit = !learned;
    slot.result.ctx_id = ID_POOL[pool];
    slot.result.key = key_word(pool, MODE_DECOMPRESS);

    slot.decomp_after = decomp_step(
        found,
        contexts[pool].kind,
        contexts[pool].ipv6,
        contexts[pool].key_checksum,
        profile,
        setting,
        packet,
        dyn_crc_ok,
        ip_length,
        udp_checksum,
        slot.decomp
    );
    cover_outcome[outcome_index(slot.decomp, packet_type)]++;
    if (slot.decomp.dropped && (slot.decomp.outcome != OUTCOME_FAIL)) begin
      // a drop on the context's state writes its state, counted as a failure outside U, and a
      // format drop writes nothing
      slot.expect_write = slot.decomp.reason == REASON_CTX_STATE;
    end else begin
      slot.expect_write = 1;
    end
    slot.expect_word = slot.decomp_after;
    contexts[pool].word = slot.decomp_after;
    contexts[pool].known = 1;
    if (slot.expect_write) begin
      if ((slots.size() - last_write_slot[pool] == 1) && slot.decomp.feedback.valid) begin
        cover_feedback_ahead[last_outcome[pool]]++;
      end
      note_writer(pool, MODE_DECOMP, outcome_index(slot.decomp, packet_type));
    end
    expect_feedback(slot, pool, packet_type);
    if ((held.failures == 255) && (decomp_unpack(slot.decomp_after).failures == 240)) begin
      cover_failure_wrap++;
    end

    // the far end continues from the truth
    if (packet_type == TYPE_COMPRESSED) begin
      contexts[pool].sn = slot.decomp.winner.sn;
    end
  endfunction

  // ---------------------------------------------------------------- maintenance slots

  function automatic void insert_slot(slot_c slot, pool_t pool, bit decomp_only = 0);
    slot.op = CTX_OP_INSERT;
    if (decomp_only) begin
      start_decomp_flow(pool);
    end else if (contexts[pool].mode == MODE_FREE) begin
      if (chance(50)) start_comp_flow(pool);
      else start_decomp_flow(pool);
    end
    slot.ctrl.valid = 1'b1;
    slot.ctrl.maint_op = MAINT_INSERT;
    slot.result.valid = 1'b1;
    slot.result.ctx_valid = 1'b1;
    slot.result.learned = chance(50);
    slot.result.ctx_id = ID_POOL[pool];
    slot.result.key = key_word(pool, 2'(contexts[pool].mode));
    slot.expect_write = 1;
    slot.expect_word = comp_insert(contexts[pool].word, contexts[pool].mode == MODE_COMP);
    contexts[pool].word = slot.expect_word;
    contexts[pool].known = 1;
    cover_insert++;
    note_writer(pool, contexts[pool].mode, OUTCOME_KEEP_INDEX);
  endfunction

  function automatic void readout_slot(slot_c slot, pool_t pool);
    slot.op = CTX_OP_READOUT;
    slot.ctrl.valid = 1'b1;
    slot.ctrl.maint_op = MAINT_READOUT;
    slot.result.valid = 1'b1;
    slot.result.ctx_id = ID_POOL[pool];
    slot.result.readout_error = !contexts[pool].known || chance(5);
    slot.result.key = key_word(pool, 2'(contexts[pool].mode));
    slot.expect_readout = 1;
    slot.expect_readout_error = slot.result.readout_error;
    slot.expect_readout_state = slot.result.readout_error ? '0 : contexts[pool].word;
    cover_readout++;
  endfunction

  // The lookup applies an element only on a compression entry. Most elements carry the
  // context's own tag and a sequence number near the last one sent.
  function automatic void feedback_slot(slot_c slot, pool_t pool, int kind = -1, int mode = -1,
                                        int sn = -1, bit exact = 0);
    comp_state_t      held;
    element_t         element;
    element_outcome_t outcome;
    fb_element_t      sent;
    int               last_sn;
    slot.ctrl.valid = 1'b1;
    slot.ctrl.maint_op = MAINT_FEEDBACK;
    slot.result.valid = 1'b1;
    slot.result.ctx_id = ID_POOL[pool];
    held = comp_unpack(contexts[pool].word);
    element.kind = (kind >= 0) ?
        kind : (chance(50) ? ELEMENT_ACK : (chance(50) ? ELEMENT_NACK : ELEMENT_STATIC_NACK));
    element.tag = (exact || chance(85)) ? held.tag : (chance(50) ? 0 : pick(1, 15));
    element.mode = (mode >= 0) ? mode : (chance(85) ? held.mode : pick(MODE_U, MODE_R));
    last_sn = (contexts[pool].kind == PROFILE_RTP) ? contexts[pool].sn : held.residue;
    if (sn >= 0) element.sn = sn;
    else if (chance(75)) element.sn = (last_sn - pick(0, 4)) & MASK16;
    else element.sn = pick(0, 65535);
    sent = '0;
    sent.cid = ID_POOL[pool];
    sent.incarnation = 4'(element.tag);
    sent.kind = fb_kind_e'(element.kind);
    sent.mode = fb_mode_e'(element.mode);
    sent.sn = 16'(element.sn);
    sent.carrier = 8'($urandom());
    slot.maint.op = MAINT_FEEDBACK;
    slot.maint.ctx_id = ID_POOL[pool];
    slot.maint.key[FB_W-1:0] = sent;
    cover_elements++;
    if ((contexts[pool].mode != MODE_COMP) || (!exact && chance(3))) begin
      slot.op = CTX_OP_IDLE;
      slot.result.ctx_valid = 1'b0;
      cover_ignored++;
      return;
    end
    slot.op = CTX_OP_FEEDBACK;
    slot.result.ctx_valid = 1'b1;
    slot.result.key = key_word(pool, MODE_COMPRESS);
    slot.expect_write = 1;
    slot.expect_word = comp_element(
        contexts[pool].word, profiles[slot.ctrl.bank][contexts[pool].profile], element, outcome);
    slot.expect_fb_count[GCNT_FB_IGNORE_STALE] = outcome.stale;
    slot.expect_fb_count[GCNT_MODE_CHANGES] = outcome.mode_change;
    if (outcome.confirm) cover_confirm++;
    if (outcome.rotate) cover_rotate++;
    if (outcome.confirm && !outcome.rotate && (held.mode == MODE_R) && (held.block_count != 0)) begin
      cover_rotate_refused++;
    end
    if (outcome.mode_change) cover_mode_change++;
    if (outcome.stale) cover_stale++;
    if ((element.kind == ELEMENT_STATIC_NACK) && (element.tag == 0) && !outcome.stale &&
        (held.mode != MODE_U)) begin
      cover_zero_nack++;
    end
    note_order(pool, 1);
    contexts[pool].word = slot.expect_word;
    note_writer(pool, MODE_COMP, 0);
  endfunction

  // a delete, invalidate, dropped packet or pass-through never touches the state
  function automatic void idle_slot(slot_c slot, pool_t pool);
    slot.op = CTX_OP_IDLE;
    case (pick(
        0, 3
    ))
      0: begin
        slot.ctrl.valid = 1'b1;
        slot.ctrl.maint_op = chance(50) ? MAINT_DELETE : MAINT_INVALIDATE;
        slot.result.valid = 1'b1;
        slot.result.ctx_id = ID_POOL[pool];
        if (slot.ctrl.maint_op == MAINT_DELETE) contexts[pool].mode = MODE_FREE;
      end
      1: begin
        slot.ctrl.valid = 1'b1;
        slot.ctrl.mode = chance(50) ? MODE_COMPRESS : MODE_DECOMPRESS;
        slot.ctrl.drop = 1'b1;
        slot.result.valid = 1'b1;
        slot.result.ctx_valid = chance(50);
        slot.result.ctx_id = ID_POOL[pool];
      end
      2: begin
        slot.ctrl.valid = 1'b1;
        slot.ctrl.mode  = MODE_PASS;
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void generate_slots(int count);
    for (int index = 0; index < count; index++) begin
      slot_c slot;
      pool_t pool;
      slot = new_slot();
      pool = chance(45) ? last_pool : pool_t'(pick(0, POOL - 1));
      if (ID_POOL[pool][CTX_STASH_FLAG_BIT]) cover_stash++;
      if (chance(8)) begin
        idle_slot(slot, pool);
      end else if (chance(2)) begin
        no_context_slot(slot);
      end else if (chance(4)) begin
        insert_slot(slot, pool);
      end else if (chance(4)) begin
        readout_slot(slot, pool);
      end else if (chance(10)) begin
        feedback_slot(slot, pool);
      end else if ((contexts[pool].mode == MODE_FREE) || chance(2)) begin
        if (chance(50)) comp_slot(slot, pool, 1);
        else decomp_slot(slot, pool, TYPE_IR, 1);
      end else if (contexts[pool].mode == MODE_COMP) begin
        comp_slot(slot, pool, 0);
      end else begin
        int choice;
        choice = pick(0, 99);
        if (choice < 8) decomp_slot(slot, pool, TYPE_IR, 0);
        else if (choice < 20) decomp_slot(slot, pool, TYPE_IR_DYN, 0);
        else decomp_slot(slot, pool, TYPE_COMPRESSED, 0);
      end
      last_pool = pool;
      slot.id   = ID_POOL[pool];
      slots.push_back(slot);
    end
  endfunction

  // Every location starts with a decompression insert, whose zero state gives the first
  // compression context of the location tag 1 whatever the memory held.
  function automatic void generate_clearing_slots();
    for (int index = 0; index < POOL; index++) begin
      slot_c slot;
      slot = new_slot();
      insert_slot(slot, pool_t'(index), 1);
      slot.id = ID_POOL[index];
      slots.push_back(slot);
    end
  endfunction

  function automatic slot_c steady_slot(pool_t pool, bit learned, bit bank = 1'b0);
    slot_c slot;
    slot = new_slot();
    slot.ctrl.bank = bank;
    comp_slot(slot, pool, learned);
    slot.id = ID_POOL[pool];
    return slot;
  endfunction

  // One UDP-RTP context is moved to R, confirmed, and then sends past 16,384 packets with no
  // confirming ACK. Its flow has no dynamic change, so only the limit restarts its count.
  function automatic void generate_limit_slots();
    pool_t       pool;
    comp_state_t held;
    slot_c       slot;
    pool = 0;
    steady_phase = 1;
    forced_profile = PROFILE_RTP;
    slots.push_back(steady_slot(pool, 1));
    forced_profile = -1;
    for (int index = 0; index < 2 * 31 + 4; index++) slots.push_back(steady_slot(pool, 0));
    slot = new_slot();
    slot.ctrl.bank = 1'b0;
    feedback_slot(slot, pool, ELEMENT_NACK, MODE_R, 0, 1);
    slot.id = ID_POOL[pool];
    slots.push_back(slot);
    slots.push_back(steady_slot(pool, 0));
    held = comp_unpack(contexts[pool].word);
    slot = new_slot();
    slot.ctrl.bank = 1'b0;
    feedback_slot(slot, pool, ELEMENT_ACK, MODE_R, held.sn_current_high, 1);
    slot.id = ID_POOL[pool];
    slots.push_back(slot);
    // a stale ACK lands on the context at a count of 16,383, where only a packet may act on the
    // limit
    for (int index = 0; index < LIMIT_PACKETS; index++) begin
      slots.push_back(steady_slot(pool, 0));
      held = comp_unpack(contexts[pool].word);
      if (held.unack == 16383) begin
        slot = new_slot();
        slot.ctrl.bank = 1'b0;
        feedback_slot(slot, pool, ELEMENT_ACK, MODE_R, (held.sn_current_high + 1000) & 16'hffff, 1);
        slot.id = ID_POOL[pool];
        slots.push_back(slot);
        cover_limit_element++;
      end
    end
    steady_phase = 0;
  endfunction

  function automatic void push_element(pool_t pool, int kind, int mode, int sn, bit bank = 1'b0);
    slot_c slot;
    slot = new_slot();
    slot.ctrl.bank = bank;
    feedback_slot(slot, pool, kind, mode, sn, 1);
    slot.id = ID_POOL[pool];
    slots.push_back(slot);
  endfunction

  // A confirmed UDP-RTP context in R sends z and A, and the ACK of z rotates both into the
  // previous block. Three packets then step back below A, and the late ACK of A confirms but
  // must not rotate, because A lies above the current block.
  function automatic void generate_rotation_slots();
    pool_t       pool;
    comp_state_t held;
    int          sn_z;
    int          sn_a;
    pool = 1;
    steady_phase = 1;
    forced_profile = PROFILE_RTP;
    slots.push_back(steady_slot(pool, 1));
    forced_profile = -1;
    for (int index = 0; index < 3; index++) slots.push_back(steady_slot(pool, 0));
    push_element(pool, ELEMENT_NACK, MODE_R, 0);
    slots.push_back(steady_slot(pool, 0));
    held = comp_unpack(contexts[pool].word);
    push_element(pool, ELEMENT_ACK, MODE_R, held.sn_current_high);

    // z and A, then the ACK of z
    slots.push_back(steady_slot(pool, 0));
    sn_z = contexts[pool].sn;
    slots.push_back(steady_slot(pool, 0));
    sn_a = contexts[pool].sn;
    push_element(pool, ELEMENT_ACK, MODE_R, sn_z);

    // back to A - 6 with the offsets kept, then the late ACK of A
    contexts[pool].sn = (sn_a - 7) & MASK16;
    contexts[pool].ts -= 32'd7;
    contexts[pool].ip_id = (contexts[pool].ip_id - 7) & MASK16;
    for (int index = 0; index < 3; index++) slots.push_back(steady_slot(pool, 0));
    push_element(pool, ELEMENT_ACK, MODE_R, sn_a);
    steady_phase = 0;
  endfunction

  // An IPv4 UDP-RTP context in O with L = 3 sends Y at SN a, steps back to a - 100 and sends
  // seven packets, so Y's block has left the range. A TOS change then goes out in IR-DYNs at
  // a - 93 and a + 1. The late ACK of Y was sent for a packet ahead of the change and must not
  // confirm it, so a + 2 is the third IR-DYN, and the ACK of a + 2 confirms.
  function automatic void generate_late_ack_slots();
    pool_t              pool;
    comp_state_t        held;
    bit          [31:0] range_low;
    bit          [31:0] range_high;
    int                 sn_y;
    pool = 2;
    steady_phase = 1;
    forced_profile = LATE_ACK_PROFILE;
    slots.push_back(steady_slot(pool, 1, LATE_ACK_BANK));
    forced_profile = -1;
    for (int index = 0; index < LATE_ACK_WINDOW; index++) begin
      slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    end
    push_element(pool, ELEMENT_ACK, MODE_O, 0, LATE_ACK_BANK);
    for (int index = 0; index < LATE_ACK_WINDOW; index++) begin
      slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    end

    // Y, then seven packets from a - 100 with the offsets kept
    slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    sn_y = contexts[pool].sn;
    contexts[pool].sn = (sn_y - 101) & MASK16;
    contexts[pool].ts -= 32'd101;
    contexts[pool].ip_id = (contexts[pool].ip_id - 101) & MASK16;
    for (int index = 0; index < 7; index++) slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    held = comp_unpack(contexts[pool].word);
    comp_range(held, 0, range_low, range_high);
    if ((held.mode != MODE_O) || (held.state != STATE_FULL) || !below_half(
            sn_y - int'(range_high) - 1
        )) begin
      report_error(
          $sformatf(
          "late ACK case: context not full in O with Y above its range high %0d", range_high));
    end

    // the change at a - 93 and a + 1
    contexts[pool].tos = (contexts[pool].tos + 1) & 8'hff;
    slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    contexts[pool].sn = sn_y;
    contexts[pool].ts += 32'd93;
    contexts[pool].ip_id = (contexts[pool].ip_id + 93) & MASK16;
    slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));

    push_element(pool, ELEMENT_ACK, MODE_O, sn_y, LATE_ACK_BANK);
    held = comp_unpack(contexts[pool].word);
    if (!slots[$].expect_fb_count[GCNT_FB_IGNORE_STALE] || (held.state != STATE_STATIC) ||
        (held.update_repeat != 1)) begin
      report_error($sformatf("late ACK case: the ACK of Y at %0d confirmed the TOS change", sn_y));
    end
    slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    if (slots[$].comp.packet_type == TYPE_COMPRESSED) begin
      report_error("late ACK case: a + 2 left compressed before the change was confirmed");
    end
    push_element(pool, ELEMENT_ACK, MODE_O, (sn_y + 2) & MASK16, LATE_ACK_BANK);
    if (slots[$].expect_fb_count[GCNT_FB_IGNORE_STALE]) begin
      report_error("late ACK case: the ACK of a + 2 did not confirm");
    end
    for (int index = 0; index < 4; index++) slots.push_back(steady_slot(pool, 0, LATE_ACK_BANK));
    steady_phase = 0;
  endfunction

  // Bubbles first, so that no random operation reads the tables after they change. Every
  // context then restarts as a compression flow on the whole-width tables.
  function automatic void generate_wide_slots(int count);
    bit started[POOL];
    for (int index = 0; index < WIDE_GAP; index++) begin
      slot_c slot;
      slot = new_slot();
      slot.id = '0;
      slots.push_back(slot);
    end
    wide_start = slots.size();
    wide_phase = 1;
    make_wide_tables();
    for (int index = 0; index < POOL; index++) started[index] = 0;
    for (int index = 0; index < count; index++) begin
      slot_c slot;
      pool_t pool;
      slot = new_slot();
      pool = chance(45) ? last_pool : pool_t'(pick(0, POOL - 1));
      if (chance(3)) begin
        readout_slot(slot, pool);
      end else begin
        comp_slot(slot, pool, !started[pool] || chance(1));
        started[pool] = 1;
      end
      last_pool = pool;
      slot.id   = ID_POOL[pool];
      slots.push_back(slot);
    end
  endfunction

  // ---------------------------------------------------------------- drive and check

  int enabled;

  function automatic slot_c slot_at(int index);
    if ((index < 0) || (index >= slots.size())) return null;
    return slots[index];
  endfunction

  // inputs of the next cycle; those of a disabled cycle are noise
  task automatic drive(bit enable);
    slot_c at_s15;
    slot_c at_s20;
    slot_c at_s23;
    pipe_en <= enable;
    if (wide_phase && (enabled >= wide_start)) begin
      ctrl_profile_table <= wide_profile_table;
      ctrl_format_table  <= wide_format_table;
    end
    at_s15 = slot_at(enabled + PRIOR_DEPTH);
    at_s20 = slot_at(enabled - 1);
    at_s23 = slot_at(enabled - POST_DEPTH);
    if (!enable) begin
      decomp_ctx_fields_s15 <= decomp_fields_t'({32{$urandom()}});
      lookup_ctx_ctrl_s20 <= pkt_ctrl_t'({16{$urandom()}});
      lookup_ctx_result_s20 <= pmap_lookup_pkg::lookup_result_t'({32{$urandom()}});
      lookup_ctx_maint_s20 <= maint_t'({16{$urandom()}});
      compress_ctx_prep_s23 <= prep_noise();
      crc_decompress_base_result_s23 <= crc_result_t'({$urandom(), $urandom()});
      return;
    end
    decomp_ctx_fields_s15 <= (at_s15 != null) ? at_s15.fields : '0;
    lookup_ctx_ctrl_s20 <= (at_s20 != null) ? at_s20.ctrl : '0;
    lookup_ctx_phv_s20 <= (at_s20 != null) ? at_s20.phv : '0;
    lookup_ctx_result_s20 <= (at_s20 != null) ? at_s20.result : '0;
    lookup_ctx_maint_s20 <= (at_s20 != null) ? at_s20.maint : maint_t'({16{$urandom()}});
    compress_ctx_prep_s23 <= (at_s23 != null) ? at_s23.prep : '0;
    crc_decompress_base_result_s23.valid <= at_s23 != null;
    crc_decompress_base_result_s23.value <= (at_s23 != null) ? at_s23.base : '0;
  endtask

  function automatic bit decomp_op(ctx_op_e op);
    return (op == CTX_OP_DECOMP_IR) || (op == CTX_OP_DECOMP_DYN) || (op == CTX_OP_DECOMP_COMP);
  endfunction

  // the element counts of the slot at S25 are seen one cycle later, enabled or not
  global_count_mask_t count_next;

  task automatic check_counts();
    if (ctx_ctrl_fb_count !== count_next) begin
      report_error($sformatf(
                   "slot %0d: element counts %b, expected %b",
                   enabled - LOOP_DEPTH - 1,
                   ctx_ctrl_fb_count,
                   count_next
                   ));
    end
    count_next = '0;
  endtask

  task automatic check_s25();
    slot_c     slot;
    slot_c     none;
    logic      write;
    ctx_id_t   write_id;
    ctx_word_t write_word;
    none = new();
    none.op = CTX_OP_IDLE;
    none.expect_write = 0;
    none.expect_readout = 0;
    none.expect_fb_count = '0;
    slot = slot_at(enabled - LOOP_DEPTH);
    if (slot == null) begin
      if (enabled < LOOP_DEPTH) return;
      slot = none;
    end
    checked_slots++;
    count_next = slot.expect_fb_count;
    write = u_dut.slot[CTX_WRITE_STAGE].write;
    write_id = u_dut.slot[CTX_WRITE_STAGE].ctx_id;
    write_word = u_dut.final_word_s25;

    if (write !== slot.expect_write) begin
      report_error($sformatf(
                   "slot %0d op %0d: state write %b, expected %b",
                   enabled - LOOP_DEPTH,
                   slot.op,
                   write,
                   slot.expect_write
                   ));
    end else if (write) begin
      checked_writes++;
      if ((write_id !== slot.id) || (write_word !== slot.expect_word)) begin
        report_error($sformatf(
                     "slot %0d op %0d id %h: wrote %h to %h, expected %h",
                     enabled - LOOP_DEPTH,
                     slot.op,
                     slot.id,
                     write_word,
                     write_id,
                     slot.expect_word
                     ));
      end
    end

    if (ctx_compress_result_s25.valid !== (slot.op == CTX_OP_COMPRESS)) begin
      report_error($sformatf(
                   "slot %0d: compression result valid %b on op %0d",
                   enabled - LOOP_DEPTH,
                   ctx_compress_result_s25.valid,
                   slot.op
                   ));
    end else if (slot.op == CTX_OP_COMPRESS) begin
      result_t expected;
      expected.valid = 1'b1;
      expected.state = pmap_compress_pkg::comp_state_e'(slot.comp.state);
      expected.packet_type = pmap_compress_pkg::comp_type_e'(slot.comp.packet_type);
      expected.format = 4'(slot.comp.format);
      expected.sn = 16'(slot.comp.sn);
      expected.did = 16'(slot.comp.did);
      expected.mode = fb_mode_e'(comp_unpack(slot.expect_word).mode);
      expected.incarnation = 4'(comp_unpack(slot.expect_word).tag);
      if (ctx_compress_result_s25 !== expected) begin
        report_error($sformatf(
                     "slot %0d id %h: compression result %p, expected %p",
                     enabled - LOOP_DEPTH,
                     slot.id,
                     ctx_compress_result_s25,
                     expected
                     ));
      end
    end

    if ((slot.op == CTX_OP_DECOMP_IR) || (slot.op == CTX_OP_DECOMP_DYN) ||
        (slot.op == CTX_OP_DECOMP_COMP)) begin
      check_decomp(slot);
    end

    if (ctx_ctrl_readout_valid !== slot.expect_readout) begin
      report_error($sformatf(
                   "slot %0d: readout valid %b, expected %b",
                   enabled - LOOP_DEPTH,
                   ctx_ctrl_readout_valid,
                   slot.expect_readout
                   ));
    end else if (slot.expect_readout) begin
      if ((ctx_ctrl_readout_error !== slot.expect_readout_error) ||
          (ctx_ctrl_readout_state !== slot.expect_readout_state) ||
          (!slot.expect_readout_error && (ctx_ctrl_readout_key !== slot.result.key))) begin
        report_error($sformatf(
                     "slot %0d id %h: readout error %b state %h, expected %b %h",
                     enabled - LOOP_DEPTH,
                     slot.id,
                     ctx_ctrl_readout_error,
                     ctx_ctrl_readout_state,
                     slot.expect_readout_error,
                     slot.expect_readout_state
                     ));
      end
    end

    if (slot != none) begin
      if ((ctx_decomp_phv_s25 !== slot.phv) || (ctx_decomp_fields_s25 !== slot.fields) ||
          (ctx_decomp_key_s25 !== slot.result.key) ||
          (ctx_compress_phv_s25 !== slot.phv) ||
          (!decomp_op(
              slot.op
          ) && (ctx_compress_ctrl_s25 !== slot.ctrl))) begin
        report_error(
            $sformatf(
            "slot %0d: header vector, fields or key not carried to S25", enabled - LOOP_DEPTH));
      end
    end
  endtask

  // the element offered at S26 by the slot one stage ahead of S25
  task automatic check_feedback();
    slot_c slot;
    bit    expect_element;
    slot = slot_at(enabled - LOOP_DEPTH - 1);
    expect_element = (slot != null) && slot.expect_element;
    if (ctx_feedback_valid !== expect_element) begin
      report_error($sformatf(
                   "slot %0d: feedback valid %b, expected %b",
                   enabled - LOOP_DEPTH - 1,
                   ctx_feedback_valid,
                   expect_element
                   ));
    end else if (expect_element && (ctx_feedback_element !== slot.element)) begin
      report_error($sformatf(
                   "slot %0d id %h: element %p, expected %p",
                   enabled - LOOP_DEPTH - 1,
                   slot.id,
                   ctx_feedback_element,
                   slot.element
                   ));
    end
  endtask

  task automatic check_decomp(slot_c slot);
    decomp_state_t after;
    reason_e       reason;
    crc_outcome_e  outcome;
    after   = decomp_unpack(slot.decomp_after);
    reason  = slot.decomp.dropped ? reason_e'(slot.decomp.reason) : REASON_NONE;
    outcome = crc_outcome_e'(slot.decomp.outcome);
    if ((ctx_decomp_ctrl_s25.drop !== slot.decomp.dropped) ||
        (ctx_decomp_ctrl_s25.reason !== reason) ||
        (ctx_decomp_ctrl_s25.crc_outcome !== outcome) ||
        (!slot.decomp.dropped && (ctx_decomp_ctrl_s25.format !== slot.fields.format))) begin
      report_error($sformatf(
                   "slot %0d id %h op %0d: drop %b reason %0d outcome %0d, expected %b %0d %0d",
                   enabled - LOOP_DEPTH,
                   slot.id,
                   slot.op,
                   ctx_decomp_ctrl_s25.drop,
                   ctx_decomp_ctrl_s25.reason,
                   ctx_decomp_ctrl_s25.crc_outcome,
                   slot.decomp.dropped,
                   reason,
                   outcome
                   ));
    end
    if (ctx_decomp_result_s25.rebuild !== slot.decomp.rebuild) begin
      report_error($sformatf(
                   "slot %0d id %h: rebuild %b, expected %b",
                   enabled - LOOP_DEPTH,
                   slot.id,
                   ctx_decomp_result_s25.rebuild,
                   slot.decomp.rebuild
                   ));
    end else if (slot.decomp.rebuild) begin
      decomp_result_t expected;
      expected = '0;
      expected.rebuild = 1'b1;
      expected.sn = 16'(slot.decomp.winner.sn);
      expected.ts_scaled = slot.decomp.winner.ts_scaled;
      expected.dts = 16'(slot.decomp.winner.dts);
      expected.did = 16'(slot.decomp.winner.did);
      expected.residue = after.residue;
      expected.stride = 16'(after.stride);
      expected.tos = 8'(after.tos);
      expected.ttl = 8'(after.ttl);
      expected.df = after.df;
      expected.padding = after.padding;
      expected.checksum_present = after.checksum_present;
      expected.payload_type = 7'(after.payload_type);
      if (ctx_decomp_result_s25 !== expected) begin
        report_error($sformatf(
                     "slot %0d id %h: decompression result %p, expected %p",
                     enabled - LOOP_DEPTH,
                     slot.id,
                     ctx_decomp_result_s25,
                     expected
                     ));
      end
    end
  endtask

  // ---------------------------------------------------------------- run

  int slot_count;
  int wide_count;
  bit limit_run;
  int enable_percent;

  initial begin
    bit coverage_ok;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slot_count)) slot_count = SLOTS_DEFAULT;
    if (!$value$plusargs("wide=%d", wide_count)) wide_count = WIDE_SLOTS_DEFAULT;
    limit_run = !$test$plusargs("nolimit");
    void'($urandom(seed));
    enable_percent = 60 + (seed % 3) * 15;
    errors = 0;
    count_next = '0;
    last_pool = 0;
    wide_phase = 0;
    wide_start = 0;
    steady_phase = 0;
    forced_profile = -1;
    for (int index = 0; index < POOL; index++) begin
      contexts[index].mode = MODE_FREE;
      contexts[index].known = 0;
      contexts[index].word = '0;
      last_write_slot[index] = -100;
      last_outcome[index] = 0;
    end
    make_tables();
    profiles[LATE_ACK_BANK][LATE_ACK_PROFILE].loss_window = LATE_ACK_WINDOW;
    ctrl_profile_table[LATE_ACK_BANK][LATE_ACK_PROFILE] =
        profile_raw(profiles[LATE_ACK_BANK][LATE_ACK_PROFILE]);
    generate_clearing_slots();
    set_feedback_profiles();
    decomp_force = FORCE_NONE;
    generate_slots(slot_count);
    generate_feedback_slots();
    generate_rotation_slots();
    generate_late_ack_slots();
    if (limit_run) generate_limit_slots();
    if (wide_count > 0) generate_wide_slots(wide_count);

    rst_n   = 1'b0;
    pipe_en = 1'b0;
    enabled = -PRIOR_DEPTH;
    drive(1'b0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive(1'b0);

    while (enabled < slots.size() + LOOP_DEPTH + 2) begin
      bit enable;
      enable = chance(enable_percent) || chance(30);
      #1 drive(enable);
      @(negedge clk);
      if (rst_n) check_counts();
      if (pipe_en) begin
        check_s25();
        check_feedback();
      end
      @(posedge clk);
      if (pipe_en) enabled++;
    end

    coverage_ok = 1;
    for (int mode = MODE_COMP; mode <= MODE_DECOMP; mode++) begin
      for (int distance = 1; distance <= PRIOR_DEPTH; distance++) begin
        if (cover_distance[mode][distance] == 0) coverage_ok = 0;
      end
    end
    for (int outcome = OUTCOME_PASS; outcome < COVER_OUTCOMES; outcome++) begin
      if ((cover_ahead[outcome] == 0) || (cover_outcome[outcome] == 0)) coverage_ok = 0;
    end
    if ((cover_types[TYPE_IR] == 0) || (cover_types[TYPE_IR_DYN] == 0) ||
        (cover_types[TYPE_COMPRESSED] == 0) || (cover_growth == 0) || (cover_restart == 0) ||
        (cover_learn_reuse == 0) || (cover_repair_then_next == 0) || (cover_inverted == 0) ||
        (cover_late_refresh == 0) || (cover_implied_miss == 0) || (cover_high_half_miss == 0)) begin
      coverage_ok = 0;
    end
    if ((wide_count > 0) && (cover_whole_inverted < WIDE_GOAL)) coverage_ok = 0;
    if ((cover_confirm == 0) || (cover_rotate == 0) || (cover_rotate_refused == 0) ||
        (cover_mode_change == 0) ||
        (cover_stale == 0) || (cover_zero_nack == 0) || (cover_reliable == 0) ||
        (cover_element_behind == 0) || (cover_packet_behind == 0) || (cover_ignored == 0) ||
        (limit_run && ((cover_limit == 0) || (cover_limit_element == 0)))) begin
      coverage_ok = 0;
    end
    $display(
        "elements %0d ignored %0d confirm %0d rotate %0d no-rotate %0d mode-change %0d stale %0d zero-tag-nack %0d; packets in R %0d limit %0d; element behind packet %0d packet behind element %0d",
        cover_elements, cover_ignored, cover_confirm, cover_rotate, cover_rotate_refused,
        cover_mode_change, cover_stale, cover_zero_nack, cover_reliable, cover_limit,
        cover_element_behind, cover_packet_behind);
    for (int kind = FEEDBACK_ACK; kind <= FEEDBACK_STATIC_NACK; kind++) begin
      for (int mode = FEEDBACK_MODE_U; mode <= FEEDBACK_MODE_R; mode++) begin
        if ((mode != FEEDBACK_MODE_U) && (cover_feedback[kind][mode] == 0)) coverage_ok = 0;
      end
    end
    for (int outcome = OUTCOME_PASS; outcome < COVER_OUTCOMES; outcome++) begin
      if (cover_feedback_ahead[outcome] == 0) coverage_ok = 0;
    end
    if ((cover_mismatch_ack == 0) || (cover_interval_ack == 0) || (cover_no_context == 0) ||
        (cover_repeat_high == 0) || (cover_failure_wrap == 0) || (cover_refused_count == 0)) begin
      coverage_ok = 0;
    end
    $display(
        "feedback ack U/O/R: %0d %0d %0d; nack O/R: %0d %0d; static-nack O/R: %0d %0d; mismatch-ack %0d interval-ack %0d no-context %0d repeat-past-16 %0d wrap %0d refused %0d",
        cover_feedback[FEEDBACK_ACK][0], cover_feedback[FEEDBACK_ACK][1],
        cover_feedback[FEEDBACK_ACK][2], cover_feedback[FEEDBACK_NACK][1],
        cover_feedback[FEEDBACK_NACK][2], cover_feedback[FEEDBACK_STATIC_NACK][1],
        cover_feedback[FEEDBACK_STATIC_NACK][2], cover_mismatch_ack, cover_interval_ack,
        cover_no_context, cover_repeat_high, cover_failure_wrap, cover_refused_count);
    $display("element after the packet ahead at distance 1: %0d %0d %0d %0d %0d %0d %0d",
             cover_feedback_ahead[OUTCOME_PASS], cover_feedback_ahead[OUTCOME_WRAP],
             cover_feedback_ahead[OUTCOME_PREV], cover_feedback_ahead[OUTCOME_STRIDE],
             cover_feedback_ahead[OUTCOME_FAIL], cover_feedback_ahead[OUTCOME_KEEP_INDEX],
             cover_feedback_ahead[OUTCOME_SENT_INDEX]);

    $display(
        "slots %0d writes %0d; comp distance 1-4: %0d %0d %0d %0d; decomp distance 1-4: %0d %0d %0d %0d",
        checked_slots, checked_writes, cover_distance[MODE_COMP][1], cover_distance[MODE_COMP][2],
        cover_distance[MODE_COMP][3], cover_distance[MODE_COMP][4], cover_distance[MODE_DECOMP][1],
        cover_distance[MODE_DECOMP][2], cover_distance[MODE_DECOMP][3],
        cover_distance[MODE_DECOMP][4]);
    $display("outcomes pass/wrap/prev/stride/fail/keep/sent: %0d %0d %0d %0d %0d %0d %0d",
             cover_outcome[OUTCOME_PASS], cover_outcome[OUTCOME_WRAP], cover_outcome[OUTCOME_PREV],
             cover_outcome[OUTCOME_STRIDE], cover_outcome[OUTCOME_FAIL],
             cover_outcome[OUTCOME_KEEP_INDEX], cover_outcome[OUTCOME_SENT_INDEX]);
    $display("outcome of the packet ahead at distance 1: %0d %0d %0d %0d %0d %0d %0d",
             cover_ahead[OUTCOME_PASS], cover_ahead[OUTCOME_WRAP], cover_ahead[OUTCOME_PREV],
             cover_ahead[OUTCOME_STRIDE], cover_ahead[OUTCOME_FAIL],
             cover_ahead[OUTCOME_KEEP_INDEX], cover_ahead[OUTCOME_SENT_INDEX]);
    $display(
        "types compressed/ir-dyn/ir: %0d %0d %0d; growth %0d inverted %0d whole-inverted %0d late-refresh %0d implied-miss %0d high-half-miss %0d restart %0d relearn %0d repair-then-next %0d readouts %0d inserts %0d stash %0d",
        cover_types[TYPE_COMPRESSED], cover_types[TYPE_IR_DYN], cover_types[TYPE_IR], cover_growth,
        cover_inverted, cover_whole_inverted, cover_late_refresh, cover_implied_miss,
        cover_high_half_miss, cover_restart, cover_learn_reuse, cover_repair_then_next,
        cover_readout, cover_insert, cover_stash);
    if (errors != 0) begin
      $display("FAIL ctx_engine seed=%0d errors=%0d", seed, errors);
    end else if (!coverage_ok) begin
      $display("FAIL ctx_engine seed=%0d coverage goals not met", seed);
    end else begin
      $display("PASS ctx_engine seed=%0d slots=%0d writes=%0d", seed, checked_slots,
               checked_writes);
    end
    $finish;
  end

endmodule
