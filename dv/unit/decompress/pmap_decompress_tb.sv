module pmap_decompress_tb;
  import pmap_pkg::*;
  import pmap_decompress_pkg::*;
  import pmap_decompress_ref_pkg::*;

  localparam int SLOTS = 40000;
  localparam int DECODE_SMALL_CASES = 300000;
  localparam int DECODE_FULL_CASES = 200000;
  localparam int PREPARE_CASES = 50000;
  localparam int LSB_WIDE_CASES = 400000;
  localparam int EXHAUSTIVE_WIDTH = 8;
  localparam int SMALL_SN_W = 4;
  localparam int SMALL_TS_W = 8;
  localparam int UNPACK_LATENCY = 3;
  localparam int REBUILD_LATENCY = 9;
  localparam int ERROR_LIMIT = 10;
  localparam int NOISE_W = 1024;

  typedef logic [CTX_KEY_WORDS*32-1:0] key_word_t;
  typedef pmap_lookup_pkg::lookup_decomp_length_t length_t;

  logic                              clk;
  logic                              rst_n;
  logic                              pipe_en;

  // unpack
  pkt_ctrl_t                         unpack_ctrl_s12;
  phv_t                              unpack_phv_s12;
  format_raw_t    [1:0][FORMATS-1:0] format_table;
  decomp_fields_t                    unpack_fields_s15;
  length_t                           unpack_length_s15;

  pmap_decompress_unpack u_unpack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_en                 (pipe_en),
      .parser_class_ctrl_s12   (unpack_ctrl_s12),
      .parser_class_phv_s12    (unpack_phv_s12),
      .ctrl_format_table       (format_table),
      .decomp_ctx_fields_s15   (unpack_fields_s15),
      .decomp_lookup_length_s15(unpack_length_s15)
  );

  // rebuild
  pkt_ctrl_t      rebuild_ctrl_s25;
  phv_t           rebuild_phv_s25;
  decomp_result_t rebuild_result_s25;
  decomp_fields_t rebuild_fields_s25;
  key_word_t      rebuild_key_s25;
  pkt_ctrl_t      rebuild_ctrl_s34;
  phv_t           rebuild_phv_s34;
  edit_t          rebuild_edit_s34;

  pmap_decompress_rebuild u_rebuild (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_en               (pipe_en),
      .ctx_decomp_ctrl_s25   (rebuild_ctrl_s25),
      .ctx_decomp_phv_s25    (rebuild_phv_s25),
      .ctx_decomp_result_s25 (rebuild_result_s25),
      .ctx_decomp_fields_s25 (rebuild_fields_s25),
      .ctx_decomp_key_s25    (rebuild_key_s25),
      .decomp_action_ctrl_s34(rebuild_ctrl_s34),
      .decomp_action_phv_s34 (rebuild_phv_s34),
      .decomp_action_edit_s34(rebuild_edit_s34)
  );

  // candidate decoders at full and scaled-down widths
  decomp_decode_key_t                  full_key;
  decomp_refs_t                        full_refs;
  decomp_candidate_t  [CANDIDATES-1:0] full_candidates;
  decomp_decode_key_t                  small_key;
  decomp_refs_t                        small_refs;
  decomp_candidate_t  [CANDIDATES-1:0] small_candidates;
  decomp_fields_t                      prepare_fields;
  decomp_decode_key_t                  prepare_key;

  pmap_decompress_decode u_decode_full (
      .decode_key       (full_key),
      .decode_refs      (full_refs),
      .decode_candidates(full_candidates)
  );

  pmap_decompress_decode #(
      .SN_WIDTH(SMALL_SN_W),
      .TS_WIDTH(SMALL_TS_W)
  ) u_decode_small (
      .decode_key       (small_key),
      .decode_refs      (small_refs),
      .decode_candidates(small_candidates)
  );

  pmap_decompress_prepare u_prepare (
      .decomp_prepare_fields(prepare_fields),
      .prepare_decode_key   (prepare_key)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int seed;
  int errors;
  int cycle;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL decompress seed=%0d errors=%0d", seed, errors);
      $finish;
    end
  endtask

  function automatic bit coin();
    return 1'($urandom_range(1, 0));
  endfunction

  function automatic logic [NOISE_W-1:0] noise();
    logic [NOISE_W-1:0] bits;
    for (int index = 0; index < NOISE_W; index += 32) bits[index+:32] = $urandom;
    return bits;
  endfunction

  // each helper keeps only the low bits of the noise
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pkt_ctrl_t noise_ctrl();
    logic [NOISE_W-1:0] bits;
    bits = noise();
    return bits[$bits(pkt_ctrl_t)-1:0];
  endfunction

  function automatic phv_t noise_phv();
    logic [NOISE_W-1:0] bits;
    bits = noise();
    return bits[$bits(phv_t)-1:0];
  endfunction

  function automatic decomp_fields_t noise_fields();
    logic [NOISE_W-1:0] bits;
    bits = noise();
    return bits[$bits(decomp_fields_t)-1:0];
  endfunction

  function automatic decomp_result_t noise_result();
    logic [NOISE_W-1:0] bits;
    bits = noise();
    return bits[$bits(decomp_result_t)-1:0];
  endfunction

  function automatic key_word_t noise_key();
    logic [NOISE_W-1:0] bits;
    bits = noise();
    return bits[$bits(key_word_t)-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // values that sit on and near the ends of their range half the time
  function automatic u64_t edge_value(int unsigned width);
    u64_t value;
    case ($urandom_range(
        5, 0
    ))
      0: value = u64_t'($urandom_range(3, 0));
      1: value = mask_of(width) - u64_t'($urandom_range(3, 0));
      2: value = (u64_t'(1) << (width - 1)) + u64_t'($urandom_range(2, 0)) - 1;
      default: value = {$urandom, $urandom};
    endcase
    return value & mask_of(width);
  endfunction

  // ---------------------------------------------------------------- interval decoding
  int lsb_exhaustive_cases;
  int lsb_wide_cases;

  task automatic check_lsb_exhaustive(int unsigned n);
    u64_t     table_value[][];
    lsb_key_t key;
    u64_t     expected;
    u64_t     low;
    u64_t     value;
    u64_t     got;
    table_value = new[1 << n];
    foreach (table_value[reference]) table_value[reference] = new[1 << n];
    for (int unsigned k = 1; k <= n; k++) begin
      for (int unsigned p = 0; p < 256; p++) begin
        // enumerate each reference's interval once
        for (u64_t reference = 0; reference < (u64_t'(1) << n); reference++) begin
          low = u64_t'(longint'(reference) - sign8(8'(p))) & mask_of(n);
          for (u64_t step = 0; step < (u64_t'(1) << k); step++) begin
            value = (low + step) & mask_of(n);
            table_value[reference][value&mask_of(k)] = value;
          end
        end
        for (u64_t received = 0; received < (u64_t'(1) << k); received++) begin
          key = lsb_prepare(n, 6'(k), 8'(p), lsb_value_t'(received));
          for (u64_t reference = 0; reference < (u64_t'(1) << n); reference++) begin
            expected = table_value[reference][received];
            got = u64_t'(lsb_decode(n, lsb_value_t'(reference), key));
            lsb_exhaustive_cases++;
            if (got != expected) begin
              fail($sformatf(
                   "lsb n=%0d k=%0d p=%0d r=%0d ref=%0d: got %0d expected %0d",
                   n,
                   k,
                   p,
                   received,
                   reference,
                   got,
                   expected
                   ));
              return;
            end
          end
        end
      end
    end
  endtask

  task automatic check_lsb_wide();
    int unsigned       n;
    int unsigned       k;
    logic        [7:0] p;
    u64_t              received;
    u64_t              reference;
    u64_t              expected;
    u64_t              got;
    lsb_key_t          key;
    for (int index = 0; index < LSB_WIDE_CASES; index++) begin
      n = coin() ? 16 : 32;
      k = $urandom_range(n, 1);
      p = 8'($urandom);
      received = edge_value(k);
      reference = edge_value(n);
      key = lsb_prepare(n, 6'(k), p, lsb_value_t'(received));
      got = u64_t'(lsb_decode(n, lsb_value_t'(reference), key));
      expected = interval_value(n, k, sign8(p), received, reference);
      if ((index % 64 == 0) && (k <= 12)) begin
        if (search_interval(n, k, sign8(p), received, reference) != expected) begin
          fail($sformatf("closed form and search disagree n=%0d k=%0d", n, k));
        end
      end
      lsb_wide_cases++;
      if (got != expected) begin
        fail($sformatf(
             "lsb n=%0d k=%0d p=%0d r=%0h ref=%0h: got %0h expected %0h",
             n,
             k,
             p,
             received,
             reference,
             got,
             expected
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------- candidate decoding
  int decode_cases;
  int implied_cases;

  function automatic plain_packet_t random_packet(int unsigned sn_n, int unsigned ts_n);
    plain_packet_t packet;
    packet.k_sn = $urandom_range(sn_n, 1);
    packet.p_sn = 8'($urandom);
    packet.sn = edge_value(packet.k_sn);
    packet.carries_ts = coin();
    if (packet.carries_ts) begin
      packet.k_ts = $urandom_range(3, 0) == 0 ? ts_n : $urandom_range((ts_n > 16) ? 16 : ts_n, 1);
    end else begin
      packet.k_ts = ts_n;
    end
    packet.p_ts = 8'($urandom);
    packet.ts = edge_value(packet.k_ts);
    packet.carries_ip_id = coin();
    packet.ip_id = edge_value(sn_n);
    return packet;
  endfunction

  function automatic decomp_refs_t random_refs(int unsigned sn_n, int unsigned ts_n);
    decomp_refs_t refs;
    refs.sn_ref = SN_W'(edge_value(sn_n));
    refs.sn_ref_prev = ($urandom_range(3, 0) == 0) ? refs.sn_ref - SN_W'($urandom_range(4, 1)) :
        SN_W'(edge_value(sn_n));
    refs.ts_ref = TS_W'(edge_value(ts_n));
    refs.ts_ref_prev = TS_W'(edge_value(ts_n));
    refs.dts = SN_W'(edge_value(sn_n));
    refs.did = SN_W'(edge_value(sn_n));
    refs.dts_prev = SN_W'(edge_value(sn_n));
    refs.did_prev = SN_W'(edge_value(sn_n));
    refs.sn_ref_prev = SN_W'(u64_t'(refs.sn_ref_prev) & mask_of(sn_n));
    return refs;
  endfunction

  function automatic decomp_decode_key_t packet_key(int unsigned sn_n, int unsigned ts_n,
                                                    plain_packet_t packet);
    return decode_prepare(
        sn_n,
        ts_n,
        5'(packet.k_sn),
        packet.p_sn,
        16'(packet.sn),
        6'(packet.k_ts),
        packet.p_ts,
        32'(packet.ts),
        packet.carries_ts,
        packet.carries_ip_id,
        16'(packet.ip_id)
    );
  endfunction

  task automatic compare_candidates(string name, int unsigned sn_n, int unsigned ts_n,
                                    plain_packet_t packet, decomp_refs_t refs,
                                    decomp_candidate_t [CANDIDATES-1:0] got);
    plain_candidate_t expected[CANDIDATES];
    plain_candidates(sn_n, ts_n, packet, refs, expected);
    for (int index = 0; index < CANDIDATES; index++) begin
      if ((u64_t'(got[index].sn) & mask_of(
              sn_n
          )) != expected[index].sn || (u64_t'(got[index].ts_scaled) & mask_of(
              ts_n
          )) != expected[index].ts || (u64_t'(got[index].dts) & mask_of(
              sn_n
          )) != expected[index].dts || (u64_t'(got[index].did) & mask_of(
              sn_n
          )) != expected[index].did) begin
        fail($sformatf(
             "%s candidate %0d k_sn=%0d p_sn=%0d sn=%0h k_ts=%0d p_ts=%0d ts=%0h ts_carried=%0b id_carried=%0b ip_id=%0h refs=%p: got sn=%0h ts=%0h dts=%0h did=%0h expected sn=%0h ts=%0h dts=%0h did=%0h",
             name,
             index,
             packet.k_sn,
             packet.p_sn,
             packet.sn,
             packet.k_ts,
             packet.p_ts,
             packet.ts,
             packet.carries_ts,
             packet.carries_ip_id,
             packet.ip_id,
             refs,
             got[index].sn,
             got[index].ts_scaled,
             got[index].dts,
             got[index].did,
             expected[index].sn,
             expected[index].ts,
             expected[index].dts,
             expected[index].did
             ));
        return;
      end
    end
  endtask

  task automatic check_decode_small();
    plain_packet_t packet;
    for (int index = 0; index < DECODE_SMALL_CASES; index++) begin
      packet = random_packet(SMALL_SN_W, SMALL_TS_W);
      small_refs = random_refs(SMALL_SN_W, SMALL_TS_W);
      small_key = packet_key(SMALL_SN_W, SMALL_TS_W, packet);
      #1;
      decode_cases++;
      if (!packet.carries_ts) implied_cases++;
      compare_candidates("small", SMALL_SN_W, SMALL_TS_W, packet, small_refs, small_candidates);
    end
  endtask

  task automatic check_decode_full();
    plain_packet_t packet;
    for (int index = 0; index < DECODE_FULL_CASES; index++) begin
      packet = random_packet(SN_W, TS_W);
      full_refs = random_refs(SN_W, TS_W);
      full_key = packet_key(SN_W, TS_W, packet);
      #1;
      decode_cases++;
      if (!packet.carries_ts) implied_cases++;
      compare_candidates("full", SN_W, TS_W, packet, full_refs, full_candidates);
    end
  endtask

  // the prepare module from an unpacked record of a compressed packet
  task automatic check_prepare();
    plain_packet_t packet;
    for (int index = 0; index < PREPARE_CASES; index++) begin
      packet = random_packet(SN_W, TS_W);
      prepare_fields = noise_fields();
      prepare_fields.packet_type = PACKET_COMPRESSED;
      prepare_fields.k_sn = 5'(packet.k_sn);
      prepare_fields.p_sn = packet.p_sn;
      prepare_fields.sn = 16'(packet.sn);
      prepare_fields.k_ts = packet.carries_ts ? 6'(packet.k_ts) : 6'd0;
      prepare_fields.p_ts = packet.p_ts;
      prepare_fields.ts_scaled = 32'(packet.ts);
      prepare_fields.carries_ts = packet.carries_ts;
      prepare_fields.carries_ip_id = packet.carries_ip_id;
      prepare_fields.ip_id = 16'(packet.ip_id);
      #1;
      full_key  = prepare_key;
      full_refs = random_refs(SN_W, TS_W);
      #1;
      decode_cases++;
      compare_candidates("prepare", SN_W, TS_W, packet, full_refs, full_candidates);
    end
  endtask

  // ---------------------------------------------------------------- unpack stream
  typedef struct {
    pkt_ctrl_t   ctrl;
    phv_t        phv;
    format_raw_t entry;
    unpacked_t   expected;
  } unpack_slot_t;

  unpack_slot_t unpack_slots       [ $];
  int           unpack_checked;
  int           unpack_errors_seen;
  int           unpack_types       [ 4];
  int           k_sn_seen          [17];
  int           mode_seen          [ 2] [ 4];
  int           incarnation_seen   [ 2] [16];
  int           k_ts_seen          [33];
  int           checksum_bounds;
  int           ir_fit_injected;

  function automatic format_raw_t random_entry(logic [1:0] packet_type, bit valid);
    format_raw_t raw;
    logic [5:0] k_ts;
    raw = format_raw_t'({$urandom, $urandom, $urandom, $urandom});
    raw[1:0] = packet_type;
    if (packet_type == 2'd0) begin
      raw[12:8] = valid ? 5'($urandom_range(16, 1)) : (coin() ? 5'd0 : 5'($urandom_range(31, 17)));
      case ($urandom_range(
          3, 0
      ))
        0: k_ts = 6'd0;
        1: k_ts = 6'd32;
        default: k_ts = 6'($urandom_range(16, 1));
      endcase
      if (!valid && (coin() == 0)) begin
        raw[12:8] = 5'($urandom_range(16, 1));
        k_ts = coin() ? 6'($urandom_range(31, 17)) : 6'($urandom_range(63, 33));
      end
      raw[21:16] = k_ts;
    end else begin
      raw[3:2] = valid ? 2'($urandom_range(3, 2)) : 2'(coin());
    end
    return raw;
  endfunction

  function automatic original_t random_original(bit allow_invalid_kind);
    original_t header;
    header.kind = 2'($urandom_range(2, 0));
    if (allow_invalid_kind && ($urandom_range(30, 0) == 0)) header.kind = 2'd3;
    header.ipv6 = coin();
    header.tos = 8'($urandom);
    header.ttl = 8'($urandom);
    header.protocol = (header.kind == 2'd0) ? 8'($urandom) : 8'd17;
    header.src_addr = {$urandom, $urandom, $urandom, $urandom};
    header.dst_addr = {$urandom, $urandom, $urandom, $urandom};
    header.flow_label = 20'($urandom);
    if (!header.ipv6) begin
      header.src_addr[127:32] = '0;
      header.dst_addr[127:32] = '0;
      header.flow_label = '0;
    end
    header.df = coin();
    header.ip_id = header.ipv6 ? 16'd0 : 16'($urandom);
    header.src_port = 16'($urandom);
    header.dst_port = 16'($urandom);
    header.checksum = $urandom_range(2, 0) == 0 ? 16'd0 : 16'($urandom_range(65535, 1));
    header.padding = coin();
    header.marker = coin();
    header.payload_type = 7'($urandom);
    header.sn = 16'($urandom);
    header.timestamp = $urandom;
    header.ssrc = $urandom;
    return header;
  endfunction

  function automatic void set_lengths(ref original_t header, input int unsigned payload);
    int unsigned header_bytes;
    header_bytes = header_bytes_of(header.kind, header.ipv6);
    header.ip_length = header.ipv6 ? 16'(header_bytes - 40 + payload) : 16'(header_bytes + payload);
    header.udp_length = header.ipv6 ? header.ip_length : header.ip_length - 16'd20;
  endfunction

  // one break of the IR fit rules
  function automatic void break_ir(ref phv_t phv, ref bytes_t prefix, input original_t header);
    int choice;
    choice = $urandom_range(14, 0);
    case (choice)
      0: phv.ip.version6 = !phv.ip.version6;
      1: phv.ip_offset = phv.ip_offset + 8'd1;
      2: phv.ip_valid = 1'b0;
      3: phv.ip.ihl = 4'($urandom_range(15, 6));
      4: phv.ip.checksum = phv.ip.checksum ^ 16'($urandom_range(65535, 1));
      5: phv.ip.flags[2] = 1'b1;
      6: phv.ip.flags[0] = 1'b1;
      7: phv.ip.fragment = 13'($urandom_range(8191, 1));
      8: phv.udp_valid = 1'b0;
      9: phv.udp.length = phv.udp.length + 16'd1;
      10: phv.udp_offset = phv.udp_offset + 8'd2;
      11: phv.rtp_valid = 1'b0;
      12: phv.rtp.version = 2'(coin());
      13: phv.rtp.extension = 1'b1;
      default: prefix[5] = prefix[5] ^ 8'h01;
    endcase
    // rules that only an IPv4 header or a UDP kind has
    if (header.ipv6 && (choice >= 3) && (choice <= 7)) phv.ip.version6 = 1'b0;
    if ((header.kind == 2'd0) && (choice >= 8)) phv.ip_offset = phv.ip_offset + 8'd4;
    if ((header.kind == 2'd1) && (choice >= 11)) phv.ip_valid = 1'b0;
  endfunction

  task automatic make_unpack_slot(output unpack_slot_t slot);
    pkt_ctrl_t          ctrl;
    phv_t               phv;
    bytes_t             bytes;
    bytes_t             prefix;
    bytes_t             embedded;
    int                 roll;
    logic        [ 1:0] packet_type;
    logic        [ 3:0] format;
    bit                 bank;
    bit                 valid_entry;
    format_raw_t        raw;
    int unsigned        header_length;
    int unsigned        payload;
    u64_t               sent_sn;
    u64_t               sent_ts;
    logic        [15:0] sent_ip_id;
    u64_t               sent_crc;
    logic        [15:0] sent_length;
    logic        [15:0] sent_checksum;
    logic        [ 1:0] sent_mode;
    logic        [ 3:0] sent_incarnation;

    sent_sn = 0;
    sent_ts = 0;
    sent_ip_id = 0;
    sent_crc = 0;
    sent_length = 0;
    sent_checksum = 0;
    sent_mode = 0;
    sent_incarnation = 0;
    ctrl = noise_ctrl();
    phv = noise_phv();
    ctrl.valid = 1'b1;
    ctrl.maint_op = MAINT_NONE;
    phv.comp_valid = 1'b1;
    roll = $urandom_range(99, 0);
    if (roll < 4) begin
      ctrl.valid = 1'b0;
    end else if (roll < 7) begin
      ctrl.maint_op = maint_op_e'($urandom_range(4, 1));
    end else if (roll < 11) begin
      phv.comp_valid = 1'b0;
    end

    bank = coin();
    format = 4'($urandom);
    ctrl.bank = bank;
    roll = $urandom_range(99, 0);
    packet_type = (roll < 50) ? 2'd0 : (roll < 66) ? 2'd1 : (roll < 94) ? 2'd2 : 2'd3;
    roll = $urandom_range(99, 0);
    valid_entry = roll >= 8;
    raw = (roll < 4) ? random_entry(2'($urandom), 1'b1) : random_entry(packet_type, valid_entry);
    format_table[bank][format] = raw;
    phv.comp_offset = ($urandom_range(19, 0) == 0) ? 8'($urandom_range(127, 96)) :
        8'($urandom_range(48, 0));
    phv.ip_valid = coin();
    phv.udp_valid = coin();
    phv.rtp_valid = coin();

    case (packet_type)
      2'd0: begin
        compressed_t packet;
        packet.cid = 15'($urandom);
        packet.format = format;
        packet.marker = coin();
        packet.k_sn = (raw[1:0] == 2'd0) && (raw[12:8] >= 1) && (raw[12:8] <= 16) ?
            32'(raw[12:8]) : 8;
        packet.k_ts = (raw[1:0] == 2'd0) && ((raw[21:16] <= 16) || (raw[21:16] == 32)) ?
            32'(raw[21:16]) : 0;
        packet.carries_ip_id = raw[6];
        packet.carries_length = raw[4];
        packet.crc_width = crc_width_of(raw[3:2]);
        packet.sn = edge_value(packet.k_sn);
        packet.ts = (packet.k_ts == 0) ? 0 : edge_value(packet.k_ts);
        packet.ip_id = 16'($urandom);
        packet.crc = edge_value(packet.crc_width);
        packet.ip_length = 16'($urandom);
        packet.checksum_present = coin();
        packet.checksum = 16'($urandom);
        encode_compressed(packet, bytes);
        header_length = bytes.size() - (packet.checksum_present ? 2 : 0);
        sent_sn = packet.sn;
        sent_ts = packet.ts;
        sent_ip_id = packet.carries_ip_id ? packet.ip_id : 16'd0;
        sent_crc = packet.crc;
        sent_length = packet.carries_length ? packet.ip_length : 16'd0;
        sent_checksum = packet.checksum_present ? packet.checksum : 16'd0;
      end
      2'd1: begin
        dynamic_t packet;
        packet.cid = 15'($urandom);
        packet.format = format;
        packet.marker = coin();
        packet.kind = 2'($urandom);
        packet.ipv6 = coin();
        packet.checksum_present = coin();
        packet.padding = coin();
        packet.df = coin();
        packet.tos = 8'($urandom);
        packet.ttl = 8'($urandom);
        packet.payload_type = 7'($urandom);
        packet.sn = 16'($urandom);
        packet.ip_id = packet.ipv6 ? 16'd0 : 16'($urandom);
        packet.stride = 16'($urandom);
        packet.ts = $urandom;
        packet.residue = $urandom;
        packet.ip_length = 16'($urandom);
        packet.checksum = 16'($urandom);
        packet.mode = 2'($urandom);
        packet.incarnation = 4'($urandom);
        packet.crc32 = raw[3:2] == 2'd3;
        packet.crc = $urandom;
        encode_dynamic(packet, bytes);
        header_length = bytes.size();
        sent_sn = u64_t'(packet.sn);
        sent_ts = u64_t'(packet.ts);
        sent_ip_id = packet.ip_id;
        sent_crc = packet.crc32 ? u64_t'(packet.crc) : u64_t'(packet.crc[7:0]);
        sent_length = packet.ip_length;
        sent_checksum = packet.checksum_present ? packet.checksum : 16'd0;
        sent_mode = packet.mode;
        sent_incarnation = packet.incarnation;
      end
      2'd2: begin
        prefix_t   packet;
        original_t header;
        header  = random_original(1'b1);
        payload = $urandom_range(100, 0);
        set_lengths(header, payload);
        packet.cid = 15'($urandom);
        packet.format = format;
        packet.kind = header.kind;
        packet.ipv6 = header.ipv6;
        packet.sn = (header.kind == 2'd2) ? header.sn : 16'($urandom);
        packet.stride = ($urandom_range(3, 0) == 0) ? 16'd0 : 16'($urandom);
        packet.ts = $urandom;
        packet.mode = 2'($urandom);
        packet.incarnation = 4'($urandom);
        packet.crc32 = raw[3:2] == 2'd3;
        packet.crc = $urandom;
        encode_prefix(packet, prefix);
        parsed_layers(header, phv.comp_offset + 8'd16, phv);
        if ((header.kind == 2'd1) && coin()) phv.rtp_valid = 1'b1;
        if (header.kind == 2'd0) begin
          phv.udp_valid = coin();
          phv.rtp_valid = 1'b0;
        end
        if ($urandom_range(9, 0) == 0) begin
          break_ir(phv, prefix, header);
          ir_fit_injected++;
        end
        original_bytes(header, embedded);
        bytes = prefix;
        for (int index = 0; index < 16; index++) bytes.push_back(embedded[index]);
        header_length = 16 + header_bytes_of(header.kind, header.ipv6);
        sent_sn = u64_t'(packet.sn);
        sent_ts = u64_t'(packet.ts);
        sent_ip_id = phv.ip.version6 ? 16'd0 : phv.ip.ip_id;
        sent_crc = packet.crc32 ? u64_t'(packet.crc) : u64_t'(packet.crc[7:0]);
        sent_length = phv.ip.length;
        sent_checksum = 16'd0;
        sent_mode = packet.mode;
        sent_incarnation = packet.incarnation;
      end
      default: begin
        for (int index = 0; index < 8; index++) bytes.push_back(8'($urandom));
        bytes[2][7:6] = 2'd3;
        header_length = 8;
      end
    endcase

    // comp window
    while (bytes.size() < COMP_HDR_BYTES) bytes.push_back(8'($urandom));
    bytes[0][7] = 1'b1;
    if (packet_type != 2'd2) bytes[2][4] = 1'b0;
    if (packet_type != 2'd3) bytes[2][7:6] = packet_type;
    for (int index = 0; index < COMP_HDR_BYTES; index++) phv.comp[8*index+:8] = bytes[index];

    // frame end around the header end
    roll = $urandom_range(99, 0);
    ctrl.length_known = roll < 70;
    if (roll < 8) begin
      ctrl.frame_length = frame_len_t'(32'(phv.comp_offset) + header_length +
                                       $urandom_range(2, 0)) - frame_len_t'($urandom_range(3, 0));
    end else if (roll < 70) begin
      ctrl.frame_length =
          frame_len_t'(32'(phv.comp_offset) + header_length + $urandom_range(120, 0));
    end else begin
      ctrl.frame_length = frame_len_t'($urandom_range(16383, 129));
    end

    slot.ctrl = ctrl;
    slot.phv = phv;
    slot.entry = raw;
    slot.expected = model_unpack(ctrl, phv, format_table[bank][phv.comp[16+:4]]);

    // the model reads back what the encoder wrote
    if (slot.expected.fields.valid && !slot.expected.fields.format_error) begin
      decomp_fields_t fields;
      fields = slot.expected.fields;
      if ((u64_t'(fields.sn) != sent_sn) || (u64_t'(fields.ts_scaled) != sent_ts) ||
          (fields.ip_id != sent_ip_id) || (u64_t'(fields.crc) != sent_crc) ||
          (fields.ip_length != sent_length) || (fields.dynamic.mode != sent_mode) ||
          (fields.dynamic.incarnation != sent_incarnation) ||
          ((packet_type == 2'd0) && (32'(fields.length) != header_length)) ||
          ((packet_type == 2'd1) && ((fields.udp_checksum != sent_checksum) ||
                                     (32'(fields.length) != header_length)))) begin
        fail($sformatf("model and encoder disagree on a type %0d header: %p", packet_type, fields));
      end
    end
  endtask

  task automatic check_unpack(int index);
    unpack_slot_t   slot;
    decomp_fields_t expected;
    decomp_fields_t got;
    slot = unpack_slots[index];
    expected = slot.expected.fields;
    got = unpack_fields_s15;
    unpack_checked++;
    if (got.valid != expected.valid) begin
      fail($sformatf("unpack slot %0d valid %0b expected %0b", index, got.valid, expected.valid));
      return;
    end
    if (!expected.valid) begin
      if (got.format_error || got.checksum_end_error) begin
        fail($sformatf("unpack slot %0d verdict on an empty slot", index));
      end
      return;
    end
    unpack_types[expected.packet_type]++;
    if (got.format_error != expected.format_error) begin
      fail($sformatf(
           "unpack slot %0d type %0d format_error %0b expected %0b (entry %h)",
           index,
           expected.packet_type,
           got.format_error,
           expected.format_error,
           slot.entry[63:0]
           ));
      return;
    end
    if ((got.packet_type != expected.packet_type) || (got.cid != expected.cid) ||
        (got.carrier != expected.carrier) || (got.format != expected.format)) begin
      fail($sformatf("unpack slot %0d identity: got %p expected %p", index, got, expected));
      return;
    end
    if (expected.format_error) begin
      unpack_errors_seen++;
      return;
    end
    if (got != expected) begin
      fail($sformatf(
           "unpack slot %0d type %0d:\n  got      %p\n  expected %p",
           index,
           expected.packet_type,
           got,
           expected
           ));
      return;
    end
    if ((unpack_length_s15.carried != slot.expected.carried) ||
        (unpack_length_s15.ip_length != slot.expected.ip_length) ||
        (unpack_length_s15.payload_length != slot.expected.payload_length) ||
        (unpack_length_s15.payload_length_checksum != slot.expected.payload_length_checksum) ||
        (unpack_length_s15.checksum_past_end != expected.checksum_end_error) ||
        (unpack_length_s15.checksum_present != slot.expected.ir_checksum_present)) begin
      fail($sformatf(
           "unpack slot %0d lookup length %p expected carried %0b length %0d payload %0d %0d past end %0b flag %0b",
           index,
           unpack_length_s15,
           slot.expected.carried,
           slot.expected.ip_length,
           slot.expected.payload_length,
           slot.expected.payload_length_checksum,
           expected.checksum_end_error,
           slot.expected.ir_checksum_present
           ));
      return;
    end
    if (expected.packet_type == PACKET_COMPRESSED) begin
      k_sn_seen[expected.k_sn]++;
      k_ts_seen[expected.k_ts]++;
      if (expected.checksum_end_error) checksum_bounds++;
    end else if (expected.packet_type != PACKET_UNUSED) begin
      mode_seen[expected.packet_type-PACKET_IR_DYN][expected.dynamic.mode]++;
      incarnation_seen[expected.packet_type-PACKET_IR_DYN][expected.dynamic.incarnation]++;
    end
  endtask

  // ---------------------------------------------------------------- rebuild stream
  typedef enum int {
    EXPECT_SAME,
    EXPECT_GROWTH,
    EXPECT_REBUILD
  } expect_e;

  typedef struct {
    expect_e     kind;
    pkt_ctrl_t   ctrl;
    phv_t        phv;
    bytes_t      header;
    hdr_offset_t header_length;
    logic [1:0]  packet_type;
  } rebuild_slot_t;

  rebuild_slot_t rebuild_slots    [$];
  int            rebuild_checked;
  int            rebuild_kinds    [3];
  int            rebuild_types    [3];
  int            inferred_lengths;

  task automatic make_rebuild_slot(output rebuild_slot_t slot, output pkt_ctrl_t ctrl,
                                   output phv_t phv, output decomp_result_t result,
                                   output decomp_fields_t fields, output key_word_t key);
    original_t          header;
    int                 roll;
    logic        [ 1:0] packet_type;
    logic        [15:0] stride;
    int unsigned        header_bytes;
    int unsigned        base;
    int unsigned        replaced;
    int unsigned        payload;
    int unsigned        new_length;
    int unsigned        beats;
    bit                 present;
    bit                 growth;

    ctrl = noise_ctrl();
    phv = noise_phv();
    result = noise_result();
    fields = noise_fields();
    key = noise_key();
    ctrl.valid = 1'b1;
    ctrl.maint_op = MAINT_NONE;
    slot.kind = EXPECT_SAME;
    slot.header.delete();
    slot.packet_type = 2'd0;
    slot.header_length = '0;
    roll = $urandom_range(99, 0);
    if (roll < 6) begin
      ctrl.valid = 1'b0;
    end else if (roll < 9) begin
      ctrl.maint_op = maint_op_e'($urandom_range(4, 1));
    end else if (roll < 25) begin
      result.rebuild = 1'b0;
    end else begin
      result.rebuild = 1'b1;
      slot.kind = EXPECT_REBUILD;
      ctrl.mode = MODE_DECOMPRESS;
      ctrl.reason = REASON_NONE;
      ctrl.drop = 1'b0;
      ctrl.crc_outcome = crc_outcome_e'($urandom_range(4, 1));
      header = random_original(1'b0);
      roll = $urandom_range(99, 0);
      packet_type = (roll < 20) ? 2'd2 : (roll < 35) ? 2'd1 : 2'd0;
      slot.packet_type = packet_type;
      header_bytes = header_bytes_of(header.kind, header.ipv6);
      present = (header.kind != 2'd0) && (header.checksum != 0);
      case (packet_type)
        2'd0: base = $urandom_range(17, 4);
        2'd1: base = 24 + (present ? 2 : 0) + (coin() ? 4 : 1);
        default: base = 16 + header_bytes;
      endcase
      replaced = base + (((packet_type == 2'd0) && present) ? 2 : 0);
      phv.comp_offset = 8'($urandom_range(60, 0));
      payload = (coin() == 0) ? $urandom_range(80, 0) : $urandom_range(1400, 0);
      set_lengths(header, payload);
      ctrl.frame_length = frame_len_t'(32'(phv.comp_offset) + replaced + payload);
      ctrl.length_known = (32'(ctrl.frame_length) <= WINDOW_BYTES) && ($urandom_range(9, 0) != 0);
      fields.carries_length = (packet_type != 2'd0) || !ctrl.length_known || (coin() == 0);
      if (fields.carries_length && ($urandom_range(9, 0) == 0)) begin
        // a carried length wins over the frame's
        header.ip_length  = 16'($urandom);
        header.udp_length = header.ipv6 ? header.ip_length : header.ip_length - 16'd20;
      end
      if (!fields.carries_length) inferred_lengths++;

      // growth against the reservation of a short frame
      new_length = 32'(ctrl.frame_length) - replaced + header_bytes;
      beats = (new_length + 63) / 64;
      if (ctrl.length_known) begin
        case ($urandom_range(
            3, 0
        ))
          0: beats = (beats > 0) ? beats - 1 : 0;
          1: beats = beats + 1;
          default: beats = beats;
        endcase
        ctrl.reserved_beats = 3'((beats > 7) ? 7 : beats);
      end else begin
        ctrl.reserved_beats = 3'd0;
      end
      growth = ctrl.length_known && (new_length > 64 * 32'(ctrl.reserved_beats));

      // the context after the packet
      stride = ($urandom_range(4, 0) == 0) ?
          16'd0 : ((coin() == 0) ? 16'($urandom_range(400, 1)) : 16'($urandom));
      result.stride = stride;
      if (stride == 0) stride = 16'd1;
      result.ts_scaled = header.timestamp / 32'(stride);
      result.residue = header.timestamp - result.ts_scaled * 32'(stride);
      result.sn = (header.kind == 2'd2) ? header.sn : 16'($urandom);
      result.did = header.ipv6 ? 16'($urandom) : header.ip_id - result.sn;
      if (header.ipv6) header.ip_id = 16'd0;
      result.tos = header.tos;
      result.ttl = header.ttl;
      result.df = header.ipv6 ? 1'b0 : header.df;
      result.padding = header.padding;
      result.checksum_present = present;
      result.payload_type = header.payload_type;
      if (header.kind != 2'd2) begin
        result.padding = coin();
        result.payload_type = 7'($urandom);
      end
      if (header.kind == 2'd0) result.checksum_present = 1'b0;
      if (header.ipv6) result.df = coin();

      fields.packet_type = decomp_type_e'(packet_type);
      fields.marker = header.marker;
      fields.ip_length = header.ip_length;
      fields.udp_checksum = present ? header.checksum : 16'($urandom);
      fields.length = 7'(base);
      key = key_word(header);
      if (packet_type == 2'd2) begin
        // an IR is rebuilt from its own parsed headers and kind
        fields.dynamic.kind = decomp_kind_e'(header.kind);
        fields.dynamic.ipv6 = header.ipv6;
        result = noise_result();
        result.rebuild = 1'b1;
        key = noise_key();
        parsed_layers(header, phv.comp_offset + 8'd16, phv);
        if ((header.kind == 2'd1) && coin()) phv.rtp_valid = 1'b1;
        if (header.kind == 2'd0) phv.udp_valid = coin();
      end
      if (header.kind != 2'd2) header.marker = 1'b0;

      if (growth) begin
        slot.kind = EXPECT_GROWTH;
      end else begin
        original_bytes(header, slot.header);
        slot.header_length = phv.comp_offset + hdr_offset_t'(replaced);
      end
    end
    slot.ctrl = ctrl;
    slot.phv  = phv;
  endtask

  task automatic check_rebuild(int index);
    rebuild_slot_t slot;
    bytes_t        got_header;
    pkt_ctrl_t     ctrl;
    slot = rebuild_slots[index];
    rebuild_checked++;
    ctrl = slot.ctrl;
    if (rebuild_ctrl_s34.valid != slot.ctrl.valid) begin
      fail($sformatf(
           "rebuild slot %0d valid %0b expected %0b", index, rebuild_ctrl_s34.valid, slot.ctrl.valid
           ));
      return;
    end
    if (!slot.ctrl.valid) return;
    rebuild_kinds[slot.kind]++;
    case (slot.kind)
      EXPECT_SAME: begin
        if ((rebuild_ctrl_s34 != ctrl) || (rebuild_phv_s34 != slot.phv) ||
            (rebuild_edit_s34 != '0)) begin
          fail($sformatf("rebuild slot %0d changed a packet it does not rebuild", index));
        end
      end
      EXPECT_GROWTH: begin
        ctrl.mode = MODE_PASS;
        ctrl.reason = REASON_PASS_GROWTH;
        ctrl.format = '0;
        ctrl.crc_outcome = CRC_NOT_CHECKED;
        if ((rebuild_ctrl_s34 != ctrl) || (rebuild_phv_s34 != slot.phv) ||
            (rebuild_edit_s34 != '0)) begin
          fail($sformatf(
               "rebuild slot %0d growth pass: ctrl %p edit %0d",
               index,
               rebuild_ctrl_s34,
               rebuild_edit_s34.kind
               ));
        end
      end
      default: begin
        rebuild_types[slot.packet_type]++;
        serialize(rebuild_phv_s34, got_header);
        if ((rebuild_ctrl_s34 != ctrl) || (rebuild_edit_s34.kind != EDIT_REBUILD) ||
            (rebuild_edit_s34.comp_length != '0) || (rebuild_edit_s34.comp_bytes != '0)) begin
          fail($sformatf(
               "rebuild slot %0d control or edit changed: edit %0d", index, rebuild_edit_s34.kind));
        end else if (got_header != slot.header) begin
          fail($sformatf(
               "rebuild slot %0d type %0d header\n  got      %p\n  expected %p",
               index,
               slot.packet_type,
               got_header,
               slot.header
               ));
        end else if ((rebuild_phv_s34.header_length != slot.header_length) ||
                     (rebuild_phv_s34.comp_offset != slot.phv.comp_offset) ||
                     (rebuild_phv_s34.comp != slot.phv.comp) ||
                     (rebuild_phv_s34.comp_valid != slot.phv.comp_valid) ||
                     (rebuild_phv_s34.ip_offset != slot.phv.comp_offset) ||
                     (rebuild_phv_s34.udp_offset != rebuild_phv_s34.ip_offset +
                      (rebuild_phv_s34.ip.version6 ? 8'd40 : 8'd20)) ||
                     (rebuild_phv_s34.rtp_offset != rebuild_phv_s34.udp_offset + 8'd8)) begin
          fail($sformatf(
               "rebuild slot %0d region %0d..%0d expected %0d..%0d",
               index,
               rebuild_phv_s34.comp_offset,
               rebuild_phv_s34.header_length,
               slot.phv.comp_offset,
               slot.header_length
               ));
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------- clocked streams
  int enabled;
  int unpack_base;
  int rebuild_base;
  int resets;

  task automatic present_slots();
    unpack_slot_t   unpack_slot;
    rebuild_slot_t  rebuild_slot;
    pkt_ctrl_t      ctrl;
    phv_t           phv;
    decomp_result_t result;
    decomp_fields_t fields;
    key_word_t      key;
    make_unpack_slot(unpack_slot);
    unpack_ctrl_s12 = unpack_slot.ctrl;
    unpack_phv_s12  = unpack_slot.phv;
    unpack_slots.push_back(unpack_slot);
    make_rebuild_slot(rebuild_slot, ctrl, phv, result, fields, key);
    rebuild_ctrl_s25 = ctrl;
    rebuild_phv_s25 = phv;
    rebuild_result_s25 = result;
    rebuild_fields_s25 = fields;
    rebuild_key_s25 = key;
    rebuild_slots.push_back(rebuild_slot);
  endtask

  task automatic run_streams();
    int reset_at;
    bit enabled_edge;
    reset_at = $urandom_range(SLOTS * 3 / 4, SLOTS / 4);
    enabled = 0;
    unpack_base = 0;
    rebuild_base = 0;
    present_slots();
    pipe_en = 1'b1;
    while (unpack_slots.size() < SLOTS) begin
      @(posedge clk);
      enabled_edge = pipe_en;
      if (enabled_edge) enabled++;
      @(negedge clk);
      cycle++;

      // outputs of the slots captured latency enabled cycles ago, or nothing after a reset
      if (enabled - unpack_base >= UNPACK_LATENCY) begin
        check_unpack(enabled - UNPACK_LATENCY);
      end else if (unpack_fields_s15.valid) begin
        fail("unpack output valid with nothing in flight");
      end
      if (enabled - rebuild_base >= REBUILD_LATENCY) begin
        check_rebuild(enabled - REBUILD_LATENCY);
      end else if (rebuild_ctrl_s34.valid) begin
        fail("rebuild output valid with nothing in flight");
      end

      // a reset in mid-traffic loses every slot in flight
      if (enabled == reset_at) begin
        rst_n = 1'b0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        unpack_base = enabled;
        rebuild_base = enabled;
        // the slot on the inputs is captured after the reset
        if (enabled_edge) present_slots();
        if (unpack_fields_s15.valid || rebuild_ctrl_s34.valid) begin
          fail("outputs valid during reset");
        end
        pipe_en  = 1'b1;
        reset_at = -1;
        continue;
      end

      if (enabled_edge) present_slots();
      pipe_en = $urandom_range(4, 0) != 0;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors  = 0;
    cycle   = 0;
    rst_n   = 1'b0;
    pipe_en = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int entry = 0; entry < FORMATS; entry++) begin
        format_table[bank][entry] = random_entry(2'($urandom), 1'b1);
      end
    end
    unpack_ctrl_s12 = '0;
    unpack_phv_s12 = '0;
    rebuild_ctrl_s25 = '0;
    rebuild_phv_s25 = '0;
    rebuild_result_s25 = '0;
    rebuild_fields_s25 = '0;
    rebuild_key_s25 = '0;

    if ($test$plusargs("exhaustive")) begin
      check_lsb_exhaustive(EXHAUSTIVE_WIDTH);
      check_lsb_exhaustive(5);
    end
    check_lsb_wide();
    check_decode_small();
    check_decode_full();
    check_prepare();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run_streams();

    if (errors == 0) begin
      $display(
          "stats seed=%0d lsb_exhaustive=%0d lsb_wide=%0d decodes=%0d implied=%0d unpack=%0d types=%0d/%0d/%0d/%0d format_errors=%0d ir_breaks=%0d checksum_bounds=%0d rebuild=%0d same/growth/rebuilt=%0d/%0d/%0d rebuilt compressed/dyn/ir=%0d/%0d/%0d inferred=%0d resets=%0d cycles=%0d",
          seed, lsb_exhaustive_cases, lsb_wide_cases, decode_cases, implied_cases, unpack_checked,
          unpack_types[0], unpack_types[1], unpack_types[2], unpack_types[3], unpack_errors_seen,
          ir_fit_injected, checksum_bounds, rebuild_checked, rebuild_kinds[EXPECT_SAME],
          rebuild_kinds[EXPECT_GROWTH], rebuild_kinds[EXPECT_REBUILD], rebuild_types[0],
          rebuild_types[1], rebuild_types[2], inferred_lengths, resets, cycle);
      for (int k = 1; k <= 16; k++) begin
        if (k_sn_seen[k] == 0) fail($sformatf("k_sn %0d never unpacked", k));
      end
      for (int index = 0; index < 2; index++) begin
        for (int mode = 0; mode < 4; mode++) begin
          if (mode_seen[index][mode] == 0) begin
            fail($sformatf("type %0d mode %0d never unpacked", index + 1, mode));
          end
        end
        for (int tag = 0; tag < 16; tag++) begin
          if (incarnation_seen[index][tag] == 0) begin
            fail($sformatf("type %0d incarnation tag %0d never unpacked", index + 1, tag));
          end
        end
      end
      for (int k = 0; k <= 32; k++) begin
        if (((k <= 16) || (k == 32)) && (k_ts_seen[k] == 0)) begin
          fail($sformatf("k_ts %0d never unpacked", k));
        end
      end
    end
    if (errors == 0) begin
      $display("PASS decompress seed=%0d", seed);
    end else begin
      $display("FAIL decompress seed=%0d errors=%0d", seed, errors);
    end
    $finish;
  end

endmodule
