// testbench records are built whole and read in part
/* verilator lint_off UNUSEDSIGNAL */
module pmap_classifier_tb;

  import pmap_pkg::*;

  `include "pmap_programs.svh"

  localparam int unsigned LATENCY = 3;
  localparam int unsigned PHASES = 40;
  localparam int unsigned ITEMS_PER_PHASE = 2000;
  localparam int unsigned RESET_PHASE = PHASES / 2;
  localparam int unsigned FLOWS = 8;
  localparam int unsigned MAX_REPORTED_ERRORS = 10;

  typedef struct {
    pkt_ctrl_t     input_ctrl;
    pkt_ctrl_t     ctrl;
    phv_t          phv;
    maint_t        maint;
    parse_status_e status;
    class_key_t    key;
    logic          reset_residue;
  } item_t;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   pipe_en;

  pkt_ctrl_t                              parser_class_ctrl_s12;
  phv_t                                   parser_class_phv_s12;
  maint_t                                 parser_class_maint_s12;
  parse_status_e                          parser_class_status_s12;
  class_entry_t  [1:0][CLASS_ENTRIES-1:0] ctrl_class_table;
  pkt_ctrl_t                              class_lookup_ctrl_s15;
  phv_t                                   class_lookup_phv_s15;
  maint_t                                 class_lookup_maint_s15;
  class_key_t                             class_lookup_key_s15;

  pmap_classifier u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_en                (pipe_en),
      .parser_class_ctrl_s12  (parser_class_ctrl_s12),
      .parser_class_phv_s12   (parser_class_phv_s12),
      .parser_class_maint_s12 (parser_class_maint_s12),
      .parser_class_status_s12(parser_class_status_s12),
      .ctrl_class_table       (ctrl_class_table),
      .class_lookup_ctrl_s15  (class_lookup_ctrl_s15),
      .class_lookup_phv_s15   (class_lookup_phv_s15),
      .class_lookup_maint_s15 (class_lookup_maint_s15),
      .class_lookup_key_s15   (class_lookup_key_s15)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // xorshift generator, so every run depends on the seed alone
  longint unsigned rng_state;

  function automatic logic [31:0] rand32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // scoreboard state
  item_t            expected_queue         [    $];
  pmap_class_bank_t bank_table             [    2];
  class_key_t       flow_pool              [FLOWS];
  int unsigned      stall_percent = 0;
  int unsigned      error_count = 0;
  int unsigned      checked_count = 0;
  int unsigned      stall_count = 0;
  int unsigned      packet_count = 0;
  int unsigned      maint_count = 0;
  int unsigned      bubble_count = 0;
  int unsigned      hit_count = 0;
  int unsigned      deep_hit_count = 0;
  int unsigned      default_count = 0;
  int unsigned      disabled_count = 0;
  int unsigned      carrier_pass_count = 0;
  int unsigned      parse_drop_count = 0;
  int unsigned      trunc_drop_count = 0;
  int unsigned      flow_pass_count = 0;
  int unsigned      no_udp_hit_count = 0;
  int unsigned      bank_differs_count = 0;

  // reference model

  // IP fields read as zero without an IP layer, ports without a UDP layer
  function automatic class_key_t reference_key(input pkt_ctrl_t ctrl, input phv_t phv);
    return pmap_class_key(
        ctrl.user.carrier,
        ctrl.port,
        ctrl.user.direction,
        phv.ip_valid && phv.ip.version6,
        phv.ip_valid ? phv.ip.protocol : 8'd0,
        phv.udp_valid ? phv.udp.src_port : 16'd0,
        phv.udp_valid ? phv.udp.dst_port : 16'd0,
        phv.ip_valid ? phv.ip.src_addr[31:0] : 32'd0,
        phv.ip_valid ? phv.ip.dst_addr[31:0] : 32'd0
    );
  endfunction

  // linear search, lowest index first; returns -1 on a miss
  function automatic int reference_search(input pmap_class_bank_t table_bank,
                                          input class_key_t key);
    for (int entry = 0; entry < int'(CLASS_ENTRIES); entry++) begin
      class_result_t result;
      logic          entry_matches;
      result = class_result_t'(table_bank[entry].result);
      entry_matches = result.valid;
      for (int unsigned bit_index = 0; bit_index < CLASS_KEY_W; bit_index++) begin
        if (table_bank[entry].mask[bit_index] &&
            (table_bank[entry].key[bit_index] != key[bit_index])) begin
          entry_matches = 1'b0;
        end
      end
      if (entry_matches) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic pkt_ctrl_t reference_decide(input pkt_ctrl_t ctrl, input parse_status_e status,
                                                 input pmap_class_bank_t table_bank,
                                                 input class_key_t key, output int entry);
    pkt_ctrl_t result;
    result = ctrl;
    entry = -1;
    result.drop = 1'b0;
    result.reason = REASON_NONE;
    result.mode = ctrl.carrier_cfg.mode;
    result.profile = ctrl.carrier_cfg.profile;
    if (!ctrl.carrier_cfg.enable || ctrl.carrier_cfg.mode == MODE_PASS ||
        ctrl.carrier_cfg.mode == MODE_RESERVED) begin
      result.mode   = MODE_PASS;
      result.reason = REASON_PASS_CONFIG;
      return result;
    end
    if (status == PARSE_UNMATCHED || status == PARSE_TOO_LONG) begin
      result.drop   = 1'b1;
      result.reason = REASON_DROP_PARSE;
      return result;
    end
    if (status == PARSE_TRUNCATED) begin
      result.drop   = 1'b1;
      result.reason = REASON_DROP_TRUNC;
      return result;
    end
    entry = reference_search(table_bank, key);
    if (entry >= 0) begin
      class_result_t hit;
      hit = class_result_t'(table_bank[entry].result);
      result.mode = hit.mode;
      result.profile = hit.profile;
    end
    if (result.mode == MODE_PASS || result.mode == MODE_RESERVED) begin
      result.mode   = MODE_PASS;
      result.reason = REASON_PASS_CONFIG;
    end
    return result;
  endfunction

  // stimulus

  function automatic logic [127:0] random_wide();
    return {rand32(), rand32(), rand32(), rand32()};
  endfunction

  function automatic class_key_t random_key();
    logic [127:0] bits;
    bits = random_wide();
    return class_key_t'(bits[CLASS_KEY_W-1:0]);
  endfunction

  // per-field masks: compare all, none, or a random subset of bits
  function automatic class_key_t random_mask();
    class_key_t mask;
    logic [127:0] bits;
    mask = '0;
    for (int unsigned field = 0; field < 9; field++) begin
      int unsigned style;
      style = rand_below(10);
      bits  = (style < 4) ? '1 : ((style < 8) ? '0 : (random_wide() | random_wide()));
      case (field)
        0: mask.carrier = bits[CARRIER_W-1:0];
        1: mask.port = bits[0];
        2: mask.direction = bits[0];
        3: mask.ip_version6 = bits[0];
        4: mask.protocol = bits[7:0];
        5: mask.src_port = bits[15:0];
        6: mask.dst_port = bits[15:0];
        7: mask.src_addr_low = bits[31:0];
        default: mask.dst_addr_low = bits[31:0];
      endcase
    end
    return mask;
  endfunction

  function automatic void program_tables();
    for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
      flow_pool[flow] = random_key();
      if (chance(30)) begin
        flow_pool[flow].src_port = '0;
        flow_pool[flow].dst_port = '0;
      end
    end
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned entry = 0; entry < CLASS_ENTRIES; entry++) begin
        class_key_t key;
        class_result_t result;
        key = chance(80) ? flow_pool[rand_below(FLOWS)] : random_key();
        bank_table[bank][entry] =
            pmap_class_entry(key, random_mask(), mode_e'(rand_below(4)), PROFILE_W'(rand32()));
        // bits outside the key, the result's reserved bits and invalid entries must not count
        bank_table[bank][entry].key[127:CLASS_KEY_W] = '1;
        bank_table[bank][entry].mask[127:CLASS_KEY_W] = '1;
        bank_table[bank][entry].reserved = {7{rand32()}};
        result = class_result_t'(bank_table[bank][entry].result);
        result.valid = chance(85);
        result.reserved = 26'(rand32());
        bank_table[bank][entry].result = 32'(result);
      end
      ctrl_class_table[bank] = bank_table[bank];
    end
  endfunction

  function automatic logic [HDR_W-1:0] random_bits();
    logic [HDR_W-1:0] bits;
    for (int unsigned word = 0; word < HDR_W / 32; word++) begin
      bits[32*word+:32] = rand32();
    end
    return bits;
  endfunction

  function automatic item_t make_item();
    item_t item;
    int unsigned slot;
    int entry;
    int other_entry;
    pkt_ctrl_t other;

    for (int unsigned index = 0; index < $bits(pkt_ctrl_t); index++) begin
      item.ctrl[index] = chance(50);
    end
    for (int unsigned index = 0; index < $bits(maint_t); index++) begin
      item.maint[index] = chance(50);
    end
    for (int unsigned index = 0; index < $bits(phv_t); index++) begin
      item.phv[index] = chance(50);
    end
    item.status = chance(70) ? PARSE_OK : parse_status_e'(rand_below(4));
    item.reset_residue = 1'b0;

    slot = rand_below(100);
    if (slot < 8) begin
      item.ctrl.valid = 1'b0;
      bubble_count++;
    end else begin
      item.ctrl.valid = 1'b1;
      if (slot < 16) begin
        item.ctrl.maint_op = maint_op_e'(1 + rand_below(4));
        maint_count++;
      end else begin
        item.ctrl.maint_op = MAINT_NONE;
      end
    end

    // most packets carry one of the flows the tables were built from
    if (chance(70)) begin
      class_key_t flow;
      flow = flow_pool[rand_below(FLOWS)];
      item.ctrl.user.carrier = flow.carrier;
      item.ctrl.port = flow.port;
      item.ctrl.user.direction = flow.direction;
      item.phv.ip_valid = chance(90);
      item.phv.ip.version6 = flow.ip_version6;
      item.phv.ip.protocol = flow.protocol;
      item.phv.udp_valid = (flow.src_port != '0) || (flow.dst_port != '0) || chance(50);
      item.phv.udp.src_port = flow.src_port;
      item.phv.udp.dst_port = flow.dst_port;
      item.phv.ip.src_addr[31:0] = flow.src_addr_low;
      item.phv.ip.dst_addr[31:0] = flow.dst_addr_low;
    end
    item.ctrl.carrier_cfg.enable = chance(85);
    item.ctrl.carrier_cfg.mode = (chance(80)) ? mode_e'(1 + rand_below(2)) : mode_e'(rand_below(4));

    item.key = reference_key(item.ctrl, item.phv);
    item.input_ctrl = item.ctrl;
    if (!(item.ctrl.valid && item.ctrl.maint_op == MAINT_NONE)) begin
      return item;
    end

    packet_count++;
    other = reference_decide(item.ctrl, item.status, bank_table[!item.ctrl.bank], item.key,
                             other_entry);
    item.ctrl =
        reference_decide(item.ctrl, item.status, bank_table[item.ctrl.bank], item.key, entry);
    if ((other.mode != item.ctrl.mode) || (other.profile != item.ctrl.profile)) begin
      bank_differs_count++;
    end

    if (!item.ctrl.carrier_cfg.enable) begin
      disabled_count++;
    end else if (item.ctrl.carrier_cfg.mode == MODE_PASS ||
                 item.ctrl.carrier_cfg.mode == MODE_RESERVED) begin
      carrier_pass_count++;
    end else if (item.ctrl.reason == REASON_DROP_PARSE) begin
      parse_drop_count++;
    end else if (item.ctrl.reason == REASON_DROP_TRUNC) begin
      trunc_drop_count++;
    end else if (entry >= 0) begin
      hit_count++;
      if (entry > 0) deep_hit_count++;
      if (!item.phv.udp_valid) no_udp_hit_count++;
      if (item.ctrl.mode == MODE_PASS) flow_pass_count++;
    end else begin
      default_count++;
    end
    return item;
  endfunction

  function automatic item_t make_bubble();
    item_t item;
    item.input_ctrl = '0;
    item.ctrl = '0;
    item.phv = '0;
    item.maint = '0;
    item.status = PARSE_OK;
    item.key = '0;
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

  task automatic check_output(input item_t expected);
    logic mismatch;
    if (expected.reset_residue) begin
      mismatch = class_lookup_ctrl_s15 !== '0;
    end else begin
      mismatch = (class_lookup_ctrl_s15 !== expected.ctrl) ||
          (class_lookup_phv_s15 !== expected.phv) || (class_lookup_maint_s15 !== expected.maint) ||
          (class_lookup_key_s15 !== expected.key);
    end
    checked_count++;
    if (mismatch) begin
      error_count++;
      if (error_count <= MAX_REPORTED_ERRORS) begin
        $display("ERROR classifier item %0d bank %0d status %s", checked_count, expected.ctrl.bank,
                 expected.status.name());
        $display("  mode seen %s expected %s, profile seen %0d expected %0d",
                 class_lookup_ctrl_s15.mode.name(), expected.ctrl.mode.name(),
                 class_lookup_ctrl_s15.profile, expected.ctrl.profile);
        $display("  drop seen %0d expected %0d, reason seen %s expected %s",
                 class_lookup_ctrl_s15.drop, expected.ctrl.drop,
                 class_lookup_ctrl_s15.reason.name(), expected.ctrl.reason.name());
        $display("  key seen %h expected %h", class_lookup_key_s15, expected.key);
        $display("  ctrl %0d phv %0d maint %0d", class_lookup_ctrl_s15 === expected.ctrl,
                 class_lookup_phv_s15 === expected.phv, class_lookup_maint_s15 === expected.maint);
      end
    end
  endtask

  // one item enters S12 and is held until an enabled edge takes it
  task automatic send(input item_t item);
    @(negedge clk);
    parser_class_ctrl_s12   = item.input_ctrl;
    parser_class_phv_s12    = item.phv;
    parser_class_maint_s12  = item.maint;
    parser_class_status_s12 = item.status;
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
    if (class_lookup_ctrl_s15 !== '0) begin
      error_count++;
      $display("ERROR classifier output not cleared by reset");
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
    rng_state = seed * 64'h2545_F491_4F6C_DD1D + 64'h9E37_79B9_7F4A_7C15;

    // a falling edge resets every flop before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    pipe_en = 1'b0;
    parser_class_ctrl_s12 = '0;
    parser_class_phv_s12 = '0;
    parser_class_maint_s12 = '0;
    parser_class_status_s12 = PARSE_OK;
    program_tables();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (LATENCY - 1) expected_queue.push_back(make_residue());

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      case (phase % 4)
        0: stall_percent = 0;
        1: stall_percent = 20;
        2: stall_percent = 50;
        default: stall_percent = 5;
      endcase
      drain();
      program_tables();
      if (phase == RESET_PHASE) begin
        apply_reset();
      end
      for (int unsigned index = 0; index < ITEMS_PER_PHASE; index++) begin
        send(make_item());
      end
    end
    drain();

    coverage_ok = (hit_count >= 5000) && (deep_hit_count >= 1000) && (default_count >= 2000) &&
        (disabled_count >= 2000) && (carrier_pass_count >= 1000) && (parse_drop_count >= 1000) &&
        (trunc_drop_count >= 500) && (flow_pass_count >= 500) && (no_udp_hit_count >= 200) &&
        (bank_differs_count >= 5000) && (maint_count >= 1000) && (bubble_count >= 1000) &&
        (stall_count >= 1000);

    $display("classifier seed %0d: checked %0d packets %0d maint %0d bubbles %0d stalls %0d", seed,
             checked_count, packet_count, maint_count, bubble_count, stall_count);
    $display("  hit %0d (below entry 0 %0d, no udp %0d, flow pass %0d) default %0d", hit_count,
             deep_hit_count, no_udp_hit_count, flow_pass_count, default_count);
    $display("  disabled %0d carrier pass %0d drop parse %0d drop trunc %0d banks differ %0d",
             disabled_count, carrier_pass_count, parse_drop_count, trunc_drop_count,
             bank_differs_count);
    if (!coverage_ok) begin
      $display("ERROR classifier stimulus missed a coverage minimum");
    end
    if (error_count == 0 && coverage_ok) begin
      $display("PASS classifier seed %0d checked %0d", seed, checked_count);
    end else begin
      $display("FAIL classifier seed %0d errors %0d checked %0d", seed, error_count, checked_count);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
