package pmap_ctx_engine_ref_pkg;

  // Sequential models of the compressor and decompressor context state, the state word
  // layouts and the CRC, written from the interface specification.

  localparam int STATE_NONE = 0;
  localparam int STATE_STATIC = 1;
  localparam int STATE_FULL = 2;

  localparam int TYPE_COMPRESSED = 0;
  localparam int TYPE_IR_DYN = 1;
  localparam int TYPE_IR = 2;

  localparam int PROFILE_UDP = 1;
  localparam int PROFILE_RTP = 2;
  localparam int MASK16 = 32'h0000_FFFF;

  localparam int MODE_U = 0;
  localparam int MODE_O = 1;
  localparam int MODE_R = 2;

  localparam int ELEMENT_ACK = 0;
  localparam int ELEMENT_NACK = 1;
  localparam int ELEMENT_STATIC_NACK = 2;

  localparam int UNACK_MAX = 16383;

  localparam int OUTCOME_NOT_CHECKED = 0;
  localparam int OUTCOME_PASS = 1;
  localparam int OUTCOME_WRAP = 2;
  localparam int OUTCOME_PREV = 3;
  localparam int OUTCOME_STRIDE = 4;
  localparam int OUTCOME_FAIL = 5;

  localparam int REASON_NONE = 0;
  localparam int REASON_FORMAT = 10;
  localparam int REASON_CTX_STATE = 9;
  localparam int REASON_CRC = 11;

  localparam int FEEDBACK_ACK = 0;
  localparam int FEEDBACK_NACK = 1;
  localparam int FEEDBACK_STATIC_NACK = 2;
  localparam int FEEDBACK_MODE_U = 0;
  localparam int FEEDBACK_MODE_R = 2;

  localparam int FORMAT_COUNT = 16;
  localparam int IMAGE_BYTES = 72;
  localparam int COLUMN_REACH = 32;
  localparam int END_BYTES = 12;
  localparam int PREFIX_MAX = 48;

  typedef logic [383:0] word_t;
  typedef byte unsigned byte_q[$];

  // ---------------------------------------------------------------- tables

  typedef struct {
    int kind;
    bit ipv6;
    int loss_window;
    int failure_limit;
    int refresh_packets;
    int refresh_time;
    int ir_format;
    int ir_dyn_format;
    int format_mask;
    int sn_width_min;
    int ts_width_min;
    int mode;
    int ack_interval;
  } profile_t;

  typedef struct {
    int packet_type;
    int crc_index;
    bit carries_length;
    bit carries_marker;
    bit carries_ip_id;
    int k_sn;
    int k_ts;
    int p_sn;
    int p_ts;
  } format_t;

  typedef struct {
    int          width;
    logic [31:0] polynomial;
    logic [31:0] initial_value;
    logic [31:0] final_xor;
    bit          reflect_in;
    bit          reflect_out;
  } crc_config_t;

  function automatic logic [255:0] profile_raw(profile_t profile);
    logic [255:0] raw;
    raw = '0;
    raw[1:0] = 2'(profile.kind);
    raw[2] = profile.ipv6;
    raw[12:8] = 5'(profile.loss_window);
    raw[19:16] = 4'(profile.failure_limit);
    raw[47:32] = 16'(profile.refresh_packets);
    raw[63:48] = 16'(profile.refresh_time);
    raw[131:128] = 4'(profile.ir_format);
    raw[135:132] = 4'(profile.ir_dyn_format);
    raw[159:144] = 16'(profile.format_mask);
    raw[164:160] = 5'(profile.sn_width_min);
    raw[172:168] = 5'(profile.ts_width_min);
    raw[65:64] = 2'(profile.mode);
    raw[79:72] = 8'(profile.ack_interval);
    return raw;
  endfunction

  function automatic logic [127:0] format_raw(format_t format);
    logic [127:0] raw;
    raw = '0;
    raw[1:0] = 2'(format.packet_type);
    raw[3:2] = 2'(format.crc_index);
    raw[4] = format.carries_length;
    raw[5] = format.carries_marker;
    raw[6] = format.carries_ip_id;
    raw[12:8] = 5'(format.k_sn);
    raw[21:16] = 6'(format.k_ts);
    raw[39:32] = 8'(format.p_sn);
    raw[47:40] = 8'(format.p_ts);
    return raw;
  endfunction

  function automatic int crc_width(int index);
    case (index)
      0: return 3;
      1: return 7;
      2: return 8;
      default: return 32;
    endcase
  endfunction

  function automatic logic [31:0] width_mask(int width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
  endfunction

  // ---------------------------------------------------------------- crc

  function automatic logic [31:0] crc_compute(crc_config_t setting, byte_q message);
    logic [31:0] register;
    logic [31:0] mask;
    logic [31:0] result;
    mask = width_mask(setting.width);
    register = setting.initial_value & mask;
    foreach (message[index]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        logic message_bit;
        logic feedback;
        message_bit = setting.reflect_in ? message[index][bit_index] : message[index][7-bit_index];
        feedback = register[setting.width-1] ^ message_bit;
        register = (register << 1) & mask;
        if (feedback) register ^= setting.polynomial & mask;
      end
    end
    result = register;
    if (setting.reflect_out) begin
      result = '0;
      for (int bit_index = 0; bit_index < setting.width; bit_index++) begin
        result[bit_index] = register[setting.width-1-bit_index];
      end
    end
    return (result ^ setting.final_xor) & mask;
  endfunction

  // linear term of one bit of the byte that ends an image distance bytes before its end
  function automatic logic [31:0] crc_column(crc_config_t setting, int distance, int bit_index);
    byte_q zeros;
    byte_q single;
    for (int index = 0; index < IMAGE_BYTES; index++) zeros.push_back(8'h00);
    single = zeros;
    single[IMAGE_BYTES-1-distance] = 8'(1 << bit_index);
    return crc_compute(setting, single) ^ crc_compute(setting, zeros);
  endfunction

  // ---------------------------------------------------------------- interval decoding

  function automatic logic [31:0] field_mask(int width);
    return width_mask(width);
  endfunction

  // the one value in [ref - p, ref - p + 2^k - 1] mod 2^n whose low k bits are received
  function automatic logic [31:0] interval_decode(logic [31:0] reference, int k, int p,
                                                  logic [31:0] received, int n);
    logic [31:0] low_end;
    logic [31:0] offset;
    if (k >= n) return received & field_mask(n);
    low_end = (reference - 32'(p)) & field_mask(n);
    offset  = (received - low_end) & field_mask(k);
    return (low_end + offset) & field_mask(n);
  endfunction

  function automatic int sign8(int value);
    return (value >= 128) ? value - 256 : value;
  endfunction

  // ---------------------------------------------------------------- compressor

  typedef struct {
    int state;
    int update_repeat;
    int offset_repeat;
    int block_count;
    bit df;
    bit padding;
    bit checksum_present;
    int payload_type;
    int refresh_count;
    int refresh_time;
    int sn_current_low;
    int sn_current_high;
    int sn_previous_low;
    int sn_previous_high;
    bit [31:0] ts_current_low;
    bit [31:0] ts_current_high;
    bit [31:0] ts_previous_low;
    bit [31:0] ts_previous_high;
    int dts;
    int did;
    int residue;
    int tos;
    int ttl;
    int mode;
    int tag;
    int pending;
    int unack;
    int sent_high;
  } comp_state_t;

  function automatic word_t comp_pack(comp_state_t state);
    word_t word;
    word = '0;
    word[1:0] = 2'(state.state);
    word[8:4] = 5'(state.update_repeat);
    word[13:9] = 5'(state.offset_repeat);
    word[18:14] = 5'(state.block_count);
    word[22] = state.df;
    word[23] = state.padding;
    word[24] = state.checksum_present;
    word[31:25] = 7'(state.payload_type);
    word[47:32] = 16'(state.refresh_count);
    word[63:48] = 16'(state.refresh_time);
    word[79:64] = 16'(state.sn_current_low);
    word[95:80] = 16'(state.sn_current_high);
    word[111:96] = 16'(state.sn_previous_low);
    word[127:112] = 16'(state.sn_previous_high);
    word[159:128] = state.ts_current_low;
    word[191:160] = state.ts_current_high;
    word[223:192] = state.ts_previous_low;
    word[255:224] = state.ts_previous_high;
    word[271:256] = 16'(state.dts);
    word[287:272] = 16'(state.did);
    word[303:288] = 16'(state.residue);
    word[311:304] = 8'(state.tos);
    word[319:312] = 8'(state.ttl);
    word[3:2] = 2'(state.mode);
    word[21:20] = 2'(state.unack >> 12);
    word[335:320] = 16'(state.pending);
    word[339:336] = 4'(state.tag);
    word[351:340] = 12'(state.unack);
    word[367:352] = 16'(state.sent_high);
    return word;
  endfunction

  // reserved bits of a word are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic comp_state_t comp_unpack(word_t word);
    comp_state_t state;
    state.state = int'(word[1:0]);
    state.update_repeat = int'(word[8:4]);
    state.offset_repeat = int'(word[13:9]);
    state.block_count = int'(word[18:14]);
    state.df = word[22];
    state.padding = word[23];
    state.checksum_present = word[24];
    state.payload_type = int'(word[31:25]);
    state.refresh_count = int'(word[47:32]);
    state.refresh_time = int'(word[63:48]);
    state.sn_current_low = int'(word[79:64]);
    state.sn_current_high = int'(word[95:80]);
    state.sn_previous_low = int'(word[111:96]);
    state.sn_previous_high = int'(word[127:112]);
    state.ts_current_low = word[159:128];
    state.ts_current_high = word[191:160];
    state.ts_previous_low = word[223:192];
    state.ts_previous_high = word[255:224];
    state.dts = int'(word[271:256]);
    state.did = int'(word[287:272]);
    state.residue = int'(word[303:288]);
    state.tos = int'(word[311:304]);
    state.ttl = int'(word[319:312]);
    state.mode = int'(word[3:2]);
    state.unack = int'({word[21:20], word[351:340]});
    state.pending = int'(word[335:320]);
    state.tag = int'(word[339:336]);
    state.sent_high = int'(word[367:352]);
    return state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a compressor packet's own fields
  typedef struct {
    int sn;
    int ts_scaled;
    int ip_id;
    int residue;
    int tos;
    int ttl;
    bit df;
    bit checksum_present;
    bit padding;
    int payload_type;
    bit marker;
    bit lengths_inferable;
    int now;
    bit growth_ok[FORMAT_COUNT+2];
  } comp_packet_t;

  typedef struct {
    int packet_type;
    int format;
    int sn;
    int dts;
    int did;
    bit growth;
    int state;
    bit inverted_window;
    bit whole_inverted;
    bit late_refresh;
    bit implied_miss;
    bit high_half_miss;
    bit limit;
  } comp_outcome_t;

  // serial order over 16 bits, or over 32 bits for TS_scaled
  function automatic bit serial_above(bit [31:0] b, bit [31:0] a, bit ts = 0);
    return ((b - a) & (ts ? 32'h8000_0000 : 32'h0000_8000)) == 0;
  endfunction

  function automatic bit [31:0] serial_lowest(bit [31:0] a, bit [31:0] b, bit ts = 0);
    return serial_above(b, a, ts) ? a : b;
  endfunction

  function automatic bit [31:0] serial_highest(bit [31:0] a, bit [31:0] b, bit ts = 0);
    return serial_above(b, a, ts) ? b : a;
  endfunction

  function automatic bit window_fit(bit [31:0] value, int k, bit [31:0] p, bit [31:0] low,
                                    bit [31:0] high, bit ts = 0);
    bit [31:0] mask;
    bit [31:0] a;
    bit [31:0] b;
    mask = ts ? 32'hFFFF_FFFF : MASK16;
    a = (value - high + p) & mask;
    b = (value - low + p) & mask;
    return (a <= b) && (b <= (32'd1 << k) - 1);
  endfunction

  // a timestamp fit over 32 bits that the low 16 bits alone would have accepted
  function automatic bit high_half_only(bit [31:0] value, int k, bit [31:0] p, bit [31:0] low,
                                        bit [31:0] high);
    return !window_fit(value, k, p, low, high, 1) && window_fit(value, k, p, low, high, 0);
  endfunction

  // both ends inside the interval but in the wrong order, which only a span past 2^15 gives
  function automatic bit inverted_fit(int value, int k, int p, int low, int high);
    int a;
    int b;
    a = (value - high + p) & MASK16;
    b = (value - low + p) & MASK16;
    return (a > b) && (a <= (1 << k) - 1);
  endfunction

  // a above b, which every narrower width rejects and the whole width still accepts
  function automatic bit ends_inverted(int value, int p, int low, int high);
    return ((value - high + p) & MASK16) > ((value - low + p) & MASK16);
  endfunction

  // conservative range of one field
  function automatic void comp_range(comp_state_t state, bit ts, output bit [31:0] low,
                                     output bit [31:0] high);
    bit [31:0] current_low;
    bit [31:0] current_high;
    bit [31:0] previous_low;
    bit [31:0] previous_high;
    current_low   = ts ? state.ts_current_low : state.sn_current_low;
    current_high  = ts ? state.ts_current_high : state.sn_current_high;
    previous_low  = ts ? state.ts_previous_low : state.sn_previous_low;
    previous_high = ts ? state.ts_previous_high : state.sn_previous_high;
    if (state.block_count != 0) begin
      low  = serial_lowest(previous_low, current_low, ts);
      high = serial_highest(previous_high, current_high, ts);
    end else begin
      low  = previous_low;
      high = previous_high;
    end
  endfunction

  // a tag never takes the value zero, which marks no context
  function automatic int tag_after(int tag);
    return ((tag == 0) || (tag == 15)) ? 1 : tag + 1;
  endfunction

  function automatic bit below_half(int difference);
    return (difference & MASK16) < 32768;
  endfunction

  // the state a control insert writes: zero, with the next tag for a compression key
  function automatic word_t comp_insert(word_t found_word, bit compression);
    comp_state_t state;
    state = comp_unpack('0);
    if (compression) state.tag = tag_after(comp_unpack(found_word).tag);
    return comp_pack(state);
  endfunction

  typedef struct {
    int kind;
    int mode;
    int tag;
    int sn;
  } element_t;

  typedef struct {
    bit stale;
    bit mode_change;
    bit confirm;
    bit rotate;
  } element_outcome_t;

  // one feedback element applied to a compressor context
  function automatic word_t comp_element(word_t found_word, profile_t profile, element_t element,
                                         output element_outcome_t outcome);
    comp_state_t state;
    int          sn_high;
    bit          zero_nack;
    int          asked;
    bit          acting;
    state = comp_unpack(found_word);
    outcome = '{default: 0};
    zero_nack = (element.kind == ELEMENT_STATIC_NACK) && (element.tag == 0);
    if ((element.tag != state.tag) && !zero_nack) begin
      outcome.stale = 1;
      return found_word;
    end
    sn_high = state.sent_high;
    asked = zero_nack ? state.mode : element.mode;
    if (asked != state.mode) begin
      outcome.mode_change = 1;
      state.mode = asked;
      if (state.state == STATE_FULL) state.state = STATE_STATIC;
      state.update_repeat = profile.loss_window;
      state.pending = (sn_high + 1) & MASK16;
      state.unack = 0;
    end
    acting = (state.mode == MODE_O) || (state.mode == MODE_R);
    if (!acting) return comp_pack(state);
    case (element.kind)
      ELEMENT_ACK: begin
        outcome.confirm = below_half(element.sn - state.pending) &&
            below_half(sn_high - element.sn);
        if (outcome.confirm) begin
          state.state = STATE_FULL;
          state.update_repeat = 0;
          state.pending = element.sn;
          state.unack = 0;
          if (state.mode == MODE_R) begin
            state.offset_repeat = 0;
            if ((state.block_count != 0) && below_half(element.sn - state.sn_current_low) &&
                below_half(state.sn_current_high - element.sn) &&
                below_half(element.sn - state.sn_previous_high - 1)) begin
              outcome.rotate = 1;
              state.sn_previous_low = state.sn_current_low;
              state.sn_previous_high = state.sn_current_high;
              state.ts_previous_low = state.ts_current_low;
              state.ts_previous_high = state.ts_current_high;
              state.block_count = 0;
            end
          end
        end else if (!outcome.mode_change) begin
          outcome.stale = 1;
        end
      end
      ELEMENT_NACK: begin
        if (state.state == STATE_FULL) state.state = STATE_STATIC;
        state.update_repeat = profile.loss_window;
        state.pending = (sn_high + 1) & MASK16;
        state.unack = 0;
      end
      default: begin
        state.state = STATE_NONE;
        state.update_repeat = profile.loss_window;
        state.pending = (sn_high + 1) & MASK16;
        state.unack = 0;
      end
    endcase
    return comp_pack(state);
  endfunction

  // one packet of a compressor context, returning the state it leaves
  function automatic word_t comp_step(word_t found_word, bit learned, profile_t profile,
                                      format_t formats[FORMAT_COUNT], comp_packet_t packet,
                                      output comp_outcome_t outcome);
    comp_state_t        found;
    comp_state_t        state;
    bit                 rtp;
    bit                 ipv4;
    bit                 started;
    int                 sn;
    bit          [31:0] ts;
    int                 dts;
    int                 did;
    bit                 dynamic_change;
    bit                 offset_change;
    bit                 refresh;
    bit          [31:0] sn_low;
    bit          [31:0] sn_high;
    bit          [31:0] ts_low;
    bit          [31:0] ts_high;
    bit                 carries_offsets;
    bit                 growth_ok;
    bit                 reliable;
    bit                 limit;
    bit                 sent_past;
    int                 sent_state;

    rtp = profile.kind == PROFILE_RTP;
    ipv4 = !profile.ipv6;
    found = comp_unpack(found_word);
    state = found;
    started = learned || ((found.state == STATE_NONE) && (found.update_repeat == 0));

    // sequence number and offsets
    if (rtp) sn = packet.sn & MASK16;
    else if (started) sn = 0;
    else sn = (found.residue + 1) & MASK16;
    ts  = rtp ? packet.ts_scaled : 0;
    dts = rtp ? ((packet.ts_scaled - sn) & MASK16) : 0;
    did = ipv4 ? ((packet.ip_id - sn) & MASK16) : 0;

    if (started) begin
      state.state = STATE_NONE;
      state.update_repeat = profile.loss_window;
      state.offset_repeat = 0;
      state.block_count = 0;
      state.refresh_count = 0;
      state.refresh_time = packet.now;
      state.sn_current_low = sn;
      state.sn_current_high = sn;
      state.sn_previous_low = sn;
      state.sn_previous_high = sn;
      state.ts_current_low = ts;
      state.ts_current_high = ts;
      state.ts_previous_low = ts;
      state.ts_previous_high = ts;
      state.df = packet.df;
      state.padding = packet.padding;
      state.checksum_present = packet.checksum_present;
      state.payload_type = packet.payload_type;
      state.tos = packet.tos;
      state.ttl = packet.ttl;
      state.dts = dts;
      state.did = did;
      state.residue = rtp ? packet.residue : MASK16;
      state.mode = MODE_U;
      state.tag = tag_after(found.tag);
      state.pending = sn;
      state.unack = 0;
      state.sent_high = sn;
    end
    reliable = state.mode == MODE_R;

    // a learned packet that is passed still leaves its start state
    if (learned) found = state;

    dynamic_change = (packet.tos != state.tos) || (packet.ttl != state.ttl) ||
        (packet.df != state.df) || (packet.checksum_present != state.checksum_present) ||
        (packet.padding != state.padding) || (packet.payload_type != state.payload_type) ||
        (rtp && (packet.residue != state.residue));
    if (dynamic_change) begin
      state.update_repeat = profile.loss_window;
      if (state.state == STATE_FULL) state.state = STATE_STATIC;
      state.unack = 0;
    end
    // the far end learns the checksum flag from an IR only
    if (packet.checksum_present != state.checksum_present) state.state = STATE_NONE;
    offset_change = (dts != state.dts) || (did != state.did);
    if (offset_change) state.offset_repeat = profile.loss_window;

    // range as found, and the pending SN of a change against the highest SN sent
    comp_range(state, 0, sn_low, sn_high);
    comp_range(state, 1, ts_low, ts_high);
    sent_past = below_half(sn - state.sent_high - 1);
    if (dynamic_change || offset_change) begin
      state.pending = sent_past ? sn : (state.sent_high + 1) & MASK16;
    end

    // a count at or past N is left by a commit that lowered N
    outcome.late_refresh = (profile.refresh_packets != 0) &&
        (state.refresh_count >= profile.refresh_packets);
    refresh = ((profile.refresh_packets != 0) &&
               ((state.refresh_count == 0) || (state.refresh_count >= profile.refresh_packets))) ||
        ((profile.refresh_time != 0) &&
         (((packet.now - state.refresh_time) & MASK16) >= profile.refresh_time));

    outcome.format = 0;
    outcome.inverted_window = 0;
    outcome.whole_inverted = 0;
    outcome.implied_miss = 0;
    outcome.high_half_miss = 0;
    if ((state.state == STATE_NONE) || refresh) begin
      outcome.packet_type = TYPE_IR;
    end else if (state.state == STATE_STATIC) begin
      outcome.packet_type = TYPE_IR_DYN;
    end else begin
      outcome.packet_type = TYPE_IR_DYN;
      for (int index = 0; index < FORMAT_COUNT; index++) begin
        format_t format;
        bit      carries_ts;
        bit      fits;
        format = formats[index];
        carries_ts = format.k_ts != 0;
        fits = (format.packet_type == 0) && (format.k_sn >= 1) && (format.k_sn <= 16) &&
            ((format.k_ts <= 16) || (format.k_ts == 32)) && profile.format_mask[index];
        if ((carries_ts || format.carries_marker) && !rtp) fits = 0;
        if (format.carries_ip_id && !ipv4) fits = 0;
        if (format.k_sn < profile.sn_width_min) fits = 0;
        if (carries_ts && (format.k_ts != 32) && (format.k_ts < profile.ts_width_min)) fits = 0;
        if (fits && (format.k_sn < 16) && inverted_fit(
                sn, format.k_sn, sign8(format.p_sn), sn_low, sn_high
            ))
          outcome.inverted_window = 1;
        if ((format.k_sn < 16) && !window_fit(sn, format.k_sn, sign8(format.p_sn), sn_low, sn_high))
          fits = 0;
        if (fits && carries_ts && (format.k_ts < 32) && high_half_only(
                ts, format.k_ts, sign8(format.p_ts), ts_low, ts_high
            ))
          outcome.high_half_miss = 1;
        if (fits && rtp && !carries_ts && high_half_only(ts, 16, 32768, ts_low, ts_high))
          outcome.high_half_miss = 1;
        if (carries_ts && (format.k_ts < 32) && !window_fit(
                ts, format.k_ts, sign8(format.p_ts), ts_low, ts_high, 1
            ))
          fits = 0;
        // a timestamp left out is rebuilt from SN + DTS with p = 32,768
        if (rtp && !carries_ts && !window_fit(ts, 16, 32768, ts_low, ts_high, 1)) begin
          if (fits) outcome.implied_miss = 1;
          fits = 0;
        end
        if ((state.offset_repeat != 0) &&
            !((!rtp || carries_ts) && (!ipv4 || format.carries_ip_id)))
          fits = 0;
        if (packet.marker && !format.carries_marker) fits = 0;
        if (!format.carries_length && !packet.lengths_inferable) fits = 0;
        if (fits) begin
          outcome.packet_type = TYPE_COMPRESSED;
          outcome.format = index;
          outcome.whole_inverted = (format.k_sn >= 16) &&
              ends_inverted(sn, sign8(format.p_sn), sn_low, sn_high);
          break;
        end
      end
    end
    outcome.state = state.state;
    sent_state = state.state;
    limit = reliable && (state.state == STATE_FULL) && (state.unack == UNACK_MAX);

    case (outcome.packet_type)
      TYPE_IR: begin
        outcome.format = profile.ir_format;
        carries_offsets = 1;
        growth_ok = packet.growth_ok[FORMAT_COUNT];
      end
      TYPE_IR_DYN: begin
        outcome.format = profile.ir_dyn_format;
        carries_offsets = 1;
        growth_ok = packet.growth_ok[FORMAT_COUNT+1];
      end
      default: begin
        carries_offsets = (!rtp || (formats[outcome.format].k_ts != 0)) &&
            (!ipv4 || formats[outcome.format].carries_ip_id);
        growth_ok = packet.growth_ok[outcome.format];
      end
    endcase
    outcome.sn = sn;
    outcome.dts = dts;
    outcome.did = did;
    outcome.growth = !growth_ok;
    if (!growth_ok) return comp_pack(found);

    // the update; in R the current block grows to L and only a confirming ACK closes it
    if (state.block_count == 0) begin
      state.sn_current_low  = sn;
      state.sn_current_high = sn;
      state.ts_current_low  = ts;
      state.ts_current_high = ts;
    end else begin
      state.sn_current_low  = serial_lowest(state.sn_current_low, sn);
      state.sn_current_high = serial_highest(state.sn_current_high, sn);
      state.ts_current_low  = serial_lowest(state.ts_current_low, ts, 1);
      state.ts_current_high = serial_highest(state.ts_current_high, ts, 1);
    end
    if (reliable) begin
      if (state.block_count < profile.loss_window) state.block_count++;
    end else begin
      state.block_count++;
    end
    if (!reliable && (state.block_count >= profile.loss_window)) begin
      state.sn_previous_low = state.sn_current_low;
      state.sn_previous_high = state.sn_current_high;
      state.ts_previous_low = state.ts_current_low;
      state.ts_previous_high = state.ts_current_high;
      state.block_count = 0;
    end
    state.df = packet.df;
    state.padding = packet.padding;
    state.checksum_present = packet.checksum_present;
    state.payload_type = packet.payload_type;
    state.tos = packet.tos;
    state.ttl = packet.ttl;
    state.dts = dts;
    state.did = did;
    state.residue = rtp ? packet.residue : sn;
    if (sent_past) state.sent_high = sn;
    if (profile.refresh_packets == 0) begin
      state.refresh_count = 0;
    end else begin
      state.refresh_count = state.refresh_count + 1;
      if (state.refresh_count >= profile.refresh_packets) state.refresh_count = 0;
    end
    if (outcome.packet_type == TYPE_IR) state.refresh_time = packet.now;
    if (!reliable && (outcome.packet_type != TYPE_COMPRESSED) && (state.update_repeat != 0)) begin
      state.update_repeat--;
      if (state.update_repeat == 0) state.state = STATE_FULL;
    end
    if (!reliable && carries_offsets && (state.offset_repeat != 0)) state.offset_repeat--;
    if (state.unack < UNACK_MAX) state.unack++;
    if (limit) begin
      state.state = STATE_STATIC;
      state.update_repeat = profile.loss_window;
      state.sn_current_low = sn;
      state.sn_current_high = sn;
      state.sn_previous_low = sn;
      state.sn_previous_high = sn;
      state.ts_current_low = ts;
      state.ts_current_high = ts;
      state.ts_previous_low = ts;
      state.ts_previous_high = ts;
      state.block_count = 0;
      state.pending = (state.sent_high + 1) & MASK16;
      state.unack = 0;
    end
    if (reliable && (sent_state == STATE_STATIC) && (state.unack >= 2 * profile.loss_window)) begin
      state.state = STATE_NONE;
    end
    outcome.limit = limit;
    return comp_pack(state);
  endfunction

  // ---------------------------------------------------------------- decompressor

  typedef struct {
    int          state;
    int          failures;
    bit          df;
    bit          padding;
    bit          checksum_present;
    int          payload_type;
    int          sn_ref;
    int          sn_ref_prev;
    logic [31:0] ts_ref;
    logic [31:0] ts_ref_prev;
    int          dts;
    int          did;
    int          dts_prev;
    int          did_prev;
    logic [31:0] residue;
    int          stride;
    int          tos;
    int          ttl;
    int          seen_mode;
    int          seen_tag;
    int          ack_count;
  } decomp_state_t;

  function automatic word_t decomp_pack(decomp_state_t state);
    word_t word;
    word = '0;
    word[1:0] = 2'(state.state);
    word[11:4] = 8'(state.failures);
    word[22] = state.df;
    word[23] = state.padding;
    word[24] = state.checksum_present;
    word[31:25] = 7'(state.payload_type);
    word[47:32] = 16'(state.sn_ref);
    word[63:48] = 16'(state.sn_ref_prev);
    word[95:64] = state.ts_ref;
    word[127:96] = state.ts_ref_prev;
    word[143:128] = 16'(state.dts);
    word[159:144] = 16'(state.did);
    word[175:160] = 16'(state.dts_prev);
    word[191:176] = 16'(state.did_prev);
    word[223:192] = state.residue;
    word[239:224] = 16'(state.stride);
    word[247:240] = 8'(state.tos);
    word[255:248] = 8'(state.ttl);
    word[257:256] = 2'(state.seen_mode);
    word[263:260] = 4'(state.seen_tag);
    word[271:264] = 8'(state.ack_count);
    return word;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decomp_state_t decomp_unpack(word_t word);
    decomp_state_t state;
    state.state = int'(word[1:0]);
    state.failures = int'(word[11:4]);
    state.df = word[22];
    state.padding = word[23];
    state.checksum_present = word[24];
    state.payload_type = int'(word[31:25]);
    state.sn_ref = int'(word[47:32]);
    state.sn_ref_prev = int'(word[63:48]);
    state.ts_ref = word[95:64];
    state.ts_ref_prev = word[127:96];
    state.dts = int'(word[143:128]);
    state.did = int'(word[159:144]);
    state.dts_prev = int'(word[175:160]);
    state.did_prev = int'(word[191:176]);
    state.residue = word[223:192];
    state.stride = int'(word[239:224]);
    state.tos = int'(word[247:240]);
    state.ttl = int'(word[255:248]);
    state.seen_mode = int'(word[257:256]);
    state.seen_tag = int'(word[263:260]);
    state.ack_count = int'(word[271:264]);
    return state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a decompressor packet as the unpack delivers it, plus the CRC image around its fields
  typedef struct {
    int           packet_type;
    int           kind;
    bit           ipv6;
    int           k_sn;
    int           p_sn;
    int           k_ts;
    int           p_ts;
    bit           carries_ip_id;
    bit           carries_marker;
    bit           carries_length;
    int           crc_index;
    int           sn;
    logic [31:0]  ts_scaled;
    int           ip_id;
    logic [31:0]  crc;
    bit           checksum_end_error;
    // IR and IR-DYN fields
    bit           df;
    bit           padding;
    bit           checksum_present;
    int           payload_type;
    logic [31:0]  residue;
    int           stride;
    int           tos;
    int           ttl;
    int           dts;
    int           did;
    int           mode;
    int           incarnation;
    // image bytes before SN
    byte unsigned prefix[PREFIX_MAX];
    int           prefix_length;
  } decomp_packet_t;

  typedef struct {
    int          sn;
    logic [31:0] ts_scaled;
    int          dts;
    int          did;
  } candidate_t;

  // the element a packet draws, without its CID and carrier
  typedef struct {
    bit valid;
    int kind;
    int mode;
    int incarnation;
    int sn;
  } feedback_t;

  typedef struct {
    bit         dropped;
    int         reason;
    int         outcome;
    bit         rebuild;
    candidate_t winner;
    feedback_t  feedback;
  } decomp_outcome_t;

  // dynamic fields at the end of every image
  typedef struct {
    bit          df;
    bit          padding;
    bit          checksum_present;
    int          payload_type;
    logic [31:0] residue;
    int          stride;
    int          tos;
    int          ttl;
  } dynamic_t;

  function automatic dynamic_t state_dynamic(decomp_state_t state);
    dynamic_t dynamic;
    dynamic.df = state.df;
    dynamic.padding = state.padding;
    dynamic.checksum_present = state.checksum_present;
    dynamic.payload_type = state.payload_type;
    dynamic.residue = state.residue;
    dynamic.stride = state.stride;
    dynamic.tos = state.tos;
    dynamic.ttl = state.ttl;
    return dynamic;
  endfunction

  function automatic dynamic_t packet_dynamic(decomp_packet_t packet);
    dynamic_t dynamic;
    dynamic.df = packet.df;
    dynamic.padding = packet.padding;
    dynamic.checksum_present = packet.checksum_present;
    dynamic.payload_type = packet.payload_type;
    dynamic.residue = packet.residue;
    dynamic.stride = packet.stride;
    dynamic.tos = packet.tos;
    dynamic.ttl = packet.ttl;
    return dynamic;
  endfunction

  function automatic dynamic_t zero_dynamic();
    dynamic_t dynamic;
    dynamic.df = 0;
    dynamic.padding = 0;
    dynamic.checksum_present = 0;
    dynamic.payload_type = 0;
    dynamic.residue = '0;
    dynamic.stride = 0;
    dynamic.tos = 0;
    dynamic.ttl = 0;
    return dynamic;
  endfunction

  function automatic void push16(ref byte_q image, input int value);
    image.push_back(8'(value >> 8));
    image.push_back(8'(value));
  endfunction

  // An image from its fields in the specification's order. The UDP checksum is zero when the
  // flag is clear or for IP-only, and residue, stride and payload type are zero except for
  // UDP-RTP. A base term passes all_zero to clear every field the context or candidate gives.
  function automatic byte_q image_of(decomp_packet_t packet, int kind, candidate_t values,
                                     bit carries_ts, bit carries_length, int ip_length,
                                     int udp_checksum, dynamic_t dynamic, bit all_zero);
    byte_q image;
    bit    rtp;
    bit    checksum;
    rtp = kind == PROFILE_RTP;
    checksum = dynamic.checksum_present && ((kind == PROFILE_UDP) || rtp) && !all_zero;
    for (int index = 0; index < packet.prefix_length; index++)
    image.push_back(packet.prefix[index]);
    push16(image, all_zero ? 0 : values.sn);
    push16(image, all_zero ? 0 : values.dts);
    push16(image, all_zero ? 0 : values.did);
    if (carries_ts) begin
      push16(image, all_zero ? 0 : int'(values.ts_scaled[31:16]));
      push16(image, all_zero ? 0 : int'(values.ts_scaled[15:0]));
    end
    if (carries_length) push16(image, ip_length);
    push16(image, checksum ? udp_checksum : 0);
    if (all_zero) dynamic = zero_dynamic();
    if (rtp) begin
      push16(image, int'(dynamic.residue[31:16]));
      push16(image, int'(dynamic.residue[15:0]));
      push16(image, dynamic.stride);
      image.push_back(8'(dynamic.payload_type));
    end else begin
      for (int index = 0; index < 7; index++) image.push_back(8'h00);
    end
    image.push_back(8'(dynamic.tos));
    image.push_back(8'(dynamic.ttl));
    image.push_back({5'd0, dynamic.padding, dynamic.checksum_present, dynamic.df});
    return image;
  endfunction

  // the image of a compressed packet for one set of values on a context
  function automatic byte_q comp_image(decomp_packet_t packet, int kind, candidate_t values,
                                       decomp_state_t held, int ip_length, int udp_checksum);
    return image_of(
        packet,
        kind,
        values,
        packet.k_ts != 0,
        packet.carries_length,
        ip_length,
        udp_checksum,
        state_dynamic(
            held
        ),
        0
    );
  endfunction

  // the base term's image: SN, DTS, DID, TS_scaled, UDP checksum and the tail cleared
  function automatic byte_q base_image(decomp_packet_t packet, int kind, int ip_length);
    candidate_t none;
    none = '{0, '0, 0, 0};
    return image_of(
        packet, kind, none, packet.k_ts != 0, packet.carries_length, ip_length, 0, zero_dynamic(), 1
    );
  endfunction

  // the whole image of an IR or IR-DYN from its own fields
  function automatic byte_q sent_image(decomp_packet_t packet, int ip_length, int udp_checksum);
    candidate_t values;
    values = '{packet.sn, packet.ts_scaled, packet.dts, packet.did};
    return image_of(
        packet, packet.kind, values, 1, 1, ip_length, udp_checksum, packet_dynamic(packet), 0
    );
  endfunction

  function automatic logic [31:0] ts_from_sn(int sn, int dts, logic [31:0] reference);
    return interval_decode(reference, 16, 32768, 32'((sn + dts) & MASK16), 32);
  endfunction

  // the four candidates of the specification's table
  function automatic void candidates(decomp_state_t held, decomp_packet_t packet,
                                     output candidate_t set[4]);
    bit carries_ts;
    carries_ts = packet.k_ts != 0;

    set[0].sn = int
        '(interval_decode(32'(held.sn_ref), packet.k_sn, sign8(packet.p_sn), 32'(packet.sn), 16));
    if (carries_ts) begin
      set[0].ts_scaled =
          interval_decode(held.ts_ref, packet.k_ts, sign8(packet.p_ts), packet.ts_scaled, 32);
      set[0].dts = (int'(set[0].ts_scaled[15:0]) - set[0].sn) & MASK16;
    end else begin
      set[0].ts_scaled = ts_from_sn(set[0].sn, held.dts, held.ts_ref);
      set[0].dts = held.dts;
    end
    set[0].did = packet.carries_ip_id ? ((packet.ip_id - set[0].sn) & MASK16) : held.did;

    set[1].sn  = (set[0].sn + (1 << packet.k_sn)) & MASK16;
    if (carries_ts) begin
      set[1].ts_scaled = set[0].ts_scaled;
      set[1].dts = (int'(set[1].ts_scaled[15:0]) - set[1].sn) & MASK16;
    end else begin
      set[1].ts_scaled = ts_from_sn(set[1].sn, held.dts, held.ts_ref);
      set[1].dts = held.dts;
    end
    set[1].did = packet.carries_ip_id ? ((packet.ip_id - set[1].sn) & MASK16) : held.did;

    set[2].sn = int'(interval_decode(32'(held.sn_ref_prev), packet.k_sn, sign8(packet.p_sn),
                                     32'(packet.sn), 16));
    if (carries_ts) begin
      set[2].ts_scaled =
          interval_decode(held.ts_ref_prev, packet.k_ts, sign8(packet.p_ts), packet.ts_scaled, 32);
      set[2].dts = (int'(set[2].ts_scaled[15:0]) - set[2].sn) & MASK16;
    end else begin
      set[2].ts_scaled = ts_from_sn(set[2].sn, held.dts, held.ts_ref_prev);
      set[2].dts = held.dts;
    end
    set[2].did = packet.carries_ip_id ? ((packet.ip_id - set[2].sn) & MASK16) : held.did;

    set[3].sn  = set[0].sn;
    if (carries_ts) begin
      set[3].ts_scaled = set[0].ts_scaled;
      set[3].dts = set[0].dts;
    end else begin
      set[3].ts_scaled = ts_from_sn(set[3].sn, held.dts_prev, held.ts_ref);
      set[3].dts = held.dts_prev;
    end
    set[3].did = packet.carries_ip_id ? set[0].did : held.did_prev;
  endfunction

  function automatic decomp_state_t sent_state(decomp_packet_t packet);
    decomp_state_t state;
    state.state = STATE_FULL;
    state.failures = 0;
    state.df = packet.df;
    state.padding = packet.padding;
    state.checksum_present = packet.checksum_present;
    state.payload_type = packet.payload_type;
    state.sn_ref = packet.sn;
    state.sn_ref_prev = packet.sn;
    state.ts_ref = packet.ts_scaled;
    state.ts_ref_prev = packet.ts_scaled;
    state.dts = packet.dts;
    state.did = packet.did;
    state.dts_prev = packet.dts;
    state.did_prev = packet.did;
    state.residue = packet.residue;
    state.stride = packet.stride;
    state.tos = packet.tos;
    state.ttl = packet.ttl;
    state.seen_mode = packet.mode;
    state.seen_tag = packet.incarnation;
    state.ack_count = 0;
    return state;
  endfunction

  function automatic decomp_state_t failed(decomp_state_t state, int failure_limit);
    state.failures = (state.failures == 255) ? 240 : state.failures + 1;
    if ((failure_limit != 0) && (state.failures >= failure_limit)) state.state = STATE_STATIC;
    return state;
  endfunction

  // mode a profile asks for, with the reserved code taken as U
  function automatic int profile_mode(profile_t profile);
    return (profile.mode == 3) ? FEEDBACK_MODE_U : profile.mode;
  endfunction

  // ACK of a passing packet, which also leaves its ACK count
  function automatic feedback_t pass_feedback(ref decomp_state_t state, input profile_t profile,
                                              input bit sent, input int sn);
    feedback_t feedback;
    int        mode;
    int        interval;
    int        passes;
    bit        ack;
    mode = profile_mode(profile);
    interval = (profile.ack_interval == 0) ? 1 : profile.ack_interval;
    passes = (state.ack_count >= 255) ? 255 : state.ack_count + 1;
    ack = 0;
    if (state.seen_mode != mode) ack = sent || (passes >= 16);
    if (sent && (mode != FEEDBACK_MODE_U)) ack = 1;
    if (!sent && (mode == FEEDBACK_MODE_R) && (passes >= interval)) ack = 1;
    state.ack_count = ack ? 0 : passes;
    feedback = '{ack, FEEDBACK_ACK, mode, state.seen_tag, sn};
    return feedback;
  endfunction

  // NACK or STATIC-NACK of a failure already counted in state
  function automatic feedback_t failure_feedback(decomp_state_t state, profile_t profile, int kind);
    feedback_t feedback;
    int        count;
    bit        due;
    count = state.failures;
    due = (count == 1) || (count == 2) || (count == 4) || (count == 8) ||
        ((count != 0) && (count % 16 == 0));
    feedback = '{
        due && (profile_mode(profile) != FEEDBACK_MODE_U),
        kind,
        profile_mode(profile),
        state.seen_tag,
        state.sn_ref
    };
    return feedback;
  endfunction

  // a packet dropped on the context's state is a failure outside U
  function automatic word_t refused(word_t found_word, profile_t profile, int kind,
                                    ref decomp_outcome_t outcome);
    decomp_state_t held;
    outcome.dropped = 1;
    outcome.reason  = REASON_CTX_STATE;
    if (profile_mode(profile) == FEEDBACK_MODE_U) return found_word;
    held = failed(decomp_unpack(found_word), profile.failure_limit);
    outcome.feedback = failure_feedback(held, profile, kind);
    return decomp_pack(held);
  endfunction

  // one packet of a decompressor context; key_kind, key_ipv6 and key_checksum are the context's
  function automatic word_t decomp_step(word_t found_word, int key_kind, bit key_ipv6,
                                        bit key_checksum, profile_t profile, crc_config_t setting,
                                        decomp_packet_t packet, bit dyn_crc_ok, int ip_length,
                                        int udp_checksum, output decomp_outcome_t outcome);
    decomp_state_t held;
    candidate_t    set  [4];
    held = decomp_unpack(found_word);
    outcome.dropped = 0;
    outcome.reason = REASON_NONE;
    outcome.outcome = OUTCOME_NOT_CHECKED;
    outcome.rebuild = 0;
    outcome.winner = '{0, 0, 0, 0};
    outcome.feedback = '{0, 0, 0, 0, 0};

    case (packet.packet_type)
      TYPE_IR: begin
        decomp_state_t next;
        outcome.outcome = OUTCOME_PASS;
        outcome.rebuild = 1;
        outcome.winner = '{packet.sn, packet.ts_scaled, packet.dts, packet.did};
        next = sent_state(packet);
        outcome.feedback = pass_feedback(next, profile, 1, packet.sn);
        return decomp_pack(next);
      end
      TYPE_IR_DYN: begin
        if ((packet.kind != key_kind) || (packet.ipv6 != key_ipv6) ||
            (packet.checksum_present != key_checksum)) begin
          return refused(found_word, profile, FEEDBACK_STATIC_NACK, outcome);
        end
        if (dyn_crc_ok) begin
          decomp_state_t next;
          outcome.outcome = OUTCOME_PASS;
          outcome.rebuild = 1;
          outcome.winner = '{packet.sn, packet.ts_scaled, packet.dts, packet.did};
          next = sent_state(packet);
          next.ack_count = held.ack_count;
          outcome.feedback = pass_feedback(next, profile, 1, packet.sn);
          return decomp_pack(next);
        end
        outcome.dropped = 1;
        outcome.reason = REASON_CRC;
        outcome.outcome = OUTCOME_FAIL;
        held = failed(held, profile.failure_limit);
        outcome.feedback = failure_feedback(held, profile, FEEDBACK_STATIC_NACK);
        return decomp_pack(held);
      end
      default: begin
        logic [31:0] mask;
        if (packet.checksum_end_error && key_checksum) begin
          outcome.dropped = 1;
          outcome.reason  = REASON_FORMAT;
          return found_word;
        end
        if ((((packet.k_ts != 0) || packet.carries_marker) && (key_kind != PROFILE_RTP)) ||
            (packet.carries_ip_id && key_ipv6)) begin
          return refused(found_word, profile, FEEDBACK_NACK, outcome);
        end
        if (held.state != STATE_FULL) begin
          return refused(found_word, profile, FEEDBACK_NACK, outcome);
        end
        candidates(held, packet, set);
        mask = width_mask(crc_width(packet.crc_index));
        for (int index = 0; index < 4; index++) begin
          logic [31:0] value;
          value = crc_compute(
              setting, comp_image(packet, key_kind, set[index], held, ip_length, udp_checksum));
          if ((value & mask) == (packet.crc & mask)) begin
            outcome.outcome = OUTCOME_PASS + index;
            outcome.rebuild = 1;
            outcome.winner = set[index];
            held.sn_ref_prev = held.sn_ref;
            held.ts_ref_prev = held.ts_ref;
            held.sn_ref = set[index].sn;
            held.ts_ref = set[index].ts_scaled;
            if (set[index].dts != held.dts) begin
              held.dts_prev = held.dts;
              held.dts = set[index].dts;
            end
            if (set[index].did != held.did) begin
              held.did_prev = held.did;
              held.did = set[index].did;
            end
            held.failures = 0;
            outcome.feedback = pass_feedback(held, profile, 0, set[index].sn);
            return decomp_pack(held);
          end
        end
        outcome.dropped = 1;
        outcome.reason = REASON_CRC;
        outcome.outcome = OUTCOME_FAIL;
        held = failed(held, profile.failure_limit);
        outcome.feedback = failure_feedback(held, profile, FEEDBACK_NACK);
        return decomp_pack(held);
      end
    endcase
  endfunction

endpackage
