module pmap_deparser_tb;
  import pmap_pkg::*;

  localparam int PACKETS = 20000;
  localparam int ACTION_STAGE = 34;
  localparam int REQUEST_STAGE = 41;
  localparam int MIN_LENGTH = 64;
  localparam int MAX_LENGTH = 1518;
  localparam int ERROR_LIMIT = 10;
  localparam int MAX_OFFSET = 20;
  localparam int LARGEST_FRAME = (1 << FRAME_LEN_W) - 1;
  localparam int LARGEST_EGRESS = LARGEST_FRAME + MAX_GROWTH_BYTES;

  logic                     clk;
  logic                     rst_n;
  logic                     pipe_en;
  logic                     ingress_hdrbuf_wr_en;
  tag_t                     ingress_hdrbuf_wr_addr;
  logic         [HDR_W-1:0] ingress_hdrbuf_wr_data;
  pkt_ctrl_t                action_deparser_ctrl_s34;
  phv_t                     action_deparser_phv_s34;
  edit_t                    action_deparser_edit_s34;
  realign_req_t             deparser_realigner_req_s41;

  pmap_deparser u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pipe_en                   (pipe_en),
      .ingress_hdrbuf_wr_en      (ingress_hdrbuf_wr_en),
      .ingress_hdrbuf_wr_addr    (ingress_hdrbuf_wr_addr),
      .ingress_hdrbuf_wr_data    (ingress_hdrbuf_wr_data),
      .action_deparser_ctrl_s34  (action_deparser_ctrl_s34),
      .action_deparser_phv_s34   (action_deparser_phv_s34),
      .action_deparser_edit_s34  (action_deparser_edit_s34),
      .deparser_realigner_req_s41(deparser_realigner_req_s41)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // one pipeline slot: a packet, a maintenance operation or a bubble
  class slot_c;
    bit           packet;
    bit           maintenance;
    pkt_ctrl_t    ctrl;
    phv_t         phv;
    edit_t        edit;
    byte unsigned parked      [HDR_BYTES];
    byte unsigned middle      [        $];
    bit           long_frame;
    realign_req_t expected;
  endclass

  slot_c admitted      [int];
  int    cycle;
  int    errors;
  int    seed;
  int    tag_count;
  int    checked       [3];
  int    ipv4_rebuilds;
  int    ipv6_rebuilds;
  int    dropped;
  int    maintenance;
  int    long_checked;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL deparser seed=%0d errors=%0d", seed, errors);
      $finish;
    end
  endtask

  function automatic logic [31:0] random_word();
    case ($urandom_range(
        7, 0
    ))
      0: return '0;
      1: return '1;
      default: return $urandom;
    endcase
  endfunction

  // one's-complement header checksum, summed in 32 bits and folded
  function automatic logic [15:0] ipv4_checksum(byte unsigned header[$], int start);
    int unsigned sum;
    sum = 0;
    for (int index = 0; index < 20; index += 2) begin
      sum += {header[start+index], header[start+index+1]};
    end
    while (sum > 32'hffff) begin
      sum = (sum & 32'hffff) + (sum >> 16);
    end
    return ~sum[15:0];
  endfunction

  function automatic void push16(ref byte unsigned bytes[$], input logic [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  function automatic void push32(ref byte unsigned bytes[$], input logic [31:0] value);
    push16(bytes, value[31:16]);
    push16(bytes, value[15:0]);
  endfunction

  // header layers written field by field from the packet header vector
  function automatic void rebuild_headers(phv_t phv, ref byte unsigned bytes[$]);
    bytes.delete();
    if (phv.ip_valid && !phv.ip.version6) begin
      bytes.push_back(8'h45);
      bytes.push_back(phv.ip.tos);
      push16(bytes, phv.ip.length);
      push16(bytes, phv.ip.ip_id);
      push16(bytes, {phv.ip.flags, phv.ip.fragment});
      bytes.push_back(phv.ip.ttl);
      bytes.push_back(phv.ip.protocol);
      push16(bytes, 16'h0000);
      push32(bytes, phv.ip.src_addr[31:0]);
      push32(bytes, phv.ip.dst_addr[31:0]);
      begin
        logic [15:0] checksum;
        checksum  = ipv4_checksum(bytes, 0);
        bytes[10] = checksum[15:8];
        bytes[11] = checksum[7:0];
      end
    end else if (phv.ip_valid) begin
      push32(bytes, {4'h6, phv.ip.tos, phv.ip.flow_label});
      push16(bytes, phv.ip.length);
      bytes.push_back(phv.ip.protocol);
      bytes.push_back(phv.ip.ttl);
      for (int word = 3; word >= 0; word--) push32(bytes, phv.ip.src_addr[32*word+:32]);
      for (int word = 3; word >= 0; word--) push32(bytes, phv.ip.dst_addr[32*word+:32]);
    end
    if (phv.udp_valid) begin
      push16(bytes, phv.udp.src_port);
      push16(bytes, phv.udp.dst_port);
      push16(bytes, phv.udp.length);
      push16(bytes, phv.udp.checksum);
    end
    if (phv.rtp_valid) begin
      bytes.push_back({phv.rtp.version, phv.rtp.padding, phv.rtp.extension, phv.rtp.csrc_count});
      bytes.push_back({phv.rtp.marker, phv.rtp.payload_type});
      push16(bytes, phv.rtp.sequence_number);
      push32(bytes, phv.rtp.timestamp);
      push32(bytes, phv.rtp.ssrc);
    end
  endfunction

  function automatic phv_t random_phv();
    logic [$bits(phv_t)-1:0] bits;
    for (int index = 0; index < $bits(phv_t); index += 32) begin
      bits[index+:32] = random_word();
    end
    return phv_t'(bits);
  endfunction

  // egress length that the header states, moved by the edit for a compressed header, whose check is
  // on the ingress frame
  function automatic int stated_length(slot_c slot);
    int stated;
    stated = int'(slot.phv.ip.length) + (slot.phv.ip.version6 ? 40 : 0);
    if (slot.edit.kind == EDIT_COMPRESSED) begin
      stated += int'(slot.phv.ip_offset) + int'(slot.edit.comp_length) -
          (int'(slot.phv.header_length) - int'(slot.phv.ip_offset));
    end else begin
      stated += int'(slot.phv.comp_offset);
    end
    return stated;
  endfunction

  function automatic slot_c new_packet(int now);
    slot_c        slot;
    int           length;
    int           window;
    int           replace_start;
    int           replace_end;
    byte unsigned out           [$];

    slot = new();
    slot.packet = 1'b1;
    slot.ctrl = '0;
    case ($urandom_range(
        3, 0
    ))
      0: length = $urandom_range(135, 120);
      1: length = $urandom_range(200, MIN_LENGTH);
      default: length = $urandom_range(MAX_LENGTH, MIN_LENGTH);
    endcase
    slot.ctrl.valid = 1'b1;
    slot.ctrl.port = 1'($urandom);
    slot.ctrl.tag = tag_t'(tag_count);
    slot.ctrl.user = {$urandom, $urandom, $urandom};
    slot.ctrl.tod_sample = {$urandom, $urandom};
    slot.ctrl.length_known = (length <= WINDOW_BYTES);
    slot.ctrl.frame_length = slot.ctrl.length_known ? frame_len_t'(length) : frame_len_t'($urandom);
    slot.ctrl.pbuf_start = pbuf_addr_t'($urandom);
    slot.ctrl.maint_op = MAINT_NONE;
    slot.ctrl.mode = mode_e'($urandom_range(2, 0));
    slot.ctrl.drop = ($urandom_range(99, 0) < 10);
    slot.ctrl.reason = reason_e'($urandom_range(11, 0));
    slot.ctrl.format = 4'($urandom);
    slot.ctrl.ctx_valid = 1'($urandom);
    slot.ctrl.ctx_id = 15'($urandom);
    slot.ctrl.crc_outcome = crc_outcome_e'($urandom_range(5, 0));
    slot.ctrl.bank = 1'($urandom);
    slot.ctrl.growth_bytes = 7'($urandom);
    tag_count = (tag_count + 1) % TAGS;

    window = (length < HDR_BYTES) ? length : HDR_BYTES;
    foreach (slot.parked[index]) slot.parked[index] = (index < window) ? 8'($urandom) : 8'h00;

    slot.phv = random_phv();
    slot.edit = '0;
    slot.edit.comp_bytes = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    slot.edit.comp_length = 7'($urandom);
    slot.edit.kind = edit_e'($urandom_range(2, 0));
    replace_start = 0;
    replace_end = 0;
    slot.middle.delete();
    case (slot.edit.kind)
      EDIT_COMPRESSED: begin
        replace_start = $urandom_range(MAX_OFFSET, 0);
        replace_end = $urandom_range(window, replace_start + 1);
        slot.edit.comp_length = 7'($urandom_range(COMP_HDR_BYTES, 1));
        slot.phv.ip_offset = hdr_offset_t'(replace_start);
        slot.phv.header_length = hdr_offset_t'(replace_end);
        for (int index = 0; index < slot.edit.comp_length; index++) begin
          slot.middle.push_back(slot.edit.comp_bytes[8*index+:8]);
        end
      end
      EDIT_REBUILD: begin
        replace_start = $urandom_range(MAX_OFFSET, 0);
        replace_end = $urandom_range((window < replace_start + 48) ? window : replace_start + 48,
                                     replace_start + 1);
        slot.phv.comp_offset = hdr_offset_t'(replace_start);
        slot.phv.header_length = hdr_offset_t'(replace_end);
        slot.phv.ip_valid = ($urandom_range(9, 0) != 0);
        slot.phv.udp_valid = ($urandom_range(9, 0) < 7);
        slot.phv.rtp_valid = slot.phv.udp_valid && ($urandom_range(9, 0) < 6);
        rebuild_headers(slot.phv, slot.middle);
        if (slot.phv.ip_valid && !slot.phv.ip.version6) begin
          ipv4_rebuilds++;
        end else if (slot.phv.ip_valid) begin
          ipv6_rebuilds++;
        end
      end
      default: begin
      end
    endcase

    // a stated length on either side of the largest ingress frame, up to the largest egress
    slot.long_frame = slot.phv.ip_valid && (slot.edit.kind != EDIT_KEEP) &&
        ($urandom_range(7, 0) == 0);
    if (slot.long_frame) begin
      int target;
      target = $urandom_range(LARGEST_EGRESS, LARGEST_FRAME - 16);
      slot.phv.ip.length = 16'(target - (stated_length(slot) - int'(slot.phv.ip.length)));
      if (slot.edit.kind == EDIT_REBUILD) begin
        rebuild_headers(slot.phv, slot.middle);
      end
    end

    // expected request from the byte lists
    out.delete();
    for (int index = 0; index < replace_start; index++) out.push_back(slot.parked[index]);
    foreach (slot.middle[index]) out.push_back(slot.middle[index]);
    for (int index = replace_end; index < window; index++) out.push_back(slot.parked[index]);

    slot.expected = '0;
    slot.expected.valid = 1'b1;
    slot.expected.port = slot.ctrl.port;
    slot.expected.tag = slot.ctrl.tag;
    slot.expected.drop = slot.ctrl.drop;
    slot.expected.pbuf_start = slot.ctrl.pbuf_start;
    slot.expected.new_length = 8'((out.size() < HDR_BYTES) ? out.size() : HDR_BYTES);
    slot.expected.source_skip = 8'(int'(slot.expected.new_length) - replace_start -
                                   slot.middle.size() + replace_end);
    for (int index = 0; index < int'(slot.expected.new_length); index++) begin
      slot.expected.new_header[8*index+:8] = out[index];
    end
    slot.expected.check_length = ((slot.edit.kind == EDIT_REBUILD) ||
                                  (slot.edit.kind == EDIT_COMPRESSED)) && slot.phv.ip_valid;
    begin
      int stated;
      bit saturated;
      stated = stated_length(slot);
      // carried exactly up to the largest egress frame, saturated past the field
      saturated = (stated > LARGEST_EGRESS) && (stated > int'({EGRESS_LEN_W{1'b1}}));
      if ((stated < 0) || saturated) begin
        slot.expected.expected_length = '1;
      end else begin
        slot.expected.expected_length = egress_len_t'(stated);
      end
    end
    slot.expected.user.user = slot.ctrl.user;
    slot.expected.user.meta.ctx_id = slot.ctrl.ctx_id;
    slot.expected.user.meta.ctx_valid = slot.ctrl.ctx_valid;
    slot.expected.user.meta.format = slot.ctrl.format;
    slot.expected.user.meta.crc_outcome = slot.ctrl.crc_outcome;
    slot.expected.user.meta.reason = slot.ctrl.reason;
    slot.expected.user.meta.mode = slot.ctrl.mode;
    return slot;
  endfunction

  function automatic slot_c new_maintenance();
    slot_c slot;
    slot = new();
    slot.maintenance = 1'b1;
    slot.ctrl = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    slot.ctrl.valid = 1'b1;
    slot.ctrl.maint_op = maint_op_e'($urandom_range(4, 1));
    slot.phv = random_phv();
    slot.edit = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    return slot;
  endfunction

  function automatic logic [HDR_W-1:0] random_header();
    logic [HDR_W-1:0] bits;
    for (int index = 0; index < HDR_W; index += 32) bits[index+:32] = $urandom;
    return bits;
  endfunction

  task automatic check_request();
    slot_c        slot;
    realign_req_t seen;
    seen = deparser_realigner_req_s41;
    slot = admitted.exists(cycle - REQUEST_STAGE) ? admitted[cycle-REQUEST_STAGE] : null;
    if ((slot == null) || !slot.packet) begin
      if (seen.valid) begin
        fail("request valid for a maintenance operation or a bubble");
      end
    end else if (seen != slot.expected) begin
      fail($sformatf("tag %0d kind %0d: request differs", slot.ctrl.tag, slot.edit.kind));
      $display("  seen     skip %0d length %0d check %0d expected %0d user %h", seen.source_skip,
               seen.new_length, seen.check_length, seen.expected_length, seen.user);
      $display("  expected skip %0d length %0d check %0d expected %0d user %h",
               slot.expected.source_skip, slot.expected.new_length, slot.expected.check_length,
               slot.expected.expected_length, slot.expected.user);
      for (int index = 0; index < HDR_BYTES; index++) begin
        if (seen.new_header[8*index+:8] != slot.expected.new_header[8*index+:8]) begin
          $display("  first header difference at byte %0d: %h, expected %h", index,
                   seen.new_header[8*index+:8], slot.expected.new_header[8*index+:8]);
          break;
        end
      end
    end else begin
      checked[slot.edit.kind]++;
      if (slot.long_frame && (stated_length(slot) > LARGEST_FRAME)) begin
        long_checked++;
      end
      if (slot.ctrl.drop) begin
        dropped++;
      end
    end
    if (admitted.exists(cycle - REQUEST_STAGE)) begin
      admitted.delete(cycle - REQUEST_STAGE);
    end
  endtask

  initial begin
    int    stall_left;
    int    issued;
    slot_c slot;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    tag_count = 0;
    issued = 0;
    stall_left = 0;
    ipv4_rebuilds = 0;
    ipv6_rebuilds = 0;
    dropped = 0;
    maintenance = 0;
    long_checked = 0;
    foreach (checked[index]) checked[index] = 0;

    rst_n = 1'b0;
    pipe_en = 1'b0;
    ingress_hdrbuf_wr_en = 1'b0;
    ingress_hdrbuf_wr_addr = '0;
    ingress_hdrbuf_wr_data = '0;
    action_deparser_ctrl_s34 = '0;
    action_deparser_phv_s34 = '0;
    action_deparser_edit_s34 = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    while ((issued < PACKETS) || (admitted.num() != 0)) begin
      @(posedge clk);
      #1;
      if (stall_left > 0) begin
        stall_left--;
      end else if ($urandom_range(99, 0) < 4) begin
        stall_left = $urandom_range(5, 1);
      end
      pipe_en = (stall_left == 0);

      if (pipe_en) begin
        // admission at S0: the header goes to the header buffer by tag
        ingress_hdrbuf_wr_en   = 1'b0;
        ingress_hdrbuf_wr_addr = tag_t'($urandom);
        ingress_hdrbuf_wr_data = random_header();
        if (issued < PACKETS) begin
          case ($urandom_range(
              9, 0
          ))
            0: begin
              slot = new_maintenance();
              admitted[cycle] = slot;
              maintenance++;
            end
            1: begin
            end
            default: begin
              slot = new_packet(cycle);
              admitted[cycle] = slot;
              ingress_hdrbuf_wr_en = 1'b1;
              ingress_hdrbuf_wr_addr = slot.ctrl.tag;
              foreach (slot.parked[index]) ingress_hdrbuf_wr_data[8*index+:8] = slot.parked[index];
              issued++;
            end
          endcase
        end

        // S34
        action_deparser_ctrl_s34 = '0;
        action_deparser_phv_s34  = random_phv();
        action_deparser_edit_s34 = '0;
        if (admitted.exists(cycle - ACTION_STAGE)) begin
          slot = admitted[cycle-ACTION_STAGE];
          action_deparser_ctrl_s34 = slot.ctrl;
          action_deparser_phv_s34 = slot.phv;
          action_deparser_edit_s34 = slot.edit;
        end
      end else begin
        // stalled stage registers: the deparser must sample nothing
        ingress_hdrbuf_wr_en = 1'b0;
        action_deparser_ctrl_s34 = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        action_deparser_phv_s34 = random_phv();
        action_deparser_edit_s34 = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
      end

      @(negedge clk);
      if (pipe_en) begin
        check_request();
        cycle++;
      end
    end

    if ((checked[EDIT_KEEP] == 0) || (checked[EDIT_COMPRESSED] == 0) ||
        (checked[EDIT_REBUILD] == 0) || (ipv4_rebuilds == 0) || (ipv6_rebuilds == 0)) begin
      fail("an edit kind was never checked");
    end
    if (long_checked == 0) begin
      fail($sformatf("no stated length past %0d bytes was checked", LARGEST_FRAME));
    end
    if (errors == 0) begin
      string summary;
      summary = $sformatf(
          "seed=%0d keep=%0d compressed=%0d rebuild=%0d",
          seed,
          checked[EDIT_KEEP],
          checked[EDIT_COMPRESSED],
          checked[EDIT_REBUILD]
      );
      $display("PASS deparser %s ipv4=%0d ipv6=%0d dropped=%0d maintenance=%0d long=%0d cycles=%0d",
               summary, ipv4_rebuilds, ipv6_rebuilds, dropped, maintenance, long_checked, cycle);
    end else begin
      $display("FAIL deparser seed=%0d errors=%0d", seed, errors);
    end
    $finish;
  end

endmodule
