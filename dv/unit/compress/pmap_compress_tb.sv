module pmap_compress_tb;
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_compress_ref_pkg::*;

  typedef pmap_compress_pkg::ctx_comp_prep_t prep_t;
  typedef pmap_compress_pkg::ctx_comp_result_t result_t;
  typedef pmap_compress_pkg::comp_state_e state_e;
  typedef pmap_compress_pkg::comp_type_e type_e;

  localparam int FIRST_STAGE = 12;
  localparam int FIT_STAGE = 15;
  localparam int PREP_STAGE = 23;
  localparam int RESULT_STAGE = 25;
  localparam int REQUEST_STAGE = 26;
  localparam int LAST_STAGE = 34;
  localparam int ERROR_LIMIT = 12;
  localparam int GENERATE_LIMIT = 400;
  localparam int STATE_NONE = 0;
  localparam int STATE_STATIC = 1;
  localparam int STATE_FULL = 2;

  logic clk;
  logic rst_n;
  logic pipe_en;

  profile_raw_t [1:0][PROFILES-1:0] ctrl_profile_table;
  format_raw_t [1:0][FORMATS-1:0] ctrl_format_table;
  crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs;
  logic ctrl_bank_active;
  logic ctrl_crc_generate_start;
  logic crc_ctrl_generate_done;

  phv_t parser_class_phv_s12;
  pkt_ctrl_t class_lookup_ctrl_s15;
  phv_t class_lookup_phv_s15;
  logic compress_lookup_fit_s15;
  prep_t compress_ctx_prep_s23;
  pkt_ctrl_t ctx_compress_ctrl_s25;
  phv_t ctx_compress_phv_s25;
  result_t ctx_compress_result_s25;
  crc_request_t compress_crc_out_request_s26;
  crc_result_t crc_compress_out_result_s29;
  pkt_ctrl_t compress_action_ctrl_s34;
  phv_t compress_action_phv_s34;
  edit_t compress_action_edit_s34;

  // the decompressor's lanes and the column helper stay idle
  crc_result_t unused_ir_result;
  crc_result_t unused_base_result;
  crc_columns_result_t unused_columns_result;

  pmap_compress u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .pipe_en                     (pipe_en),
      .ctrl_profile_table          (ctrl_profile_table),
      .ctrl_format_table           (ctrl_format_table),
      .ctrl_bank_active            (ctrl_bank_active),
      .ctrl_crc_generate_start     (ctrl_crc_generate_start),
      .parser_class_phv_s12        (parser_class_phv_s12),
      .class_lookup_ctrl_s15       (class_lookup_ctrl_s15),
      .class_lookup_phv_s15        (class_lookup_phv_s15),
      .compress_lookup_fit_s15     (compress_lookup_fit_s15),
      .compress_ctx_prep_s23       (compress_ctx_prep_s23),
      .ctx_compress_ctrl_s25       (ctx_compress_ctrl_s25),
      .ctx_compress_phv_s25        (ctx_compress_phv_s25),
      .ctx_compress_result_s25     (ctx_compress_result_s25),
      .compress_crc_out_request_s26(compress_crc_out_request_s26),
      .crc_compress_out_result_s29 (crc_compress_out_result_s29),
      .compress_action_ctrl_s34    (compress_action_ctrl_s34),
      .compress_action_phv_s34     (compress_action_phv_s34),
      .compress_action_edit_s34    (compress_action_edit_s34)
  );

  pmap_crc u_crc (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_en                        (pipe_en),
      .ctrl_crc_regs                  (ctrl_crc_regs),
      .ctrl_bank_active               (ctrl_bank_active),
      .ctrl_crc_generate_start        (ctrl_crc_generate_start),
      .crc_ctrl_generate_done         (crc_ctrl_generate_done),
      .decompress_crc_ir_request_s16  ('0),
      .crc_decompress_ir_result_s19   (unused_ir_result),
      .decompress_crc_base_request_s21('0),
      .crc_decompress_base_result_s23 (unused_base_result),
      .compress_crc_out_request_s26   (compress_crc_out_request_s26),
      .crc_compress_out_result_s29    (crc_compress_out_result_s29),
      .ctx_crc_columns_request_s23    ('0),
      .crc_ctx_columns_result_s24     (unused_columns_result)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // one pipeline slot and everything expected of it
  // The members are read through handles, which the unused-signal check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class slot_c;
    bit        valid;
    pkt_ctrl_t ctrl15;
    pkt_ctrl_t ctrl25;
    phv_t      phv;
    result_t   result;
    bit        compress15;
    bit        fit;
    bit        extension;
    prep_t     prep;
    bit        compressed_valid_mask[FORMATS];
    bit        encode;
    bit        bank;
    int        select;
    bytes_t    image;
    pkt_ctrl_t ctrl_out;
    phv_t      phv_out;
    edit_t     edit_out;
    int        outcome;
    int        packet_type;
    int        kind;
    bit        ipv6;
    bit        padded;
    bit        inferable;
    bit        counted;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  localparam int OUTCOME_OTHER = 0;
  localparam int OUTCOME_PROFILE = 1;
  localparam int OUTCOME_GROWTH = 2;
  localparam int OUTCOME_ENCODED = 3;
  localparam int OUTCOME_EXTENSION = 4;

  slot_c        pipe           [LAST_STAGE+1];

  ref_profile_t profiles       [           2] [  PROFILES];
  ref_format_t  formats        [           2] [   FORMATS];
  ref_crc_t     crc_settings   [           2] [CRC_WIDTHS];

  int           seed;
  int           errors;
  longint       cycle;
  longint       enabled_cycles;
  int           enable_percent;
  bit           enable_applied;
  int           tag_count;
  int           cycles_total;

  // commit sequencer
  localparam int COMMIT_IDLE = 0;
  localparam int COMMIT_PULSE = 1;
  localparam int COMMIT_WAIT = 2;
  int     commit_state;
  longint commit_due;
  longint commit_started;
  int     commits;
  longint reset_due;
  int     resets;

  // counts
  int     count_slots;
  int     count_fit_checks;
  int     count_prep_checks;
  int     count_requests;
  int     count_longest_image;
  int     count_outputs;
  int     count_type            [3];
  int     count_kind            [3] [ 2];
  int     count_profile_pass;
  int     count_extension_pass;
  int     count_growth_pass;
  int     count_padded;
  int     count_inferable;
  int     count_crc_width       [4];
  int     count_stall_cycles;
  int     count_length_carried;
  int     count_no_length;
  int     count_timestamp_edges;
  int     count_mode            [2] [ 3];
  int     count_incarnation     [2] [16];

  // header features each run must have sent
  localparam int FEATURES = 10;
  localparam string FEATURE_NAME[FEATURES] = '{
      "whole TS_scaled",
      "partial TS_scaled",
      "IP ID",
      "marker bit",
      "UDP checksum",
      "IR CRC-32",
      "IR CRC-8",
      "IR-DYN CRC-32",
      "IR-DYN CRC-8",
      "RTP stride 0 or 1"
  };
  int count_feature[FEATURES];

  function automatic void report_error(string message);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // tables
  function automatic ref_crc_t random_crc(int index);
    ref_crc_t setting;
    if (chance(30)) begin
      case (index)
        0: setting = '{32'h3, 32'h7, 32'h0, 1, 1};
        1: setting = '{32'h4F, 32'h7F, 32'h0, 1, 1};
        2: setting = '{32'h07, 32'hFF, 32'h0, 1, 1};
        default: setting = '{32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, 1};
      endcase
    end else begin
      setting.polynomial = $urandom;
      setting.initial_value = $urandom;
      setting.final_xor = $urandom;
      setting.reflect_in = chance(50);
      setting.reflect_out = chance(50);
    end
    return setting;
  endfunction

  function automatic int random_stride();
    int choice;
    choice = rand_range(0, 9);
    case (choice)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 160;
      4: return 3;
      5: return 65535;
      6: return 32768;
      7: return rand_range(1, 255);
      default: return rand_range(0, 65535);
    endcase
  endfunction

  function automatic ref_format_t random_compressed();
    ref_format_t entry;
    entry.packet_type = TYPE_COMPRESSED;
    entry.crc_index = rand_range(0, 3);
    entry.carries_length = chance(50);
    entry.carries_marker = chance(40);
    entry.carries_ip_id = chance(30);
    entry.k_sn = chance(95) ? rand_range(1, 16) : (chance(50) ? 0 : rand_range(17, 31));
    case (rand_range(
        0, 9
    ))
      0, 1, 2, 3: entry.k_ts = 0;
      4: entry.k_ts = 32;
      5: entry.k_ts = chance(50) ? rand_range(17, 31) : rand_range(33, 63);
      default: entry.k_ts = rand_range(1, 16);
    endcase
    entry.p_sn = rand_range(0, 255);
    entry.p_ts = rand_range(0, 255);
    return entry;
  endfunction

  function automatic ref_format_t full_entry(int packet_type);
    ref_format_t entry;
    entry = '{default: 0};
    entry.packet_type = packet_type;
    entry.crc_index = chance(92) ? (chance(50) ? CRC_INDEX_8 : CRC_INDEX_32) : rand_range(0, 1);
    entry.carries_length = chance(50);
    entry.k_sn = rand_range(0, 31);
    return entry;
  endfunction

  function automatic void randomize_bank(bit bank);
    formats[bank][0]  = full_entry(TYPE_IR);
    formats[bank][1]  = full_entry(TYPE_IR_DYN);
    formats[bank][14] = full_entry(TYPE_IR);
    formats[bank][15] = full_entry(TYPE_IR_DYN);
    for (int index = 2; index < 14; index++) begin
      formats[bank][index] = random_compressed();
      if (chance(4)) formats[bank][index].packet_type = rand_range(1, 3);
    end
    for (int index = 0; index < PROFILES; index++) begin
      ref_profile_t profile;
      profile.kind = chance(92) ? rand_range(0, 2) : 3;
      profile.ipv6 = chance(40);
      profile.loss_window = chance(95) ? rand_range(1, 31) : 0;
      profile.failure_limit = rand_range(0, 15);
      profile.refresh_packets = rand_range(0, 65535);
      profile.refresh_time = rand_range(0, 65535);
      profile.timeout = rand_range(0, 32767);
      profile.stride = random_stride();
      profile.max_header = rand_range(0, 255);
      profile.max_packet = rand_range(0, 65535);
      profile.ir_format = chance(85) ? (chance(50) ? 0 : 14) : rand_range(0, 15);
      profile.ir_dyn_format = chance(85) ? (chance(50) ? 1 : 15) : rand_range(0, 15);
      profile.format_mask = chance(80) ? (rand_range(0, 65535) | 32'h0FF0) : rand_range(0, 65535);
      profile.min_sn = chance(60) ? rand_range(0, 4) : rand_range(0, 17);
      profile.min_ts = chance(60) ? rand_range(0, 4) : rand_range(0, 20);
      profiles[bank][index] = profile;
    end
    for (int index = 0; index < CRC_WIDTHS; index++) crc_settings[bank][index] = random_crc(index);
    drive_bank(bank);
  endfunction

  function automatic void clear_bank(bit bank);
    for (int index = 0; index < FORMATS; index++) formats[bank][index] = '{default: 0};
    for (int index = 0; index < PROFILES; index++) profiles[bank][index] = '{default: 0};
    for (int index = 0; index < CRC_WIDTHS; index++) crc_settings[bank][index] = '{default: 0};
    drive_bank(bank);
  endfunction

  function automatic void drive_bank(bit bank);
    for (int index = 0; index < FORMATS; index++) begin
      ctrl_format_table[bank][index] = format_word(formats[bank][index]);
    end
    for (int index = 0; index < PROFILES; index++) begin
      ctrl_profile_table[bank][index] = profile_word(profiles[bank][index]);
    end
    for (int index = 0; index < CRC_WIDTHS; index++) begin
      ctrl_crc_regs[bank][index] = crc_word(crc_settings[bank][index]);
    end
  endfunction

  function automatic bit profile_valid(bit bank, logic [PROFILE_W-1:0] index);
    ref_profile_t profile;
    profile = profiles[bank][index];
    return (profile.kind != 3) && (profile.loss_window != 0) && full_header_valid(
        formats[bank][profile.ir_format], TYPE_IR
    ) && full_header_valid(
        formats[bank][profile.ir_dyn_format], TYPE_IR_DYN
    );
  endfunction

  // header vector of one packet for a kind and version, with an optional fault
  function automatic void make_headers(slot_c slot, int kind, bit ipv6);
    phv_t phv;
    int   ip_offset;
    int   ip_bytes;
    int   region;
    int   parsed_end;
    int   payload;
    int   fault;
    int   frame_length;
    bit   extra_layer;

    phv = '0;
    ip_offset = rand_range(0, 3) * 2 + (chance(20) ? 14 : 0);
    ip_bytes = ipv6 ? 40 : 20;
    phv.ip_valid = 1'b1;
    phv.ip_offset = hdr_offset_t'(ip_offset);
    phv.ip.version6 = ipv6;
    phv.ip.tos = 8'($urandom);
    phv.ip.ttl = 8'($urandom);
    phv.ip.protocol = (kind == KIND_IP) ? 8'($urandom) : 8'd17;
    if (ipv6) begin
      phv.ip.flow_label = 20'($urandom);
      phv.ip.src_addr   = {$urandom, $urandom, $urandom, $urandom};
      phv.ip.dst_addr   = {$urandom, $urandom, $urandom, $urandom};
    end else begin
      phv.ip.ihl = 4'd5;
      phv.ip.ip_id = 16'($urandom);
      phv.ip.flags = {1'b0, chance(50), 1'b0};
      phv.ip.src_addr[31:0] = $urandom;
      phv.ip.dst_addr[31:0] = $urandom;
    end
    region = ip_offset + region_bytes(kind, ipv6);
    parsed_end = region;
    extra_layer = 0;
    if (kind == KIND_UDP || kind == KIND_RTP || (kind == KIND_IP && chance(30))) begin
      phv.udp_valid = 1'b1;
      phv.udp_offset = hdr_offset_t'(ip_offset + ip_bytes);
      phv.udp.src_port = 16'($urandom);
      phv.udp.dst_port = 16'($urandom);
      phv.udp.checksum = chance(25) ? 16'd0 : 16'($urandom);
      parsed_end = ip_offset + ip_bytes + 8;
    end
    if (kind == KIND_RTP || (kind == KIND_UDP && chance(30))) begin
      phv.rtp_valid = 1'b1;
      phv.rtp_offset = hdr_offset_t'(ip_offset + ip_bytes + 8);
      phv.rtp.version = 2'd2;
      phv.rtp.padding = chance(20);
      phv.rtp.marker = chance(25);
      phv.rtp.payload_type = 7'($urandom);
      phv.rtp.sequence_number = 16'($urandom);
      phv.rtp.ssrc = $urandom;
      case (rand_range(
          0, 5
      ))
        0: phv.rtp.timestamp = 32'd0;
        1: phv.rtp.timestamp = 32'hFFFF_FFFF;
        default: phv.rtp.timestamp = $urandom;
      endcase
      parsed_end = ip_offset + ip_bytes + 20;
    end
    if (chance(15)) begin
      parsed_end += 4;
      extra_layer = 1;
    end
    phv.header_length = hdr_offset_t'(parsed_end);

    // frame: short with an exact, padded or overstated IP length, or long
    if (chance(75)) begin
      frame_length = parsed_end + rand_range(0, 192 - parsed_end);
      slot.ctrl15.length_known = 1'b1;
      payload = frame_length - ip_offset - ip_bytes;
      case (rand_range(
          0, 9
      ))
        0, 1, 2: begin
          payload = payload - rand_range(1, 8);
          slot.padded = 1;
        end
        3: payload = payload + rand_range(1, 8);
        default: ;
      endcase
      slot.ctrl15.reserved_beats =
          3'((frame_length + rand_range(0, 3) * rand_range(0, 22) + 63) / 64);
    end else begin
      frame_length = 192;
      slot.ctrl15.length_known = 1'b0;
      payload = rand_range(192, 1500);
      slot.ctrl15.reserved_beats = 3'd0;
    end
    if (payload < region - ip_offset - ip_bytes) payload = region - ip_offset - ip_bytes;
    slot.ctrl15.frame_length = frame_len_t'(frame_length);
    phv.ip.length = 16'(ipv6 ? payload : payload + ip_bytes);
    phv.udp.length = 16'(payload);

    // at most one fault
    fault = chance(20) ? rand_range(0, 14) : -1;
    case (fault)
      0: phv.ip.ihl = 4'd6;
      1: phv.ip.flags[0] = 1'b1;
      2: phv.ip.flags[2] = 1'b1;
      3: phv.ip.fragment = 13'(rand_range(1, 8191));
      4: phv.udp.length = phv.udp.length + 16'(rand_range(1, 9));
      5: phv.rtp.version = 2'(rand_range(0, 1));
      6: phv.rtp.extension = 1'b1;
      7: phv.rtp.csrc_count = 4'(rand_range(1, 15));
      8: phv.udp_valid = 1'b0;
      9: phv.rtp_valid = 1'b0;
      10: phv.ip.version6 = !ipv6;
      11: phv.udp_offset = phv.udp_offset + 8'd2;
      12: phv.ip_valid = 1'b0;
      13: phv.rtp_offset = phv.rtp_offset + 8'd1;
      14: begin
        logic [7:0] next_headers[11] = '{0, 43, 44, 50, 51, 60, 135, 139, 140, 253, 254};
        phv.ip.protocol = next_headers[rand_range(0, 10)];
      end
      default: ;
    endcase
    if (!ipv6) begin
      phv.ip.checksum = ipv4_checksum(phv.ip, 0);
      if (chance(6)) phv.ip.checksum = phv.ip.checksum ^ 16'(rand_range(1, 65535));
    end
    if (extra_layer) phv.comp = {8{$urandom}};
    slot.phv = phv;
  endfunction

  function automatic ctx_id_t random_ctx_id();
    ctx_id_t id;
    id = '0;
    if (chance(10)) begin
      id[CTX_ID_W-1]  = 1'b1;
      id[STASH_W-1:0] = STASH_W'($urandom);
    end else begin
      id[LOCATION_W-1:0] = LOCATION_W'($urandom);
    end
    return id;
  endfunction

  // the fields every header and image of the packet is built from
  function automatic ref_fields_t packet_fields(slot_c slot, ref_profile_t profile);
    ref_fields_t fields;
    bit rtp;
    bit udp_kind;
    longint unsigned divisor;
    // the fields of a packet are a part of its header vector
    /* verilator lint_off UNUSEDSIGNAL */
    phv_t phv;
    /* verilator lint_on UNUSEDSIGNAL */
    phv = slot.phv;
    rtp = profile.kind == KIND_RTP;
    udp_kind = profile.kind == KIND_UDP || rtp;
    divisor = (profile.stride == 0) ? 1 : longint'(profile.stride);
    fields.kind = profile.kind;
    fields.ipv6 = profile.ipv6;
    fields.cid = slot.ctrl25.ctx_id;
    fields.protocol = phv.ip.protocol;
    fields.src_addr = phv.ip.src_addr;
    fields.dst_addr = phv.ip.dst_addr;
    fields.flow_label = phv.ip.flow_label;
    fields.src_port = phv.udp.src_port;
    fields.dst_port = phv.udp.dst_port;
    fields.ssrc = phv.rtp.ssrc;
    fields.tos = phv.ip.tos;
    fields.ttl = phv.ip.ttl;
    fields.df = !profile.ipv6 && phv.ip.flags[1];
    fields.checksum_present = udp_kind && (phv.udp.checksum != 0);
    fields.padding = rtp && phv.rtp.padding;
    fields.payload_type = rtp ? phv.rtp.payload_type : 7'd0;
    fields.marker = rtp && phv.rtp.marker;
    fields.stride = rtp ? 16'(profile.stride) : 16'd0;
    fields.ts_scaled = rtp ? 32'(longint'(phv.rtp.timestamp) / divisor) : 32'd0;
    fields.residue = rtp ? 32'(longint'(phv.rtp.timestamp) % divisor) : 32'd0;
    fields.sn = slot.result.sn;
    fields.dts = rtp ? 16'(fields.ts_scaled[15:0] - slot.result.sn) : 16'd0;
    fields.did = slot.result.did;
    fields.ip_id = profile.ipv6 ? 16'd0 : phv.ip.ip_id;
    fields.ip_length = phv.ip.length;
    fields.udp_checksum = phv.udp.checksum;
    fields.mode = slot.result.mode;
    fields.incarnation = slot.result.incarnation;
    return fields;
  endfunction

  // the frame's lengths equal what the far end infers from it
  function automatic bit lengths_inferable(slot_c slot, ref_profile_t profile);
    int ip_payload;
    if (!slot.ctrl15.length_known) return 0;
    ip_payload = int'(slot.ctrl15.frame_length) - int'(slot.phv.ip_offset) -
        (profile.ipv6 ? 40 : 20);
    if (profile.ipv6 ? (int'(slot.phv.ip.length) != ip_payload) :
        (int'(slot.phv.ip.length) != ip_payload + 20))
      return 0;
    if ((profile.kind == KIND_UDP || profile.kind == KIND_RTP) &&
        (int'(slot.phv.udp.length) != ip_payload))
      return 0;
    return 1;
  endfunction

  // what the preparation must hand the loop
  function automatic void expect_prep(slot_c slot, ref_profile_t profile);
    prep_t prep;
    ref_fields_t fields;
    bit rtp;
    int region;
    rtp = profile.kind == KIND_RTP;
    prep = '0;
    prep.valid = slot.compress15 && slot.fit;
    slot.inferable = lengths_inferable(slot, profile);
    if (prep.valid) begin
      slot.result = '0;
      slot.result.sn = rtp ? slot.phv.rtp.sequence_number : 16'd0;
      fields = packet_fields(slot, profile);
      region = region_bytes(profile.kind, profile.ipv6);
      prep.kind = type_kind(2'(profile.kind));
      prep.ipv6 = profile.ipv6;
      prep.sn = fields.sn;
      prep.ts_scaled = fields.ts_scaled;
      prep.residue = fields.residue[15:0];
      prep.dts = fields.dts;
      prep.did = (rtp && !profile.ipv6) ? 16'(slot.phv.ip.ip_id - fields.sn) : 16'd0;
      prep.ip_id = fields.ip_id;
      prep.dynamic.tos = fields.tos;
      prep.dynamic.ttl = fields.ttl;
      prep.dynamic.df = fields.df;
      prep.dynamic.checksum_present = fields.checksum_present;
      prep.dynamic.padding = fields.padding;
      prep.dynamic.payload_type = fields.payload_type;
      prep.marker = fields.marker;
      prep.lengths_inferable = slot.inferable;
      for (int index = 0; index < FORMATS; index++) begin
        ref_format_t entry;
        entry = formats[slot.bank][index];
        slot.compressed_valid_mask[index] = compressed_valid(entry);
        prep.format_eligible[index] = compressed_valid(entry) && profile.format_mask[index] &&
            (rtp || (entry.k_ts == 0 && !entry.carries_marker)) &&
            (!profile.ipv6 || !entry.carries_ip_id) && (entry.k_sn >= profile.min_sn) &&
            (entry.k_ts == 0 || entry.k_ts == 32 || entry.k_ts >= profile.min_ts) &&
            (!fields.marker || entry.carries_marker) && (entry.carries_length || slot.inferable);
        prep.format_offsets[index] = (!rtp || entry.k_ts > 0) &&
            (profile.ipv6 || entry.carries_ip_id);
        prep.growth_format[index] = grows_past(
            slot.ctrl15.length_known,
            int'(slot.ctrl15.frame_length),
            region,
            compressed_length(
                entry, fields.checksum_present
            ),
            int'(slot.ctrl15.reserved_beats)
        );
      end
      prep.growth_ir = grows_past(
          slot.ctrl15.length_known,
          int'(slot.ctrl15.frame_length),
          0,
          16,
          int'(slot.ctrl15.reserved_beats)
      );
      prep.growth_ir_dyn = grows_past(
          slot.ctrl15.length_known,
          int'(slot.ctrl15.frame_length),
          region,
          ir_dyn_length(
              formats[slot.bank][profile.ir_dyn_format].crc_index, fields.checksum_present
          ),
          int'(slot.ctrl15.reserved_beats)
      );
    end
    slot.prep = prep;
  endfunction

  function automatic pmap_compress_pkg::comp_kind_e type_kind(logic [1:0] kind);
    return pmap_compress_pkg::comp_kind_e'(kind);
  endfunction

  // the lookup and the loop, as far as the packing sees them
  function automatic void lookup_and_loop(slot_c slot, ref_profile_t profile);
    int choice;
    int candidates[$];
    slot.ctrl25 = slot.ctrl15;
    slot.result = '0;
    if (!slot.compress15) return;
    if (!slot.fit) begin
      if (chance(50)) begin
        slot.ctrl25.mode   = MODE_PASS;
        slot.ctrl25.reason = slot.extension ? REASON_PASS_EXTENSION : REASON_PASS_PROFILE;
      end
      return;
    end
    choice = rand_range(0, 99);
    if (choice < 8) begin
      slot.ctrl25.drop   = 1'b1;
      slot.ctrl25.reason = REASON_DROP_LENGTH;
      return;
    end
    if (choice < 16) begin
      slot.ctrl25.mode   = MODE_PASS;
      slot.ctrl25.reason = REASON_PASS_NO_ROOM;
      return;
    end
    slot.ctrl25.ctx_valid = 1'b1;
    slot.ctrl25.ctx_id = random_ctx_id();

    for (int index = 0; index < FORMATS; index++) begin
      if (compressed_valid(
              formats[slot.bank][index]
          ) && (slot.prep.format_eligible[index] || chance(
              30
          )))
        candidates.push_back(index);
    end
    slot.result.valid = 1'b1;
    choice = rand_range(0, 99);
    if (choice < 30 || candidates.size() == 0) begin
      slot.result.packet_type = type_e'(TYPE_IR);
      slot.result.state = state_e'(rand_range(STATE_NONE, STATE_FULL));
    end else if (choice < 55) begin
      slot.result.packet_type = type_e'(TYPE_IR_DYN);
      slot.result.state = state_e'(rand_range(STATE_STATIC, STATE_FULL));
    end else begin
      slot.result.packet_type = type_e'(TYPE_COMPRESSED);
      slot.result.state = state_e'(STATE_FULL);
      slot.result.format = FORMAT_W'(candidates[rand_range(0, candidates.size()-1)]);
    end
    if (chance(10)) slot.result.format = FORMAT_W'(rand_range(0, 15));
    if (slot.result.packet_type == type_e'(TYPE_COMPRESSED)) begin
      slot.result.format = FORMAT_W'(candidates[rand_range(0, candidates.size()-1)]);
    end
    slot.result.sn = (profile.kind == KIND_RTP) ? slot.phv.rtp.sequence_number : 16'($urandom);
    slot.result.did = profile.ipv6 ? 16'd0 : 16'(slot.phv.ip.ip_id - slot.result.sn);
    slot.result.mode = fb_mode_e'($urandom_range(2, 0));
    slot.result.incarnation = FB_INCARNATION_W'($urandom);
  endfunction

  // expected request and output of a packet at S25
  function automatic void expect_output(slot_c slot, ref_profile_t profile);
    ref_fields_t fields;
    ref_format_t entry;
    bytes_t header;
    bit packet25;
    bit carries_ts;
    bit carries_length;
    bit carries_mode;
    int format_index;
    int replaced;
    logic [31:0] crc;

    slot.ctrl_out = slot.ctrl25;
    slot.phv_out = slot.phv;
    slot.edit_out = '0;
    slot.edit_out.kind = EDIT_KEEP;
    slot.encode = 0;
    slot.outcome = OUTCOME_OTHER;
    packet25 = slot.ctrl25.valid && (slot.ctrl25.maint_op == MAINT_NONE) && !slot.ctrl25.drop &&
        (slot.ctrl25.mode == MODE_COMPRESS);
    if (!packet25) begin
      if (slot.compress15 && !slot.fit) begin
        slot.outcome = slot.extension ? OUTCOME_EXTENSION : OUTCOME_PROFILE;
      end
      return;
    end
    if (!slot.fit) begin
      slot.ctrl_out.mode = MODE_PASS;
      slot.ctrl_out.reason = slot.extension ? REASON_PASS_EXTENSION : REASON_PASS_PROFILE;
      slot.ctrl_out.drop = 1'b0;
      slot.ctrl_out.format = '0;
      slot.ctrl_out.ctx_valid = 1'b0;
      slot.ctrl_out.ctx_id = '0;
      slot.ctrl_out.crc_outcome = CRC_NOT_CHECKED;
      slot.outcome = slot.extension ? OUTCOME_EXTENSION : OUTCOME_PROFILE;
      return;
    end

    slot.encode = 1;
    slot.packet_type = int'(slot.result.packet_type);
    fields = packet_fields(slot, profile);
    carries_mode = slot.packet_type != TYPE_COMPRESSED;
    case (slot.packet_type)
      TYPE_IR: begin
        format_index = profile.ir_format;
        slot.select = formats[slot.bank][format_index].crc_index;
        // an IR and an IR-DYN always carry the scaled timestamp bytes, zero for other kinds
        carries_ts = 1;
        carries_length = 1;
      end
      TYPE_IR_DYN: begin
        format_index = profile.ir_dyn_format;
        slot.select = formats[slot.bank][format_index].crc_index;
        // an IR and an IR-DYN always carry the scaled timestamp bytes, zero for other kinds
        carries_ts = 1;
        carries_length = 1;
      end
      default: begin
        format_index = int'(slot.result.format);
        entry = formats[slot.bank][format_index];
        slot.select = entry.crc_index;
        carries_ts = entry.k_ts > 0;
        carries_length = entry.carries_length;
      end
    endcase
    slot.image = crc_image(fields, carries_ts, carries_length, carries_mode);
    crc = crc_bitwise(CRC_WIDTH[slot.select], crc_settings[slot.bank][slot.select], slot.image);
    case (slot.packet_type)
      TYPE_IR: header = ir_header(fields, format_index, slot.select, crc);
      TYPE_IR_DYN: header = ir_dyn_header(fields, format_index, slot.select, crc);
      default: header = compressed_header(fields, format_index, entry, crc);
    endcase
    replaced = (slot.packet_type == TYPE_IR) ? 0 : region_bytes(profile.kind, profile.ipv6);

    slot.ctrl_out.crc_outcome = CRC_NOT_CHECKED;
    if (grows_past(
            slot.ctrl25.length_known,
            int'(slot.ctrl25.frame_length),
            replaced,
            header.size(),
            int'(slot.ctrl25.reserved_beats)
        )) begin
      slot.ctrl_out.mode = MODE_PASS;
      slot.ctrl_out.reason = REASON_PASS_GROWTH;
      slot.ctrl_out.format = '0;
      slot.outcome = OUTCOME_GROWTH;
      return;
    end
    slot.ctrl_out.reason = REASON_NONE;
    slot.ctrl_out.format = FORMAT_W'(format_index);
    slot.phv_out.header_length = hdr_offset_t'(int'(slot.phv.ip_offset) + replaced);
    slot.edit_out.kind = EDIT_COMPRESSED;
    slot.edit_out.comp_length = 7'(header.size());
    foreach (header[index]) slot.edit_out.comp_bytes[8*index+:8] = header[index];
    slot.outcome = OUTCOME_ENCODED;
  endfunction

  // a new slot entering S12
  function automatic slot_c make_slot();
    slot_c slot;
    int choice;
    ref_profile_t profile;
    slot = new();
    slot.ctrl15 = '0;
    slot.phv = phv_t'({32{$urandom}});
    choice = rand_range(0, 99);
    if (choice < 10) begin
      slot.valid = 0;
      slot.ctrl15.valid = 1'b0;
      slot.result = '0;
      slot.prep = '0;
      slot.ctrl25 = slot.ctrl15;
      slot.ctrl_out = slot.ctrl15;
      return slot;
    end
    slot.valid = 1;
    slot.ctrl15.valid = 1'b1;
    slot.ctrl15.port = 1'($urandom);
    slot.ctrl15.tag = tag_t'(tag_count);
    tag_count++;
    slot.ctrl15.bank = ctrl_bank_active;
    slot.bank = ctrl_bank_active;
    slot.ctrl15.user = axis_user_in_t'({$urandom, $urandom, $urandom});
    slot.ctrl15.tod_sample = {$urandom, $urandom};
    slot.ctrl15.pbuf_start = pbuf_addr_t'($urandom);
    slot.ctrl15.window_beats = 2'($urandom);
    slot.ctrl15.growth_bytes = 7'($urandom);
    slot.ctrl15.carrier_cfg = carrier_entry_t'($urandom);
    slot.ctrl15.profile = PROFILE_W'(rand_range(0, PROFILES - 1));
    profile = profiles[slot.bank][slot.ctrl15.profile];

    if (choice < 14) begin
      slot.ctrl15.maint_op = maint_op_e'(rand_range(1, 4));
    end else if (choice < 20) begin
      slot.ctrl15.mode   = MODE_PASS;
      slot.ctrl15.reason = REASON_PASS_CONFIG;
    end else if (choice < 24) begin
      slot.ctrl15.mode = MODE_DECOMPRESS;
    end else if (choice < 27) begin
      slot.ctrl15.mode   = MODE_COMPRESS;
      slot.ctrl15.drop   = 1'b1;
      slot.ctrl15.reason = REASON_DROP_PARSE;
    end else begin
      slot.ctrl15.mode = MODE_COMPRESS;
    end
    if (slot.ctrl15.maint_op == MAINT_NONE) begin
      if (chance(92) || profile.kind == 3) begin
        make_headers(slot, (profile.kind == 3) ? rand_range(0, 2) : profile.kind, chance(92
                     ) ? profile.ipv6 : !profile.ipv6);
      end else begin
        make_headers(slot, rand_range(0, 2), chance(50));
      end
    end else begin
      slot.ctrl15.frame_length   = frame_len_t'($urandom);
      slot.ctrl15.length_known   = 1'($urandom);
      slot.ctrl15.reserved_beats = 3'($urandom);
    end

    // timestamps on and next to a multiple of stride', and at the largest quotient
    if (slot.phv.rtp_valid && chance(35)) begin
      longint unsigned divisor;
      longint unsigned quotient;
      divisor = (profile.stride == 0) ? 1 : longint'(profile.stride);
      quotient = chance(20) ?
          (64'hFFFF_FFFF / divisor) : ({$urandom, $urandom} % (64'hFFFF_FFFF / divisor + 1));
      slot.phv.rtp.timestamp = 32'(quotient * divisor + (chance(50) ? divisor - 1 : 0));
      if (quotient * divisor + divisor - 1 > 64'hFFFF_FFFF) begin
        slot.phv.rtp.timestamp = 32'(quotient * divisor);
      end
      count_timestamp_edges++;
    end

    slot.compress15 = (slot.ctrl15.maint_op == MAINT_NONE) && !slot.ctrl15.drop &&
        (slot.ctrl15.mode == MODE_COMPRESS);
    // order 1 the profile, order 2 an extension header, order 3 the fit
    slot.extension = profile_valid(slot.bank, slot.ctrl15.profile) &&
        packet_extension(profile, slot.phv);
    slot.fit = profile_valid(slot.bank, slot.ctrl15.profile) && !slot.extension &&
        packet_fits(profile, slot.phv);
    slot.kind = profile.kind;
    slot.ipv6 = profile.ipv6;
    expect_prep(slot, profile);
    lookup_and_loop(slot, profile);
    expect_output(slot, profile);
    return slot;
  endfunction

  function automatic slot_c bubble();
    slot_c slot;
    slot = new();
    slot.valid = 0;
    slot.result = '0;
    slot.ctrl15 = '0;
    slot.ctrl25 = '0;
    slot.ctrl_out = '0;
    slot.phv = '0;
    slot.prep = '0;
    return slot;
  endfunction

  // checks, made in every cycle against the slots the registers now hold
  function automatic void check_fit(slot_c slot);
    if (!slot.valid || !slot.compress15) return;
    count_fit_checks++;
    if (compress_lookup_fit_s15 !== slot.fit) begin
      report_error($sformatf(
                   "tag %0d fit %0b, expected %0b (profile %0d, kind %0d, IPv6 %0b)",
                   slot.ctrl15.tag,
                   compress_lookup_fit_s15,
                   slot.fit,
                   slot.ctrl15.profile,
                   slot.kind,
                   slot.ipv6
                   ));
    end
  endfunction

  function automatic void check_prep(slot_c slot);
    prep_t seen;
    prep_t expected;
    seen = compress_ctx_prep_s23;
    expected = slot.prep;
    if (seen.valid !== expected.valid) begin
      report_error(
          $sformatf(
          "tag %0d prep valid %0b, expected %0b", slot.ctrl15.tag, seen.valid, expected.valid));
      return;
    end
    if (!expected.valid) return;
    count_prep_checks++;
    // growth of entries that are not compressed formats has no meaning
    for (int index = 0; index < FORMATS; index++) begin
      if (!slot.compressed_valid_mask[index]) seen.growth_format[index] = 1'b0;
      if (!slot.compressed_valid_mask[index]) expected.growth_format[index] = 1'b0;
    end
    if (seen !== expected) begin
      report_error($sformatf(
                   "tag %0d prep\n  seen     %p\n  expected %p", slot.ctrl15.tag, seen, expected));
    end
  endfunction

  function automatic void check_request(slot_c slot);
    crc_request_t seen;
    seen = compress_crc_out_request_s26;
    if (seen.valid !== slot.encode) begin
      report_error(
          $sformatf(
          "tag %0d CRC request valid %0b, expected %0b", slot.ctrl15.tag, seen.valid, slot.encode));
      return;
    end
    if (!slot.encode) return;
    count_requests++;
    if (slot.image.size() > CRC_IMAGE_BYTES) begin
      report_error($sformatf("tag %0d CRC image of %0d bytes", slot.ctrl15.tag, slot.image.size()));
    end
    if (slot.image.size() == LONGEST_IMAGE_BYTES) count_longest_image++;
    if ((seen.bank !== slot.bank) || (int'(seen.select) != slot.select) ||
        (int'(seen.length) != slot.image.size())) begin
      report_error($sformatf(
                   "tag %0d CRC request bank %0b select %0d length %0d, expected %0b %0d %0d",
                   slot.ctrl15.tag,
                   seen.bank,
                   seen.select,
                   seen.length,
                   slot.bank,
                   slot.select,
                   slot.image.size()
                   ));
      return;
    end
    for (int index = 0; index < CRC_IMAGE_BYTES; index++) begin
      logic [7:0] expected;
      expected = (index < slot.image.size()) ? slot.image[index] : 8'd0;
      if (seen.image[8*index+:8] !== expected) begin
        report_error($sformatf(
                     "tag %0d image byte %0d is %h, expected %h",
                     slot.ctrl15.tag,
                     index,
                     seen.image[8*index+:8],
                     expected
                     ));
        return;
      end
    end
  endfunction

  function automatic void check_output(slot_c slot);
    if (compress_action_ctrl_s34.valid !== slot.valid) begin
      report_error($sformatf(
                   "output valid %0b, expected %0b", compress_action_ctrl_s34.valid, slot.valid));
      return;
    end
    if (!slot.valid) return;
    if (compress_action_ctrl_s34 !== slot.ctrl_out) begin
      report_error($sformatf(
                   "tag %0d control\n  seen     %p\n  expected %p",
                   slot.ctrl15.tag,
                   compress_action_ctrl_s34,
                   slot.ctrl_out
                   ));
    end
    if (compress_action_phv_s34 !== slot.phv_out) begin
      report_error($sformatf(
                   "tag %0d header vector differs (header_length %0d, expected %0d)",
                   slot.ctrl15.tag,
                   compress_action_phv_s34.header_length,
                   slot.phv_out.header_length
                   ));
    end
    if (compress_action_edit_s34 !== slot.edit_out) begin
      report_error($sformatf(
                   {
                     "tag %0d edit kind %0d length %0d bytes %h\n  expected kind %0d length %0d bytes %h",
                     " type %0d kind %0d ipv6 %0b"
                   },
                   slot.ctrl15.tag,
                   compress_action_edit_s34.kind,
                   compress_action_edit_s34.comp_length,
                   compress_action_edit_s34.comp_bytes,
                   slot.edit_out.kind,
                   slot.edit_out.comp_length,
                   slot.edit_out.comp_bytes,
                   slot.packet_type,
                   slot.kind,
                   slot.ipv6
                   ));
    end
    if (slot.counted) return;
    slot.counted = 1;
    count_outputs++;
    if (slot.padded && slot.compress15) count_padded++;
    if (slot.inferable && slot.compress15 && slot.fit) count_inferable++;
    case (slot.outcome)
      OUTCOME_PROFILE: count_profile_pass++;
      OUTCOME_EXTENSION: count_extension_pass++;
      OUTCOME_GROWTH: count_growth_pass++;
      OUTCOME_ENCODED: begin
        count_type[slot.packet_type]++;
        count_kind[slot.kind][slot.ipv6]++;
        if (slot.packet_type == TYPE_COMPRESSED) begin
          ref_format_t entry;
          entry = formats[slot.bank][slot.result.format];
          count_crc_width[slot.select]++;
          if (entry.carries_length) count_length_carried++;
          else count_no_length++;
          if (entry.k_ts == 32) count_feature[0]++;
          if (entry.k_ts > 0 && entry.k_ts < 32) count_feature[1]++;
          if (entry.carries_ip_id) count_feature[2]++;
          if (slot.edit_out.comp_bytes[8*2+5]) count_feature[3]++;
        end
        if (slot.prep.dynamic.checksum_present) count_feature[4]++;
        if (slot.packet_type == TYPE_IR) count_feature[(slot.select==CRC_INDEX_32)?5 : 6]++;
        if (slot.packet_type == TYPE_IR_DYN) begin
          count_feature[(slot.select==CRC_INDEX_32)?7 : 8]++;
        end
        if (slot.packet_type != TYPE_COMPRESSED) begin
          count_mode[slot.packet_type-TYPE_IR_DYN][slot.result.mode]++;
          count_incarnation[slot.packet_type-TYPE_IR_DYN][slot.result.incarnation]++;
        end
        if (slot.kind == KIND_RTP && profiles[slot.bank][slot.ctrl15.profile].stride <= 1) begin
          count_feature[9]++;
        end
      end
      default: ;
    endcase
  endfunction

  // drive the inputs from the slots at S12, S15 and S25
  function automatic void drive_inputs();
    parser_class_phv_s12 = pipe[FIRST_STAGE].phv;
    class_lookup_ctrl_s15 = pipe[FIT_STAGE].ctrl15;
    class_lookup_phv_s15 = pipe[FIT_STAGE].phv;
    ctx_compress_ctrl_s25 = pipe[RESULT_STAGE].ctrl25;
    ctx_compress_phv_s25 = pipe[RESULT_STAGE].phv;
    ctx_compress_result_s25 = pipe[RESULT_STAGE].result;
  endfunction

  function automatic bit bank_in_use(bit bank);
    for (int stage = FIRST_STAGE; stage <= LAST_STAGE; stage++) begin
      if (pipe[stage].valid && (pipe[stage].bank == bank)) return 1;
    end
    return 0;
  endfunction

  function automatic void clear_pipe();
    for (int stage = 0; stage <= LAST_STAGE; stage++) pipe[stage] = bubble();
  endfunction

  // commit: write the shadow bank, start the generators, flip once they are done
  function automatic void step_commit();
    bit shadow;
    shadow = !ctrl_bank_active;
    case (commit_state)
      COMMIT_IDLE: begin
        if (cycle >= commit_due && !bank_in_use(shadow)) begin
          randomize_bank(shadow);
          ctrl_crc_generate_start = 1'b1;
          commit_started = cycle;
          commit_state = COMMIT_PULSE;
        end
      end
      COMMIT_PULSE: begin
        ctrl_crc_generate_start = 1'b0;
        commit_state = COMMIT_WAIT;
      end
      COMMIT_WAIT: begin
        if (crc_ctrl_generate_done) begin
          ctrl_bank_active = shadow;
          commits++;
          commit_state = COMMIT_IDLE;
          commit_due = cycle + longint'(rand_range(800, 2500));
          enable_percent = chance(30) ? 100 : (chance(50) ? 75 : 40);
        end else if (cycle - commit_started > longint'(GENERATE_LIMIT)) begin
          report_error("CRC constant generator never finished");
          commit_state = COMMIT_IDLE;
          commit_due   = cycle + 1000;
        end
      end
      default: commit_state = COMMIT_IDLE;
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 60000;
    void'($urandom(seed));

    // the reference CRC against the specification's check values
    begin
      bytes_t check;
      ref_crc_t settings[4];
      logic [31:0] values[4];
      settings[0] = '{32'h3, 32'h7, 32'h0, 1, 1};
      settings[1] = '{32'h4F, 32'h7F, 32'h0, 1, 1};
      settings[2] = '{32'h07, 32'hFF, 32'h0, 1, 1};
      settings[3] = '{32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, 1};
      values = '{32'h6, 32'h53, 32'hD0, 32'hCBF4_3926};
      for (int index = 0; index < 9; index++) check.push_back(8'h31 + 8'(index));
      for (int index = 0; index < 4; index++) begin
        if (crc_bitwise(CRC_WIDTH[index], settings[index], check) != values[index]) begin
          report_error($sformatf("reference CRC-%0d check value wrong", CRC_WIDTH[index]));
        end
      end
    end

    rst_n = 1'b0;
    pipe_en = 1'b0;
    ctrl_bank_active = 1'b0;
    ctrl_crc_generate_start = 1'b0;
    clear_bank(0);
    clear_bank(1);
    clear_pipe();
    drive_inputs();
    enable_percent = 80;
    commit_state = COMMIT_IDLE;
    commit_due = 300;
    reset_due = longint'(cycles_total) * 3 / 5;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  // one step per cycle: account for the edge just taken, check, then drive the next
  // The testbench steps on the falling edge, with blocking assignments, and looks at the
  // reset level only to hold its own model still.
  /* verilator lint_off SYNCASYNCNET */
  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle++;
        if (enable_applied) begin
          enabled_cycles++;
          for (int stage = LAST_STAGE; stage > FIRST_STAGE; stage--) pipe[stage] = pipe[stage-1];
          pipe[FIRST_STAGE] = make_slot();
          count_slots++;
        end else begin
          count_stall_cycles++;
        end

        // the fit is combinational from the S15 inputs, so it is looked at once they settle
        drive_inputs();
        #1;
        check_fit(pipe[FIT_STAGE]);
        check_prep(pipe[PREP_STAGE]);
        check_request(pipe[REQUEST_STAGE]);
        check_output(pipe[LAST_STAGE]);

        step_commit();

        if (cycle == reset_due) begin
          // reset in mid-traffic: the tables return to zero and bank 0, as the control plane does
          rst_n = 1'b0;
          resets++;
          enable_applied = 0;
          pipe_en = 1'b0;
          ctrl_crc_generate_start = 1'b0;
          ctrl_bank_active = 1'b0;
          commit_state = COMMIT_IDLE;
          commit_due = cycle + 400;
          clear_bank(0);
          clear_bank(1);
          clear_pipe();
          drive_inputs();
        end else begin
          pipe_en = chance(enable_percent);
          enable_applied = pipe_en;
        end

        if (cycle >= longint'(cycles_total)) finish_test();
      end else if (resets > 0) begin
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    end
  /* verilator lint_on SYNCASYNCNET */

  task automatic finish_test();
    bit enough;
    string problems;
    problems = "";
    enough   = 1;
    for (int index = 0; index < 3; index++) begin
      if (count_type[index] < 40) begin
        enough   = 0;
        problems = {problems, $sformatf(" type%0d=%0d", index, count_type[index])};
      end
      for (int ipv6 = 0; ipv6 < 2; ipv6++) begin
        if (count_kind[index][ipv6] < 20) begin
          enough = 0;
          problems = {
            problems,
            $sformatf(" kind%0d/v%0d=%0d", index, (ipv6 != 0) ? 6 : 4, count_kind[index][ipv6])
          };
        end
      end
    end
    for (int index = 0; index < 4; index++) begin
      if (count_crc_width[index] < 10) begin
        enough   = 0;
        problems = {problems, $sformatf(" crc%0d=%0d", CRC_WIDTH[index], count_crc_width[index])};
      end
    end
    for (int index = 0; index < 2; index++) begin
      for (int mode = 0; mode < 3; mode++) begin
        if (count_mode[index][mode] < 5) begin
          enough = 0;
          problems = {
            problems,
            $sformatf(" type%0d/mode%0d=%0d", index + TYPE_IR_DYN, mode, count_mode[index][mode])
          };
        end
      end
      for (int tag = 0; tag < 16; tag++) begin
        if (count_incarnation[index][tag] < 2) begin
          enough = 0;
          problems = {
            problems,
            $sformatf(
                " type%0d/tag%0d=%0d", index + TYPE_IR_DYN, tag, count_incarnation[index][tag]
            )
          };
        end
      end
    end
    for (int index = 0; index < FEATURES; index++) begin
      if (count_feature[index] < 5) begin
        enough   = 0;
        problems = {problems, $sformatf(" %s=%0d", FEATURE_NAME[index], count_feature[index])};
      end
    end
    if (count_profile_pass < 40 || count_extension_pass < 10 || count_growth_pass < 10 ||
        count_padded < 40 ||
        count_inferable < 40 || count_no_length < 10 || commits < 4 || resets < 1 ||
        count_stall_cycles < 100 || count_longest_image < 5) begin
      enough = 0;
      problems = {
        problems,
        $sformatf(
            {
              " profile=%0d extension=%0d growth=%0d padded=%0d inferable=%0d nolength=%0d",
              " commits=%0d resets=%0d stalls=%0d longest=%0d"
            },
            count_profile_pass,
            count_extension_pass,
            count_growth_pass,
            count_padded,
            count_inferable,
            count_no_length,
            commits,
            resets,
            count_stall_cycles,
            count_longest_image
        )
      };
    end
    if (!enough) report_error({"too few cases of:", problems});
    $display("compress seed %0d: %0d cycles (%0d enabled), %0d slots, %0d outputs, %0d commits",
             seed, cycle, enabled_cycles, count_slots, count_outputs, commits);
    $display("  fit checks %0d, prep checks %0d, CRC requests %0d, longest images %0d",
             count_fit_checks, count_prep_checks, count_requests, count_longest_image);
    $display("  IR %0d, IR-DYN %0d, compressed %0d; profile passes %0d, growth passes %0d",
             count_type[TYPE_IR], count_type[TYPE_IR_DYN], count_type[TYPE_COMPRESSED],
             count_profile_pass, count_growth_pass);
    $display("  extension header passes %0d", count_extension_pass);
    for (int index = 0; index < 2; index++) begin
      string name;
      string tags;
      name = (index == 0) ? "IR-DYN" : "IR";
      tags = "";
      for (int tag = 0; tag < 16; tag++)
      tags = {tags, $sformatf(" %0d", count_incarnation[index][tag])};
      $display("  %s modes U/O/R %0d/%0d/%0d, tags 0 to 15%s", name, count_mode[index][0],
               count_mode[index][1], count_mode[index][2], tags);
    end
    $display("  padded %0d, inferable %0d, length carried %0d, no length %0d", count_padded,
             count_inferable, count_length_carried, count_no_length);
    $display("  timestamps at a multiple of stride' or one below %0d", count_timestamp_edges);
    begin
      string features;
      features = "";
      for (int index = 0; index < FEATURES; index++) begin
        features = {
          features,
          $sformatf("%s%s %0d", (index == 0) ? "" : ", ", FEATURE_NAME[index], count_feature[index])
        };
      end
      $display("  %s", features);
    end
    if (errors == 0) begin
      $display("PASS compress seed=%0d outputs=%0d encoded=%0d", seed, count_outputs,
               count_type[0] + count_type[1] + count_type[2]);
    end else begin
      $display("FAIL compress seed=%0d errors=%0d", seed, errors);
    end
    $finish;
  endtask

endmodule
