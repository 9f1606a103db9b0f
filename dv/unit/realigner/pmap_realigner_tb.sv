module pmap_realigner_tb;
  import pmap_pkg::*;

  localparam int MIN_LENGTH = 64;
  localparam int MAX_LENGTH = 1518;
  localparam int MIN_SHIFT = -127;
  localparam int MAX_SHIFT = 64;
  localparam int REQUEST_STAGE = 41;
  localparam int RELEASE_STAGE = 48;
  localparam int GROWTH_BYTES = 64;
  localparam int IDLE_LIMIT = 4000;
  localparam int ERROR_LIMIT = 10;
  localparam int WINDOW = 3;
  localparam int HISTORY = 256;
  // The realigner reads a payload beat five cycles before the egress beat that
  // uses it, so a write to that entry in any earlier cycle would corrupt it.
  localparam int HOLD_MARGIN = 6;

  // length sweep shifts on port 0, shift sweep lengths on port 1
  localparam int SWEEP_SHIFTS[8] = '{-127, -65, -64, -1, 0, 1, 63, 64};
  localparam int SWEEP_LENGTHS[9] = '{64, 65, 127, 128, 129, 191, 192, 193, 1518};
  localparam int RANDOM_FRAMES = 2500;

  // frames near the largest ingress length, whose egress can pass it by the growth
  localparam int LARGEST_FRAME = (1 << FRAME_LEN_W) - 1;
  localparam int LONG_FRAMES = 12;

  logic                       clk;
  logic                       rst_n;
  logic                       pipe_en;
  logic           [PORTS-1:0] ingress_pbuf_wr_en;
  pbuf_addr_t     [PORTS-1:0] ingress_pbuf_wr_addr;
  beat_t          [PORTS-1:0] ingress_pbuf_wr_data;
  pbuf_addr_t     [PORTS-1:0] realigner_ingress_pbuf_rd_ptr;
  realign_req_t               deparser_realigner_req_s41;
  logic           [PORTS-1:0] realigner_egress_valid;
  beat_t          [PORTS-1:0] realigner_egress_beat;
  axis_user_out_t [PORTS-1:0] realigner_egress_user;
  logic                       realigner_release_valid_s48;
  logic                       realigner_release_port_s48;
  tag_t                       realigner_release_tag_s48;
  logic                       realigner_release_drop_s48;
  count_event_t               realigner_ctrl_event_s48;

  pmap_realigner u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pipe_en                      (pipe_en),
      .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
      .ingress_pbuf_wr_addr         (ingress_pbuf_wr_addr),
      .ingress_pbuf_wr_data         (ingress_pbuf_wr_data),
      .realigner_ingress_pbuf_rd_ptr(realigner_ingress_pbuf_rd_ptr),
      .deparser_realigner_req_s41   (deparser_realigner_req_s41),
      .realigner_egress_valid       (realigner_egress_valid),
      .realigner_egress_beat        (realigner_egress_beat),
      .realigner_egress_user        (realigner_egress_user),
      .realigner_release_valid_s48  (realigner_release_valid_s48),
      .realigner_release_port_s48   (realigner_release_port_s48),
      .realigner_release_tag_s48    (realigner_release_tag_s48),
      .realigner_release_drop_s48   (realigner_release_drop_s48),
      .realigner_ctrl_event_s48     (realigner_ctrl_event_s48)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // one frame from planning to its last egress beat
  class frame_c;
    int             port;
    int             length;
    int             beats;
    int             shift;
    int             new_length;
    int             source_skip;
    bit             drop;
    bit             sweep;
    bit             check_length;
    int             expected_length;
    int             tag;
    int             start_addr;
    int             admit_cycle;
    axis_user_out_t user;
    byte unsigned   source          [];
    byte unsigned   header          [HDR_BYTES];
    int             write_cycle     [];
    int             out_length;
    bit             mismatch;
    int             next_out_beat;
    int             last_out_cycle;

    function new(int frame_port, int frame_length, int frame_shift, bit frame_drop,
                 bit frame_sweep);
      int window;
      int shift_floor;
      port = frame_port;
      length = frame_length;
      beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
      drop = frame_drop;
      sweep = frame_sweep;
      window = (length < HDR_BYTES) ? length : HDR_BYTES;

      // the new header keeps at least one byte
      shift_floor = 1 - window;
      shift = (frame_shift < shift_floor) ? shift_floor : frame_shift;
      if (shift >= 0) begin
        new_length  = (window + shift > HDR_BYTES) ? HDR_BYTES : window + shift;
        source_skip = new_length - shift;
      end else begin
        new_length  = window + shift;
        source_skip = window;
      end
      out_length = new_length + ((length > source_skip) ? length - source_skip : 0);

      source = new[length];
      foreach (source[index]) source[index] = 8'($urandom);
      foreach (header[index]) header[index] = 8'($urandom);
      write_cycle = new[beats];
      foreach (write_cycle[index]) write_cycle[index] = -1;

      user = '0;
      user.user.carrier = 8'($urandom);
      user.user.direction = 1'($urandom);
      user.user.tod = {$urandom, $urandom};
      user.meta.ctx_id = 15'($urandom);
      user.meta.ctx_valid = 1'($urandom);
      user.meta.format = 4'($urandom);
      user.meta.crc_outcome = crc_outcome_e'($urandom_range(5, 0));
      user.meta.reason = reason_e'($urandom_range(11, 0));
      user.meta.mode = mode_e'($urandom_range(2, 0));

      check_length = ($urandom_range(99, 0) < 50);
      expected_length = out_length;
      if (check_length && ($urandom_range(99, 0) < 30)) begin
        expected_length = out_length +
            $urandom_range(100, 1) * (($urandom_range(1, 0) == 1) ? 1 : -1);
        if (expected_length < 0) begin
          expected_length = out_length + 1;
        end
      end
      mismatch = check_length && (expected_length != out_length);
      admit_cycle = -1;
      next_out_beat = 0;
      last_out_cycle = -1;
    endfunction

    function automatic byte unsigned out_byte(int index);
      if (index < new_length) begin
        return header[index];
      end
      return source[index-new_length+source_skip];
    endfunction

    function automatic int out_beats();
      return (out_length + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function automatic bit beat_present(int beat, int cycle);
      return (write_cycle[beat] >= 0) && (write_cycle[beat] + PIPE_DEPTH <= cycle);
    endfunction

    // output beat index may leave in this cycle as far as its payload goes
    function automatic bit beat_ready(int index, int cycle);
      int first_byte;
      int end_byte;
      if (beat_present(beats - 1, cycle)) begin
        return 1'b1;
      end
      first_byte = (index * BEAT_BYTES > new_length) ? index * BEAT_BYTES : new_length;
      end_byte   = ((index + 1) * BEAT_BYTES < out_length) ? (index + 1) * BEAT_BYTES : out_length;
      if (first_byte >= end_byte) begin
        return 1'b1;
      end
      for (
          int beat = (first_byte - shift) / BEAT_BYTES;
          beat <= (end_byte - 1 - shift) / BEAT_BYTES;
          beat++
      ) begin
        if (!beat_present(beat, cycle)) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  typedef struct {
    int length;
    int shift;
    bit drop;
    bit sweep;
    bit long_frame;
  } plan_t;

  plan_t  plan             [                PORTS] [      $];
  frame_c writing          [                PORTS];
  frame_c waiting          [                PORTS];
  frame_c outstanding      [                PORTS] [      $];
  frame_c admitted_at      [int];
  int     write_beat       [                PORTS];
  int     write_addr       [                PORTS];
  int     shaping          [                PORTS];
  int     gap_percent      [                PORTS];
  int     cycle;
  int     tag_count;
  int     errors;
  int     seed;
  int     last_activity;
  int     frames_checked;
  int     frames_dropped;
  int     beats_checked;
  int     stall_cycles;
  int     long_checked;
  int     mismatch_emitted [                PORTS];
  int     mismatch_reported[                PORTS];
  int     mismatch_pending [                PORTS];
  int     held_from        [                PORTS] [HISTORY];
  int     held_to          [                PORTS] [HISTORY];
  int     occupancy_peak   [                PORTS];
  bit     shift_seen       [  MIN_SHIFT:MAX_SHIFT];
  bit     length_seen      [MIN_LENGTH:MAX_LENGTH];

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL realigner seed=%0d errors=%0d", seed, errors);
      $finish;
    end
  endtask

  function automatic void add_frame(int port, int length, int shift, bit drop, bit sweep,
                                    bit long_frame = 1'b0);
    plan_t entry;
    entry.length     = length;
    entry.shift      = shift;
    entry.drop       = drop;
    entry.sweep      = sweep;
    entry.long_frame = long_frame;
    plan[port].push_back(entry);
    // dropped frames in between
    if ($urandom_range(99, 0) < 4) begin
      entry.length     = $urandom_range(MAX_LENGTH, MIN_LENGTH);
      entry.shift      = $urandom_range(MAX_SHIFT - MIN_SHIFT, 0) + MIN_SHIFT;
      entry.drop       = 1'b1;
      entry.sweep      = 1'b0;
      entry.long_frame = 1'b0;
      plan[port].push_back(entry);
    end
  endfunction

  function automatic int random_length();
    case ($urandom_range(
        3, 0
    ))
      0: return $urandom_range(200, MIN_LENGTH);
      1: return $urandom_range(MAX_LENGTH, MAX_LENGTH - 100);
      default: return $urandom_range(MAX_LENGTH, MIN_LENGTH);
    endcase
  endfunction

  task automatic build_plan();
    foreach (SWEEP_SHIFTS[index]) begin
      for (int length = MIN_LENGTH; length <= MAX_LENGTH; length++) begin
        add_frame(0, length, SWEEP_SHIFTS[index], 1'b0, 1'b1);
      end
    end
    foreach (SWEEP_LENGTHS[index]) begin
      for (int shift = MIN_SHIFT; shift <= MAX_SHIFT; shift++) begin
        add_frame(1, SWEEP_LENGTHS[index], shift, 1'b0, 1'b1);
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int index = 0; index < RANDOM_FRAMES; index++) begin
        add_frame(port, random_length(), $urandom_range(MAX_SHIFT - MIN_SHIFT, 0) + MIN_SHIFT,
                  ($urandom_range(99, 0) < 8), 1'b1);
      end
      for (int index = 0; index < LONG_FRAMES; index++) begin
        int length;
        int shift;
        length = $urandom_range(LARGEST_FRAME, LARGEST_FRAME - 40);
        shift  = $urandom_range(MAX_SHIFT + 16, 0) - 16;
        add_frame(port, length, shift, 1'b0, 1'b0, 1'b1);
      end
    end
  endtask

  // ingress side: window, shaping and payload writes, as the contract states
  function automatic bit window_written(frame_c frame, int now);
    int window_beats;
    window_beats = (frame.beats < WINDOW) ? frame.beats : WINDOW;
    for (int beat = 0; beat < window_beats; beat++) begin
      if ((frame.write_cycle[beat] < 0) || (frame.write_cycle[beat] >= now)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int reservation(frame_c frame);
    if (frame.beats <= WINDOW) begin
      return (frame.length + GROWTH_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
    end
    return WINDOW + 1;
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int index = 0; index < $bits(beat_t); index++) begin
      beat[index] = 1'($urandom);
    end
    return beat;
  endfunction

  function automatic realign_req_t random_request();
    logic [$bits(realign_req_t)-1:0] bits;
    for (int index = 0; index < $bits(realign_req_t); index++) begin
      bits[index] = 1'($urandom);
    end
    return realign_req_t'(bits);
  endfunction

  task automatic drive_enabled_cycle();
    int admit_port;
    bit admitted[PORTS];
    bit long_beat[PORTS];

    // admission: one per cycle, the slot owner first
    admit_port = -1;
    for (int turn = 0; turn < PORTS; turn++) begin
      int port;
      port = (cycle + turn) % PORTS;
      if ((admit_port < 0) && (waiting[port] != null) && (shaping[port] == 0) && window_written(
              waiting[port], cycle
          ) && ($urandom_range(
              99, 0
          ) < 90)) begin
        admit_port = port;
      end
    end
    foreach (admitted[port]) admitted[port] = 1'b0;
    if (admit_port >= 0) begin
      frame_c frame;
      frame = waiting[admit_port];
      frame.admit_cycle = cycle;
      frame.tag = tag_count % TAGS;
      tag_count++;
      admitted_at[cycle] = frame;
      if (!frame.drop) begin
        outstanding[admit_port].push_back(frame);
      end
      waiting[admit_port] = null;
      admitted[admit_port] = 1'b1;
      last_activity = cycle;
    end

    // payload writes
    for (int port = 0; port < PORTS; port++) begin
      int occupancy;
      held_from[port][cycle%HISTORY] = int'(realigner_ingress_pbuf_rd_ptr[port]);
      held_to[port][cycle%HISTORY] = write_addr[port];
      occupancy = (write_addr[port] - int'(realigner_ingress_pbuf_rd_ptr[port]) + PBUF_DEPTH) %
          PBUF_DEPTH;
      if (occupancy > occupancy_peak[port]) begin
        occupancy_peak[port] = occupancy;
      end
      long_beat[port] = 1'b0;
      ingress_pbuf_wr_en[port] = 1'b0;
      ingress_pbuf_wr_addr[port] = pbuf_addr_t'($urandom);
      ingress_pbuf_wr_data[port] = random_beat();
      if (((cycle / 1000) % 3) == port) begin
        gap_percent[port] = 0;
      end else if ((cycle % 1000) == 0) begin
        gap_percent[port] = ($urandom_range(1, 0) == 1) ? 10 : 50;
      end

      if (((writing[port] == null) || (write_beat[port] == writing[port].beats)) &&
          (waiting[port] == null) && (plan[port].size() != 0)) begin
        plan_t entry;
        entry = plan[port].pop_front();
        writing[port] = new(port, entry.length, entry.shift, entry.drop, entry.sweep);
        if (entry.long_frame) begin
          // the length check always runs, with an error of one byte either way on some frames
          writing[port].check_length = 1'b1;
          writing[port].expected_length = writing[port].out_length;
          case ($urandom_range(
              7, 0
          ))
            0: writing[port].expected_length = writing[port].out_length - 1;
            1: writing[port].expected_length = writing[port].out_length + 1;
            default: begin
            end
          endcase
          writing[port].mismatch = (writing[port].expected_length != writing[port].out_length);
        end
        writing[port].start_addr = write_addr[port];
        waiting[port] = writing[port];
        write_beat[port] = 0;
      end

      if ((writing[port] != null) && (write_beat[port] < writing[port].beats) &&
          ((write_beat[port] < WINDOW) || (writing[port].admit_cycle >= 0)) &&
          (pbuf_addr_t'(write_addr[port] + 1) != realigner_ingress_pbuf_rd_ptr[port]) &&
          ($urandom_range(
              99, 0
          ) >= gap_percent[port])) begin
        frame_c frame;
        beat_t  beat;
        int     base;
        frame = writing[port];
        base  = write_beat[port] * BEAT_BYTES;
        beat  = '0;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (base + lane < frame.length) begin
            beat.data[8*lane+:8] = frame.source[base+lane];
            beat.keep[lane] = 1'b1;
          end else begin
            beat.data[8*lane+:8] = 8'($urandom);
          end
        end
        beat.last = (write_beat[port] == frame.beats - 1);
        ingress_pbuf_wr_en[port] = 1'b1;
        ingress_pbuf_wr_addr[port] = pbuf_addr_t'(write_addr[port]);
        ingress_pbuf_wr_data[port] = beat;
        frame.write_cycle[write_beat[port]] = cycle;
        long_beat[port] = (frame.beats > WINDOW) && (write_beat[port] >= WINDOW);
        write_beat[port]++;
        write_addr[port] = (write_addr[port] + 1) % PBUF_DEPTH;
        last_activity = cycle;
      end
    end

    // reservation counters
    for (int port = 0; port < PORTS; port++) begin
      if (admitted[port]) begin
        shaping[port] = reservation(admitted_at[cycle]) - 1;
      end else if (shaping[port] > 0) begin
        shaping[port]--;
      end
      if (long_beat[port]) begin
        shaping[port]++;
      end
    end

    // request at S41
    deparser_realigner_req_s41 = random_request();
    deparser_realigner_req_s41.valid = 1'b0;
    if (admitted_at.exists(cycle - REQUEST_STAGE)) begin
      frame_c frame;
      frame = admitted_at[cycle-REQUEST_STAGE];
      deparser_realigner_req_s41.valid = 1'b1;
      deparser_realigner_req_s41.port = 1'(frame.port);
      deparser_realigner_req_s41.tag = tag_t'(frame.tag);
      deparser_realigner_req_s41.drop = frame.drop;
      deparser_realigner_req_s41.pbuf_start = pbuf_addr_t'(frame.start_addr);
      deparser_realigner_req_s41.source_skip = 8'(frame.source_skip);
      deparser_realigner_req_s41.new_length = 8'(frame.new_length);
      for (int index = 0; index < HDR_BYTES; index++) begin
        deparser_realigner_req_s41.new_header[8*index+:8] = frame.header[index];
      end
      deparser_realigner_req_s41.check_length = frame.check_length;
      deparser_realigner_req_s41.expected_length = egress_len_t'(frame.expected_length);
      deparser_realigner_req_s41.user = frame.user;
    end
  endtask

  task automatic drive_stalled_cycle();
    for (int port = 0; port < PORTS; port++) begin
      ingress_pbuf_wr_en[port]   = 1'b0;
      ingress_pbuf_wr_addr[port] = pbuf_addr_t'($urandom);
      ingress_pbuf_wr_data[port] = random_beat();
    end
    // stalled request lines carry noise the realigner must not sample
    deparser_realigner_req_s41 = random_request();
  endtask

  // egress model
  task automatic check_beat(int port, frame_c frame, int index);
    beat_t          beat;
    axis_user_out_t user;
    int             base;
    int             lanes;
    bit             last;
    string          where;
    beat = realigner_egress_beat[port];
    base = index * BEAT_BYTES;
    lanes = (frame.out_length - base < BEAT_BYTES) ? frame.out_length - base : BEAT_BYTES;
    last = (index == frame.out_beats() - 1);
    where = $sformatf(
        "port %0d tag %0d beat %0d (length %0d shift %0d)",
        port,
        frame.tag,
        index,
        frame.length,
        frame.shift
    );
    if (beat.last != last) begin
      fail($sformatf("%s: tlast %0d, expected %0d", where, beat.last, last));
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      byte unsigned expected_byte;
      if (beat.keep[lane] != (lane < lanes)) begin
        fail($sformatf("%s: tkeep %h, expected %0d lanes", where, beat.keep, lanes));
        break;
      end
      expected_byte = (lane < lanes) ? frame.out_byte(base + lane) : 8'h00;
      if ((lane < lanes) && (beat.data[8*lane+:8] != expected_byte)) begin
        fail($sformatf(
             "%s: lane %0d byte %h, expected %h", where, lane, beat.data[8*lane+:8], expected_byte
             ));
        break;
      end
    end
    user = frame.user;
    user.meta.length_mismatch = last && frame.mismatch;
    if (realigner_egress_user[port] != user) begin
      fail($sformatf(
           "port %0d tag %0d beat %0d: tuser %h, expected %h",
           port,
           frame.tag,
           index,
           realigner_egress_user[port],
           user
           ));
    end
    if (last && frame.mismatch) begin
      mismatch_emitted[port]++;
      mismatch_pending[port]++;
    end
    check_held(port, frame, index);
    beats_checked++;
  endtask

  // the newest payload beat an egress beat uses must not have been released
  // before the realigner could read it
  task automatic check_held(int port, frame_c frame, int index);
    int first_byte;
    int end_byte;
    int beat;
    int address;
    first_byte = (index * BEAT_BYTES > frame.new_length) ? index * BEAT_BYTES : frame.new_length;
    end_byte = ((index + 1) * BEAT_BYTES < frame.out_length) ? (index + 1) * BEAT_BYTES :
        frame.out_length;
    if (first_byte >= end_byte) begin
      return;
    end
    beat = (end_byte - 1 - frame.shift) / BEAT_BYTES;
    address = (frame.start_addr + beat) % PBUF_DEPTH;
    for (int past = frame.write_cycle[beat] + 1; past <= cycle - HOLD_MARGIN; past++) begin
      int from;
      int to;
      if (past < cycle - HISTORY + 1) begin
        continue;
      end
      from = held_from[port][past%HISTORY];
      to   = held_to[port][past%HISTORY];
      if (((address - from + PBUF_DEPTH) % PBUF_DEPTH) >=
          ((to - from + PBUF_DEPTH) % PBUF_DEPTH)) begin
        fail($sformatf(
             "port %0d tag %0d beat %0d: payload beat %0d released at cycle %0d before its read",
             port,
             frame.tag,
             index,
             beat,
             past
             ));
        return;
      end
    end
  endtask

  task automatic check_enabled_cycle();
    for (int port = 0; port < PORTS; port++) begin
      bit     due;
      frame_c frame;
      due   = 1'b0;
      frame = null;
      if ((outstanding[port].size() != 0) &&
          (outstanding[port][0].admit_cycle + RELEASE_STAGE <= cycle)) begin
        frame = outstanding[port][0];
        if (frame.next_out_beat == 0) begin
          due = (cycle == frame.admit_cycle + RELEASE_STAGE);
          if (!due) begin
            fail($sformatf("port %0d tag %0d: first beat missed its S48", port, frame.tag));
          end
        end else begin
          due = (cycle > frame.last_out_cycle) && frame.beat_ready(frame.next_out_beat, cycle);
        end
        if ((outstanding[port].size() > 1) &&
            (outstanding[port][1].admit_cycle + RELEASE_STAGE == cycle)) begin
          fail($sformatf(
               "port %0d: shaping let tag %0d reach S48 before tag %0d ended",
               port,
               outstanding[port][1].tag,
               frame.tag
               ));
        end
      end

      if (realigner_egress_valid[port] != due) begin
        if (frame == null) begin
          fail($sformatf("port %0d: beat with no packet due", port));
        end else begin
          fail($sformatf(
               "port %0d tag %0d beat %0d: valid %0d, expected %0d (length %0d shift %0d)",
               port,
               frame.tag,
               frame.next_out_beat,
               realigner_egress_valid[port],
               due,
               frame.length,
               frame.shift
               ));
        end
      end else if (due) begin
        check_beat(port, frame, frame.next_out_beat);
        frame.next_out_beat++;
        frame.last_out_cycle = cycle;
        last_activity = cycle;
        if (frame.next_out_beat == frame.out_beats()) begin
          void'(outstanding[port].pop_front());
          frames_checked++;
          if (frame.check_length && (frame.out_length > LARGEST_FRAME)) begin
            long_checked++;
          end
          if (frame.sweep) begin
            shift_seen[frame.shift]   = 1'b1;
            length_seen[frame.length] = 1'b1;
          end
        end
      end
    end

    // release probe and counter event
    if (admitted_at.exists(cycle - RELEASE_STAGE)) begin
      frame_c frame;
      frame = admitted_at[cycle-RELEASE_STAGE];
      if (!realigner_release_valid_s48 || (realigner_release_port_s48 != 1'(frame.port)) ||
          (realigner_release_tag_s48 != tag_t'(frame.tag)) ||
          (realigner_release_drop_s48 != frame.drop)) begin
        fail($sformatf(
             "release probe %0d/%0d/%0d/%0d, expected port %0d tag %0d drop %0d",
             realigner_release_valid_s48,
             realigner_release_port_s48,
             realigner_release_tag_s48,
             realigner_release_drop_s48,
             frame.port,
             frame.tag,
             frame.drop
             ));
      end
      if (!realigner_ctrl_event_s48.valid || (realigner_ctrl_event_s48.port != 1'(frame.port)) ||
          (realigner_ctrl_event_s48.drop != frame.drop) ||
          (realigner_ctrl_event_s48.mode != frame.user.meta.mode) ||
          (realigner_ctrl_event_s48.reason != frame.user.meta.reason) ||
          (realigner_ctrl_event_s48.crc_outcome != frame.user.meta.crc_outcome)) begin
        fail($sformatf("counter event %h for tag %0d", realigner_ctrl_event_s48, frame.tag));
      end
      if (frame.drop) begin
        frames_dropped++;
      end
    end else if (realigner_release_valid_s48 || realigner_ctrl_event_s48.valid) begin
      fail("release probe or counter event with no packet at S48");
    end

    // A length mismatch is reported with the next S48 event of its port, or in
    // the first cycle with no S48 event (port 0 first).
    begin
      int report_port;
      report_port = -1;
      if (admitted_at.exists(cycle - RELEASE_STAGE)) begin
        if (mismatch_pending[admitted_at[cycle-RELEASE_STAGE].port] > 0) begin
          report_port = admitted_at[cycle-RELEASE_STAGE].port;
        end
      end else if (mismatch_pending[0] > 0) begin
        report_port = 0;
      end else if (mismatch_pending[1] > 0) begin
        report_port = 1;
      end
      if (realigner_ctrl_event_s48.length_mismatch != (report_port >= 0)) begin
        fail($sformatf(
             "length mismatch report %0d, expected %0d (pending %0d/%0d)",
             realigner_ctrl_event_s48.length_mismatch,
             report_port >= 0,
             mismatch_pending[0],
             mismatch_pending[1]
             ));
      end else if (report_port >= 0) begin
        if (realigner_ctrl_event_s48.port != 1'(report_port)) begin
          fail($sformatf(
               "length mismatch reported on port %0d, expected %0d",
               realigner_ctrl_event_s48.port,
               report_port
               ));
        end
        mismatch_pending[report_port]--;
        mismatch_reported[report_port]++;
      end
    end
    admitted_at.delete(cycle - RELEASE_STAGE);
  endtask

  function automatic bit work_left();
    for (int port = 0; port < PORTS; port++) begin
      if ((plan[port].size() != 0) || (waiting[port] != null) ||
          (outstanding[port].size() != 0)) begin
        return 1'b1;
      end
      if ((writing[port] != null) && (write_beat[port] != writing[port].beats)) begin
        return 1'b1;
      end
    end
    return (admitted_at.num() != 0);
  endfunction

  initial begin
    int stall_left;
    int total_cycles;
    int missing_shifts;
    int missing_lengths;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n   = 1'b0;
    pipe_en = 1'b0;
    drive_stalled_cycle();
    for (int port = 0; port < PORTS; port++) begin
      writing[port] = null;
      waiting[port] = null;
      write_beat[port] = 0;
      write_addr[port] = 0;
      shaping[port] = 0;
      gap_percent[port] = 0;
      mismatch_emitted[port] = 0;
      mismatch_reported[port] = 0;
      mismatch_pending[port] = 0;
      occupancy_peak[port] = 0;
    end
    cycle = 0;
    tag_count = 0;
    errors = 0;
    last_activity = 0;
    stall_left = 0;
    total_cycles = 0;
    build_plan();

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    while (work_left()) begin
      @(posedge clk);
      #1;
      total_cycles++;
      if (stall_left > 0) begin
        stall_left--;
      end else if ($urandom_range(99, 0) < 3) begin
        stall_left = $urandom_range(6, 1);
      end
      pipe_en = (stall_left == 0);
      if (pipe_en) begin
        drive_enabled_cycle();
      end else begin
        drive_stalled_cycle();
        stall_cycles++;
      end

      @(negedge clk);
      if (pipe_en) begin
        check_enabled_cycle();
        cycle++;
      end else if ((realigner_egress_valid != '0) || realigner_ctrl_event_s48.valid ||
                   realigner_ctrl_event_s48.length_mismatch) begin
        fail("egress beat or counter event in a stalled cycle");
      end
      if (cycle - last_activity > IDLE_LIMIT) begin
        fail("no progress: writes, admissions and egress stopped");
        break;
      end
    end

    // drain the last mismatch reports
    repeat (40) begin
      @(posedge clk);
      #1 pipe_en = 1'b1;
      drive_enabled_cycle();
      @(negedge clk);
      check_enabled_cycle();
      cycle++;
    end

    missing_shifts  = 0;
    missing_lengths = 0;
    for (int shift = MIN_SHIFT; shift <= MAX_SHIFT; shift++) begin
      if (!shift_seen[shift]) missing_shifts++;
    end
    for (int length = MIN_LENGTH; length <= MAX_LENGTH; length++) begin
      if (!length_seen[length]) missing_lengths++;
    end
    if (long_checked == 0) begin
      fail($sformatf("no length check on an egress frame past %0d bytes", LARGEST_FRAME));
    end
    if ((missing_shifts != 0) || (missing_lengths != 0)) begin
      fail($sformatf(
           "coverage: %0d shifts and %0d lengths never checked", missing_shifts, missing_lengths));
    end
    for (int port = 0; port < PORTS; port++) begin
      if (mismatch_reported[port] != mismatch_emitted[port]) begin
        fail($sformatf(
             "port %0d: %0d length mismatches reported, %0d seen",
             port,
             mismatch_reported[port],
             mismatch_emitted[port]
             ));
      end
    end

    if (errors == 0) begin
      string summary;
      summary = $sformatf(
          "seed=%0d frames=%0d dropped=%0d beats=%0d cycles=%0d stalls=%0d",
          seed,
          frames_checked,
          frames_dropped,
          beats_checked,
          total_cycles,
          stall_cycles
      );
      $display("PASS realigner %s mismatches=%0d/%0d occupancy=%0d/%0d long=%0d", summary,
               mismatch_emitted[0], mismatch_emitted[1], occupancy_peak[0], occupancy_peak[1],
               long_checked);
    end else begin
      $display("FAIL realigner seed=%0d errors=%0d", seed, errors);
    end
    $finish;
  end

endmodule
