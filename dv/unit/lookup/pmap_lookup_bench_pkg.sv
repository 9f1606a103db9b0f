// reference and bench functions take whole words and read single fields
/* verilator lint_off UNUSEDSIGNAL */
package pmap_lookup_bench_pkg;

  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
  import pmap_lookup_ref_pkg::*;

`ifdef PMAP_PROOF
  localparam string BUILD = "proof";
  localparam int unsigned CYCLES = 60_000;
  localparam int unsigned RESET_AT = 30_000;
  localparam int unsigned GROUPS = 1;
  localparam int unsigned GROUP_FLOWS = 8;
  localparam int unsigned LOOSE_FLOWS = 4;
  localparam int unsigned SPREAD_FLOWS = 2;
  localparam int unsigned CIDS = 6;
  localparam int unsigned TIMEOUT_CHOICES[4] = '{0, 1, 3, 12};
  localparam int unsigned TOGGLE_PERIOD = 20;
  localparam bit RACE_BOTH_SIDES = 1'b1;
  localparam int unsigned RACE_TIMEOUT = 5;
  localparam bit NEEDS_TWO_PROFILES = 1'b1;
  localparam bit NEEDS_STASH_DECOMPRESSION = 1'b1;
  // a pass is eight cycles here, so most visits find an entry expiring
  localparam int unsigned AIM_PERCENT = 4;
`elsif PMAP_LAYOUT
  localparam string BUILD = "layout";
  localparam int unsigned CYCLES = 60_000;
  localparam int unsigned RESET_AT = 45_000;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned GROUP_FLOWS = 9;
  localparam int unsigned LOOSE_FLOWS = 24;
  localparam int unsigned SPREAD_FLOWS = 6;
  localparam int unsigned CIDS = 12;
  localparam int unsigned TIMEOUT_CHOICES[4] = '{0, 1, 3, 4_194_305};
  localparam int unsigned TOGGLE_PERIOD = 60;
  localparam bit RACE_BOTH_SIDES = 1'b1;
  localparam int unsigned RACE_TIMEOUT = 0;
  localparam bit NEEDS_TWO_PROFILES = 1'b1;
  // decompression contexts fill every way of a bucket only in the proof build's small table
  localparam bit NEEDS_STASH_DECOMPRESSION = 1'b0;
  localparam int unsigned AIM_PERCENT = 50;
`else
  localparam string BUILD = "full";
  localparam int unsigned CYCLES = 70_000;
  localparam int unsigned RESET_AT = 60_000;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned GROUP_FLOWS = 20;
  localparam int unsigned LOOSE_FLOWS = 24;
  localparam int unsigned SPREAD_FLOWS = 6;
  localparam int unsigned CIDS = 12;
  localparam int unsigned TIMEOUT_CHOICES[4] = '{0, 0, 1, 8_388_607};
  localparam int unsigned TOGGLE_PERIOD = 300;
  localparam bit RACE_BOTH_SIDES = 1'b0;
  localparam int unsigned RACE_TIMEOUT = 0;
  // a full-size epoch is too long for the two-profile case, the small builds carry it
  localparam bit NEEDS_TWO_PROFILES = 1'b0;
  localparam bit NEEDS_STASH_DECOMPRESSION = 1'b0;
  localparam int unsigned AIM_PERCENT = 100;
`endif

  localparam int unsigned S12 = 12;
  localparam int unsigned S15 = 15;
  localparam int unsigned S19 = 19;
  localparam int unsigned LOOKUP_STAGES = S19 - S12;
  localparam int unsigned INVALIDATE_SLOT = 4;
  localparam int unsigned FRAME = 1 << SLOT_FRAME_W;
  localparam int unsigned TIMEOUT_EVENT_DELAY = 3;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RACE_FLOW = 0;
  localparam int unsigned FEEDBACK_PERCENT = 8;
  localparam int unsigned AIM_OFFSETS = 3;
  localparam int unsigned WRITE_HISTORY = 3;

  // crc check values: zlib.crc32 of "123456789" and CRC-32/ISCSI of the same
  // (Catalogue of parametrised CRC algorithms), the polynomial of way 1
  localparam bit [31:0] CRC_CHECK[2] = '{32'hCBF4_3926, 32'hE306_9283};
  localparam string HASH_VECTORS = "dv/tests/cases/lookup_hash_vectors.txt";

  typedef struct {
    bit          decomp;
    int unsigned profile;
    int unsigned carrier;
    int unsigned kind;
    bit          ipv6;
    int unsigned protocol;
    bit [127:0]  src;
    bit [127:0]  dst;
    bit [15:0]   src_port;
    bit [15:0]   dst_port;
    bit [31:0]   ssrc;
    bit [19:0]   flow_label;
    int unsigned cid;
    bit          hot;
    bit          spread;
  } flow_t;
  typedef struct {
    bit                    valid;
    pkt_ctrl_t             ctrl_s12;
    pkt_ctrl_t             ctrl_s15;
    phv_t                  phv;
    maint_t                maint;
    lookup_decomp_length_t decomp_length;
    bit                    ir_fail;
    ref_request_t          request;
    int unsigned flow;
    int unsigned           serial;
    bit                    race_first;
    bit                    aimed_element;
    bit                    aimed_at_limit;
    bit                    aimed_over_limit;
  } slot_t;
  typedef struct {
    bit          valid;
    int unsigned ctx_id;
    int unsigned expiry;
  } expected_invalidate_t;

  // signals the bench reads in each cycle
  typedef struct {
    logic                  rst_n;
    logic                  pipe_en;
    logic                  init_done;
    way_buckets_t          bucket_s16;
    epoch_t                epoch;
    logic [LOCATION_W-1:0] pointer;
    pkt_ctrl_t             ctrl;
    phv_t                  phv;
    maint_t                maint;
    lookup_result_t        result;
    lookup_write_t         write;
    logic [WAYS-1:0]       ram_wr_en;
    bucket_t               ram_wr_addr;
    lookup_word_t          ram_wr_data;
    logic                  clear_valid;
    logic                  copy_wr_en;
    logic [LOCATION_W-1:0] copy_wr_addr;
    logic [EPOCH_W:0]      copy_wr_data;
    logic                  learn_valid;
    logic                  learn_port;
    logic                  no_room_valid;
    logic                  table_timeout_valid;
    logic                  stash_timeout_valid;
    maint_result_t         maint_result;
    global_count_mask_t    fb_count;
    logic                  invalidate_valid;
    maint_t                invalidate;
    logic                  invalidate_ready;
    logic                  maint_ready;
    maint_t                queued;
  } sample_t;

  // stimulus, reference model and checks of the lookup testbench
  /* verilator lint_off DECLFILENAME */
  class lookup_bench;

    // random numbers from the seed
    longint unsigned random_state;
    longint unsigned seed_value;
    sample_t         sample;
    bit              was_in_reset;
    // the testbench module reads these after each step
    /* verilator lint_off UNUSEDSIGNAL */
    profile_raw_t    table_raw            [2][PROFILES];
    logic            next_pipe_en;
    logic            next_invalidate_turn;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned     enable_percent                      = 78;
    int unsigned     wraps_needed                        = 0;
    int unsigned     epoch_offset                        = 0;
    // invalidates on the sweep's half of the real maintenance slots instead of every fourth cycle
    bit              maint_frame                         = 1'b0;
    int unsigned     frame_count;
    bit              frame_sweep_turn;
    int unsigned     epoch_wraps;
    int unsigned     last_epoch;

    function int unsigned random32();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 7;
      random_state ^= random_state << 17;
      return random_state[31:0];
    endfunction

    function int unsigned below(input int unsigned limit);
      return (limit == 0) ? 0 : random32() % limit;
    endfunction

    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit [127:0] random128();
      return {random32(), random32(), random32(), random32()};
    endfunction

    // flows


    flow_t       flows   [$];
    profile_t    profiles[2] [PROFILES];
    lookup_model model;

    // lookup key of a flow (key word table of the interface document)
    function key_t flow_key(input flow_t flow, input bit ir_word);
      /* verilator no_inline_task */
      key_t key;
      key = '0;
      set_field(key, 1, 0, 8, 128'(flow.carrier));
      if (flow.decomp) begin
        set_field(key, 0, 19, 2, 128'(MODE_DECOMPRESS));
        set_field(key, 1, 16, 15, 128'(flow.cid));
        if (!ir_word) begin
          return key;
        end
      end else begin
        set_field(key, 0, 19, 2, 128'(MODE_COMPRESS));
      end
      set_field(key, 0, 16, 3, 128'(flow.profile));
      set_field(key, 0, 21, 2, 128'(flow.kind));
      set_field(key, 0, 23, 1, 128'(flow.ipv6));
      set_field(key, 1, 8, 8, 128'(flow.protocol));
      if ((flow.kind == 1) || (flow.kind == 2)) begin
        set_field(key, 2, 0, 16, 128'(flow.src_port));
        set_field(key, 2, 16, 16, 128'(flow.dst_port));
      end
      if (flow.kind == 2) begin
        set_field(key, 3, 0, 32, 128'(flow.ssrc));
      end
      for (int unsigned word = 0; word < 4; word++) begin
        set_field(key, 4 + word, 0, 32, 128'(flow.src[(3-word)*32+:32]));
        set_field(key, 8 + word, 0, 32, 128'(flow.dst[(3-word)*32+:32]));
      end
      if (flow.ipv6) begin
        set_field(key, 12, 0, 20, 128'(flow.flow_label));
      end
      return key;
    endfunction

    function flow_t random_flow(input bit decomp);
      flow_t flow;
      flow.decomp     = decomp;
      flow.profile    = below(PROFILES);
      flow.carrier    = below(4);
      flow.protocol   = chance(80) ? 17 : below(256);
      flow.src_port   = 16'(random32());
      flow.dst_port   = 16'(random32());
      flow.ssrc       = random32();
      flow.flow_label = 20'(random32());
      flow.cid        = below(1 << 15);
      flow.hot        = 1'b0;
      flow.spread     = 1'b0;
      if (decomp) begin
        flow.kind = below(3);
        flow.ipv6 = chance(50);
      end else begin
        flow.kind = profiles[0][flow.profile].kind;
        flow.ipv6 = profiles[0][flow.profile].ipv6;
      end
      flow.src = flow.ipv6 ? random128() : 128'(random32());
      flow.dst = flow.ipv6 ? random128() : 128'(random32());
      if (!flow.ipv6) begin
        flow.flow_label = '0;
      end
      return flow;
    endfunction

    // A flow is moved onto chosen buckets by flipping bits of the low words of
    // its two addresses. The crc is affine in the image, so the buckets move by
    // the xor of the columns of the flipped bits; the columns come from the
    // reference hash and the flips are solved for over GF(2).
    localparam int unsigned FREE_BITS = 64;
    localparam int unsigned SOLVE_ROWS = WAYS * BUCKET_W;

    typedef bit [SOLVE_ROWS-1:0] solve_vector_t;

    function solve_vector_t bucket_vector(input flow_t flow, input int unsigned ways);
      solve_vector_t vector;
      key_t          key;
      vector = '0;
      key = flow_key(flow, 1'b0);
      for (int unsigned way = 0; way < ways; way++) begin
        vector[way*BUCKET_W+:BUCKET_W] = BUCKET_W'(bucket_of(key, way));
      end
      return vector;
    endfunction

    function flow_t flipped(input flow_t flow, input bit [FREE_BITS-1:0] flips);
      flow_t moved;
      moved = flow;
      moved.src[31:0] ^= flips[31:0];
      moved.dst[31:0] ^= flips[63:32];
      return moved;
    endfunction

    function bit place_flow(ref flow_t flow, input solve_vector_t target, input int unsigned ways);
      solve_vector_t                 base;
      solve_vector_t                 need;
      solve_vector_t                 column   [FREE_BITS];
      bit            [FREE_BITS-1:0] flips    [FREE_BITS];
      bit            [FREE_BITS-1:0] used;
      bit            [FREE_BITS-1:0] solution;
      int                            pivot;
      int unsigned                   rows;
      rows = ways * BUCKET_W;
      base = bucket_vector(flow, ways);
      for (int unsigned index = 0; index < FREE_BITS; index++) begin
        column[index] = bucket_vector(flipped(flow, FREE_BITS'(1) << index), ways) ^ base;
        flips[index]  = FREE_BITS'(1) << index;
      end
      need = target ^ base;
      used = '0;
      solution = '0;
      for (int unsigned row = 0; row < rows; row++) begin
        pivot = -1;
        for (int unsigned index = 0; index < FREE_BITS; index++) begin
          if ((pivot < 0) && !used[index] && column[index][row]) begin
            pivot = int'(index);
          end
        end
        if (pivot < 0) begin
          continue;
        end
        used[pivot] = 1'b1;
        for (int unsigned index = 0; index < FREE_BITS; index++) begin
          if ((int'(index) != pivot) && column[index][row]) begin
            column[index] ^= column[pivot];
            flips[index] ^= flips[pivot];
          end
        end
        if (need[row]) begin
          need ^= column[pivot];
          solution ^= flips[pivot];
        end
      end
      if (bucket_vector(
              flipped(flow, solution), ways
          ) != (target & ((SOLVE_ROWS'(1) << rows) - 1))) begin
        return 1'b0;
      end
      flow = flipped(flow, solution);
      return 1'b1;
    endfunction

    function solve_vector_t random_buckets();
      solve_vector_t vector;
      for (int unsigned way = 0; way < WAYS; way++) begin
        vector[way*BUCKET_W+:BUCKET_W] = BUCKET_W'(below(BUCKETS));
      end
      return vector;
    endfunction

    function flow_t compression_flow(input int unsigned profile);
      flow_t flow;
      flow = random_flow(1'b0);
      flow.profile = profile;
      flow.kind = profiles[0][flow.profile].kind;
      flow.ipv6 = profiles[0][flow.profile].ipv6;
      if (!flow.ipv6) begin
        flow.src = 128'(flow.src[31:0]);
        flow.dst = 128'(flow.dst[31:0]);
        flow.flow_label = '0;
      end
      return flow;
    endfunction

    function void make_flows();
      flow_t         flow;
      int unsigned   target;
      solve_vector_t buckets;
      solve_vector_t spread_target;
      flows.delete();
      // the race flow takes a profile of its own with a short timeout
      flows.push_back(compression_flow(PROFILES - 1));
      // groups share their bucket in every way
      for (int unsigned group = 0; group < GROUPS; group++) begin
        buckets = random_buckets();
        for (int unsigned member = 0; member < GROUP_FLOWS; member++) begin
          do begin
            flow = compression_flow(below(PROFILES - 1));
          end while (!place_flow(
              flow, buckets, WAYS
          ));
          flow.hot = 1'b1;
          flows.push_back(flow);
        end
      end
      // spread flows share the bucket of way 0 and have a bucket of their own in every other way
      buckets = random_buckets();
      for (int unsigned member = 0; member < SPREAD_FLOWS; member++) begin
        spread_target = buckets;
        for (int unsigned way = 1; way < WAYS; way++) begin
          spread_target[way*BUCKET_W+:BUCKET_W] += BUCKET_W'(member);
        end
        do begin
          flow = compression_flow(below(PROFILES - 1));
        end while (!place_flow(
            flow, spread_target, WAYS
        ));
        flow.spread = 1'b1;
        flows.push_back(flow);
      end
      for (int unsigned loose = 0; loose < LOOSE_FLOWS; loose++) begin
        flows.push_back(compression_flow(below(PROFILES - 1)));
      end
      // decompression contexts, half of them in one bucket of way 0
      target = below(BUCKETS);
      for (int unsigned cid = 0; cid < CIDS; cid++) begin
        do begin
          flow = random_flow(1'b1);
          flow.profile = below(PROFILES - 1);
        end while ((cid < CIDS / 2) && (bucket_of(
            flow_key(flow, 1'b0), 0
        ) != target));
        flows.push_back(flow);
      end
    endfunction

    function void make_profiles();
      for (int unsigned profile = 0; profile < PROFILES; profile++) begin
        profiles[0][profile].kind = below(3);
        profiles[0][profile].ipv6 = chance(40);
        for (int unsigned bank = 0; bank < 2; bank++) begin
          profiles[bank][profile].kind = profiles[0][profile].kind;
          profiles[bank][profile].ipv6 = profiles[0][profile].ipv6;
          profiles[bank][profile].timeout = TIMEOUT_CHOICES[below(4)];
          profiles[bank][profile].max_header = chance(85) ? 255 : 24 + below(40);
          profiles[bank][profile].max_packet = chance(85) ?
              65_535 : (chance(20) ? 0 : 100 + below(400));
        end
      end
      // the race profile has a short timeout, a different one per bank, and no limits
      for (int unsigned bank = 0; bank < 2; bank++) begin
        profiles[bank][PROFILES-1].timeout = RACE_TIMEOUT + bank;
        profiles[bank][PROFILES-1].max_header = 255;
        profiles[bank][PROFILES-1].max_packet = 65_535;
      end
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned profile = 0; profile < PROFILES; profile++) begin
          table_raw[bank][profile] = profile_raw(profiles[bank][profile], 4);
          model.set_profile(bank, profile, profiles[bank][profile]);
        end
      end
    endfunction

    // pipeline slots from S12 to S19


    slot_t stage[S12:S19];


    function slot_t empty_slot();
      /* verilator no_inline_task */
      slot_t slot;
      slot.valid = 1'b0;
      slot.ctrl_s12 = '0;
      slot.ctrl_s15 = '0;
      slot.phv = '0;
      slot.maint = '0;
      slot.decomp_length = '0;
      slot.ir_fail = 1'b0;
      slot.request = empty_request();
      slot.flow = 32'hFFFF_FFFF;
      slot.serial = 0;
      slot.race_first = 1'b0;
      slot.aimed_element = 1'b0;
      slot.aimed_at_limit = 1'b0;
      slot.aimed_over_limit = 1'b0;
      return slot;
    endfunction

    int unsigned serial_count;

    function pkt_ctrl_t base_ctrl(input int unsigned carrier);
      pkt_ctrl_t ctrl;
      ctrl = '0;
      ctrl.valid = 1'b1;
      ctrl.port = chance(50);
      ctrl.tag = 6'(serial_count);
      ctrl.bank = chance(50);
      ctrl.user.carrier = 8'(carrier);
      ctrl.user.direction = chance(50);
      ctrl.maint_op = MAINT_NONE;
      // the parser hands no classification, so S12 carries noise there
      ctrl.mode = mode_e'(below(4));
      ctrl.profile = 3'(below(PROFILES));
      return ctrl;
    endfunction

    // a packet of a flow
    function slot_t packet_slot(input int unsigned index);
      slot_t               slot;
      flow_t               flow;
      int unsigned         type_code;
      int unsigned         ip_offset;
      int unsigned         ip_length;
      bit          [127:0] noise;

      flow = flows[index];
      slot = empty_slot();
      slot.valid = 1'b1;
      slot.flow = index;
      slot.ctrl_s12 = base_ctrl(flow.carrier);
      slot.ctrl_s15 = slot.ctrl_s12;
      slot.ctrl_s15.mode = flow.decomp ? MODE_DECOMPRESS : MODE_COMPRESS;
      slot.ctrl_s15.profile = 3'(flow.profile);
      slot.ctrl_s15.reason = REASON_NONE;

      ip_offset = below(3) * 4;
      ip_length = chance(90) ? 60 + below(1400) : 60 + below(65_000);
      slot.phv.ip_valid = 1'b1;
      slot.phv.ip.version6 = flow.ipv6;
      slot.phv.ip.protocol = 8'(flow.protocol);
      slot.phv.ip.length = 16'(ip_length);
      slot.phv.ip.flow_label = flow.flow_label;
      slot.phv.ip.src_addr = flow.src;
      slot.phv.ip.dst_addr = flow.dst;
      // bits above an ipv4 address are not part of the key
      if (!flow.ipv6) begin
        noise = random128();
        slot.phv.ip.src_addr[127:32] = noise[95:0];
        noise = random128();
        slot.phv.ip.dst_addr[127:32] = noise[95:0];
        slot.phv.ip.flow_label = chance(50) ? 20'(random32()) : '0;
      end
      slot.phv.udp_valid = (flow.kind != 0);
      slot.phv.udp.src_port = flow.src_port;
      slot.phv.udp.dst_port = flow.dst_port;
      slot.phv.rtp_valid = (flow.kind == 2);
      slot.phv.rtp.ssrc = flow.ssrc;
      slot.phv.ip_offset = hdr_offset_t'(ip_offset);
      slot.phv.header_length = hdr_offset_t
          '(ip_offset + header_bytes(flow.kind, flow.ipv6) + (chance(10) ? below(60) : 0));

      slot.request.bank = 32'(slot.ctrl_s15.bank);
      slot.request.port = 32'(slot.ctrl_s15.port);
      slot.request.profile = flow.profile;
      slot.request.packet_length = flow.ipv6 ? 40 + ip_length : ip_length;

      if (!flow.decomp) begin
        slot.request.op = REF_COMPRESS;
        slot.request.key = flow_key(flow, 1'b0);
        slot.request.header_length = 32'(slot.phv.header_length) - 32'(slot.phv.ip_offset);
        return slot;
      end

      // compressed header: one, cid, type, then the ir kind byte
      type_code = chance(35) ? 2 : below(2);
      slot.phv.comp_valid = 1'b1;
      slot.phv.comp = {random128(), random128()};
      slot.phv.comp[7:0] = {1'b1, 7'(flow.cid >> 8)};
      slot.phv.comp[15:8] = 8'(flow.cid);
      slot.phv.comp[23:16] = {2'(type_code), slot.phv.comp[21:16]};
      slot.phv.comp[31:24] = {2'(flow.kind), flow.ipv6, 5'd0};
      if (type_code == 2) begin
        slot.request.op = REF_DECOMP_IR;
        slot.request.key = flow_key(flow, 1'b1);
        slot.request.header_length = header_bytes(flow.kind, flow.ipv6);
        // flags and lengths come from noise bits already drawn, so the random stream is unchanged
        slot.decomp_length.checksum_present = (flow.kind != 0) && slot.phv.comp[200];
        set_field(slot.request.key, 0, 24, 1, 128'(slot.decomp_length.checksum_present));
        slot.ir_fail = chance(8);
        slot.request.ir_fail = slot.ir_fail;
      end else begin
        slot.request.op = REF_DECOMP_OTHER;
        slot.request.key = flow_key(flow, 1'b0);
        slot.phv.ip_valid = chance(50);
        slot.phv.udp_valid = 1'b0;
        slot.phv.rtp_valid = 1'b0;
        slot.decomp_length.carried = chance(60);
        slot.decomp_length.ip_length = 16'(chance(90) ? below(1500) : random32());
        slot.decomp_length.payload_length = frame_len_t'(chance(90) ? below(1400) : random32());
        slot.decomp_length.payload_length_checksum = slot.phv.comp[201] ?
            slot.decomp_length.payload_length - frame_len_t'(2) :
            frame_len_t'(slot.phv.comp[229:216]);
        // the unpack gives the payload without the checksum when the checksum runs past the end
        slot.decomp_length.checksum_past_end = slot.phv.comp[202] && slot.phv.comp[203];
        if (slot.decomp_length.checksum_past_end) begin
          slot.decomp_length.payload_length_checksum = slot.decomp_length.payload_length;
        end
        if (slot.decomp_length.checksum_past_end && slot.phv.comp[204]) begin
          aim_length(slot, flow, slot.phv.comp[205]);
        end
        slot.request.length_carried = slot.decomp_length.carried;
        slot.request.ip_length = 32'(slot.decomp_length.ip_length);
        slot.request.payload_length = 32'(slot.decomp_length.payload_length);
        slot.request.payload_length_checksum = 32'(slot.decomp_length.payload_length_checksum);
        slot.request.checksum_past_end = slot.decomp_length.checksum_past_end;
      end
      return slot;
    endfunction

    // A packet length exactly at the packet limit of the flow's profile, or one byte over it.
    // Without a length field the payload with and without the checksum are the same, so the
    // aim holds whatever checksum flag the context has.
    function void aim_length(ref slot_t slot, input flow_t flow, input bit over);
      profile_t    profile;
      int unsigned header_length;
      int unsigned target;

      profile = profiles[slot.ctrl_s15.bank][flow.profile];
      header_length = header_bytes(flow.kind, flow.ipv6);
      target = profile.max_packet + 32'(over);
      if (slot.decomp_length.carried) begin
        if (flow.ipv6 && (target >= 40) && (target - 40 <= 65_535)) begin
          slot.decomp_length.ip_length = 16'(target - 40);
        end else if (!flow.ipv6 && (target <= 65_535)) begin
          slot.decomp_length.ip_length = 16'(target);
        end else begin
          return;
        end
      end else if ((target >= header_length) && (target - header_length < (1 << FRAME_LEN_W))) begin
        slot.decomp_length.payload_length = frame_len_t'(target - header_length);
        slot.decomp_length.payload_length_checksum = slot.decomp_length.payload_length;
      end else begin
        return;
      end
      slot.aimed_at_limit   = !over;
      slot.aimed_over_limit = over;
    endfunction

    // packets the lookup must leave alone
    function slot_t bypass_slot();
      slot_t slot;
      slot = packet_slot(below(flows.size()));
      slot.request.op = REF_NONE;
      slot.ir_fail = 1'b0;
      case (below(
          4
      ))
        0: begin
          slot.ctrl_s15.mode   = MODE_PASS;
          slot.ctrl_s15.reason = REASON_PASS_CONFIG;
        end
        1: begin
          slot.ctrl_s15.drop   = 1'b1;
          slot.ctrl_s15.reason = chance(50) ? REASON_DROP_PARSE : REASON_DROP_TRUNC;
        end
        2: begin
          // decompression without a compressed header, or the unused type
          slot.ctrl_s15.mode = MODE_DECOMPRESS;
          if (chance(50)) begin
            slot.phv.comp_valid = 1'b0;
          end else begin
            slot.phv.comp_valid  = 1'b1;
            slot.phv.comp[23:22] = 2'd3;
          end
        end
        default: begin
          slot.ctrl_s15.mode = MODE_RESERVED;
        end
      endcase
      return slot;
    endfunction

    function slot_t maint_slot(input maint_op_e op, input key_t key, input int unsigned ctx_id);
      slot_t slot;
      slot = empty_slot();
      slot.valid = 1'b1;
      slot.ctrl_s12 = base_ctrl(0);
      slot.ctrl_s12.maint_op = op;
      slot.ctrl_s15 = slot.ctrl_s12;
      slot.maint.op = op;
      slot.maint.ctx_id = ctx_id_t'(ctx_id);
      slot.maint.key = key;
      slot.request.bank = 32'(slot.ctrl_s15.bank);
      slot.request.key = key;
      slot.request.ctx_id = ctx_id;
      case (op)
        MAINT_INSERT:     slot.request.op = REF_INSERT;
        MAINT_DELETE:     slot.request.op = REF_DELETE;
        MAINT_READOUT:    slot.request.op = REF_READOUT;
        MAINT_INVALIDATE: slot.request.op = REF_INVALIDATE;
        MAINT_FEEDBACK:   slot.request.op = REF_FEEDBACK;
        default:          slot.request.op = REF_NONE;
      endcase
      slot.request.expiry = key_expiry(key);
      return slot;
    endfunction

    // software key of an insert or delete, noise in fields outside the key
    function key_t control_key(input int unsigned index);
      key_t  key;
      flow_t flow;
      flow = flows[index];
      key  = flow_key(flow, 1'b1);
      if (chance(50)) begin
        set_field(key, 0, 0, 16, 128'(random32()));
        set_field(key, 0, 31, 1, 128'(random32()));
        set_field(key, EXPIRY_WORD, 0, 32, 128'(random32()));
      end
      if (flow.decomp && (flow.kind != 0) && flow.cid[0]) begin
        set_field(key, 0, 24, 1, 128'(1));
      end
      if (!flow.decomp && (flow.kind == 0) && chance(50)) begin
        set_field(key, 2, 0, 32, 128'(random32()));
      end
      if (chance(30)) begin
        set_field(key, 14, 0, 32, 128'(random32()));
      end
      return key;
    endfunction

    function int unsigned random_ctx_id();
      int unsigned entry_index;
      if (chance(30)) begin
        entry_index = below(STASH_DEPTH + 1);
        if (chance(10)) begin
          entry_index |= 32'h100;
        end
        return 32'h4000 | entry_index;
      end
      return chance(95) ? below(TABLE_LOCATIONS) : below(1 << 14);
    endfunction

    // A feedback element addressed to a context ID. Kind, mode and the reserved bits are
    // random, reserved codes included, because the lookup reads only the CID and cid_high.
    function slot_t element_slot(input int unsigned ctx_id, input bit cid_high);
      fb_element_t element;
      key_t        key;
      element          = fb_element_t'({random32(), random32()});
      element.cid_high = cid_high;
      element.cid      = ctx_id_t'(ctx_id);
      key              = '0;
      key[FB_W-1:0]    = element;
      return maint_slot(MAINT_FEEDBACK, key, ctx_id);
    endfunction

    // a location the model holds a valid entry in, stash only if asked, or none
    function int unsigned held_location(input bit stash_only);
      int unsigned held[$];
      foreach (model.entries[location]) begin
        if (key_valid(model.entries[location]) && (!stash_only || (location >= STASH_BASE))) begin
          held.push_back(location);
        end
      end
      if (held.size() == 0) begin
        return NO_LOCATION;
      end
      return held[below(held.size())];
    endfunction

    // the location a key holds now, or the free location it would take
    function int unsigned key_location(input key_t key);
      int unsigned locations[$];
      int unsigned free_location;
      key_t        word;
      free_location = NO_LOCATION;
      model.candidates(key, locations);
      foreach (locations[index]) begin
        word = model.entry(locations[index]);
        if (key_valid(word) && same_key(word, key)) begin
          return locations[index];
        end
        if ((free_location == NO_LOCATION) && !key_valid(word)) begin
          free_location = locations[index];
        end
      end
      return free_location;
    endfunction

    function void plan_gap(input int unsigned slots);
      for (int unsigned gap = 0; gap < slots; gap++) begin
        planned.push_back(empty_slot());
      end
    endfunction

    // elements alone, and one to three slots behind a write of their location
    function void plan_feedback(input int unsigned index);
      int unsigned location;
      key_t        key;
      case (below(
          6
      ))
        0: begin
          planned.push_back(element_slot(random_ctx_id(), chance(10)));
        end
        1, 2: begin
          location = held_location(chance(40));
          if (location == NO_LOCATION) begin
            planned.push_back(element_slot(random_ctx_id(), 1'b0));
          end else begin
            planned.push_back(element_slot(ctx_id_of(location), chance(10)));
          end
        end
        3: begin
          // packets and an element of one context on adjacent slots
          key = flow_key(flows[index], 1'b0);
          location = key_location(key);
          planned.push_back(packet_slot(index));
          if (location != NO_LOCATION) begin
            planned.push_back(element_slot(ctx_id_of(location), 1'b0));
          end
          planned.push_back(packet_slot(index));
        end
        default: begin
          key = control_key(index);
          location = key_location(flow_key(flows[index], 1'b0));
          planned.push_back(maint_slot(chance(50) ? MAINT_DELETE : MAINT_INSERT, key, 0));
          planned[$].flow = index;
          plan_gap(below(3));
          if (location != NO_LOCATION) begin
            planned.push_back(element_slot(ctx_id_of(location), 1'b0));
          end
        end
      endcase
    endfunction

    // stimulus
    slot_t       planned            [$];
    int unsigned enabled_after_init;
    int unsigned race_phase;
    int unsigned race_wait;
    int unsigned race_location;
    int unsigned race_expiry;
    int unsigned race_target;
    int unsigned race_gap;
    int          race_offset;
    bit          flow_active        [$];

    // flows go quiet and come back, so their entries time out and are learned again
    function void toggle_flows();
      int unsigned index;
      if ((enabled_after_init % TOGGLE_PERIOD) == 0) begin
        index = 1 + below(flows.size() - 1);
        flow_active[index] = !flow_active[index];
      end
    endfunction

    function int unsigned random_flow_index();
      int unsigned index;
      for (int attempt = 0; attempt < 8; attempt++) begin
        index = 1 + below(flows.size() - 1);
        if (flow_active[index]) begin
          return index;
        end
      end
      return index;
    endfunction

    function void plan_traffic();
      int unsigned index;
      int unsigned choice;
      key_t        key;
      choice = below(100);
      index  = random_flow_index();
      if (chance(FEEDBACK_PERCENT)) begin
        plan_feedback(index);
        return;
      end
      if (choice < 62) begin
        planned.push_back(packet_slot(index));
      end else if (choice < 70) begin
        planned.push_back(bypass_slot());
      end else if (choice < 78) begin
        planned.push_back(empty_slot());
      end else if (choice < 84) begin
        // packet, control operation and packet of one key in adjacent slots
        key = control_key(index);
        planned.push_back(packet_slot(index));
        planned.push_back(maint_slot(chance(50) ? MAINT_DELETE : MAINT_INSERT, key, 0));
        planned[$].flow = index;
        planned.push_back(packet_slot(index));
        if (chance(50)) begin
          planned.push_back(packet_slot(index));
        end
      end else if (choice < 90) begin
        key = chance(80) ? control_key(index) : key_t'(random128());
        planned.push_back(maint_slot(chance(50) ? MAINT_DELETE : MAINT_INSERT, key, 0));
      end else if (choice < 96) begin
        // a quiet flow's entry has often timed out, so the insert takes it over
        index = 1 + below(flows.size() - 1);
        if (!flow_active[index]) begin
          planned.push_back(maint_slot(MAINT_INSERT, control_key(index), 0));
        end else begin
          planned.push_back(empty_slot());
        end
      end else if (choice < 98) begin
        planned.push_back(maint_slot(MAINT_READOUT, '0, random_ctx_id()));
      end else begin
        // the same new key learned by adjacent packets
        planned.push_back(packet_slot(index));
        planned.push_back(packet_slot(index));
      end
    endfunction

    // A packet of the race flow is placed so that its decision meets the visit
    // that times its entry out, followed by a second packet a few cycles behind.
    int unsigned race_trials[4][4];
    int unsigned race_timed_out;
    int unsigned race_hit;
    // An element is aimed at an entry whose timing-out visit falls in its decision cycle or
    // one or two cycles before it, while the sweep's invalidate is still on its way.
    int unsigned aim_trials[AIM_OFFSETS];
    int unsigned aim_timed_out;
    int unsigned aim_applied;

    function bit aimed_element(output slot_t slot);
      int unsigned s19_cycle;
      int unsigned pointer;
      int unsigned epoch;
      int unsigned offset;
      int unsigned position;
      int unsigned location;
      key_t        word;
      s19_cycle = enabled_after_init + 1 + LOOKUP_STAGES;
      pointer = s19_cycle % TABLE_LOCATIONS;
      epoch = (epoch_offset + s19_cycle / TABLE_LOCATIONS) % EPOCH_MOD;
      offset = below(AIM_OFFSETS);
      if (!chance(AIM_PERCENT) || (pointer < offset)) begin
        return 1'b0;
      end
      position = pointer - offset;
      location = position;
      if (((position % STASH_STRIDE) == 0) && (position / STASH_STRIDE < STASH_DEPTH) &&
          chance(50)) begin
        location = STASH_BASE + position / STASH_STRIDE;
      end
      word = model.entry(location);
      if (!key_valid(word) || (key_expiry(word) != epoch)) begin
        return 1'b0;
      end
      slot = element_slot(ctx_id_of(location), 1'b0);
      slot.aimed_element = 1'b1;
      aim_trials[offset]++;
      return 1'b1;
    endfunction

    // pass since the clear in which the epoch reaches an expiry, the nearest
    // one, or zero when that pass is behind
    function int unsigned visit_pass(input int unsigned expiry);
      int unsigned passes;
      int unsigned ahead;
      passes = enabled_after_init / TABLE_LOCATIONS;
      ahead  = (expiry + EPOCH_MOD - (epoch_offset + passes) % EPOCH_MOD) % EPOCH_MOD;
      return (ahead < MSB_EPOCH) ? passes + ahead : 0;
    endfunction

    function bit race_slot(output slot_t slot);
      int unsigned s19_cycle;
      int unsigned visit_cycle;
      key_t        word;
      // the slot chosen now is at S12 in the next enabled cycle
      s19_cycle = enabled_after_init + 1 + LOOKUP_STAGES;
      case (race_phase)
        0: begin
          slot = packet_slot(RACE_FLOW);
          race_phase = 1;
          race_wait = LOOKUP_STAGES + 2;
          return 1'b1;
        end
        1: begin
          if (race_wait > 0) begin
            race_wait--;
            return 1'b0;
          end
          race_location = 32'hFFFF_FFFF;
          for (
              int unsigned location = 0; location < TABLE_LOCATIONS + STASH_DEPTH; location++
          ) begin
            word = model.entry(location);
            if (key_valid(word) && same_key(word, flow_key(flows[RACE_FLOW], 1'b0))) begin
              race_location = location;
              race_expiry   = key_expiry(word);
            end
          end
          if (race_location == 32'hFFFF_FFFF) begin
            race_phase = 0;
            return 1'b0;
          end
          race_offset = int'(below(4)) - 1;
          race_gap = 1 + below(3);
          visit_cycle = visit_pass(race_expiry) * TABLE_LOCATIONS + position_of(race_location);
          race_target = unsigned'(int'(visit_cycle) + race_offset);
          if (race_target <= s19_cycle + 1) begin
            race_phase = 0;
            return 1'b0;
          end
          race_phase = 2;
          return 1'b0;
        end
        2: begin
          if (s19_cycle > race_target) begin
            race_phase = 1;
            return 1'b0;
          end
          if (s19_cycle == race_target) begin
            slot = packet_slot(RACE_FLOW);
            slot.race_first = 1'b1;
            race_phase = 3;
            race_wait = race_gap - 1;
            race_trials[race_offset+1][race_gap] += 1;
            return 1'b1;
          end
          return 1'b0;
        end
        3: begin
          if (race_wait > 0) begin
            race_wait--;
            return 1'b0;
          end
          slot = packet_slot(RACE_FLOW);
          race_phase = 4;
          race_wait = 24;
          return 1'b1;
        end
        default: begin
          if (race_wait > 0) begin
            race_wait--;
            return 1'b0;
          end
          race_phase = 1;
          return 1'b0;
        end
      endcase
    endfunction

    // checks
    int unsigned error_count;
    int unsigned enabled_count;
    int unsigned cycle_count;
    int unsigned decisions;
    int unsigned count_hit;
    int unsigned count_learn;
    int unsigned count_no_room;
    int unsigned count_insert_no_room;
    int unsigned count_stale;
    int unsigned count_reused;
    int unsigned count_stash_learn;
    int unsigned count_stash_reused;
    int unsigned count_ahead;
    int unsigned count_delete;
    int unsigned count_insert;
    int unsigned count_readout;
    int unsigned count_readout_error;
    int unsigned count_timeout;
    int unsigned count_counted;
    int unsigned count_counted_queue_full;
    int unsigned count_queue_refused;
    int unsigned count_invalidate_missed;
    int unsigned count_takeover;
    int unsigned count_insert_takeover;
    int unsigned count_learn_after_invalidate;
    int unsigned count_insert_present;
    int unsigned count_result_empty;
    int unsigned count_result_in_stall;
    int unsigned count_stash_invalidate;
    int unsigned count_drop_length;
    int unsigned count_drop_no_ctx;
    int unsigned count_drop_format;
    int unsigned count_format_over_length;
    int unsigned count_past_end_flag_clear;
    int unsigned count_at_limit;
    int unsigned count_over_limit;
    int unsigned count_drop_crc;
    int unsigned count_ir_rewrite;
    int unsigned count_bypass;
    int unsigned count_adjacent_control;
    int unsigned count_resets;
    int unsigned count_bucket_checks;
    int unsigned count_wrapped_expiry;
    int unsigned count_fb_applied;
    int unsigned count_fb_stash_applied;
    int unsigned count_fb_empty;
    int unsigned count_fb_stale;
    int unsigned count_fb_decomp;
    int unsigned count_fb_stash_decomp;
    int unsigned count_fb_cid_high;
    int unsigned count_fb_past_stash;
    int unsigned count_fb_after_packet;
    int unsigned count_fb_after_insert[WRITE_HISTORY];
    int unsigned count_fb_after_delete[WRITE_HISTORY];
    bit          spread_learned[int unsigned];
    int unsigned timeouts_by_bucket[int unsigned][int unsigned];

    function void report_error(input string message);
      error_count++;
      if (error_count <= MAX_ERRORS) begin
        $display("ERROR cycle %0d: %s", cycle_count, message);
      end
    endfunction

    // key word of the ram as software would read it
    function key_t ram_word_key(input lookup_word_t word);
      /* verilator no_inline_task */
      key_t key;
      key = '0;
      set_field(key, EXPIRY_WORD, 0, 24, 128'(word.expiry));
      set_field(key, 0, 16, 3, 128'(word.profile));
      set_field(key, 0, 19, 2, 128'(word.mode));
      set_field(key, 0, 21, 2, 128'(word.kind));
      set_field(key, 0, 23, 1, 128'(word.ipv6));
      set_field(key, 0, 24, 1, 128'(word.checksum_present));
      set_field(key, 0, 31, 1, 128'(word.valid));
      set_field(key, 1, 0, 8, 128'(word.carrier));
      set_field(key, 1, 8, 8, 128'(word.protocol));
      set_field(key, 1, 16, 15, 128'(word.cid));
      set_field(key, 2, 0, 16, 128'(word.src_port));
      set_field(key, 2, 16, 16, 128'(word.dst_port));
      set_field(key, 3, 0, 32, 128'(word.ssrc));
      for (int unsigned index = 0; index < 4; index++) begin
        set_field(key, 4 + index, 0, 32, 128'(word.src_addr[(3-index)*32+:32]));
        set_field(key, 8 + index, 0, 32, 128'(word.dst_addr[(3-index)*32+:32]));
      end
      set_field(key, 12, 0, 20, 128'(word.flow_label));
      return key;
    endfunction

    // writes of the last decisions, newest first, for elements behind them
    typedef struct {
      bit          valid;
      int unsigned location;
      ref_op_e     op;
    } written_t;

    written_t write_history[WRITE_HISTORY];

    function void note_write(input ref_op_e op, input ref_outcome_t outcome);
      for (int index = WRITE_HISTORY - 1; index > 0; index--) begin
        write_history[index] = write_history[index-1];
      end
      write_history[0].valid    = outcome.write;
      write_history[0].location = outcome.write_location;
      write_history[0].op       = op;
    endfunction

    // coverage of an element's decision
    function void note_element(input slot_t slot, input ref_outcome_t outcome);
      bit held;
      held = !outcome.readout_error && key_valid(outcome.key);
      count_fb_applied += outcome.ctx_valid;
      count_fb_stash_applied += outcome.ctx_valid && (outcome.target_location >= STASH_BASE);
      count_fb_empty += outcome.feedback_no_ctx && !outcome.readout_error && !held;
      count_fb_stale += outcome.feedback_no_ctx && held;
      count_fb_decomp += outcome.feedback_not_comp;
      count_fb_stash_decomp += outcome.feedback_not_comp && (outcome.target_location >= STASH_BASE);
      count_fb_cid_high += slot.request.key[ELEMENT_CID_HIGH_BIT];
      count_fb_past_stash += ((slot.request.ctx_id & 32'h4000) != 0) &&
          ((slot.request.ctx_id & 32'h3FFF) >= STASH_DEPTH);
      if (outcome.target_location != NO_LOCATION) begin
        for (int unsigned distance = 0; distance < WRITE_HISTORY; distance++) begin
          if (write_history[distance].valid &&
              (write_history[distance].location == outcome.target_location)) begin
            case (write_history[distance].op)
              REF_INSERT: count_fb_after_insert[distance]++;
              REF_DELETE: count_fb_after_delete[distance]++;
              REF_COMPRESS, REF_DECOMP_IR, REF_DECOMP_OTHER: count_fb_after_packet++;
              default: begin
              end
            endcase
            break;
          end
        end
      end
      if (slot.aimed_element) begin
        aim_timed_out += outcome.feedback_no_ctx && held;
        aim_applied += outcome.ctx_valid;
      end
    endfunction

    // ignore count of an element, in the cycle after its decision whatever the enable
    global_count_mask_t fb_count_expected;

    function void check_fb_count();
      if (sample.fb_count != fb_count_expected) begin
        report_error($sformatf(
                     "feedback count %b, expected %b", sample.fb_count, fb_count_expected));
      end
      fb_count_expected = '0;
    endfunction

    // expected results of the decision one enabled cycle back
    ref_outcome_t         previous_outcome;
    bit                   previous_valid;
    bit                   previous_port;



    expected_invalidate_t table_visit       [2];
    expected_invalidate_t stash_visit       [2];
    bit                   table_counted     [TIMEOUT_EVENT_DELAY];
    bit                   stash_counted     [TIMEOUT_EVENT_DELAY];
    expected_invalidate_t pending;
    expected_invalidate_t table_request;
    int unsigned          sent_invalidates  [$];
    int unsigned          last_decided_flow;

    function void check_decision(input slot_t slot, input int unsigned pointer,
                                 input int unsigned epoch);
      ref_outcome_t   outcome;
      pkt_ctrl_t      expected_ctrl;
      lookup_result_t result;
      string          where;

      result = sample.result;
      where = $sformatf(
          "slot %0d op %s flow %0d pointer %0d epoch %0d",
          slot.serial,
          slot.request.op.name(),
          slot.flow,
          pointer,
          epoch
      );

      expected_ctrl = slot.ctrl_s15;
      if (!slot.valid) begin
        expected_ctrl = '0;
      end
      outcome = model.decide(slot.request, pointer, epoch);
      if (slot.request.op == REF_FEEDBACK) begin
        fb_count_expected[GCNT_FB_IGNORE_NO_CTX]   = outcome.feedback_no_ctx;
        fb_count_expected[GCNT_FB_IGNORE_NOT_COMP] = outcome.feedback_not_comp;
        note_element(slot, outcome);
      end
      note_write(slot.request.op, outcome);
      previous_outcome = outcome;
      previous_valid = (slot.request.op != REF_NONE);
      previous_port = slot.ctrl_s15.port;

      if (slot.request.op == REF_NONE) begin
        if (sample.ctrl != expected_ctrl) begin
          report_error($sformatf("%s: untouched control changed", where));
        end
        if (result.valid || result.ctx_valid || result.hit || result.learned) begin
          report_error($sformatf("%s: result for an operation that does not look up", where));
        end
        count_bypass += slot.valid;
        return;
      end
      decisions++;

      // packet control
      if ((slot.request.op == REF_COMPRESS) || (slot.request.op == REF_DECOMP_IR) ||
          (slot.request.op == REF_DECOMP_OTHER)) begin
        expected_ctrl.ctx_valid = outcome.ctx_valid;
        expected_ctrl.ctx_id = outcome.ctx_valid ? ctx_id_t'(outcome.ctx_id) : '0;
        if (outcome.drop) begin
          expected_ctrl.drop   = 1'b1;
          expected_ctrl.reason = outcome.reason;
        end else if (outcome.pass_no_room) begin
          expected_ctrl.mode   = MODE_PASS;
          expected_ctrl.reason = REASON_PASS_NO_ROOM;
        end
      end
      if (sample.ctrl != expected_ctrl) begin
        report_error($sformatf(
                     "%s: control drop %0d reason %s mode %s ctx %0d/%h, expected %0d %s %s %0d/%h",
                     where,
                     sample.ctrl.drop,
                     sample.ctrl.reason.name(),
                     sample.ctrl.mode.name(),
                     sample.ctrl.ctx_valid,
                     sample.ctrl.ctx_id,
                     expected_ctrl.drop,
                     expected_ctrl.reason.name(),
                     expected_ctrl.mode.name(),
                     expected_ctrl.ctx_valid,
                     expected_ctrl.ctx_id
                     ));
      end

      // result
      if (!result.valid || (result.hit != outcome.hit) || (result.learned != outcome.learned) ||
          (result.no_room != outcome.no_room) || (result.timed_out != outcome.stale) ||
          (result.ctx_valid != outcome.ctx_valid)) begin
        report_error($sformatf(
                     "%s: hit %0d learned %0d no_room %0d timed_out %0d ctx_valid %0d, expected %0d %0d %0d %0d %0d",
                     where,
                     result.hit,
                     result.learned,
                     result.no_room,
                     result.timed_out,
                     result.ctx_valid,
                     outcome.hit,
                     outcome.learned,
                     outcome.no_room,
                     outcome.stale,
                     outcome.ctx_valid
                     ));
      end
      if ((outcome.ctx_valid || (slot.request.op == REF_DELETE && outcome.hit) ||
           (slot.request.op == REF_INVALIDATE) ||
           (((slot.request.op == REF_READOUT) || (slot.request.op == REF_FEEDBACK)) &&
            !outcome.readout_error)) &&
          (32'(result.ctx_id) != outcome.ctx_id)) begin
        report_error($sformatf("%s: ctx_id %h, expected %h", where, result.ctx_id, outcome.ctx_id));
      end
      if (result.readout_error != outcome.readout_error) begin
        report_error($sformatf("%s: readout error %0d", where, result.readout_error));
      end
      if ((outcome.ctx_valid || (slot.request.op == REF_READOUT) ||
           (slot.request.op == REF_FEEDBACK)) && (key_t'(result.key) != outcome.key)) begin
        report_error($sformatf("%s: key word %h, expected %h", where, result.key, outcome.key));
      end

      // coverage
      count_hit += outcome.hit && (slot.request.op != REF_INVALIDATE);
      count_learn += outcome.learned;
      count_no_room += outcome.pass_no_room;
      count_insert_no_room += outcome.no_room && (slot.request.op == REF_INSERT);
      count_stale += outcome.stale;
      count_reused += outcome.learned && outcome.reused_location;
      count_stash_learn += outcome.learned && (outcome.write_location >= STASH_BASE);
      count_stash_reused += outcome.learned && outcome.reused_location &&
          (outcome.write_location >= STASH_BASE);
      count_takeover += outcome.reused_location;
      count_insert_takeover += outcome.reused_location && (slot.request.op == REF_INSERT);
      count_learn_after_invalidate += outcome.learned && outcome.after_invalidate;
      count_insert_present += outcome.present && (slot.request.op == REF_INSERT);
      count_result_empty += !outcome.placed &&
          ((slot.request.op == REF_INSERT) || (slot.request.op == REF_DELETE));
      count_ahead += outcome.ahead_location;
      count_delete += (slot.request.op == REF_DELETE) && outcome.hit;
      count_insert += (slot.request.op == REF_INSERT) && outcome.write;
      count_readout += (slot.request.op == REF_READOUT);
      count_readout_error += outcome.readout_error && (slot.request.op == REF_READOUT);
      count_drop_length += outcome.drop && (outcome.reason == REASON_DROP_LENGTH);
      count_drop_no_ctx += outcome.drop && (outcome.reason == REASON_DROP_NO_CTX);
      count_drop_format += outcome.drop && (outcome.reason == REASON_DROP_FORMAT);
      count_format_over_length += outcome.drop && (outcome.reason == REASON_DROP_FORMAT) &&
          outcome.length_fail;
      count_past_end_flag_clear += (slot.request.op == REF_DECOMP_OTHER) && outcome.hit &&
          slot.request.checksum_past_end && !outcome.key_checksum;
      count_at_limit += slot.aimed_at_limit && outcome.hit && !outcome.length_fail;
      count_over_limit += slot.aimed_over_limit && outcome.hit && outcome.length_fail;
      count_drop_crc += outcome.drop && (outcome.reason == REASON_DROP_CRC);
      count_ir_rewrite += (slot.request.op == REF_DECOMP_IR) && outcome.hit && outcome.write;
      if (((slot.request.op == REF_DELETE) || (slot.request.op == REF_INSERT)) &&
          (slot.flow < flows.size()) &&
          ((stage[S19-1].flow == slot.flow) || (last_decided_flow == slot.flow))) begin
        count_adjacent_control++;
      end
      last_decided_flow = slot.flow;
      if (slot.request.op == REF_INVALIDATE) begin
        if (outcome.invalidate_cleared) begin
          count_timeout++;
          count_stash_invalidate += (slot.request.ctx_id >= 32'h4000);
        end else begin
          count_invalidate_missed++;
        end
      end
      // a touch whose expiry lies past the epoch wrap
      if (outcome.write && key_valid(
              outcome.write_word
          ) && (key_expiry(
              outcome.write_word
          ) < epoch)) begin
        count_wrapped_expiry++;
      end
      if ((slot.flow < flows.size()) && flows[slot.flow].spread && outcome.learned &&
          (outcome.write_location >= BUCKETS) && (outcome.write_location < STASH_BASE)) begin
        spread_learned[outcome.write_location] = 1'b1;
      end
      if (slot.race_first) begin
        race_timed_out += outcome.stale || outcome.learned;
        race_hit += outcome.hit;
      end
    endfunction

    // timeouts seen per bucket, for the two-profile case
    function void note_timeout(input int unsigned location, input key_t word);
      int unsigned bucket;
      if (location < STASH_BASE) begin
        bucket = location % BUCKETS;
        timeouts_by_bucket[bucket][profiles[0][key_profile(word)].timeout] = 1;
      end
    endfunction

    // writes issued one enabled cycle after their decision
    function void check_writes();
      lookup_write_t write;
      bit            table_write;
      int unsigned   location;
      write = sample.write;
      if (sample.clear_valid) begin
        if (write.valid) begin
          report_error("decided write during the clear pass");
        end
        return;
      end
      table_write = previous_valid && previous_outcome.write &&
          (previous_outcome.write_location < STASH_BASE);
      if (write.valid != (previous_valid && previous_outcome.write)) begin
        report_error(
            $sformatf(
            "write valid %0d, expected %0d", write.valid, previous_valid && previous_outcome.write
            ));
        return;
      end
      if (!write.valid) begin
        if (sample.ram_wr_en != '0) begin
          report_error("key-table write with no decision");
        end
        if (sample.copy_wr_en) begin
          report_error("sweep copy write with no decision");
        end
        return;
      end
      location = write.location.stash ? STASH_BASE + 32'(write.location.index) :
          32'(write.location.way) * BUCKETS + 32'(write.location.bucket);
      if (location != previous_outcome.write_location) begin
        report_error(
            $sformatf(
            "write to location %0d, expected %0d", location, previous_outcome.write_location));
      end
      if (ram_word_key(write.word) != previous_outcome.write_word) begin
        report_error(
            $sformatf(
            "write word %h, expected %h", ram_word_key(write.word), previous_outcome.write_word));
      end
      if (table_write) begin
        if ((sample.ram_wr_en != (WAYS'(1) << (location / BUCKETS))) ||
            (32'(sample.ram_wr_addr) != location % BUCKETS) ||
            (ram_word_key(
                sample.ram_wr_data
            ) != previous_outcome.write_word)) begin
          report_error("key-table ram port differs from the decided write");
        end
        if (!sample.copy_wr_en || (32'(sample.copy_wr_addr) != location) ||
            (sample.copy_wr_data != {key_valid(
                previous_outcome.write_word
            ), EPOCH_W'(key_expiry(
                previous_outcome.write_word
            ))})) begin
          report_error("sweep copy write differs from the decided write");
        end
      end else if ((sample.ram_wr_en != '0) || sample.copy_wr_en) begin
        report_error("stash write reached the key table");
      end
    endfunction

    // timeouts are counted three enabled cycles after their visit, whatever the queue holds
    function void check_events();
      bit learn;
      bit no_room;
      learn   = previous_valid && previous_outcome.learn_event;
      no_room = previous_valid && previous_outcome.no_room_event;
      if ((sample.learn_valid != learn) || (learn && (sample.learn_port != previous_port)) ||
          (sample.no_room_valid != no_room) ||
          (sample.table_timeout_valid != table_counted[TIMEOUT_EVENT_DELAY-1]) ||
          (sample.stash_timeout_valid != stash_counted[TIMEOUT_EVENT_DELAY-1])) begin
        report_error($sformatf(
                     "events learn %0d no_room %0d timeout %0d %0d, expected %0d %0d %0d %0d",
                     sample.learn_valid,
                     sample.no_room_valid,
                     sample.table_timeout_valid,
                     sample.stash_timeout_valid,
                     learn,
                     no_room,
                     table_counted[TIMEOUT_EVENT_DELAY-1],
                     stash_counted[TIMEOUT_EVENT_DELAY-1]
                     ));
      end
      count_counted += 32'(sample.table_timeout_valid) + 32'(sample.stash_timeout_valid);
      count_counted_queue_full += 32'(sample.init_done && !sample.invalidate_ready &&
                                      (sample.table_timeout_valid || sample.stash_timeout_valid));
      count_queue_refused += 32'(sample.init_done && !sample.invalidate_ready &&
                                 sample.invalidate_valid);
    endfunction

    // outcome of a control insert or delete, in the cycle after its decision whatever the enable
    bit           result_due;
    ref_outcome_t result_expected;

    function void check_maint_result();
      maint_result_t seen;
      seen = sample.maint_result;
      if (seen.valid != result_due) begin
        report_error($sformatf("control result valid %0d, expected %0d", seen.valid, result_due));
      end else if (result_due && ((seen.placed != result_expected.placed) ||
                                  (seen.present != result_expected.present) ||
                                  (32'(seen.ctx_id) != result_expected.result_ctx_id))) begin
        report_error($sformatf(
                     "control result placed %0d present %0d ctx %h, expected %0d %0d %h",
                     seen.placed,
                     seen.present,
                     seen.ctx_id,
                     result_expected.placed,
                     result_expected.present,
                     result_expected.result_ctx_id
                     ));
      end
      count_result_in_stall += result_due && !sample.pipe_en;
      result_due = 1'b0;
    endfunction

    // an invalidate is offered once, and offered again only after its decision
    function bit invalidate_sent(input int unsigned ctx_id);
      foreach (sent_invalidates[index]) begin
        if (sent_invalidates[index] == ctx_id) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // a table visit's request is registered and offered in the next enabled cycle only
    function void check_invalidate();
      expected_invalidate_t offered;
      expected_invalidate_t table_offer;
      bit                   pending_leaving;
      table_offer   = table_request;
      table_request = table_visit[1];
      if (table_request.valid && invalidate_sent(table_request.ctx_id)) begin
        table_request.valid = 1'b0;
      end
      offered = table_offer.valid ? table_offer : pending;
      if (sample.invalidate_valid != offered.valid) begin
        report_error($sformatf(
                     "invalidate offered %0d, expected %0d (ctx %h)",
                     sample.invalidate_valid,
                     offered.valid,
                     offered.ctx_id
                     ));
      end else if (offered.valid &&
                   ((sample.invalidate.op != MAINT_INVALIDATE) ||
                    (32'(sample.invalidate.ctx_id) != offered.ctx_id) ||
                    (key_expiry(
              sample.invalidate.key
          ) != offered.expiry) || !key_valid(
              sample.invalidate.key
          ))) begin
        report_error($sformatf(
                     "invalidate ctx %h expiry %0d, expected ctx %h expiry %0d",
                     sample.invalidate.ctx_id,
                     key_expiry(
                         sample.invalidate.key
                     ),
                     offered.ctx_id,
                     offered.expiry
                     ));
      end
      // a visit that meets its own pending request leaving does not hold it again
      pending_leaving = !table_offer.valid && pending.valid && sample.invalidate_ready;
      if (stash_visit[1].valid && !invalidate_sent(stash_visit[1].ctx_id) &&
          !(pending_leaving && (pending.ctx_id == stash_visit[1].ctx_id))) begin
        pending = stash_visit[1];
      end else if (pending_leaving) begin
        pending.valid = 1'b0;
      end
      if (offered.valid && sample.invalidate_ready) begin
        sent_invalidates.push_back(offered.ctx_id);
      end
      if (stage[S19].request.op == REF_INVALIDATE) begin
        foreach (sent_invalidates[index]) begin
          if (sent_invalidates[index] == stage[S19].request.ctx_id) begin
            sent_invalidates.delete(index);
            break;
          end
        end
      end
    endfunction

    function void expect_visits(input int unsigned pointer, input int unsigned epoch);
      int unsigned expiry;
      key_t        word;
      bit          counted;
      table_visit[1] = table_visit[0];
      stash_visit[1] = stash_visit[0];
      table_visit[0] = '{default: 0};
      stash_visit[0] = '{default: 0};
      for (int index = TIMEOUT_EVENT_DELAY - 1; index > 0; index--) begin
        table_counted[index] = table_counted[index-1];
        stash_counted[index] = stash_counted[index-1];
      end
      table_counted[0] = 1'b0;
      stash_counted[0] = 1'b0;
      if (!sample.init_done) begin
        return;
      end
      if (model.visit(pointer, epoch, expiry, counted)) begin
        table_counted[0] = counted;
        table_visit[0] = '{valid: 1, ctx_id: pointer, expiry: expiry};
        word = model.entry(pointer);
        note_timeout(pointer, word);
      end
      if ((pointer % STASH_STRIDE) == 0) begin
        if (model.visit(STASH_BASE + pointer / STASH_STRIDE, epoch, expiry, counted)) begin
          stash_counted[0] = counted;
          stash_visit[0] = '{
              valid: 1,
              ctx_id: 32'h4000 | (pointer / STASH_STRIDE),
              expiry: expiry
          };
        end
      end
    endfunction

    function bit race_near();
      int unsigned s19_cycle;
      s19_cycle = enabled_after_init + 1 + LOOKUP_STAGES;
      return (race_phase == 3) || ((race_phase == 2) && (race_target <= s19_cycle + 3));
    endfunction

    // slot choice: sweep invalidates in every fourth cycle, otherwise the plan
    slot_t next_slot;


    function slot_t choose_slot();
      slot_t slot;
      if (!sample.init_done) begin
        return empty_slot();
      end
      if (sample.maint_ready) begin
        slot = maint_slot(MAINT_INVALIDATE, sample.queued.key, 32'(sample.queued.ctx_id));
        return slot;
      end
      if (race_slot(slot)) begin
        return slot;
      end
      if (aimed_element(slot)) begin
        return slot;
      end
      if (planned.size() == 0) begin
        plan_traffic();
      end
      return planned.pop_front();
    endfunction

    // enable pattern: bursts of stalls
    function logic next_enable();
      if (!sample.rst_n) begin
        return chance(70);
      end
      return chance(enable_percent);
    endfunction

    function bit crc_known_values();
      /* verilator no_inline_task */
      byte unsigned                     message[$];
      bit                               ok;
      int                               file;
      int unsigned                      way;
      bit           [IMAGE_BYTES*8-1:0] image;
      bit           [             31:0] crc;
      int unsigned                      vectors[4];
      string                            line;
      ok = 1'b1;
      for (int unsigned index = 0; index < 9; index++) begin
        message.push_back(byte'(32'h31 + index));
      end
      ok &= (zlib_crc32(message) == CRC_CHECK[0]);
      ok &= (reflected_crc32(WAY_POLYNOMIAL[1], message) == CRC_CHECK[1]);

      // images and their crc per way, way 0 from zlib.crc32
      vectors = '{default: 0};
      file = $fopen(HASH_VECTORS, "r");
      if (file == 0) begin
        report_error({"cannot read ", HASH_VECTORS});
        return 1'b0;
      end
      while ($fgets(
          line, file
      ) != 0) begin
        if ((line.len() == 0) || (line[0] == "#")) begin
          continue;
        end
        if ($sscanf(line, "%d %h %h", way, image, crc) != 3) begin
          report_error({"unreadable hash vector: ", line});
          ok = 1'b0;
          continue;
        end
        message.delete();
        for (int index = IMAGE_BYTES - 1; index >= 0; index--) begin
          message.push_back(image[index*8+:8]);
        end
        if ((way >= 4) || (reflected_crc32(WAY_POLYNOMIAL[way], message) != crc)) begin
          report_error($sformatf("hash vector of way %0d: crc %h expected", way, crc));
          ok = 1'b0;
        end else begin
          vectors[way]++;
        end
      end
      $fclose(file);
      foreach (vectors[index]) begin
        ok &= (vectors[index] != 0);
      end
      return ok;
    endfunction

    // buckets of every way at S16, against the reference hash
    function void check_buckets();
      slot_t slot;
      slot = stage[16];
      if (!slot.valid || !((slot.request.op == REF_COMPRESS) ||
                           (slot.request.op == REF_DECOMP_IR) ||
                           (slot.request.op == REF_DECOMP_OTHER) ||
                           (slot.request.op == REF_INSERT) || (slot.request.op == REF_DELETE))) begin
        return;
      end
      count_bucket_checks++;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (32'(sample.bucket_s16[way]) != bucket_of(slot.request.key, way)) begin
          report_error($sformatf(
                       "slot %0d way %0d bucket %0d, expected %0d",
                       slot.serial,
                       way,
                       sample.bucket_s16[way],
                       bucket_of(
                           slot.request.key, way
                       )
                       ));
        end
      end
    endfunction

    function bit two_profiles_timed_out();
      foreach (timeouts_by_bucket[bucket]) begin
        if (timeouts_by_bucket[bucket].num() >= 2) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // the header vector and maintenance payload leave S19 as they came
    function void check_passed_on();
      if (stage[S19].valid && sample.init_done &&
          ((sample.phv != stage[S19].phv) || (sample.maint != stage[S19].maint))) begin
        report_error($sformatf(
                     "slot %0d: header vector or maintenance payload changed", stage[S19].serial));
      end
    endfunction

    // one pass per clock edge: check the cycle that ends, then fill S12
    function void step(input sample_t observed);
      sample = observed;
      cycle_count++;
      if (!sample.rst_n) begin
        count_resets += !was_in_reset;
        was_in_reset = 1'b1;
        stage[12] = empty_slot();
        stage[13] = empty_slot();
        stage[14] = empty_slot();
        stage[15] = empty_slot();
        stage[16] = empty_slot();
        stage[17] = empty_slot();
        stage[18] = empty_slot();
        stage[19] = empty_slot();
        model.reset();
        planned.delete();
        previous_valid = 1'b0;
        result_due = 1'b0;
        fb_count_expected = '0;
        foreach (write_history[index]) begin
          write_history[index].valid = 1'b0;
        end
        pending = '{default: 0};
        table_request = '{default: 0};
        sent_invalidates.delete();
        table_visit = '{default: '{default: 0}};
        stash_visit = '{default: '{default: 0}};
        table_counted = '{default: 0};
        stash_counted = '{default: 0};
        frame_count = 0;
        frame_sweep_turn = 1'b0;
        enabled_after_init = 0;
        last_epoch = 0;
        race_phase = 0;
        next_invalidate_turn = 1'b0;
      end else begin
        was_in_reset = 1'b0;
        check_maint_result();
        check_fb_count();
        if (sample.pipe_en) begin
          enabled_count++;
          if ((frame_count == MAINT_SLOT_EVEN) || (frame_count == MAINT_SLOT_ODD)) begin
            frame_sweep_turn = !frame_sweep_turn;
          end
          frame_count = (frame_count + 1) % FRAME;
          check_passed_on();
          check_writes();
          check_events();
          if (sample.init_done) begin
            check_buckets();
            check_decision(stage[S19], 32'(sample.pointer), 32'(sample.epoch));
            if ((stage[S19].request.op == REF_INSERT) || (stage[S19].request.op == REF_DELETE)) begin
              result_due = 1'b1;
              result_expected = previous_outcome;
            end
            if ((32'(sample.pointer) != enabled_after_init % TABLE_LOCATIONS) ||
                (32'(sample.epoch) !=
                 (epoch_offset + enabled_after_init / TABLE_LOCATIONS) % EPOCH_MOD)) begin
              report_error("sweep does not follow the enabled cycles");
            end
          end
          check_invalidate();
          expect_visits(32'(sample.pointer), 32'(sample.epoch));
          if (sample.init_done && (32'(sample.epoch) < last_epoch)) begin
            epoch_wraps++;
          end
          last_epoch = 32'(sample.epoch);

          // shift and fill S12
          next_slot = choose_slot();
          next_slot.serial = serial_count;
          serial_count++;
          toggle_flows();
          stage[19] = stage[18];
          stage[18] = stage[17];
          stage[17] = stage[16];
          stage[16] = stage[15];
          stage[15] = stage[14];
          stage[14] = stage[13];
          stage[13] = stage[12];
          stage[12] = next_slot;
          if (sample.init_done) begin
            enabled_after_init++;
          end
        end
        // no sweep invalidate may take the slot the race packets need, except on the real
        // frame, where the bound on the invalidate's wait is checked
        if (maint_frame) begin
          next_invalidate_turn = frame_sweep_turn &&
              ((frame_count == MAINT_SLOT_EVEN) || (frame_count == MAINT_SLOT_ODD));
        end else begin
          next_invalidate_turn = ((cycle_count % INVALIDATE_SLOT) == 0) && !race_near();
        end
      end
      next_pipe_en = next_enable();
    endfunction
    function void start(input longint unsigned seed);
      seed_value   = seed;
      random_state = seed_value ^ 64'h9E37_79B9_7F4A_7C15;
      void'(random32());
      model = new();

      if (!crc_known_values()) begin
        report_error("reference crc32 differs from the zlib values");
      end
      make_profiles();
      make_flows();
      foreach (flows[index]) begin
        flow_active.push_back(chance(70));
      end

    endfunction
    function int unsigned finish();
      string       missing;
      int unsigned race_total;
      // every case the plan names must have happened
      missing = "";
      race_total = 0;
      foreach (race_trials[offset]) begin
        foreach (race_trials[offset][gap]) begin
          race_total += race_trials[offset][gap];
        end
      end
      if (count_hit == 0) missing = {missing, " hit"};
      if (count_learn == 0) missing = {missing, " learn"};
      if (count_no_room == 0) missing = {missing, " no_room"};
      if (count_insert_no_room == 0) missing = {missing, " insert_no_room"};
      if (count_stale == 0) missing = {missing, " timed_out"};
      if (count_reused == 0) missing = {missing, " reused_location"};
      if (count_takeover == 0) missing = {missing, " takeover"};
      if (count_insert_takeover == 0) missing = {missing, " insert_takeover"};
      if (count_learn_after_invalidate == 0) missing = {missing, " learn_after_invalidate"};
      if (count_insert_present == 0) missing = {missing, " insert_present"};
      if (count_result_empty == 0) missing = {missing, " result_empty"};
      if (count_result_in_stall == 0) missing = {missing, " result_in_stall"};
      if (count_stash_learn == 0) missing = {missing, " stash_learn"};
      if (count_stash_reused == 0) missing = {missing, " stash_relearn"};
      if (count_ahead == 0) missing = {missing, " forwarded_write"};
      if (count_delete == 0) missing = {missing, " delete"};
      if (count_insert == 0) missing = {missing, " insert"};
      if (count_readout_error == 0) missing = {missing, " readout_error"};
      if (count_timeout == 0) missing = {missing, " timeout"};
      if (count_stash_invalidate == 0) missing = {missing, " stash_timeout"};
      if (count_drop_length == 0) missing = {missing, " drop_length"};
      if (count_drop_no_ctx == 0) missing = {missing, " drop_no_ctx"};
      if (count_drop_format == 0) missing = {missing, " drop_format"};
      if (count_format_over_length == 0) missing = {missing, " format_over_length"};
      if (count_past_end_flag_clear == 0) missing = {missing, " past_end_flag_clear"};
      if (count_at_limit == 0) missing = {missing, " length_at_limit"};
      if (count_over_limit == 0) missing = {missing, " length_over_limit"};
      if (count_drop_crc == 0) missing = {missing, " drop_crc"};
      if (count_ir_rewrite == 0) missing = {missing, " ir_rewrite"};
      if (count_adjacent_control == 0) missing = {missing, " adjacent_control"};
      if ((race_total == 0) ||
          (RACE_BOTH_SIDES && ((race_timed_out == 0) || (race_hit == 0)))) begin
        missing = {missing, " race"};
      end
      if (NEEDS_TWO_PROFILES && !two_profiles_timed_out()) begin
        missing = {missing, " two_profile_bucket"};
      end
      if (count_bucket_checks == 0) missing = {missing, " bucket_check"};
      if (spread_learned.num() < 2) missing = {missing, " spread_learn"};
      if ((wraps_needed > 0) && (count_wrapped_expiry == 0)) begin
        missing = {missing, " wrapped_expiry"};
      end
      if (epoch_wraps < wraps_needed) begin
        missing = {missing, " epoch_wrap"};
      end
      if (count_counted == 0) missing = {missing, " counted_timeout"};
      if (count_fb_applied == 0) missing = {missing, " element_applied"};
      if (count_fb_stash_applied == 0) missing = {missing, " element_stash_applied"};
      if (count_fb_empty == 0) missing = {missing, " element_empty"};
      if (count_fb_stale == 0) missing = {missing, " element_timed_out"};
      if (count_fb_decomp == 0) missing = {missing, " element_decompression"};
      if (NEEDS_STASH_DECOMPRESSION && (count_fb_stash_decomp == 0)) begin
        missing = {missing, " element_stash_decompression"};
      end
      if (count_fb_cid_high == 0) missing = {missing, " element_cid_high"};
      if (count_fb_past_stash == 0) missing = {missing, " element_past_stash"};
      if (count_fb_after_packet == 0) missing = {missing, " element_after_packet"};
      for (int unsigned distance = 0; distance < WRITE_HISTORY; distance++) begin
        if (count_fb_after_insert[distance] == 0) begin
          missing = {missing, $sformatf(" element_%0d_after_insert", distance + 1)};
        end
        if (count_fb_after_delete[distance] == 0) begin
          missing = {missing, $sformatf(" element_%0d_after_delete", distance + 1)};
        end
      end
      for (int unsigned offset = 0; offset < AIM_OFFSETS; offset++) begin
        if (aim_trials[offset] == 0) begin
          missing = {missing, $sformatf(" element_%0d_after_visit", offset)};
        end
      end
      if ((aim_timed_out == 0) || (aim_applied == 0)) begin
        missing = {missing, " element_at_visit"};
      end
      if (maint_frame && (count_queue_refused == 0)) missing = {missing, " full_queue"};
      if (maint_frame && (count_counted_queue_full == 0)) begin
        missing = {missing, " counted_with_full_queue"};
      end
      if (missing != "") begin
        report_error($sformatf("cases never reached:%s", missing));
      end

      // the figures are printed after a failure too, to show which cases ran
      if (error_count == 0) begin
        $write("PASS lookup build=%s seed=%0d cycles=%0d enabled=%0d decisions=%0d", BUILD,
               seed_value, cycle_count, enabled_count, decisions);
      end else begin
        $write("FAIL lookup build=%s seed=%0d errors=%0d cycles=%0d decisions=%0d", BUILD,
               seed_value, error_count, cycle_count, decisions);
      end
      $write(" hits=%0d learns=%0d no_room=%0d insert_no_room=%0d timed_out=%0d", count_hit,
             count_learn, count_no_room, count_insert_no_room, count_stale);
      $write(" reused=%0d stash_learns=%0d stash_relearns=%0d forwarded=%0d", count_reused,
             count_stash_learn, count_stash_reused, count_ahead);
      $write(" deletes=%0d inserts=%0d readouts=%0d timeouts=%0d cleared=%0d stash_cleared=%0d",
             count_delete, count_insert, count_readout, count_counted, count_timeout,
             count_stash_invalidate);
      $write(" refused_invalidates=%0d timeouts_at_full_queue=%0d frame=%0d", count_queue_refused,
             count_counted_queue_full, maint_frame);
      $write(" stale_invalidates=%0d drop_length=%0d drop_no_ctx=%0d drop_crc=%0d",
             count_invalidate_missed, count_drop_length, count_drop_no_ctx, count_drop_crc);
      $write(" drop_format=%0d format_over_length=%0d past_end_flag_clear=%0d",
             count_drop_format, count_format_over_length, count_past_end_flag_clear);
      $write(" length_at_limit=%0d length_over_limit=%0d", count_at_limit, count_over_limit);
      $write(" ir_rewrites=%0d bypass=%0d adjacent_control=%0d", count_ir_rewrite, count_bypass,
             count_adjacent_control);
      $write(" takeovers=%0d insert_takeovers=%0d learn_after_invalidate=%0d", count_takeover,
             count_insert_takeover, count_learn_after_invalidate);
      $write(" insert_present=%0d result_empty=%0d result_in_stall=%0d", count_insert_present,
             count_result_empty, count_result_in_stall);
      $write(" race=%0d race_timed_out=%0d race_hit=%0d resets=%0d epoch_wraps=%0d", race_total,
             race_timed_out, race_hit, count_resets, epoch_wraps);
      $write(" bucket_checks=%0d spread_learns=%0d epoch_offset=%0d wrapped_expiries=%0d",
             count_bucket_checks, spread_learned.num(), epoch_offset, count_wrapped_expiry);
      $write(" elements_applied=%0d stash_applied=%0d empty=%0d timed_out=%0d", count_fb_applied,
             count_fb_stash_applied, count_fb_empty, count_fb_stale);
      $write(" decompression=%0d stash_decompression=%0d cid_high=%0d past_stash=%0d",
             count_fb_decomp, count_fb_stash_decomp, count_fb_cid_high, count_fb_past_stash);
      $write(" after_packet=%0d after_insert=%0d/%0d/%0d after_delete=%0d/%0d/%0d",
             count_fb_after_packet, count_fb_after_insert[0], count_fb_after_insert[1],
             count_fb_after_insert[2], count_fb_after_delete[0], count_fb_after_delete[1],
             count_fb_after_delete[2]);
      $display(" element_at_visit=%0d/%0d/%0d element_timed_out_at_visit=%0d",
               aim_trials[0], aim_trials[1], aim_trials[2], aim_timed_out);
      return error_count;
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
/* verilator lint_on UNUSEDSIGNAL */
