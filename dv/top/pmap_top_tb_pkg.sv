package pmap_top_tb_pkg;
  // classes share the file, and integer arguments are used in part
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  import pmap_pkg::*;
  import pmap_model_pkg::*;

  // xorshift64* so a seed gives the same stimulus on every simulator
  class pmap_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function int unsigned next();
      longint unsigned product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // one admitted frame from admission to its last egress beat
  class pmap_flight;
    pmap_frame    frame;
    pmap_expect   candidates      [$];
    pmap_expect   chosen;
    longint       admit_cycle;
    longint       release_cycle;
    tag_t         tag;
    bit           ambiguous;
    bit           unchecked;
    bit           other_waiting;
    int           old_bank;

    int           out_beats;
    longint       out_cycle       [$];
    byte unsigned seen            [$];
    longint       expected_cycle;
    bit           timing_reported;
    bit           data_reported;
    bit           delivered;
    meta_t        last_meta;

    function new(pmap_frame source);
      frame = source;
      chosen = null;
      admit_cycle = -1;
      release_cycle = -1;
      tag = '0;
      ambiguous = 1'b0;
      unchecked = 1'b0;
      other_waiting = 1'b0;
      old_bank = 0;
      out_beats = 0;
      expected_cycle = -1;
      timing_reported = 1'b0;
      data_reported = 1'b0;
      delivered = 1'b0;
      last_meta = '0;
    endfunction
  endclass

  // one frame size at one growth allowance in the throughput sweep, measured per port
  class pmap_rate_point;
    int unsigned growth;
    int unsigned size;
    int          frames;
    int          first         [PORTS];
    int          measured      [PORTS];
    real         admission_rate[PORTS];
    real         packet_rate   [PORTS];
    real         delay_mean    [PORTS];
    int          delay_max     [PORTS];
    int          lost          [PORTS];

    function new(int unsigned point_growth, int unsigned point_size, int point_frames);
      growth = point_growth;
      size   = point_size;
      frames = point_frames;
      for (int p = 0; p < PORTS; p++) begin
        first[p] = 0;
        measured[p] = 0;
        admission_rate[p] = 0.0;
        packet_rate[p] = 0.0;
        delay_mean[p] = 0.0;
        delay_max[p] = 0;
        lost[p] = 0;
      end
    endfunction
  endclass

  function automatic int hex_digit(byte character);
    if (character >= "0" && character <= "9") return int'(character) - int'("0");
    if (character >= "a" && character <= "f") return int'(character) - int'("a") + 10;
    if (character >= "A" && character <= "F") return int'(character) - int'("A") + 10;
    return -1;
  endfunction

  // a case file: port carrier direction gap length bytes, one frame a line
  function automatic int read_case(string folder, string name, ref pmap_frame frames[$]);
    int descriptor;
    string line;
    string hex;
    int port;
    int carrier;
    int direction;
    int gap;
    int length;
    int count;
    int index;
    descriptor = $fopen({folder, "/", name, ".txt"}, "r");
    if (descriptor == 0) return -1;
    index = 0;
    while ($fgets(
        line, descriptor
    ) != 0) begin
      byte unsigned data[];
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      count = $sscanf(line, "%d %d %d %d %d %s", port, carrier, direction, gap, length, hex);
      if (count != 6 || hex.len() != 2 * length) begin
        $fclose(descriptor);
        return -1;
      end
      data = new[length];
      for (int i = 0; i < length; i++) begin
        int high;
        int low;
        high = hex_digit(hex[2*i]);
        low  = hex_digit(hex[2*i+1]);
        if (high < 0 || low < 0) begin
          $fclose(descriptor);
          return -1;
        end
        data[i] = 8'(high * 16 + low);
      end
      begin
        pmap_frame frame;
        frame = new(port, carrier, direction[0], gap, data, name, index);
        frames.push_back(frame);
      end
      index++;
    end
    $fclose(descriptor);
    return index;
  endfunction

endpackage
