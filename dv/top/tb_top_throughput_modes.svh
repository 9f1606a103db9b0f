  // flow kinds of the throughput templates, in their order in perf_flows
  localparam int unsigned PERF_KINDS = 6;
  localparam int unsigned PERF_KIND_RTP = 0;
  localparam int unsigned PERF_KIND_IP = 2;
  localparam int unsigned PERF_TEMPLATE_BYTES = 1518;
  localparam int unsigned PERF_MIN_ETHERNET_BYTES = 64;
  localparam logic [15:0] PERF_FIRST_LABEL = 16'h0100;

  // one flow cut from a template: a label in the low source address bytes keys it
  /* verilator lint_off DECLFILENAME */
  class perf_flow;
    pmap_frame   template;
    int unsigned kind;
    bit          ipv6;
    bit          checksum;
    logic [15:0] label;
    logic [15:0] sequence_number;
    logic [31:0] timestamp;
    logic [15:0] ip_id;
    int          sent;

    function new(pmap_frame source, int unsigned index);
      template = source;
      kind = index / 2;
      ipv6 = index[0];
      sent = 0;
    endfunction

    function int ip_bytes();
      return ipv6 ? 40 : 20;
    endfunction

    function logic [15:0] word_at(int index);
      return {template.data[index], template.data[index+1]};
    endfunction

    // the template's own field values
    function void from_template();
      int udp;
      udp = ip_bytes();
      label = ipv6 ? word_at(22) : word_at(14);
      ip_id = ipv6 ? 16'h0 : word_at(4);
      checksum = word_at(udp + 6) != 16'h0;
      sequence_number = kind == PERF_KIND_RTP ? word_at(udp + 10) : 16'h0;
      timestamp = kind == PERF_KIND_RTP ? {word_at(udp + 12), word_at(udp + 14)} : 32'h0;
    endfunction

    function string name();
      string kinds[3] = '{"rtp", "udp", "ip"};
      return $sformatf("perf %s%0d flow %04h", kinds[kind], ipv6 ? 6 : 4, label);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  perf_flow perf_flows[PORTS][$];

  function automatic logic [31:0] ones_sum(byte unsigned data[], int first, int count,
                                           logic [31:0] sum);
    for (int i = 0; i < count; i += 2) begin
      logic [7:0] low;
      low = i + 1 < count ? data[first+i+1] : 8'h00;
      sum += {16'h0, data[first+i], low};
    end
    return sum;
  endfunction

  function automatic logic [15:0] ones_fold(logic [31:0] sum);
    while (sum[31:16] != 0) sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
    return sum[15:0];
  endfunction

  function automatic void put_word(ref byte unsigned data[], input int index, input logic [15:0] value);
    data[index] = value[15:8];
    data[index+1] = value[7:0];
  endfunction

  // the next frame of a flow at one size, with lengths and checksums of its own
  function automatic void perf_build(perf_flow flow, int size, ref byte unsigned data[]);
    int udp;
    logic [31:0] sum;
    logic [15:0] folded;
    udp = flow.ip_bytes();
    data = new[size];
    for (int i = 0; i < size; i++) data[i] = flow.template.data[i];
    if (flow.ipv6) begin
      put_word(data, 22, flow.label);
      put_word(data, 4, 16'(size - 40));
    end else begin
      put_word(data, 14, flow.label);
      put_word(data, 2, 16'(size));
      put_word(data, 4, flow.ip_id);
      put_word(data, 10, 16'h0);
      put_word(data, 10, ~ones_fold(ones_sum(data, 0, 20, 0)));
    end
    put_word(data, udp + 4, 16'(size - udp));
    if (flow.kind == PERF_KIND_RTP) begin
      put_word(data, udp + 10, flow.sequence_number);
      put_word(data, udp + 12, flow.timestamp[31:16]);
      put_word(data, udp + 14, flow.timestamp[15:0]);
    end
    put_word(data, udp + 6, 16'h0);
    if (flow.checksum) begin
      sum = ones_sum(data, flow.ipv6 ? 8 : 12, flow.ipv6 ? 32 : 8, 0);
      sum += 32'(size - udp) + 32'd17;
      sum = ones_sum(data, udp, size - udp, sum);
      folded = ~ones_fold(sum);
      put_word(data, udp + 6, folded == 16'h0 ? 16'hFFFF : folded);
    end
  endfunction

  function automatic void perf_advance(perf_flow flow);
    flow.sequence_number++;
    flow.ip_id++;
    if (flow.kind == PERF_KIND_RTP) flow.timestamp += 32'(VOICE_STRIDE);
    flow.sent++;
  endfunction

  // Rebuilt at its own size and fields, every template must come back as scapy wrote it, so
  // the lengths and checksums of every later frame follow scapy's rules.
  function automatic bit perf_templates(ref pmap_frame templates[$]);
    bit good;
    good = 1'b1;
    if (templates.size() != PORTS * PERF_KINDS) begin
      fail($sformatf("perf_flows holds %0d frames, expected %0d", templates.size(),
                     PORTS * PERF_KINDS));
      return 1'b0;
    end
    for (int p = 0; p < PORTS; p++) begin
      perf_flows[p].delete();
      for (int k = 0; k < PERF_KINDS; k++) begin
        perf_flow flow;
        byte unsigned data[];
        flow = new(templates[p*PERF_KINDS+k], k);
        flow.from_template();
        perf_build(flow, PERF_TEMPLATE_BYTES, data);
        for (int i = 0; i < int'(PERF_TEMPLATE_BYTES); i++)
          if (data[i] != flow.template.data[i]) begin
            fail($sformatf("%s rebuilt from its template differs at byte %0d (%02h, scapy %02h)",
                           flow.name(), i, data[i], flow.template.data[i]));
            good = 1'b0;
            break;
          end
        perf_flows[p].push_back(flow);
      end
    end
    return good;
  endfunction

  // a new flow of one kind under a label of its own, from a random sequence position
  function automatic perf_flow perf_renew(perf_flow old, logic [15:0] label);
    perf_flow flow;
    flow = new(old.template, old.kind * 2 + int'(old.ipv6));
    flow.from_template();
    flow.label = label;
    flow.sequence_number = 16'(rng.next());
    flow.timestamp = rng.next();
    flow.ip_id = 16'(rng.next());
    return flow;
  endfunction

  // Link time of the frames of a point behind its first measured one, at 100 Gb/s. A frame
  // under 64 bytes (a compressed header on a small payload) counts as 64, the shortest frame a
  // link carries. The limit target gives a frame of a size listed as a known limit the time of
  // its listed rate and every other frame its bare time.
  function automatic void perf_targets(pmap_rate_point point, ref real ethernet[PORTS],
                                       ref real bare[PORTS], ref real limit[PORTS],
                                       ref int limited_frames[PORTS], ref real ingress[PORTS]);
    for (int p = 0; p < PORTS; p++) begin
      int from;
      int to;
      real ethernet_seconds;
      real bare_seconds;
      real limit_seconds;
      longint bytes;
      from = point.first[p] + int'(RATE_WARM_FRAMES);
      to = point.first[p] + point.frames - 1 - int'(RATE_TAIL_FRAMES);
      ethernet_seconds = 0.0;
      bare_seconds = 0.0;
      limit_seconds = 0.0;
      limited_frames[p] = 0;
      bytes = 0;
      for (int i = from + 1; i <= to; i++) begin
        int length;
        real seconds;
        length = admitted[p][i].frame.data.size();
        bytes += longint'(length);
        if (length < int'(PERF_MIN_ETHERNET_BYTES)) length = PERF_MIN_ETHERNET_BYTES;
        ethernet_seconds += real'(length + int'(ETHERNET_OVERHEAD_BYTES)) * 8.0 / LINK_BITS_PER_SECOND;
        seconds = real'(length) * 8.0 / LINK_BITS_PER_SECOND;
        bare_seconds += seconds;
        if (known_limit(length, point.growth)) begin
          seconds = 1.0 / known_limit_floor(length, point.growth);
          limited_frames[p]++;
        end
        limit_seconds += seconds;
      end
      ethernet[p] = real'(to - from) / ethernet_seconds;
      bare[p] = real'(to - from) / bare_seconds;
      limit[p] = real'(to - from) / limit_seconds;
      ingress[p] = real'(bytes) / real'(to - from);
    end
  endfunction

  // One sweep of one mode on both ports, back to back. Compression sends the flows themselves on
  // their compressing carriers. Decompression sends what a second model compresses of flows of
  // its own, IRs first, on the decompressing carrier.
  task automatic perf_sweep(string mode, int unsigned sweep_sizes[$], int unsigned span,
                            int renew_every, ref logic [15:0] label, ref pmap_rate_point points[$],
                            ref ctx_packet packets[$]);
    pmap_context_model far;
    int next[PORTS];
    bit decompress;
    decompress = mode == "decompress";
    if (decompress) begin
      far = new();
      far.tables = model.tables;
      far.bank_active = model.bank_active;
    end
    for (int p = 0; p < PORTS; p++) next[p] = admitted[p].size();

    foreach (sweep_sizes[s]) begin
      pmap_rate_point point;
      int unsigned size;
      size = sweep_sizes[s];
      point = new(decompress ? DECOMPRESS_GROWTH : COMPRESS_GROWTH, size,
                  frames_for(size, COMPRESS_GROWTH, span));
      for (int p = 0; p < PORTS; p++) begin
        if (s % renew_every == 0) begin
          int k;
          k = (s / renew_every) % int'(PERF_KINDS);
          perf_flows[p][k] = perf_renew(perf_flows[p][k], label++);
        end
        point.first[p] = next[p];
        next[p] += point.frames;
        for (int i = 0; i < point.frames; i++) begin
          perf_flow flow;
          byte unsigned data[];
          pmap_frame original;
          pmap_frame frame;
          ctx_packet packet;
          int slot;
          slot = i % PERF_KINDS;
          flow = perf_flows[p][slot];
          perf_build(flow, int'(size), data);
          original = new(p, flow.kind == PERF_KIND_IP ? CARRIER_IP_ONLY_ALL : CARRIER_COMPRESS,
                         p[0], 0, data, $sformatf("%s packet %0d", flow.name(), flow.sent), -1);
          perf_advance(flow);
          frame = original;
          if (decompress) begin
            pmap_expect far_end;
            far_end = far.predict(original, far.bank_active);
            if (far_end.drop || far_end.meta.mode != MODE_COMPRESS ||
                far_end.meta.reason != REASON_NONE) begin
              fail($sformatf("the far-end model did not compress %s: %s", original.name(),
                             far_end.describe()));
              return;
            end
            frame = new(p, CARRIER_DECOMPRESS, p[0], 0, far_end.data, original.case_name, -1);
          end
          packet = ctx_send(frame, original);
          packet.index = packets.size();
          packets.push_back(packet);
        end
      end
      points.push_back(point);
    end
    tx_enable = '{1'b1, 1'b1};
    drain(20_000_000);
    for (int p = 0; p < PORTS; p++)
      check(admitted[p].size() == next[p],
            $sformatf("%s: port %0d admitted %0d frames, %0d were sent", mode, p,
                      admitted[p].size(), next[p]));
  endtask

  // rates, losses and checks of one mode's sweep; the table rows go to table_file
  function automatic void perf_report(string mode, pmap_rate_point points[$], int table_file,
                                      ctx_packet packets[$]);
    int below_ethernet;
    int below_bare;
    int limited;
    int lost;
    int misses;
    real worst_ethernet;
    real worst_bare;
    real worst_rebuilt;
    string worst_ethernet_at;
    string worst_bare_at;
    string worst_rebuilt_at;
    string band;
    real delay_sum;
    int delay_points;
    int delay_max;
    bit decompress;
    string outcome;
    int types[4];
    longint bytes_in;
    longint bytes_out;
    decompress = mode == "decompress";
    outcome = "compressed";
    if (decompress) outcome = "rebuilt";

    // packet types on the compressed side, and bytes in and out
    types = '{0, 0, 0, 0};
    bytes_in = 0;
    bytes_out = 0;
    foreach (packets[i]) begin
      pmap_frame frame;
      frame = packets[i].frame;
      if (decompress && frame.data.size() > 2 && frame.data[0][7]) types[frame.data[2][7:6]]++;
      if (!decompress && packets[i].packet_type() >= 0) types[packets[i].packet_type()]++;
      bytes_in += longint'(packets[i].frame.data.size());
      bytes_out += longint'(packets[i].out.size());
    end
    check(types[PMAP_PACKET_IR] != 0 && types[PMAP_PACKET_COMPRESSED] != 0,
          $sformatf("%s: %0d IR and %0d compressed packets, expected both", mode,
                    types[PMAP_PACKET_IR], types[PMAP_PACKET_COMPRESSED]));
    check(decompress ? bytes_out > bytes_in : bytes_out < bytes_in,
          $sformatf("%s: %0d bytes in and %0d out", mode, bytes_in, bytes_out));

    // every frame compressed, or rebuilt to its original byte for byte
    misses = 0;
    if (decompress) begin
      foreach (packets[i]) begin
        ctx_packet packet;
        packet = packets[i];
        if (packet.delivered && packet.meta.mode == MODE_DECOMPRESS && packet.same_as_original())
          continue;
        if (misses < 20)
          $display("MISS %s: delivered %0b dropped %0b mode %s reason %s, %0d bytes of %0d, first difference at %0d",
                   packet.original.case_name, packet.delivered, packet.dropped,
                   packet.meta.mode.name(), packet.meta.reason.name(), packet.out.size(),
                   packet.original.data.size(), packet.first_difference());
        misses++;
      end
      check(misses == 0, $sformatf("decompress: %0d of %0d frames not rebuilt to the original",
                                   misses, packets.size()));
    end else begin
      foreach (packets[i]) begin
        ctx_packet packet;
        packet = packets[i];
        if (packet.delivered && packet.meta.mode == MODE_COMPRESS &&
            packet.meta.reason == REASON_NONE && packet.packet_type() >= 0)
          continue;
        if (misses < 20)
          $display("MISS %s: delivered %0b dropped %0b mode %s reason %s, expected compressed",
                   packet.original.case_name, packet.delivered, packet.dropped,
                   packet.meta.mode.name(), packet.meta.reason.name());
        misses++;
      end
      check(misses == 0, $sformatf("compress: %0d of %0d frames not compressed", misses,
                                   packets.size()));
    end

    if (table_file != 0) begin
      $fwrite(table_file, "\n# %s: both ports loaded with learned flows of six kinds, ", mode);
      $fwrite(table_file, "size = the original frame; ingress = mean ingress bytes; targets from ");
      $fwrite(table_file, "the ingress frames, each at least 64 bytes; rebuilt = measured against ");
      $fwrite(table_file, "the Ethernet rate of the original size\n");
      $fwrite(table_file, "%10s %6s %5s %4s %6s %8s %9s %9s %9s %7s %9s %7s %7s %7s %5s  %s\n",
              "mode", "growth", "size", "port", "frames", "ingress", "admission", "measured",
              "ethernet", "ratio", "bare", "ratio", "rebuilt", "delay", "max", "verdict");
    end
    below_ethernet = 0;
    below_bare = 0;
    limited = 0;
    lost = 0;
    band = "";
    worst_ethernet = 1.0e9;
    worst_bare = 1.0e9;
    worst_rebuilt = 1.0e9;
    worst_ethernet_at = "";
    worst_bare_at = "";
    worst_rebuilt_at = "";
    delay_sum = 0.0;
    delay_points = 0;
    delay_max = 0;
    foreach (points[n]) begin
      pmap_rate_point point;
      real ethernet_target[PORTS];
      real bare_target[PORTS];
      real limit_target[PORTS];
      int limited_frames[PORTS];
      real ingress[PORTS];
      point = points[n];
      measure_point(point);
      if (point.lost[0] == 0 && point.lost[1] == 0)
        perf_targets(point, ethernet_target, bare_target, limit_target, limited_frames, ingress);
      for (int p = 0; p < PORTS; p++) begin
        real ethernet;
        real bare;
        real rebuilt;
        bit in_band;
        string verdict;
        verdict = "ok";
        if (point.lost[p] != 0) begin
          lost++;
          fail($sformatf("%s %0d bytes port %0d: %0d frames not delivered", mode, point.size, p,
                         point.lost[p]));
          if (table_file != 0)
            $fwrite(table_file, "%10s %6d %5d %4d %6d %8s LOST\n", mode, point.growth,
                    point.size, p, point.frames, "-");
          continue;
        end
        ethernet = point.packet_rate[p] / ethernet_target[p];
        bare = point.packet_rate[p] / bare_target[p];
        rebuilt = point.packet_rate[p] / ethernet_rate(point.size);
        in_band = limited_frames[p] != 0;
        if (ethernet < 1.0) begin
          verdict = "BELOW ETHERNET";
          below_ethernet++;
          fail($sformatf("%s %0d bytes port %0d: %.2f Mpps, the Ethernet rate of its frames is %.2f",
                         mode, point.size, p, point.packet_rate[p] / 1.0e6,
                         ethernet_target[p] / 1.0e6));
        end else if (bare < 1.0 && in_band && point.packet_rate[p] >= limit_target[p]) begin
          verdict = "known limit";
          limited++;
          band = {band, $sformatf(" %0d/%0d/%0d %.1f/%.1f/%.1f", point.size, p, limited_frames[p],
                                  point.packet_rate[p] / 1.0e6, limit_target[p] / 1.0e6,
                                  bare_target[p] / 1.0e6)};
        end else if (bare < 1.0 && in_band) begin
          verdict = "BELOW LISTED";
          below_bare++;
          fail($sformatf("%s %0d bytes port %0d: %.2f Mpps, below the %.2f Mpps of %0d frames of listed sizes at their listed rates and the rest at the bare byte rate",
                         mode, point.size, p, point.packet_rate[p] / 1.0e6, limit_target[p] / 1.0e6,
                         limited_frames[p]));
        end else if (bare < 1.0) begin
          verdict = "BELOW BARE";
          below_bare++;
          fail($sformatf("%s %0d bytes port %0d: %.2f Mpps, the bare byte rate of its frames is %.2f",
                         mode, point.size, p, point.packet_rate[p] / 1.0e6, bare_target[p] / 1.0e6));
        end
        if (ethernet < worst_ethernet) begin
          worst_ethernet = ethernet;
          worst_ethernet_at = $sformatf("%0d bytes port %0d (%.1f against %.1f Mpps)", point.size,
                                        p, point.packet_rate[p] / 1.0e6, ethernet_target[p] / 1.0e6);
        end
        if (bare < worst_bare && verdict != "known limit") begin
          worst_bare = bare;
          worst_bare_at = $sformatf("%0d bytes port %0d (%.1f against %.1f Mpps)", point.size, p,
                                    point.packet_rate[p] / 1.0e6, bare_target[p] / 1.0e6);
        end
        if (rebuilt < worst_rebuilt) begin
          worst_rebuilt = rebuilt;
          worst_rebuilt_at = $sformatf("%0d bytes port %0d (%.1f against %.1f Mpps)", point.size,
                                       p, point.packet_rate[p] / 1.0e6,
                                       ethernet_rate(point.size) / 1.0e6);
        end
        delay_sum += point.delay_mean[p];
        delay_points++;
        if (point.delay_max[p] > delay_max) delay_max = point.delay_max[p];
        if (table_file != 0)
          $fwrite(table_file,
                  "%10s %6d %5d %4d %6d %8.1f %9.4f %9.2f %9.2f %7.3f %9.2f %7.3f %7.3f %7.2f %5d  %s\n",
                  mode, point.growth, point.size, p, point.measured[p], ingress[p],
                  point.admission_rate[p], point.packet_rate[p] / 1.0e6,
                  ethernet_target[p] / 1.0e6, ethernet, bare_target[p] / 1.0e6, bare, rebuilt,
                  point.delay_mean[p], point.delay_max[p], verdict);
      end
    end

    $display("INFO throughput %s: %0d sizes from %0d to %0d bytes, both ports, %0d frames, %0d not %s",
             mode, points.size(), points[0].size, points[$].size, packets.size(), misses, outcome);
    $display("INFO throughput %s: %0d IR, %0d IR-DYN and %0d compressed packets, %0d bytes in and %0d out",
             mode, types[PMAP_PACKET_IR], types[PMAP_PACKET_IR_DYN],
             types[PMAP_PACKET_COMPRESSED], bytes_in, bytes_out);
    $display("INFO throughput %s: lowest Ethernet ratio %.3f at %s; lowest bare ratio %.3f at %s",
             mode, worst_ethernet, worst_ethernet_at, worst_bare, worst_bare_at);
    if (decompress)
      $display("INFO throughput %s: lowest ratio to the Ethernet rate of the rebuilt size %.3f at %s",
               mode, worst_rebuilt, worst_rebuilt_at);
    $display("INFO throughput %s: admission delay mean %.2f, at most %0d enabled cycles", mode,
             delay_points == 0 ? 0.0 : delay_sum / real'(delay_points), delay_max);
    if (limited != 0)
      $display("INFO throughput %s known limit (size/port/frames listed measured/limit/bare Mpps):%s", mode, band);
    $display("INFO throughput %s: %0d points below the Ethernet rate, %0d below the bare rate outside the known limit, %0d in the known limit, %0d with losses",
             mode, below_ethernet, below_bare, limited, lost);
  endfunction

  // compression then decompression traffic over the sweep sizes
  task automatic throughput_modes(string sweep, int unsigned sweep_sizes[$], int unsigned span,
                                  int table_file);
    pmap_frame templates[$];
    int unsigned sizes[$];
    string modes[2] = '{"compress", "decompress"};
    logic [15:0] label;
    int renew_every;
    longint start_cycle;
    longint start_enabled;

    // the CI sweep keeps a short selection around the beat and window edges
    if (sweep == "full") begin
      sizes = sweep_sizes;
      renew_every = 4;
    end else begin
      sizes = '{64, 65, 69, 70, 100, 112, 113, 128, 129, 160, 192, 193, 256, 512, 1024, 1518};
      renew_every = 1;
    end

    load_case("perf_flows", templates);
    if (!perf_templates(templates)) return;
    program_context();
    program_kinds();
    label = PERF_FIRST_LABEL;

    foreach (modes[m]) begin
      pmap_rate_point points[$];
      ctx_packet packets[$];
      ctx_clear();
      ctx_tracking = 1'b1;
      start_cycle = cycle;
      start_enabled = enabled_cycle;
      perf_sweep(modes[m], sizes, span, renew_every, label, points, packets);
      check(cycle - start_cycle == enabled_cycle - start_enabled,
            $sformatf("%s: pipe_en fell for %0d cycles with every sink ready", modes[m],
                      (cycle - start_cycle) - (enabled_cycle - start_enabled)));
      if (points.size() != 0) perf_report(modes[m], points, table_file, packets);
      $display("INFO throughput %s sweep took %0d cycles", modes[m], cycle - start_cycle);
      ctx_tracking = 1'b0;
      ctx_clear();
    end
  endtask
