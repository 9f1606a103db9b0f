module pmap_parser_tb;

  import pmap_pkg::*;
  import pmap_parser_ref_pkg::*;

  localparam int unsigned LATENCY = 2 * PARSER_LAYERS;
  localparam int unsigned PHASES = 60;
  localparam int unsigned ITEMS_PER_PHASE = 1500;
  localparam int unsigned RESET_PHASE = PHASES / 2;
  localparam int unsigned MAX_REPORTED_ERRORS = 10;
  localparam int unsigned RANDOM_STATES = 6;

  typedef enum int unsigned {
    PHASE_STANDARD,
    PHASE_EXAMPLE,
    PHASE_RANDOM
  } phase_kind_e;

  typedef struct {
    pkt_ctrl_t        ctrl;
    logic [HDR_W-1:0] header;
    maint_t           maint;
    phv_t             phv;
    parse_status_e    status;
    logic             reset_residue;
  } item_t;

  logic                                          clk;
  logic                                          rst_n;
  logic                                          pipe_en;

  pkt_ctrl_t                                     ingress_parser_ctrl_s0;
  logic          [HDR_W-1:0]                     ingress_parser_header_s0;
  maint_t                                        ingress_parser_maint_s0;
  parser_entry_t [      1:0][PARSER_ENTRIES-1:0] ctrl_parser_table;
  pkt_ctrl_t                                     parser_class_ctrl_s12;
  phv_t                                          parser_class_phv_s12;
  maint_t                                        parser_class_maint_s12;
  parse_status_e                                 parser_class_status_s12;

  pmap_parser u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pipe_en                 (pipe_en),
      .ingress_parser_ctrl_s0  (ingress_parser_ctrl_s0),
      .ingress_parser_header_s0(ingress_parser_header_s0),
      .ingress_parser_maint_s0 (ingress_parser_maint_s0),
      .ctrl_parser_table       (ctrl_parser_table),
      .parser_class_ctrl_s12   (parser_class_ctrl_s12),
      .parser_class_phv_s12    (parser_class_phv_s12),
      .parser_class_maint_s12  (parser_class_maint_s12),
      .parser_class_status_s12 (parser_class_status_s12)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // scoreboard state
  item_t                    expected_queue                [$];
  int unsigned              error_count = 0;
  int unsigned              checked_count = 0;
  int unsigned              stall_count = 0;
  int unsigned              status_count                  [4];
  int unsigned              packet_count = 0;
  int unsigned              maint_count = 0;
  int unsigned              bubble_count = 0;
  int unsigned              bank1_count = 0;
  int unsigned              rtp_count = 0;
  int unsigned              ipv6_count = 0;
  int unsigned              ipv4_options_count = 0;
  int unsigned              comp_count = 0;
  int unsigned              ir_count = 0;
  int unsigned              bank_differs_count = 0;
  int unsigned              odd_protocol_count = 0;
  int unsigned              six_layer_count = 0;
  int unsigned              bounds_too_long_count = 0;
  int unsigned              six_layers_too_long_count = 0;
  int unsigned              truncated_frame_count = 0;
  int unsigned              stall_percent = 0;

  pmap_parser_bank_t        bank_program                  [2];
  logic              [15:0] rtp_port                      [2];
  int unsigned              rtp_wildcard                  [2];

  // tables

  function automatic parser_entry_t random_entry();
    parser_entry_t entry;
    entry = '0;
    entry.valid = chance(85);
    entry.key.state = 4'(rand_below(RANDOM_STATES));
    entry.mask.state = chance(80) ? '1 : 4'(rand32());
    entry.key.lookahead = 16'(rand32());
    case (rand_below(
        3
    ))
      0: entry.mask.lookahead = 16'h0000;
      1: entry.mask.lookahead = chance(50) ? 16'hFF00 : 16'hF000;
      default: entry.mask.lookahead = 16'(rand32() & rand32() & rand32());
    endcase
    entry.action.layer = layer_e'(rand_below(8));
    entry.action.length_mode = len_mode_e'(rand_below(4));
    case (rand_below(
        3
    ))
      0: entry.action.fixed_length = 8'(rand_below(41));
      1: entry.action.fixed_length = rand8();
      default: entry.action.fixed_length = 8'(128 + rand_below(128));
    endcase
    entry.action.length_offset = chance(30) ? 6'(rand_below(4)) : 6'(rand32());
    entry.action.next_state = chance(20) ? PARSER_STATE_DONE : 4'(rand_below(RANDOM_STATES));
    entry.action.lookahead_offset = 6'(rand32());
    entry.action.done = chance(25);
    entry.action.reserved = 34'({rand32(), rand32()});
    entry.key_pad = '1;
    entry.mask_pad = '1;
    return entry;
  endfunction

  function automatic void program_tables(input phase_kind_e kind);
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (kind == PHASE_STANDARD) begin
        rtp_wildcard[bank] = rand_below(5);
        rtp_port[bank] = 16'(rand32());
        bank_program[bank] = pmap_program_standard(rtp_port[bank], rtp_wildcard[bank]);
        // unused slots hold random entries for states no carrier starts in
        for (int unsigned entry = 13; entry < PARSER_ENTRIES; entry++) begin
          bank_program[bank][entry] = random_entry();
          bank_program[bank][entry].key.state = 4'(8 + rand_below(6));
          bank_program[bank][entry].mask.state = '1;
        end
      end else if (kind == PHASE_EXAMPLE) begin
        rtp_wildcard[bank] = 0;
        rtp_port[bank] = 16'(rand32());
        bank_program[bank] = pmap_program_example(rtp_port[bank]);
        for (int unsigned entry = 11; entry < PARSER_ENTRIES; entry++) begin
          bank_program[bank][entry] = random_entry();
          bank_program[bank][entry].key.state = 4'(8 + rand_below(6));
          bank_program[bank][entry].mask.state = '1;
        end
      end else begin
        for (int unsigned entry = 0; entry < PARSER_ENTRIES; entry++) begin
          bank_program[bank][entry] = random_entry();
        end
      end
      ctrl_parser_table[bank] = bank_program[bank];
    end
  endfunction

  // stimulus

  function automatic logic [15:0] pick_dst_port(input logic bank);
    logic [15:0] low_mask;
    low_mask = ~(16'hFFFF << rtp_wildcard[bank]);
    if (chance(50)) begin
      return (rtp_port[bank] & ~low_mask) | (16'(rand32()) & low_mask);
    end
    return 16'(rand32());
  endfunction

  function automatic void build_standard_frame(inout frame_t frame, input logic bank,
                                               output int unsigned header_bytes);
    int unsigned shape;
    logic [7:0] protocol;
    shape = rand_below(100);
    protocol = chance(75) ? PMAP_PROTOCOL_UDP : rand8();
    if (protocol != PMAP_PROTOCOL_UDP) begin
      odd_protocol_count++;
    end
    if (shape < 40) begin
      int unsigned ihl;
      ihl = chance(60) ? 5 : 6 + rand_below(10);
      if (ihl > 5) begin
        ipv4_options_count++;
      end
      build_ipv4(frame, ihl, protocol);
    end else if (shape < 65) begin
      build_ipv6(frame, protocol);
    end else if (shape < 75) begin
      build_ipv4(frame, rand_below(5), protocol);
    end else if (shape < 85) begin
      frame.push_back({4'(rand_below(16)), 4'(rand32())});
      push_random(frame, 19);
    end else begin
      push_random(frame, 1 + rand_below(64));
    end
    if (protocol == PMAP_PROTOCOL_UDP && shape < 65) begin
      build_udp(frame, pick_dst_port(bank));
      build_rtp(frame);
    end
    header_bytes = frame.size();
    push_random(frame, rand_below(300));
  endfunction

  // IPv4, IPv6, IR with its original headers behind the prefix, other compressed headers
  function automatic void build_example_frame(inout frame_t frame, input logic bank,
                                              output int unsigned header_bytes);
    int unsigned shape;
    logic [7:0] protocol;
    shape = rand_below(100);
    protocol = chance(80) ? PMAP_PROTOCOL_UDP : rand8();
    if (shape >= 40 && shape < 60) begin
      build_comp(frame, 2'd2, PMAP_IR_PREFIX_BYTES);
    end
    if (shape < 60) begin
      if (chance(50)) begin
        build_ipv4(frame, chance(70) ? 5 : 6 + rand_below(10), protocol);
      end else begin
        build_ipv6(frame, protocol);
      end
      if (protocol == PMAP_PROTOCOL_UDP) begin
        build_udp(frame, pick_dst_port(bank));
        build_rtp(frame);
      end
    end else if (shape < 90) begin
      build_comp(frame, chance(25) ? 2'd2 : 2'(rand_below(4)), 3 + rand_below(28));
    end else begin
      push_random(frame, 1 + rand_below(64));
    end
    header_bytes = frame.size();
    push_random(frame, rand_below(300));
  endfunction

  function automatic logic [PARSER_STATE_W-1:0] pick_start(input phase_kind_e kind);
    int unsigned choice;
    if (kind == PHASE_RANDOM) begin
      return chance(5) ? PARSER_STATE_DONE : 4'(rand_below(RANDOM_STATES));
    end
    if (kind == PHASE_EXAMPLE) begin
      return chance(90) ? PMAP_EXAMPLE_START : 4'(rand32());
    end
    choice = rand_below(100);
    if (choice < 50) return PMAP_STATE_IP;
    if (choice < 70) return PMAP_STATE_IP_ONLY;
    if (choice < 82) return PMAP_STATE_COMP;
    if (choice < 92) return 4'(rand32());
    if (choice < 96) return PARSER_STATE_DONE;
    return PMAP_STATE_REJECT;
  endfunction

  function automatic item_t make_item(input phase_kind_e kind);
    item_t item;
    frame_t frame;
    header_bytes_t header_bytes;
    int unsigned header_length;
    int unsigned frame_length;
    int unsigned walked;
    phv_t other_phv;
    parse_status_e other_status;
    int unsigned slot;

    for (int unsigned index = 0; index < $bits(pkt_ctrl_t); index++) begin
      item.ctrl[index] = chance(50);
    end
    for (int unsigned index = 0; index < $bits(maint_t); index++) begin
      item.maint[index] = chance(50);
    end
    item.header = random_bits();
    item.phv = '0;
    item.status = PARSE_OK;
    item.reset_residue = 1'b0;

    slot = rand_below(100);
    if (slot < 8) begin
      item.ctrl.valid = 1'b0;
      bubble_count++;
      return item;
    end
    item.ctrl.valid = 1'b1;
    if (slot < 16) begin
      item.ctrl.maint_op = maint_op_e'(1 + rand_below(4));
      maint_count++;
      return item;
    end
    item.ctrl.maint_op = MAINT_NONE;
    packet_count++;

    if (kind == PHASE_STANDARD) begin
      build_standard_frame(frame, item.ctrl.bank, header_length);
    end else if (kind == PHASE_EXAMPLE) begin
      build_example_frame(frame, item.ctrl.bank, header_length);
    end else begin
      push_random(frame, 1 + rand_below(MAX_FRAME_BYTES));
      header_length = frame.size();
    end
    frame_length = frame.size();
    if (chance(15)) begin
      frame_length = rand_below(header_length + 5);
      truncated_frame_count++;
      while (frame.size() > frame_length) begin
        void'(frame.pop_back());
      end
    end

    // the ingress zeroes bytes past the frame and knows the length inside three beats
    for (int unsigned index = 0; index < HDR_BYTES; index++) begin
      header_bytes[index] = (index < frame.size()) ? frame[index] : 8'h00;
      item.header[8*index+:8] = header_bytes[index];
    end
    item.ctrl.length_known = frame_length <= WINDOW_BYTES;
    if (item.ctrl.length_known) begin
      item.ctrl.frame_length = frame_len_t'(frame_length);
    end
    item.ctrl.carrier_cfg.parse_start = pick_start(kind);
    if (item.ctrl.bank) begin
      bank1_count++;
    end

    reference_parse(header_bytes, bank_program[!item.ctrl.bank], item.ctrl.carrier_cfg.parse_start,
                    frame_length, item.ctrl.length_known, other_phv, other_status, walked);
    reference_parse(header_bytes, bank_program[item.ctrl.bank], item.ctrl.carrier_cfg.parse_start,
                    frame_length, item.ctrl.length_known, item.phv, item.status, walked);
    if ((other_phv != item.phv) || (other_status != item.status)) begin
      bank_differs_count++;
    end

    status_count[item.status]++;
    if (item.phv.rtp_valid) rtp_count++;
    if (item.phv.comp_valid) comp_count++;
    if (item.phv.comp_valid && item.phv.rtp_valid && item.status == PARSE_OK) ir_count++;
    if (item.phv.ip_valid && item.phv.ip.version6) ipv6_count++;
    if (walked == PARSER_LAYERS) six_layer_count++;
    if (item.status == PARSE_TOO_LONG) begin
      if (walked == PARSER_LAYERS && int'(item.phv.header_length) <= HDR_BYTES) begin
        six_layers_too_long_count++;
      end else begin
        bounds_too_long_count++;
      end
    end
    return item;
  endfunction

  function automatic logic [HDR_W-1:0] random_bits();
    logic [HDR_W-1:0] bits;
    for (int unsigned word = 0; word < HDR_W / 32; word++) begin
      bits[32*word+:32] = rand32();
    end
    return bits;
  endfunction

  function automatic item_t make_bubble();
    item_t item;
    item.ctrl = '0;
    item.header = '0;
    item.maint = '0;
    item.phv = '0;
    item.status = PARSE_OK;
    item.reset_residue = 1'b0;
    return item;
  endfunction

  // what a stage holds after reset: the reset control, with unreset data behind it
  function automatic item_t make_residue();
    item_t item;
    item = make_bubble();
    item.reset_residue = 1'b1;
    return item;
  endfunction

  // checking

  task automatic check_output(input item_t expected);
    logic mismatch;
    if (expected.reset_residue) begin
      mismatch = (parser_class_ctrl_s12 !== '0) || (parser_class_status_s12 !== PARSE_OK);
    end else begin
      mismatch = (parser_class_ctrl_s12 !== expected.ctrl) ||
        (parser_class_maint_s12 !== expected.maint) ||
          (parser_class_phv_s12 !== expected.phv) ||
          (parser_class_status_s12 !== expected.status);
    end
    checked_count++;
    if (mismatch) begin
      error_count++;
      if (error_count <= MAX_REPORTED_ERRORS) begin
        $display("ERROR parser item %0d start %0d bank %0d frame %0d known %0d", checked_count,
                 expected.ctrl.carrier_cfg.parse_start, expected.ctrl.bank,
                 expected.ctrl.frame_length, expected.ctrl.length_known);
        $display("  status seen %s expected %s", parser_class_status_s12.name(),
                 expected.status.name());
        $display("  ctrl  match %0d maint match %0d", parser_class_ctrl_s12 === expected.ctrl,
                 parser_class_maint_s12 === expected.maint);
        $display("  phv seen     %h", parser_class_phv_s12);
        $display("  phv expected %h", expected.phv);
        $display("  header %h", expected.header);
      end
    end
  endtask

  // one item enters S0 and is held until an enabled edge takes it
  task automatic send(input item_t item);
    @(negedge clk);
    ingress_parser_ctrl_s0   = item.ctrl;
    ingress_parser_header_s0 = item.header;
    ingress_parser_maint_s0  = item.maint;
    forever begin
      pipe_en = rand_below(100) >= stall_percent;
      @(posedge clk);
      #1;
      if (pipe_en) begin
        expected_queue.push_back(item);
        if (expected_queue.size() >= LATENCY) begin
          check_output(expected_queue.pop_front());
        end
        break;
      end
      stall_count++;
      @(negedge clk);
    end
  endtask

  task automatic drain();
    repeat (LATENCY) send(make_bubble());
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    pipe_en = 1'b0;
    repeat (3) @(negedge clk);
    if (parser_class_ctrl_s12.valid !== 1'b0 || parser_class_status_s12 !== PARSE_OK) begin
      error_count++;
      $display("ERROR parser output not cleared by reset");
    end
    expected_queue.delete();
    rst_n = 1'b1;
    repeat (LATENCY - 1) expected_queue.push_back(make_residue());
  endtask

  initial begin
    longint unsigned seed;
    logic coverage_ok;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_seed(seed);

    // a falling edge resets every flop before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    pipe_en = 1'b0;
    ingress_parser_ctrl_s0 = '0;
    ingress_parser_header_s0 = '0;
    ingress_parser_maint_s0 = '0;
    ctrl_parser_table = '0;
    program_tables(PHASE_STANDARD);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (LATENCY - 1) expected_queue.push_back(make_residue());

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      phase_kind_e kind;
      kind = phase_kind_e'(phase % 3);
      case (phase % 4)
        0: stall_percent = 0;
        1: stall_percent = 20;
        2: stall_percent = 50;
        default: stall_percent = 5;
      endcase
      // tables change only while bubbles fill the pipeline
      drain();
      program_tables(kind);
      if (phase == RESET_PHASE) begin
        apply_reset();
      end
      for (int unsigned index = 0; index < ITEMS_PER_PHASE; index++) begin
        send(make_item(kind));
      end
    end
    drain();

    coverage_ok = (status_count[PARSE_OK] >= 1000) && (status_count[PARSE_UNMATCHED] >= 100) &&
        (status_count[PARSE_TRUNCATED] >= 100) && (status_count[PARSE_TOO_LONG] >= 100) &&
        (rtp_count >= 500) && (ipv6_count >= 500) && (ipv4_options_count >= 500) &&
        (comp_count >= 200) && (ir_count >= 200) && (odd_protocol_count >= 500) && (six_layer_count >= 20) &&
        (six_layers_too_long_count >= 10) && (bounds_too_long_count >= 100) &&
        (maint_count >= 500) && (bubble_count >= 500) && (bank1_count >= 1000) &&
        (bank_differs_count >= 5000) &&
        (stall_count >= 1000);

    $display("parser seed %0d: checked %0d packets %0d maint %0d bubbles %0d stalls %0d", seed,
             checked_count, packet_count, maint_count, bubble_count, stall_count);
    $display("  status ok %0d unmatched %0d truncated %0d too_long %0d (bounds %0d six layers %0d)",
             status_count[PARSE_OK], status_count[PARSE_UNMATCHED], status_count[PARSE_TRUNCATED],
             status_count[PARSE_TOO_LONG], bounds_too_long_count, six_layers_too_long_count);
    $display("  rtp %0d ipv6 %0d ipv4 options %0d comp %0d ir %0d odd protocol %0d six layers %0d",
             rtp_count, ipv6_count, ipv4_options_count, comp_count, ir_count, odd_protocol_count,
             six_layer_count);
    $display("  bank 1 %0d, result differs between the banks %0d", bank1_count, bank_differs_count);
    if (!coverage_ok) begin
      $display("ERROR parser stimulus missed a coverage minimum");
    end
    if (error_count == 0 && coverage_ok) begin
      $display("PASS parser seed %0d checked %0d", seed, checked_count);
    end else begin
      $display("FAIL parser seed %0d errors %0d checked %0d", seed, error_count, checked_count);
    end
    $finish;
  end

endmodule
