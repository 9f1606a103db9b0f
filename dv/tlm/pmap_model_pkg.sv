package pmap_model_pkg;
  // classes share the file, and integer arguments are used in part
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  import pmap_pkg::*;

  typedef byte unsigned frame_bytes_t[];

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // table bits that are held; reserved bits of control words read as zero
  localparam logic [31:0] CARRIER_HELD = 32'h0001_FFFF;
  localparam logic [31:0] PARSER_KEY_HELD = 32'h800F_FFFF;
  localparam logic [31:0] PARSER_MASK_HELD = 32'h000F_FFFF;
  localparam logic [31:0] PARSER_ACTION_HELD = 32'h3FFF_FFFF;
  localparam logic [31:0] CLASS_KEY_TOP_HELD = 32'h0007_FFFF;
  localparam logic [31:0] CLASS_RESULT_HELD = 32'h0000_003F;
  localparam logic [31:0] CRC_CONTROL_HELD = 32'h0000_0003;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [AXIL_ADDR_W-1:0] CTX_RESULT_ADDRESS = 16'h020C;

  // context state readout words
  localparam int unsigned STATE_WORDS = 12;

  // next header values that start an IPv6 extension header
  function automatic bit ipv6_extension_header(logic [7:0] next_header);
    case (next_header)
      8'd0, 8'd43, 8'd44, 8'd50, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140, 8'd253, 8'd254: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // one ingress frame and what the testbench saw of it
  class pmap_frame;
    int unsigned              port;
    int unsigned              carrier;
    bit                       direction;
    int unsigned              gap;
    byte unsigned             data        [];
    logic         [TOD_W-1:0] tod_stamp;
    logic         [TOD_W-1:0] tod_sample;
    string                    case_name;
    int                       case_index;
    int                       serial;

    longint                   beat_cycle  [$ ];
    longint                   admit_cycle;
    tag_t                     tag;

    function new(int unsigned frame_port, int unsigned frame_carrier, bit frame_direction,
                 int unsigned frame_gap, byte unsigned frame_data[], string source_case,
                 int source_index);
      port = frame_port;
      carrier = frame_carrier;
      direction = frame_direction;
      gap = frame_gap;
      data = frame_data;
      case_name = source_case;
      case_index = source_index;
      tod_stamp = '0;
      tod_sample = '0;
      admit_cycle = -1;
      serial = 0;
      tag = '0;
    endfunction

    function int beats();
      return (data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function axis_user_in_t user();
      axis_user_in_t value;
      value.carrier = CARRIER_W'(carrier);
      value.direction = direction;
      value.tod = tod_stamp;
      return value;
    endfunction

    function beat_t beat(int index);
      beat_t value;
      value = '0;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        int position = index * BEAT_BYTES + b;
        if (position < data.size()) begin
          value.data[8*b+:8] = data[position];
          value.keep[b] = 1'b1;
        end
      end
      value.last = (index == beats() - 1);
      return value;
    endfunction

    function string name();
      return $sformatf(
          "%s[%0d] port %0d carrier %0d length %0d",
          case_name,
          case_index,
          port,
          carrier,
          data.size()
      );
    endfunction
  endclass

  // the predicted outcome of one admitted frame
  class pmap_expect;
    pmap_frame                     frame;
    int                            bank;
    bit                            supported;
    string                         unsupported_reason;

    parse_status_e                 parse_status;
    phv_t                          phv;
    int                            layers;
    bit                            class_hit;
    int                            class_entry;
    logic          [PROFILE_W-1:0] profile;

    bit                            drop;
    meta_t                         meta;
    byte unsigned                  data               [];

    // context effects, counted at release
    bit                            learned;
    bit                            state_written;
    string                         note;

    // the element the decompressor offers to the output FIFO
    bit                            feedback_valid;
    fb_element_t                   feedback;

    // the egress frame is data[0 .. new_length) then source bytes from source_skip
    int                            new_length;
    int                            source_skip;

    function new(pmap_frame source, int source_bank);
      frame = source;
      bank = source_bank;
      this.supported = 1'b1;
      this.unsupported_reason = "";
      this.parse_status = PARSE_OK;
      this.phv = '0;
      this.layers = 0;
      this.class_hit = 1'b0;
      this.class_entry = -1;
      this.profile = '0;
      this.drop = 1'b0;
      this.meta = '0;
      this.new_length = 0;
      this.source_skip = 0;
      this.learned = 1'b0;
      this.state_written = 1'b0;
      this.note = "";
      this.feedback_valid = 1'b0;
      this.feedback = '0;
    endfunction

    // last source beat an egress beat needs, -1 where it is built from header bytes alone
    function int source_beat(int out_beat);
      int last_byte;
      last_byte = (out_beat + 1) * BEAT_BYTES - 1;
      if (last_byte >= data.size()) last_byte = data.size() - 1;
      if (last_byte < new_length) return -1;
      last_byte = last_byte - new_length + source_skip;
      if (last_byte >= frame.data.size()) last_byte = frame.data.size() - 1;
      return last_byte / BEAT_BYTES;
    endfunction

    function axis_user_out_t user_out();
      axis_user_out_t value;
      value.user = frame.user();
      value.meta = meta;
      return value;
    endfunction

    function int beats();
      return (data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function bit same_outcome(pmap_expect other);
      if (drop != other.drop || meta != other.meta || data.size() != other.data.size()) return 1'b0;
      foreach (data[i]) if (data[i] != other.data[i]) return 1'b0;
      return 1'b1;
    endfunction

    function string describe();
      string text;
      if (!supported) return {"not predicted: ", unsupported_reason};
      if (drop)
        text = $sformatf("drop reason %s (parse %s)", meta.reason.name(), parse_status.name());
      else
        text = $sformatf(
            "egress %0d bytes mode %s reason %s meta %08h (parse %s)",
            data.size(),
            meta.mode.name(),
            meta.reason.name(),
            meta,
            parse_status.name()
        );
      return note == "" ? text : {text, ", ", note};
    endfunction
  endclass

  // a register access as the model predicts it
  typedef struct {
    bit          known;
    logic [1:0]  resp;
    logic [31:0] data;
  } reg_expect_t;

  // table banks as software writes them
  class pmap_tables;
    logic [31:0] carrier[2][      CARRIERS];
    logic [31:0] parser [2][PARSER_ENTRIES] [PARSER_ENTRY_WORDS];
    logic [31:0] classes[2][ CLASS_ENTRIES] [ CLASS_ENTRY_WORDS];
    logic [31:0] profile[2][      PROFILES] [     PROFILE_WORDS];
    logic [31:0] format [2][       FORMATS] [      FORMAT_WORDS];
    logic [31:0] crc    [2][    CRC_WIDTHS] [     CRC_REG_WORDS];

    function new();
      clear();
    endfunction

    function void clear();
      for (int bank = 0; bank < 2; bank++) begin
        foreach (carrier[bank][i]) carrier[bank][i] = '0;
        foreach (parser[bank][i, w]) parser[bank][i][w] = '0;
        foreach (classes[bank][i, w]) classes[bank][i][w] = '0;
        foreach (profile[bank][i, w]) profile[bank][i][w] = '0;
        foreach (format[bank][i, w]) format[bank][i][w] = '0;
        foreach (crc[bank][i, w]) crc[bank][i][w] = '0;
      end
    endfunction

    function void copy_bank(int from, int to);
      carrier[to] = carrier[from];
      parser[to] = parser[from];
      classes[to] = classes[from];
      profile[to] = profile[from];
      format[to] = format[from];
      crc[to] = crc[from];
    endfunction

    function carrier_entry_t carrier_entry(int bank, int unsigned index);
      return carrier_entry_t'(carrier[bank][index]);
    endfunction

    function parser_entry_t parser_entry(int bank, int index);
      return parser_entry_t'({
        parser[bank][index][3],
        parser[bank][index][2],
        parser[bank][index][1],
        parser[bank][index][0]
      });
    endfunction

    function class_entry_t class_entry(int bank, int index);
      logic [CLASS_ENTRY_WORDS*32-1:0] raw;
      for (int w = 0; w < CLASS_ENTRY_WORDS; w++) raw[32*w+:32] = classes[bank][index][w];
      return class_entry_t'(raw);
    endfunction
  endclass

  // register map regions
  typedef enum int {
    AREA_NONE,
    AREA_ID,
    AREA_VERSION,
    AREA_CTRL,
    AREA_STATUS,
    AREA_COMMIT,
    AREA_IRQ_STATUS,
    AREA_IRQ_ENABLE,
    AREA_EPOCH,
    AREA_SWEEP,
    AREA_CRC,
    AREA_CTX,
    AREA_PORT_COUNTER,
    AREA_GLOBAL_COUNTER,
    AREA_CARRIER,
    AREA_PARSER,
    AREA_CLASS,
    AREA_PROFILE,
    AREA_FORMAT
  } reg_area_e;

  typedef struct {
    reg_area_e area;
    int        index;
    int        word;
  } reg_place_t;

  function automatic bit in_range(int unsigned address, logic [AXIL_ADDR_W-1:0] base,
                                  int unsigned size);
    return address >= 32'(base) && address < 32'(base) + size;
  endfunction

  // table and counter areas: entry index and word within the entry
  function automatic void place_in(ref reg_place_t place, input reg_area_e area,
                                   input int unsigned address, input logic [AXIL_ADDR_W-1:0] base,
                                   input int unsigned stride, input int unsigned words);
    int unsigned offset;
    offset = address - 32'(base);
    place.area = area;
    place.index = int'(offset / stride);
    place.word = int'((offset % stride) / 4);
    if (place.word >= int'(words)) place.area = AREA_NONE;
  endfunction

  function automatic reg_place_t decode_address(logic [AXIL_ADDR_W-1:0] address);
    bit          context_words;
    reg_place_t  place;
    int unsigned offset;
    offset = 32'(address);
    place.area = AREA_NONE;
    place.index = 0;
    place.word = 0;
    if (address[1:0] != 2'b00) return place;

    case (address)
      REG_ID: place.area = AREA_ID;
      REG_VERSION: place.area = AREA_VERSION;
      REG_CTRL: place.area = AREA_CTRL;
      REG_STATUS: place.area = AREA_STATUS;
      REG_COMMIT: place.area = AREA_COMMIT;
      REG_IRQ_STATUS: place.area = AREA_IRQ_STATUS;
      REG_IRQ_ENABLE: place.area = AREA_IRQ_ENABLE;
      REG_EPOCH: place.area = AREA_EPOCH;
      REG_SWEEP: place.area = AREA_SWEEP;
      REG_CTX_CMD, REG_CTX_ID, REG_CTX_STATUS, CTX_RESULT_ADDRESS: place.area = AREA_CTX;
      default: ;
    endcase
    if (place.area != AREA_NONE) return place;

    context_words = in_range(offset, REG_CTX_KEY_BASE, CTX_KEY_WORDS * 4) ||
        in_range(offset, REG_CTX_STATE_BASE, STATE_WORDS * 4);
    if (in_range(offset, REG_CRC_BASE, CRC_WIDTHS * CRC_STRIDE))
      place_in(place, AREA_CRC, offset, REG_CRC_BASE, CRC_STRIDE, CRC_REG_WORDS);
    else if (context_words) place.area = AREA_CTX;
    else if (in_range(offset, REG_PORT_COUNTER_BASE, PORTS * PORT_COUNTER_STRIDE))
      place_in(place, AREA_PORT_COUNTER, offset, REG_PORT_COUNTER_BASE, PORT_COUNTER_STRIDE,
               PORT_COUNTERS);
    else if (in_range(offset, REG_GLOBAL_COUNTER_BASE, GLOBAL_COUNTERS * 4))
      place_in(place, AREA_GLOBAL_COUNTER, offset, REG_GLOBAL_COUNTER_BASE, GLOBAL_COUNTERS * 4,
               GLOBAL_COUNTERS);
    else if (in_range(offset, REG_CARRIER_BASE, CARRIERS * 4))
      place_in(place, AREA_CARRIER, offset, REG_CARRIER_BASE, 4, 1);
    else if (in_range(offset, REG_PARSER_BASE, PARSER_ENTRIES * PARSER_STRIDE))
      place_in(place, AREA_PARSER, offset, REG_PARSER_BASE, PARSER_STRIDE, PARSER_ENTRY_WORDS);
    else if (in_range(offset, REG_CLASS_BASE, CLASS_ENTRIES * CLASS_STRIDE))
      place_in(place, AREA_CLASS, offset, REG_CLASS_BASE, CLASS_STRIDE, CLASS_ENTRY_WORDS);
    else if (in_range(offset, REG_PROFILE_BASE, PROFILES * PROFILE_STRIDE))
      place_in(place, AREA_PROFILE, offset, REG_PROFILE_BASE, PROFILE_STRIDE, PROFILE_WORDS);
    else if (in_range(offset, REG_FORMAT_BASE, FORMATS * FORMAT_STRIDE))
      place_in(place, AREA_FORMAT, offset, REG_FORMAT_BASE, FORMAT_STRIDE, FORMAT_WORDS);
    return place;
  endfunction

  function automatic bit is_table_area(reg_area_e area);
    return area inside {AREA_CRC, AREA_CARRIER, AREA_PARSER, AREA_CLASS, AREA_PROFILE, AREA_FORMAT};
  endfunction

  // transaction model of the block
  class pmap_model;
    pmap_tables                 tables;
    int                         bank_active;
    bit                         shadow_locked;
    logic       [         31:0] ctrl_scratch;
    logic       [ IRQ_BITS-1:0] irq_status;
    logic       [ IRQ_BITS-1:0] irq_enable;
    logic       [COUNTER_W-1:0] port_counter  [          PORTS] [PORT_COUNTERS];
    logic       [COUNTER_W-1:0] global_counter[GLOBAL_COUNTERS];

    function new();
      tables = new();
      reset();
    endfunction

    function void reset();
      tables.clear();
      bank_active = 0;
      shadow_locked = 1'b0;
      ctrl_scratch = '0;
      irq_status = '0;
      irq_enable = '0;
      foreach (port_counter[p, i]) port_counter[p][i] = '0;
      foreach (global_counter[i]) global_counter[i] = '0;
    endfunction

    function int shadow_bank();
      return 1 - bank_active;
    endfunction

    // control port

    function reg_expect_t write_register(logic [AXIL_ADDR_W-1:0] address, logic [31:0] data,
                                         logic [3:0] strobe = 4'hF);
      reg_place_t place;
      reg_expect_t result;
      logic [31:0] enable;
      int shadow;
      place  = decode_address(address);
      shadow = shadow_bank();
      for (int b = 0; b < 4; b++) enable[8*b+:8] = {8{strobe[b]}};
      result.known = 1'b1;
      result.resp  = RESP_OKAY;
      result.data  = '0;

      if (place.area == AREA_NONE) begin
        result.resp = RESP_SLVERR;
        return result;
      end
      if ((is_table_area(place.area) || place.area == AREA_COMMIT) && shadow_locked) begin
        result.resp = RESP_SLVERR;
        return result;
      end

      case (place.area)
        AREA_ID, AREA_VERSION, AREA_STATUS, AREA_EPOCH, AREA_SWEEP: ;
        AREA_CTRL: ctrl_scratch = merge(ctrl_scratch, data, enable);
        AREA_IRQ_STATUS: irq_status = irq_status & ~(data[IRQ_BITS-1:0] & enable[IRQ_BITS-1:0]);
        AREA_IRQ_ENABLE: begin
          logic [31:0] merged;
          merged = merge(32'(irq_enable), data, enable);
          irq_enable = merged[IRQ_BITS-1:0];
        end
        AREA_PORT_COUNTER: if (strobe != 0) port_counter[place.index][place.word] = '0;
        AREA_GLOBAL_COUNTER: if (strobe != 0) global_counter[place.word] = '0;
        AREA_CARRIER:
        tables.carrier[shadow][place.index] =
            merge(tables.carrier[shadow][place.index], data, enable) & CARRIER_HELD;
        AREA_PARSER:
        tables.parser[shadow][place.index][place.word] = merge(
            tables.parser[shadow][place.index][place.word], data, enable) & parser_held(place.word);
        AREA_CLASS:
        tables.classes[shadow][place.index][place.word] = merge(
            tables.classes[shadow][place.index][place.word], data, enable) & class_held(place.word);
        AREA_PROFILE:
        tables.profile[shadow][place.index][place.word] =
            merge(tables.profile[shadow][place.index][place.word], data, enable);
        AREA_FORMAT:
        tables.format[shadow][place.index][place.word] =
            merge(tables.format[shadow][place.index][place.word], data, enable);
        AREA_CRC:
        tables.crc[shadow][place.index][place.word] =
            merge(tables.crc[shadow][place.index][place.word], data, enable) &
            (place.word == CRC_REG_WORDS - 1 ? CRC_CONTROL_HELD : '1);
        // the commit and context commands themselves are sequenced by the testbench
        AREA_COMMIT, AREA_CTX: ;
        default: result.known = 1'b0;
      endcase
      return result;
    endfunction

    static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] enable);
      return (old & ~enable) | (data & enable);
    endfunction

    static function logic [31:0] parser_held(int word);
      case (word)
        0: return PARSER_KEY_HELD;
        1: return PARSER_MASK_HELD;
        2: return PARSER_ACTION_HELD;
        default: return '0;
      endcase
    endfunction

    static function logic [31:0] class_held(int word);
      case (word)
        0, 1, 2, 4, 5, 6: return '1;
        3, 7: return CLASS_KEY_TOP_HELD;
        8: return CLASS_RESULT_HELD;
        default: return '0;
      endcase
    endfunction

    function reg_expect_t read_register(logic [AXIL_ADDR_W-1:0] address);
      reg_place_t place;
      reg_expect_t result;
      int shadow;
      place = decode_address(address);
      shadow = shadow_bank();
      result.known = 1'b1;
      result.resp = RESP_OKAY;
      result.data = '0;

      case (place.area)
        AREA_NONE: result.resp = RESP_SLVERR;
        AREA_ID: result.data = ID_VALUE;
        AREA_VERSION: result.data = VERSION_VALUE;
        AREA_CTRL: result.data = ctrl_scratch;
        AREA_COMMIT: result.data = '0;
        AREA_IRQ_STATUS: result.data = 32'(irq_status);
        AREA_IRQ_ENABLE: result.data = 32'(irq_enable);
        AREA_PORT_COUNTER: result.data = port_counter[place.index][place.word];
        AREA_GLOBAL_COUNTER: result.data = global_counter[place.word];
        AREA_CARRIER: result.data = tables.carrier[shadow][place.index];
        AREA_PARSER: result.data = tables.parser[shadow][place.index][place.word];
        AREA_CLASS: result.data = tables.classes[shadow][place.index][place.word];
        AREA_PROFILE: result.data = tables.profile[shadow][place.index][place.word];
        AREA_FORMAT: result.data = tables.format[shadow][place.index][place.word];
        AREA_CRC: result.data = tables.crc[shadow][place.index][place.word];
        // status, epoch, sweep and context registers move with time
        default: result.known = 1'b0;
      endcase
      return result;
    endfunction

    // commit: lock at the write, flip when the testbench sees the bank change, copy at done
    function void commit_request();
      shadow_locked = 1'b1;
    endfunction

    function void commit_flip();
      bank_active = 1 - bank_active;
    endfunction

    function void commit_done();
      tables.copy_bank(bank_active, shadow_bank());
      shadow_locked = 1'b0;
      irq_status[IRQ_COMMIT_DONE_BIT] = 1'b1;
      global_counter[GCNT_COMMITS]++;
    endfunction

    // packet path

    function pmap_expect predict(pmap_frame frame, int bank);
      pmap_expect outcome;
      carrier_entry_t carrier;
      outcome = new(frame, bank);
      carrier = tables.carrier_entry(bank, frame.carrier);

      parse(outcome, carrier.parse_start);
      classify(outcome, carrier);

      if (!outcome.drop) begin
        case (outcome.meta.mode)
          MODE_PASS: pass_through(outcome);
          MODE_COMPRESS: compress_flow(outcome);
          MODE_DECOMPRESS: decompress_flow(outcome);
          default: begin
            outcome.supported = 1'b0;
            outcome.unsupported_reason = "reserved mode";
          end
        endcase
      end
      return outcome;
    endfunction

    // counters: reception at admission, every outcome once at release
    function void count_admission(pmap_frame frame);
      port_counter[frame.port][CNT_RX_PACKETS]++;
    endfunction

    function void count_release(pmap_expect outcome);
      int port;
      port = outcome.frame.port;
      if (outcome.learned) port_counter[port][CNT_LEARN]++;
      if (outcome.drop) begin
        port_counter[port][drop_counter(outcome.meta.reason)]++;
        irq_status[IRQ_DROP_BIT] = 1'b1;
        if (outcome.meta.reason == REASON_DROP_CRC) irq_status[IRQ_CRC_FAIL_BIT] = 1'b1;
        return;
      end
      port_counter[port][CNT_TX_PACKETS]++;
      case (outcome.meta.mode)
        MODE_PASS: port_counter[port][CNT_TX_PASS]++;
        MODE_COMPRESS: port_counter[port][CNT_TX_COMPRESS]++;
        MODE_DECOMPRESS: port_counter[port][CNT_TX_DECOMPRESS]++;
        default: ;
      endcase
      case (outcome.meta.reason)
        REASON_PASS_NO_ROOM: begin
          port_counter[port][CNT_PASS_NO_ROOM]++;
          irq_status[IRQ_NO_ROOM_BIT] = 1'b1;
        end
        REASON_PASS_GROWTH: port_counter[port][CNT_PASS_GROWTH]++;
        REASON_PASS_PROFILE: port_counter[port][CNT_PASS_PROFILE]++;
        REASON_PASS_CONFIG: port_counter[port][CNT_PASS_CONFIG]++;
        REASON_PASS_EXTENSION: port_counter[port][CNT_PASS_EXTENSION]++;
        default: ;
      endcase
      if (outcome.meta.mode == MODE_DECOMPRESS)
        case (outcome.meta.crc_outcome)
          CRC_REPAIR_WRAP: port_counter[port][CNT_REPAIR_WRAP]++;
          CRC_REPAIR_PREV: port_counter[port][CNT_REPAIR_PREV]++;
          CRC_REPAIR_STRIDE: port_counter[port][CNT_REPAIR_STRIDE]++;
          default: ;
        endcase
      if (outcome.meta.length_mismatch) begin
        port_counter[port][CNT_LENGTH_MISMATCH]++;
        irq_status[IRQ_LENGTH_MISMATCH_BIT] = 1'b1;
      end
    endfunction

    function port_counter_e drop_counter(reason_e reason);
      case (reason)
        REASON_DROP_PARSE: return CNT_DROP_PARSE;
        REASON_DROP_TRUNC: return CNT_DROP_TRUNC;
        REASON_DROP_LENGTH: return CNT_DROP_LENGTH;
        REASON_DROP_NO_CTX: return CNT_DROP_NO_CTX;
        REASON_DROP_CTX_STATE: return CNT_DROP_CTX_STATE;
        REASON_DROP_FORMAT: return CNT_DROP_FORMAT;
        default: return CNT_DROP_CRC;
      endcase
    endfunction

    // classifier decision order
    function void classify(pmap_expect outcome, carrier_entry_t carrier);
      class_key_t key;
      outcome.meta = '0;
      outcome.profile = carrier.profile;

      if (!carrier.enable || carrier.mode == MODE_PASS || carrier.mode == MODE_RESERVED) begin
        outcome.meta.mode   = MODE_PASS;
        outcome.meta.reason = REASON_PASS_CONFIG;
        return;
      end

      case (outcome.parse_status)
        PARSE_UNMATCHED, PARSE_TOO_LONG: begin
          outcome.drop = 1'b1;
          outcome.meta.reason = REASON_DROP_PARSE;
          return;
        end
        PARSE_TRUNCATED: begin
          outcome.drop = 1'b1;
          outcome.meta.reason = REASON_DROP_TRUNC;
          return;
        end
        default: ;
      endcase

      key = class_key(outcome);
      outcome.meta.mode = carrier.mode;
      for (int i = 0; i < CLASS_ENTRIES; i++) begin
        class_entry_t  entry;
        class_result_t result;
        entry  = tables.class_entry(outcome.bank, i);
        result = class_result_t'(entry.result);
        if (result.valid &&
            ((CLASS_KEY_W'(entry.key) ^ key) & CLASS_KEY_W'(entry.mask)) == '0) begin
          outcome.class_hit = 1'b1;
          outcome.class_entry = i;
          outcome.meta.mode = result.mode;
          outcome.profile = result.profile;
          break;
        end
      end
      if (outcome.meta.mode == MODE_PASS || outcome.meta.mode == MODE_RESERVED) begin
        outcome.meta.mode   = MODE_PASS;
        outcome.meta.reason = REASON_PASS_CONFIG;
      end
    endfunction

    function class_key_t class_key(pmap_expect outcome);
      class_key_t key;
      key = '0;
      key.carrier = CARRIER_W'(outcome.frame.carrier);
      key.port = outcome.frame.port[0];
      key.direction = outcome.frame.direction;
      key.ip_version6 = outcome.phv.ip.version6;
      key.protocol = outcome.phv.ip.protocol;
      key.src_port = outcome.phv.udp.src_port;
      key.dst_port = outcome.phv.udp.dst_port;
      key.src_addr_low = outcome.phv.ip.src_addr[31:0];
      key.dst_addr_low = outcome.phv.ip.dst_addr[31:0];
      return key;
    endfunction

    // pass-through leaves byte for byte
    function void pass_through(pmap_expect outcome);
      outcome.data = outcome.frame.data;
      outcome.new_length = outcome.data.size() < HDR_BYTES ? outcome.data.size() : HDR_BYTES;
      outcome.source_skip = outcome.new_length;
    endfunction

    // Compression and decompression flows are left to a derived model. It runs the outcome checks
    // in their specified order, the context lookup with learning, the context state update and the
    // CRC, and fills data, new_length, source_skip and meta. predict() is called once per packet in
    // admission order, so a derived model may update its context tables inside these calls, but
    // during a commit window the testbench predicts a packet under both banks and keeps one.
    virtual function void compress_flow(pmap_expect outcome);
      outcome.supported = 1'b0;
      outcome.unsupported_reason = "compress flows are not modelled";
    endfunction

    virtual function void decompress_flow(pmap_expect outcome);
      outcome.supported = 1'b0;
      outcome.unsupported_reason = "decompress flows are not modelled";
    endfunction

    // parser program: a TCAM walk of up to six layers over the 128-byte header vector
    function void parse(pmap_expect outcome, logic [PARSER_STATE_W-1:0] start);
      byte unsigned header[HDR_BYTES];
      int frame_length;
      bit length_known;
      int offset;
      logic [PARSER_STATE_W-1:0] state;
      logic [PARSER_LOOKAHEAD_W-1:0] lookahead;

      frame_length = outcome.frame.data.size();
      length_known = frame_length <= int'(WINDOW_BYTES);
      foreach (header[i]) header[i] = i < frame_length ? outcome.frame.data[i] : 8'h00;
      outcome.phv = '0;
      outcome.parse_status = PARSE_OK;
      outcome.layers = 0;
      if (start == PARSER_STATE_DONE) return;

      state = start;
      offset = 0;
      lookahead = {header[0], header[1]};
      for (int layer = 0; layer < int'(PARSER_LAYERS); layer++) begin
        parser_key_t key;
        parser_entry_t entry;
        int hit;
        int length;
        int finish;
        byte unsigned length_byte;
        key.state = state;
        key.lookahead = lookahead;
        hit = -1;
        for (int i = 0; i < int'(PARSER_ENTRIES); i++) begin
          entry = tables.parser_entry(outcome.bank, i);
          if (entry.valid && ((key ^ entry.key) & entry.mask) == '0) begin
            hit = i;
            break;
          end
        end
        if (hit < 0) begin
          outcome.parse_status = PARSE_UNMATCHED;
          return;
        end

        length_byte = header_byte(header, offset + int'(entry.action.length_offset));
        case (entry.action.length_mode)
          LEN_IHL: length = 4 * int'(length_byte[3:0]);
          LEN_BYTE_X8: length = 8 * (1 + int'(length_byte));
          default: length = int'(entry.action.fixed_length);
        endcase
        finish = offset + length;
        if (length_known && finish > frame_length) begin
          outcome.parse_status = PARSE_TRUNCATED;
          return;
        end
        if (finish > int'(HDR_BYTES)) begin
          outcome.parse_status = PARSE_TOO_LONG;
          return;
        end

        extract_layer(outcome, header, entry.action.layer, offset);
        outcome.layers++;
        outcome.phv.header_length = hdr_offset_t'(finish);
        lookahead = {
          header_byte(header, offset + int'(entry.action.lookahead_offset)),
          header_byte(header, offset + int'(entry.action.lookahead_offset) + 1)
        };
        if (entry.action.done || entry.action.next_state == PARSER_STATE_DONE) return;
        if (layer == int'(PARSER_LAYERS) - 1) begin
          outcome.parse_status = PARSE_TOO_LONG;
          return;
        end
        state  = entry.action.next_state;
        offset = finish;
      end
    endfunction

    static function byte unsigned header_byte(byte unsigned header[HDR_BYTES], int index);
      return index < int'(HDR_BYTES) ? header[index] : 8'h00;
    endfunction

    static function logic [15:0] header_word(byte unsigned header[HDR_BYTES], int index);
      return {header_byte(header, index), header_byte(header, index + 1)};
    endfunction

    static function logic [31:0] header_long(byte unsigned header[HDR_BYTES], int index);
      return {header_word(header, index), header_word(header, index + 2)};
    endfunction

    // fields into the packet header vector, network byte order, addresses right-aligned
    function void extract_layer(pmap_expect outcome, byte unsigned header[HDR_BYTES], layer_e layer,
                                int offset);
      case (layer)
        LAYER_IPV4: begin
          outcome.phv.ip_valid = 1'b1;
          outcome.phv.ip_offset = hdr_offset_t'(offset);
          outcome.phv.ip.version6 = 1'b0;
          outcome.phv.ip.ihl = header_byte(header, offset) [3:0];
          outcome.phv.ip.tos = header_byte(header, offset + 1);
          outcome.phv.ip.length = header_word(header, offset + 2);
          outcome.phv.ip.ip_id = header_word(header, offset + 4);
          outcome.phv.ip.flags = header_byte(header, offset + 6) [7:5];
          outcome.phv.ip.fragment = header_word(header, offset + 6) [12:0];
          outcome.phv.ip.ttl = header_byte(header, offset + 8);
          outcome.phv.ip.protocol = header_byte(header, offset + 9);
          outcome.phv.ip.checksum = header_word(header, offset + 10);
          outcome.phv.ip.flow_label = '0;
          outcome.phv.ip.src_addr = 128'(header_long(header, offset + 12));
          outcome.phv.ip.dst_addr = 128'(header_long(header, offset + 16));
        end
        LAYER_IPV6: begin
          outcome.phv.ip_valid = 1'b1;
          outcome.phv.ip_offset = hdr_offset_t'(offset);
          outcome.phv.ip.version6 = 1'b1;
          outcome.phv.ip.tos = header_word(header, offset) [11:4];
          outcome.phv.ip.flow_label = {
            header_byte(header, offset + 1) [3:0], header_word(header, offset + 2)
          };
          outcome.phv.ip.length = header_word(header, offset + 4);
          outcome.phv.ip.protocol = header_byte(header, offset + 6);
          outcome.phv.ip.ttl = header_byte(header, offset + 7);
          for (int i = 0; i < 16; i++) begin
            outcome.phv.ip.src_addr[8*(15-i)+:8] = header_byte(header, offset + 8 + i);
            outcome.phv.ip.dst_addr[8*(15-i)+:8] = header_byte(header, offset + 24 + i);
          end
        end
        LAYER_UDP: begin
          outcome.phv.udp_valid = 1'b1;
          outcome.phv.udp_offset = hdr_offset_t'(offset);
          outcome.phv.udp.src_port = header_word(header, offset);
          outcome.phv.udp.dst_port = header_word(header, offset + 2);
          outcome.phv.udp.length = header_word(header, offset + 4);
          outcome.phv.udp.checksum = header_word(header, offset + 6);
        end
        LAYER_RTP: begin
          byte unsigned first;
          first = header_byte(header, offset);
          outcome.phv.rtp_valid = 1'b1;
          outcome.phv.rtp_offset = hdr_offset_t'(offset);
          outcome.phv.rtp.version = first[7:6];
          outcome.phv.rtp.padding = first[5];
          outcome.phv.rtp.extension = first[4];
          outcome.phv.rtp.csrc_count = first[3:0];
          outcome.phv.rtp.marker = header_byte(header, offset + 1) [7];
          outcome.phv.rtp.payload_type = header_byte(header, offset + 1) [6:0];
          outcome.phv.rtp.sequence_number = header_word(header, offset + 2);
          outcome.phv.rtp.timestamp = header_long(header, offset + 4);
          outcome.phv.rtp.ssrc = header_long(header, offset + 8);
        end
        LAYER_COMP: begin
          outcome.phv.comp_valid  = 1'b1;
          outcome.phv.comp_offset = hdr_offset_t'(offset);
          for (int i = 0; i < int'(COMP_HDR_BYTES); i++)
          outcome.phv.comp[8*(COMP_HDR_BYTES-1-i)+:8] = header_byte(header, offset + i);
        end
        default: ;
      endcase
    endfunction
  endclass

endpackage
