module pmap_ctrl_tb;
  import pmap_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam int unsigned CRC_WORDS = CRC_WIDTHS * CRC_REG_WORDS;

  // register map as software sees it
  typedef enum int {
    AREA_UNMAPPED,
    AREA_ID,
    AREA_VERSION,
    AREA_CTRL,
    AREA_STATUS,
    AREA_COMMIT,
    AREA_IRQ_STATUS,
    AREA_IRQ_ENABLE,
    AREA_EPOCH,
    AREA_SWEEP,
    AREA_CTX_CMD,
    AREA_CTX_ID,
    AREA_CTX_STATUS,
    AREA_CTX_RESULT,
    AREA_CTX_KEY,
    AREA_CTX_STATE,
    AREA_PORT_COUNTER,
    AREA_GLOBAL_COUNTER,
    AREA_CRC,
    AREA_CARRIER,
    AREA_PARSER,
    AREA_CLASS,
    AREA_PROFILE,
    AREA_FORMAT
  } area_e;

  typedef struct {
    area_e kind;
    int    entry;
    int    word;
  } place_t;

  typedef enum int {
    COMMIT_IDLE,
    COMMIT_START,
    COMMIT_WAIT,
    COMMIT_DRAIN
  } commit_phase_e;

  typedef enum int {
    CTX_IDLE,
    CTX_ISSUE,
    CTX_READOUT,
    CTX_DECIDE
  } ctx_phase_e;

  typedef enum int {
    GENERATOR_TIED,
    GENERATOR_LEVEL,
    GENERATOR_PULSE
  } generator_mode_e;

  typedef struct {
    logic [AXIL_ADDR_W-1:0] address;
    logic [31:0]            data;
    logic [3:0]             strobe;
  } write_t;

  typedef struct {
    logic [AXIL_ADDR_W-1:0] address;
    logic [31:0]            data;
    logic [1:0]             response;
  } read_expect_t;

  // dut ports
  logic clk;
  logic rst_n;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  logic pipe_en;
  logic init_done;
  logic ctrl_bank_active;
  carrier_entry_t [1:0][CARRIERS-1:0] ctrl_carrier_table;
  parser_entry_t [1:0][PARSER_ENTRIES-1:0] ctrl_parser_table;
  class_entry_t [1:0][CLASS_ENTRIES-1:0] ctrl_class_table;
  profile_raw_t [1:0][PROFILES-1:0] ctrl_profile_table;
  format_raw_t [1:0][FORMATS-1:0] ctrl_format_table;
  crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs;
  logic ctrl_crc_generate_start;
  logic crc_ctrl_generate_done;
  logic ctrl_ingress_maint_valid;
  maint_t ctrl_ingress_maint;
  logic ingress_ctrl_maint_ready;
  logic ctx_ctrl_readout_valid;
  logic [CTX_KEY_WORDS*32-1:0] ctx_ctrl_readout_key;
  logic [CTX_STATE_WORDS*32-1:0] ctx_ctrl_readout_state;
  logic ctx_ctrl_readout_error;
  logic ingress_ctrl_admit_valid;
  logic ingress_ctrl_admit_port;
  count_event_t realigner_ctrl_event_s48;
  logic lookup_ctrl_table_timeout_valid;
  logic lookup_ctrl_stash_timeout_valid;
  logic lookup_ctrl_learn_valid;
  logic lookup_ctrl_learn_port;
  logic lookup_ctrl_no_room_valid;
  maint_result_t lookup_ctrl_maint_result;
  epoch_t timebase_epoch;
  logic [LOCATION_W-1:0] timebase_sweep_ptr;
  global_count_mask_t fb_ctrl_count;

  pmap_ctrl dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .s_axil_awvalid                 (s_axil_awvalid),
      .s_axil_awready                 (s_axil_awready),
      .s_axil_awaddr                  (s_axil_awaddr),
      .s_axil_awprot                  (s_axil_awprot),
      .s_axil_wvalid                  (s_axil_wvalid),
      .s_axil_wready                  (s_axil_wready),
      .s_axil_wdata                   (s_axil_wdata),
      .s_axil_wstrb                   (s_axil_wstrb),
      .s_axil_bvalid                  (s_axil_bvalid),
      .s_axil_bready                  (s_axil_bready),
      .s_axil_bresp                   (s_axil_bresp),
      .s_axil_arvalid                 (s_axil_arvalid),
      .s_axil_arready                 (s_axil_arready),
      .s_axil_araddr                  (s_axil_araddr),
      .s_axil_arprot                  (s_axil_arprot),
      .s_axil_rvalid                  (s_axil_rvalid),
      .s_axil_rready                  (s_axil_rready),
      .s_axil_rdata                   (s_axil_rdata),
      .s_axil_rresp                   (s_axil_rresp),
      .irq                            (irq),
      .pipe_en                        (pipe_en),
      .init_done                      (init_done),
      .ctrl_bank_active               (ctrl_bank_active),
      .ctrl_carrier_table             (ctrl_carrier_table),
      .ctrl_parser_table              (ctrl_parser_table),
      .ctrl_class_table               (ctrl_class_table),
      .ctrl_profile_table             (ctrl_profile_table),
      .ctrl_format_table              (ctrl_format_table),
      .ctrl_crc_regs                  (ctrl_crc_regs),
      .ctrl_crc_generate_start        (ctrl_crc_generate_start),
      .crc_ctrl_generate_done         (crc_ctrl_generate_done),
      .ctrl_ingress_maint_valid       (ctrl_ingress_maint_valid),
      .ctrl_ingress_maint             (ctrl_ingress_maint),
      .ingress_ctrl_maint_ready       (ingress_ctrl_maint_ready),
      .ctx_ctrl_readout_valid         (ctx_ctrl_readout_valid),
      .ctx_ctrl_readout_key           (ctx_ctrl_readout_key),
      .ctx_ctrl_readout_state         (ctx_ctrl_readout_state),
      .ctx_ctrl_readout_error         (ctx_ctrl_readout_error),
      .ingress_ctrl_admit_valid       (ingress_ctrl_admit_valid),
      .ingress_ctrl_admit_port        (ingress_ctrl_admit_port),
      .realigner_ctrl_event_s48       (realigner_ctrl_event_s48),
      .lookup_ctrl_table_timeout_valid(lookup_ctrl_table_timeout_valid),
      .lookup_ctrl_stash_timeout_valid(lookup_ctrl_stash_timeout_valid),
      .lookup_ctrl_learn_valid        (lookup_ctrl_learn_valid),
      .lookup_ctrl_learn_port         (lookup_ctrl_learn_port),
      .lookup_ctrl_no_room_valid      (lookup_ctrl_no_room_valid),
      .lookup_ctrl_maint_result       (lookup_ctrl_maint_result),
      .timebase_epoch                 (timebase_epoch),
      .timebase_sweep_ptr             (timebase_sweep_ptr),
      .fb_ctrl_count                  (fb_ctrl_count)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // every signal as it was just before the rising edge; the clocking items are driven
  // outside the block, which lint does not see
  /* verilator lint_off UNDRIVEN */
  clocking mon @(posedge clk);
    default input #1step;
    input rst_n;
    input s_axil_awvalid, s_axil_awready, s_axil_awaddr;
    input s_axil_wvalid, s_axil_wready, s_axil_wdata, s_axil_wstrb;
    input s_axil_bvalid, s_axil_bready, s_axil_bresp;
    input s_axil_arvalid, s_axil_arready, s_axil_araddr;
    input s_axil_rvalid, s_axil_rready, s_axil_rdata, s_axil_rresp;
    input irq, pipe_en, init_done, ctrl_bank_active;
    input ctrl_carrier_table, ctrl_parser_table, ctrl_class_table;
    input ctrl_profile_table, ctrl_format_table, ctrl_crc_regs;
    input ctrl_crc_generate_start, crc_ctrl_generate_done;
    input ctrl_ingress_maint_valid, ctrl_ingress_maint, ingress_ctrl_maint_ready;
    input ctx_ctrl_readout_valid, ctx_ctrl_readout_key, ctx_ctrl_readout_state;
    input ctx_ctrl_readout_error;
    input ingress_ctrl_admit_valid, ingress_ctrl_admit_port, realigner_ctrl_event_s48;
    input lookup_ctrl_table_timeout_valid, lookup_ctrl_stash_timeout_valid;
    input lookup_ctrl_learn_valid, lookup_ctrl_learn_port;
    input lookup_ctrl_no_room_valid, lookup_ctrl_maint_result, timebase_epoch, timebase_sweep_ptr;
    input fb_ctrl_count;
  endclocking
  /* verilator lint_on UNDRIVEN */

  // read results the model has already checked
  logic [31:0] unused_data;
  logic [1:0] unused_response;

  // results
  int unsigned errors;
  int unsigned checks;
  int unsigned seed;
  int unsigned cycle;

  // coverage of the cases the test must reach
  int unsigned cover_reads;
  int unsigned cover_writes;
  int unsigned cover_unmapped;
  int unsigned cover_misaligned;
  int unsigned cover_locked_refused;
  int unsigned cover_commit_refused;
  int unsigned cover_ctx_refused;
  int unsigned cover_commits;
  int unsigned cover_generator_wait;
  int unsigned cover_drain_stall;
  int unsigned cover_ctx_insert;
  int unsigned cover_ctx_delete;
  int unsigned cover_readout;
  int unsigned cover_readout_error;
  int unsigned cover_error_seen;
  int unsigned cover_ctx_init_wait;
  int unsigned cover_clear_meets_event;
  int unsigned cover_w1c_meets_set;
  int unsigned cover_partial_strobe;
  int unsigned cover_first_cycle;
  int unsigned cover_reset_in_traffic;
  int unsigned cover_irq_high;
  int unsigned cover_write_after_unlock;
  int unsigned cover_result_placed;
  int unsigned cover_result_empty;
  int unsigned cover_result_read;
  int unsigned cover_refused_deciding;
  int unsigned cover_two_timeouts;
  int unsigned cover_decide_stall;
  int unsigned cover_reset_deciding;
  int unsigned cover_fb_frozen;
  int unsigned cover_fb_drop;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // register map
  function automatic place_t locate(input logic [AXIL_ADDR_W-1:0] address);
    place_t place;
    int unsigned offset;
    place.kind  = AREA_UNMAPPED;
    place.entry = 0;
    place.word  = 0;
    if (address % 4 != 0) return place;
    if (address == REG_ID) place.kind = AREA_ID;
    if (address == REG_VERSION) place.kind = AREA_VERSION;
    if (address == REG_CTRL) place.kind = AREA_CTRL;
    if (address == REG_STATUS) place.kind = AREA_STATUS;
    if (address == REG_COMMIT) place.kind = AREA_COMMIT;
    if (address == REG_IRQ_STATUS) place.kind = AREA_IRQ_STATUS;
    if (address == REG_IRQ_ENABLE) place.kind = AREA_IRQ_ENABLE;
    if (address == REG_EPOCH) place.kind = AREA_EPOCH;
    if (address == REG_SWEEP) place.kind = AREA_SWEEP;
    if (address == REG_CTX_CMD) place.kind = AREA_CTX_CMD;
    if (address == REG_CTX_ID) place.kind = AREA_CTX_ID;
    if (address == REG_CTX_STATUS) place.kind = AREA_CTX_STATUS;
    if (address == REG_CTX_RESULT) place.kind = AREA_CTX_RESULT;
    offset = int'(address) - int'(REG_CTX_KEY_BASE);
    if (address >= REG_CTX_KEY_BASE && offset < CTX_KEY_WORDS * 4) begin
      place.kind = AREA_CTX_KEY;
      place.word = offset / 4;
    end
    offset = int'(address) - int'(REG_CTX_STATE_BASE);
    if (address >= REG_CTX_STATE_BASE && offset < CTX_STATE_WORDS * 4) begin
      place.kind = AREA_CTX_STATE;
      place.word = offset / 4;
    end
    offset = int'(address) - int'(REG_PORT_COUNTER_BASE);
    if (address >= REG_PORT_COUNTER_BASE && offset < PORTS * PORT_COUNTER_STRIDE &&
        (offset % PORT_COUNTER_STRIDE) < PORT_COUNTERS * 4) begin
      place.kind  = AREA_PORT_COUNTER;
      place.entry = offset / PORT_COUNTER_STRIDE;
      place.word  = (offset % PORT_COUNTER_STRIDE) / 4;
    end
    offset = int'(address) - int'(REG_GLOBAL_COUNTER_BASE);
    if (address >= REG_GLOBAL_COUNTER_BASE && offset < GLOBAL_COUNTERS * 4) begin
      place.kind = AREA_GLOBAL_COUNTER;
      place.word = offset / 4;
    end
    offset = int'(address) - int'(REG_CRC_BASE);
    if (address >= REG_CRC_BASE && offset < CRC_WIDTHS * CRC_STRIDE &&
        (offset % CRC_STRIDE) < CRC_REG_WORDS * 4) begin
      place.kind  = AREA_CRC;
      place.entry = offset / CRC_STRIDE;
      place.word  = (offset % CRC_STRIDE) / 4;
    end
    offset = int'(address) - int'(REG_CARRIER_BASE);
    if (address >= REG_CARRIER_BASE && offset < CARRIERS * 4) begin
      place.kind  = AREA_CARRIER;
      place.entry = offset / 4;
    end
    offset = int'(address) - int'(REG_PARSER_BASE);
    if (address >= REG_PARSER_BASE && offset < PARSER_ENTRIES * PARSER_STRIDE &&
        (offset % PARSER_STRIDE) < PARSER_ENTRY_WORDS * 4) begin
      place.kind  = AREA_PARSER;
      place.entry = offset / PARSER_STRIDE;
      place.word  = (offset % PARSER_STRIDE) / 4;
    end
    offset = int'(address) - int'(REG_CLASS_BASE);
    if (address >= REG_CLASS_BASE && offset < CLASS_ENTRIES * CLASS_STRIDE &&
        (offset % CLASS_STRIDE) < CLASS_ENTRY_WORDS * 4) begin
      place.kind  = AREA_CLASS;
      place.entry = offset / CLASS_STRIDE;
      place.word  = (offset % CLASS_STRIDE) / 4;
    end
    offset = int'(address) - int'(REG_PROFILE_BASE);
    if (address >= REG_PROFILE_BASE && offset < PROFILES * PROFILE_STRIDE &&
        (offset % PROFILE_STRIDE) < PROFILE_WORDS * 4) begin
      place.kind  = AREA_PROFILE;
      place.entry = offset / PROFILE_STRIDE;
      place.word  = (offset % PROFILE_STRIDE) / 4;
    end
    offset = int'(address) - int'(REG_FORMAT_BASE);
    if (address >= REG_FORMAT_BASE && offset < FORMATS * FORMAT_STRIDE &&
        (offset % FORMAT_STRIDE) < FORMAT_WORDS * 4) begin
      place.kind  = AREA_FORMAT;
      place.entry = offset / FORMAT_STRIDE;
      place.word  = (offset % FORMAT_STRIDE) / 4;
    end
    return place;
  endfunction

  // defined bits of each table word, from the field lists
  function automatic logic [31:0] defined_bits(input area_e kind, input int word);
    carrier_entry_t carrier;
    parser_entry_t  parser;
    class_entry_t   class_entry;
    class_key_t     key;
    class_result_t  result;
    case (kind)
      AREA_CRC: return (word == 3) ? 32'h0000_0003 : 32'hFFFF_FFFF;
      AREA_CARRIER: begin
        carrier              = '0;
        carrier.enable       = 1'b1;
        carrier.mode         = MODE_RESERVED;
        carrier.profile      = '1;
        carrier.parse_start  = '1;
        carrier.growth_bytes = '1;
        return carrier;
      end
      AREA_PARSER: begin
        parser = '0;
        parser.key.state = '1;
        parser.key.lookahead = '1;
        parser.valid = 1'b1;
        parser.mask.state = '1;
        parser.mask.lookahead = '1;
        parser.action.done = 1'b1;
        parser.action.lookahead_offset = '1;
        parser.action.next_state = '1;
        parser.action.length_offset = '1;
        parser.action.length_mode = LEN_RESERVED;
        parser.action.fixed_length = '1;
        parser.action.layer = layer_e'(3'b111);
        return parser[32*word+:32];
      end
      AREA_CLASS: begin
        key = '0;
        key.dst_addr_low = '1;
        key.src_addr_low = '1;
        key.dst_port = '1;
        key.src_port = '1;
        key.protocol = '1;
        key.ip_version6 = 1'b1;
        key.direction = 1'b1;
        key.port = 1'b1;
        key.carrier = '1;
        result = '0;
        result.valid = 1'b1;
        result.mode = MODE_RESERVED;
        result.profile = '1;
        class_entry = '0;
        class_entry.key = 128'(key);
        class_entry.mask = 128'(key);
        class_entry.result = result;
        return class_entry[32*word+:32];
      end
      default:  return 32'hFFFF_FFFF;
    endcase
  endfunction

  // model state
  logic [31:0] model_scratch;
  logic [IRQ_BITS-1:0] model_irq_enable;
  logic [IRQ_BITS-1:0] model_irq_status;
  logic model_irq_line;
  logic model_bank;
  commit_phase_e model_commit;
  bit model_done_seen;
  int model_drain;
  carrier_entry_t [1:0][CARRIERS-1:0] model_carrier;
  parser_entry_t [1:0][PARSER_ENTRIES-1:0] model_parser;
  class_entry_t [1:0][CLASS_ENTRIES-1:0] model_class;
  profile_raw_t [1:0][PROFILES-1:0] model_profile;
  format_raw_t [1:0][FORMATS-1:0] model_format;
  crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] model_crc;
  logic [31:0] model_port_count[PORTS][PORT_COUNTERS];
  logic [31:0] model_global_count[GLOBAL_COUNTERS];
  ctx_phase_e model_ctx;
  logic [1:0] model_ctx_op;
  logic model_ctx_done;
  logic model_ctx_error;
  logic model_ctx_placed;
  logic model_ctx_present;
  logic [CTX_ID_W-1:0] model_ctx_result_id;
  logic [CTX_ID_W-1:0] model_ctx_id;
  logic [CTX_KEY_WORDS-1:0][31:0] model_ctx_key;
  logic [CTX_STATE_WORDS-1:0][31:0] model_ctx_state;

  // what the model needs of the previous cycle
  bit past_bvalid;
  bit past_bready;
  bit past_locked;
  bit past_ctx_busy;
  bit past_deciding;
  bit past_init_done;
  logic [IRQ_BITS-1:0] past_irq_status;
  bit pending_port_inc[PORTS][PORT_COUNTERS];
  int unsigned pending_global_inc[GLOBAL_COUNTERS];
  logic [IRQ_BITS-1:0] pending_irq_set;
  bit last_port_inc[PORTS][PORT_COUNTERS];
  int unsigned last_global_inc[GLOBAL_COUNTERS];
  logic [IRQ_BITS-1:0] last_irq_set;
  bit read_issued;
  logic [AXIL_ADDR_W-1:0] read_issued_address;
  write_t aw_queue[$];
  write_t w_queue[$];
  read_expect_t read_queue[$];

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] lanes;
    lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return (old & ~lanes) | (data & lanes);
  endfunction

  function automatic logic [31:0] table_word(input area_e kind, input int bank, input int entry,
                                             input int word);
    case (kind)
      AREA_CRC:     return model_crc[bank][entry][32*word+:32];
      AREA_CARRIER: return model_carrier[bank][entry];
      AREA_PARSER:  return model_parser[bank][entry][32*word+:32];
      AREA_CLASS:   return model_class[bank][entry][32*word+:32];
      AREA_PROFILE: return model_profile[bank][entry][32*word+:32];
      AREA_FORMAT:  return model_format[bank][entry][32*word+:32];
      default:      return '0;
    endcase
  endfunction

  function automatic void set_table_word(input area_e kind, input int bank, input int entry,
                                         input int word, input logic [31:0] value);
    logic [31:0] stored;
    stored = value & defined_bits(kind, word);
    case (kind)
      AREA_CRC:     model_crc[bank][entry][32*word+:32] = stored;
      AREA_CARRIER: model_carrier[bank][entry] = stored;
      AREA_PARSER:  model_parser[bank][entry][32*word+:32] = stored;
      AREA_CLASS:   model_class[bank][entry][32*word+:32] = stored;
      AREA_PROFILE: model_profile[bank][entry][32*word+:32] = stored;
      AREA_FORMAT:  model_format[bank][entry][32*word+:32] = stored;
      default:      ;
    endcase
  endfunction

  function automatic void model_reset();
    model_scratch = '0;
    model_irq_enable = '0;
    model_irq_status = '0;
    model_irq_line = 1'b0;
    model_bank = 1'b0;
    model_commit = COMMIT_IDLE;
    model_done_seen = 1'b0;
    model_drain = 0;
    for (int bank = 0; bank < 2; bank++) begin
      model_carrier[bank] = '0;
      model_parser[bank] = '0;
      model_class[bank] = '0;
      model_profile[bank] = '0;
      model_format[bank] = '0;
      model_crc[bank] = '0;
    end
    foreach (model_port_count[port, index]) model_port_count[port][index] = '0;
    foreach (model_global_count[index]) model_global_count[index] = '0;
    model_ctx = CTX_IDLE;
    model_ctx_op = '0;
    model_ctx_done = 1'b0;
    model_ctx_error = 1'b0;
    model_ctx_placed = 1'b0;
    model_ctx_present = 1'b0;
    model_ctx_result_id = '0;
    model_ctx_id = '0;
    model_ctx_key = '0;
    model_ctx_state = '0;
    past_bvalid = 1'b0;
    past_bready = 1'b0;
    past_locked = 1'b0;
    past_ctx_busy = 1'b0;
    past_deciding = 1'b0;
    past_init_done = 1'b0;
    past_irq_status = '0;
    foreach (pending_port_inc[port, index]) pending_port_inc[port][index] = 1'b0;
    foreach (pending_global_inc[index]) pending_global_inc[index] = 0;
    foreach (last_port_inc[port, index]) last_port_inc[port][index] = 1'b0;
    foreach (last_global_inc[index]) last_global_inc[index] = 0;
    pending_irq_set = '0;
    last_irq_set = '0;
    read_issued = 1'b0;
    aw_queue.delete();
    w_queue.delete();
    read_queue.delete();
  endfunction

  // value a read sees; tables show the shadow, or the new active bank while the old one drains
  function automatic read_expect_t model_read(input logic [AXIL_ADDR_W-1:0] address);
    read_expect_t expect_read;
    place_t place;
    int read_bank;
    place = locate(address);
    expect_read.address = address;
    expect_read.data = '0;
    expect_read.response = RESP_OKAY;
    read_bank = (model_commit == COMMIT_DRAIN) ? int'(model_bank) : int'(!model_bank);
    case (place.kind)
      AREA_UNMAPPED: expect_read.response = RESP_SLVERR;
      AREA_ID: expect_read.data = ID_VALUE;
      AREA_VERSION: expect_read.data = VERSION_VALUE;
      AREA_CTRL: expect_read.data = model_scratch;
      AREA_STATUS: begin
        expect_read.data[STATUS_INIT_DONE_BIT] = mon.init_done;
        expect_read.data[STATUS_ACTIVE_BANK_BIT] = model_bank;
        expect_read.data[STATUS_COMMIT_BUSY_BIT] = model_commit != COMMIT_IDLE;
        expect_read.data[STATUS_SHADOW_LOCKED_BIT] = model_commit != COMMIT_IDLE;
        expect_read.data[STATUS_CTX_BUSY_BIT] = model_ctx != CTX_IDLE;
      end
      AREA_IRQ_STATUS: expect_read.data = 32'(model_irq_status);
      AREA_IRQ_ENABLE: expect_read.data = 32'(model_irq_enable);
      AREA_EPOCH: expect_read.data = 32'(mon.timebase_epoch);
      AREA_SWEEP: expect_read.data = 32'(mon.timebase_sweep_ptr);
      AREA_CTX_ID: expect_read.data = 32'(model_ctx_id);
      AREA_CTX_STATUS:
      expect_read.data = {29'd0, model_ctx_error, model_ctx_done, model_ctx != CTX_IDLE};
      AREA_CTX_RESULT: begin
        expect_read.data = {1'b0, model_ctx_result_id, 14'd0, model_ctx_present, model_ctx_placed};
        cover_result_read += model_ctx_placed;
      end
      AREA_CTX_KEY: expect_read.data = model_ctx_key[place.word];
      AREA_CTX_STATE: expect_read.data = model_ctx_state[place.word];
      AREA_PORT_COUNTER: expect_read.data = model_port_count[place.entry][place.word];
      AREA_GLOBAL_COUNTER: expect_read.data = model_global_count[place.word];
      AREA_COMMIT, AREA_CTX_CMD: expect_read.data = '0;
      default: expect_read.data = table_word(place.kind, read_bank, place.entry, place.word);
    endcase
    return expect_read;
  endfunction

  // a write takes effect at the edge that raises bvalid; it is judged on the cycle before it
  function automatic logic [1:0] model_write(input write_t write);
    place_t place;
    place = locate(write.address);
    if (write.strobe != 4'hF && write.strobe != 4'h0) cover_partial_strobe++;
    case (place.kind)
      AREA_UNMAPPED: begin
        if (write.address % 4 != 0) cover_misaligned++;
        else cover_unmapped++;
        return RESP_SLVERR;
      end
      AREA_CTRL: model_scratch = merge(model_scratch, write.data, write.strobe);
      AREA_IRQ_ENABLE:
      model_irq_enable = IRQ_BITS'(merge(32'(model_irq_enable), write.data, write.strobe));
      AREA_IRQ_STATUS: begin
        logic [IRQ_BITS-1:0] clear;
        clear = IRQ_BITS'(merge('0, write.data, write.strobe));
        if ((clear & last_irq_set) != '0) cover_w1c_meets_set++;
        model_irq_status = (past_irq_status & ~clear) | last_irq_set;
      end
      AREA_COMMIT: begin
        if (past_locked) begin
          cover_commit_refused++;
          return RESP_SLVERR;
        end
        if (write.strobe[0] && write.data[0]) begin
          if (model_commit != COMMIT_IDLE) fail("commit model out of step");
          model_commit = COMMIT_START;
        end
      end
      AREA_CTX_CMD: begin
        if (past_ctx_busy) begin
          cover_ctx_refused++;
          if (past_deciding) cover_refused_deciding++;
          return RESP_SLVERR;
        end
        if (write.strobe[0] && write.data[1:0] != 2'd0) begin
          model_ctx = CTX_ISSUE;
          model_ctx_op = write.data[1:0];
          model_ctx_done = 1'b0;
          model_ctx_error = 1'b0;
          model_ctx_placed = 1'b0;
          model_ctx_present = 1'b0;
          model_ctx_result_id = '0;
        end
      end
      AREA_CTX_ID: begin
        if (past_ctx_busy) begin
          cover_ctx_refused++;
          return RESP_SLVERR;
        end
        model_ctx_id = CTX_ID_W'(merge(32'(model_ctx_id), write.data, write.strobe));
      end
      AREA_CTX_KEY: begin
        if (past_ctx_busy) begin
          cover_ctx_refused++;
          return RESP_SLVERR;
        end
        model_ctx_key[place.word] = merge(model_ctx_key[place.word], write.data, write.strobe);
      end
      AREA_PORT_COUNTER: begin
        if (write.strobe != '0) begin
          if (last_port_inc[place.entry][place.word]) cover_clear_meets_event++;
          model_port_count[place.entry][place.word] = 32'(last_port_inc[place.entry][place.word]);
        end
      end
      AREA_GLOBAL_COUNTER: begin
        if (write.strobe != '0) begin
          if (last_global_inc[place.word] != 0) cover_clear_meets_event++;
          model_global_count[place.word] = last_global_inc[place.word];
        end
      end
      AREA_CRC, AREA_CARRIER, AREA_PARSER, AREA_CLASS, AREA_PROFILE, AREA_FORMAT: begin
        if (past_locked) begin
          cover_locked_refused++;
          return RESP_SLVERR;
        end
        set_table_word(place.kind, int'(!model_bank), place.entry, place.word, merge(
                       table_word(
                           place.kind, int'(!model_bank), place.entry, place.word
                       ),
                       write.data,
                       write.strobe
                       ));
      end
      default: ;
    endcase
    return RESP_OKAY;
  endfunction

  function automatic maint_op_e expected_maint_op(input logic [1:0] op);
    case (op)
      2'd1: return MAINT_INSERT;
      2'd2: return MAINT_DELETE;
      2'd3: return MAINT_READOUT;
      default: return MAINT_NONE;
    endcase
  endfunction

  // outputs of this cycle against the model
  function automatic void model_check_outputs();
    maint_t expect_maint;
    bit expect_valid;
    checks++;
    if (mon.ctrl_bank_active !== model_bank) fail("active bank");
    if (mon.ctrl_crc_generate_start !== (model_commit == COMMIT_START)) fail("generate start");
    if (mon.irq !== model_irq_line) fail($sformatf("irq %b, model %b", mon.irq, model_irq_line));
    if (mon.irq) cover_irq_high++;
    if (mon.ctrl_carrier_table !== model_carrier) fail("carrier table banks");
    if (mon.ctrl_parser_table !== model_parser) fail("parser table banks");
    if (mon.ctrl_class_table !== model_class) fail("classifier table banks");
    if (mon.ctrl_profile_table !== model_profile) fail("profile table banks");
    if (mon.ctrl_format_table !== model_format) fail("format table banks");
    if (mon.ctrl_crc_regs !== model_crc) fail("crc register banks");
    expect_valid = (model_ctx == CTX_ISSUE) && past_init_done;
    if (mon.ctrl_ingress_maint_valid !== expect_valid) begin
      fail($sformatf("maintenance valid %b, model %b", mon.ctrl_ingress_maint_valid, expect_valid));
    end
    if ((model_ctx == CTX_ISSUE) && !past_init_done) cover_ctx_init_wait++;
    if (mon.ctrl_ingress_maint_valid) begin
      expect_maint.op = expected_maint_op(model_ctx_op);
      expect_maint.ctx_id = model_ctx_id;
      expect_maint.key = model_ctx_key;
      if (mon.ctrl_ingress_maint !== expect_maint) fail("maintenance request payload");
    end
  endfunction

  // next state from this cycle's inputs
  function automatic void model_advance();
    bit commit_done;
    bit ctx_done;
    count_event_t packet;
    bit valid;

    model_irq_line = |(model_irq_status & model_irq_enable);

    // commit sequence
    commit_done = 1'b0;
    case (model_commit)
      COMMIT_START: begin
        model_commit = COMMIT_WAIT;
        model_done_seen = 1'b0;
      end
      COMMIT_WAIT: begin
        if (!mon.crc_ctrl_generate_done) cover_generator_wait++;
        if ((mon.crc_ctrl_generate_done || model_done_seen) && mon.pipe_en) begin
          model_bank   = !model_bank;
          model_commit = COMMIT_DRAIN;
          model_drain  = 0;
        end else if (mon.crc_ctrl_generate_done) begin
          model_done_seen = 1'b1;
        end
      end
      COMMIT_DRAIN: begin
        if (!mon.pipe_en) cover_drain_stall++;
        if (mon.pipe_en) begin
          if (model_drain == PIPE_DEPTH) begin
            model_carrier[!model_bank] = model_carrier[model_bank];
            model_parser[!model_bank] = model_parser[model_bank];
            model_class[!model_bank] = model_class[model_bank];
            model_profile[!model_bank] = model_profile[model_bank];
            model_format[!model_bank] = model_format[model_bank];
            model_crc[!model_bank] = model_crc[model_bank];
            model_commit = COMMIT_IDLE;
            commit_done = 1'b1;
            cover_commits++;
          end else begin
            model_drain++;
          end
        end
      end
      default: ;
    endcase

    // context operation, an insert or delete waits for its decision
    ctx_done = 1'b0;
    if (model_ctx == CTX_ISSUE && mon.ctrl_ingress_maint_valid && mon.ingress_ctrl_maint_ready)
    begin
      model_ctx = (model_ctx_op == 2'd3) ? CTX_READOUT : CTX_DECIDE;
    end else if (model_ctx == CTX_DECIDE && mon.lookup_ctrl_maint_result.valid) begin
      model_ctx = CTX_IDLE;
      model_ctx_done = 1'b1;
      model_ctx_error = 1'b0;
      model_ctx_placed = mon.lookup_ctrl_maint_result.placed;
      model_ctx_present = mon.lookup_ctrl_maint_result.present;
      model_ctx_result_id = mon.lookup_ctrl_maint_result.ctx_id;
      ctx_done = 1'b1;
      if (model_ctx_op == 2'd1) cover_ctx_insert++;
      else cover_ctx_delete++;
      if (model_ctx_placed) cover_result_placed++;
      else cover_result_empty++;
      if (!mon.pipe_en) cover_decide_stall++;
    end else if (model_ctx == CTX_READOUT && mon.ctx_ctrl_readout_valid) begin
      model_ctx = CTX_IDLE;
      model_ctx_done = 1'b1;
      model_ctx_error = mon.ctx_ctrl_readout_error;
      // a failed readout returns nothing
      if (!mon.ctx_ctrl_readout_error) begin
        model_ctx_key   = mon.ctx_ctrl_readout_key;
        model_ctx_state = mon.ctx_ctrl_readout_state;
      end
      ctx_done = 1'b1;
      cover_readout++;
      if (mon.ctx_ctrl_readout_error) cover_readout_error++;
    end

    // counters and sticky bits, events one cycle behind
    foreach (last_port_inc[port, index]) begin
      last_port_inc[port][index] = pending_port_inc[port][index];
      if (pending_port_inc[port][index]) model_port_count[port][index]++;
    end
    foreach (last_global_inc[index]) last_global_inc[index] = pending_global_inc[index];
    last_global_inc[GCNT_CTX_OPS] = 32'(ctx_done);
    last_global_inc[GCNT_COMMITS] = 32'(commit_done);
    foreach (last_global_inc[index]) begin
      model_global_count[index] += last_global_inc[index];
    end
    last_irq_set = pending_irq_set;
    last_irq_set[IRQ_COMMIT_DONE_BIT] = commit_done;
    last_irq_set[IRQ_CTX_DONE_BIT] = ctx_done;
    model_irq_status = model_irq_status | last_irq_set;

    // this cycle's events
    foreach (pending_port_inc[port, index]) pending_port_inc[port][index] = 1'b0;
    foreach (pending_global_inc[index]) pending_global_inc[index] = 0;
    pending_irq_set = '0;

    // feedback events count in every cycle, frozen or not
    for (int index = int'(GCNT_FB_RX_ACK); index <= int'(GCNT_MODE_CHANGES); index++) begin
      if (mon.fb_ctrl_count[index]) pending_global_inc[index]++;
    end
    if (mon.fb_ctrl_count[GCNT_FB_TX_DROP]) begin
      pending_irq_set[IRQ_FB_DROP_BIT] = 1'b1;
      cover_fb_drop++;
    end
    if (mon.fb_ctrl_count != '0 && !mon.pipe_en) cover_fb_frozen++;

    if (mon.pipe_en) begin
      packet = mon.realigner_ctrl_event_s48;
      valid  = packet.valid;
      if (mon.ingress_ctrl_admit_valid) begin
        pending_port_inc[mon.ingress_ctrl_admit_port][CNT_RX_PACKETS] = 1'b1;
      end
      if (valid && !packet.drop) begin
        pending_port_inc[packet.port][CNT_TX_PACKETS] = 1'b1;
        case (packet.mode)
          MODE_PASS:       pending_port_inc[packet.port][CNT_TX_PASS] = 1'b1;
          MODE_COMPRESS:   pending_port_inc[packet.port][CNT_TX_COMPRESS] = 1'b1;
          MODE_DECOMPRESS: pending_port_inc[packet.port][CNT_TX_DECOMPRESS] = 1'b1;
          default:         ;
        endcase
        case (packet.reason)
          REASON_PASS_NO_ROOM:   pending_port_inc[packet.port][CNT_PASS_NO_ROOM] = 1'b1;
          REASON_PASS_GROWTH:    pending_port_inc[packet.port][CNT_PASS_GROWTH] = 1'b1;
          REASON_PASS_PROFILE:   pending_port_inc[packet.port][CNT_PASS_PROFILE] = 1'b1;
          REASON_PASS_CONFIG:    pending_port_inc[packet.port][CNT_PASS_CONFIG] = 1'b1;
          REASON_PASS_EXTENSION: pending_port_inc[packet.port][CNT_PASS_EXTENSION] = 1'b1;
          default:               ;
        endcase
      end
      if (valid && packet.drop) begin
        pending_irq_set[IRQ_DROP_BIT] = 1'b1;
        case (packet.reason)
          REASON_DROP_PARSE:     pending_port_inc[packet.port][CNT_DROP_PARSE] = 1'b1;
          REASON_DROP_TRUNC:     pending_port_inc[packet.port][CNT_DROP_TRUNC] = 1'b1;
          REASON_DROP_LENGTH:    pending_port_inc[packet.port][CNT_DROP_LENGTH] = 1'b1;
          REASON_DROP_NO_CTX:    pending_port_inc[packet.port][CNT_DROP_NO_CTX] = 1'b1;
          REASON_DROP_CTX_STATE: pending_port_inc[packet.port][CNT_DROP_CTX_STATE] = 1'b1;
          REASON_DROP_FORMAT:    pending_port_inc[packet.port][CNT_DROP_FORMAT] = 1'b1;
          REASON_DROP_CRC: begin
            pending_port_inc[packet.port][CNT_DROP_CRC] = 1'b1;
            pending_irq_set[IRQ_CRC_FAIL_BIT] = 1'b1;
          end
          default:               ;
        endcase
      end
      if (valid) begin
        case (packet.crc_outcome)
          CRC_REPAIR_WRAP:   pending_port_inc[packet.port][CNT_REPAIR_WRAP] = 1'b1;
          CRC_REPAIR_PREV:   pending_port_inc[packet.port][CNT_REPAIR_PREV] = 1'b1;
          CRC_REPAIR_STRIDE: pending_port_inc[packet.port][CNT_REPAIR_STRIDE] = 1'b1;
          default:           ;
        endcase
      end
      if (packet.length_mismatch) begin
        pending_port_inc[packet.port][CNT_LENGTH_MISMATCH] = 1'b1;
        pending_irq_set[IRQ_LENGTH_MISMATCH_BIT] = 1'b1;
      end
      if (mon.lookup_ctrl_learn_valid) begin
        pending_port_inc[mon.lookup_ctrl_learn_port][CNT_LEARN] = 1'b1;
      end
      if (mon.lookup_ctrl_no_room_valid) pending_irq_set[IRQ_NO_ROOM_BIT] = 1'b1;
      // table and stash visits count one each
      if (mon.lookup_ctrl_table_timeout_valid) begin
        pending_global_inc[GCNT_TIMEOUTS]++;
        pending_irq_set[IRQ_TIMEOUT_BIT] = 1'b1;
      end
      if (mon.lookup_ctrl_stash_timeout_valid) begin
        pending_global_inc[GCNT_TIMEOUTS]++;
        pending_irq_set[IRQ_TIMEOUT_BIT] = 1'b1;
      end
      if (pending_global_inc[GCNT_TIMEOUTS] == 2) cover_two_timeouts++;
    end
  endfunction

  // the model runs on the sampled values of every cycle
  initial
    forever begin
      @(mon);
      cycle++;
      if (!mon.rst_n) begin
        model_reset();
        if (mon.s_axil_bvalid || mon.s_axil_rvalid) fail("response in reset");
      end else begin
        // write response
        if (mon.s_axil_bvalid && !(past_bvalid && !past_bready)) begin
          if (aw_queue.size() == 0 || w_queue.size() == 0) begin
            fail("write response without a request");
          end else begin
            write_t address_part;
            write_t data_part;
            write_t write;
            logic [1:0] expect_response;
            address_part = aw_queue.pop_front();
            data_part = w_queue.pop_front();
            write.address = address_part.address;
            write.data = data_part.data;
            write.strobe = data_part.strobe;
            expect_response = model_write(write);
            cover_writes++;
            if (mon.s_axil_bresp !== expect_response) begin
              fail($sformatf(
                   "write %h data %h strobe %h: response %b, model %b",
                   write.address,
                   write.data,
                   write.strobe,
                   mon.s_axil_bresp,
                   expect_response
                   ));
            end
          end
        end

        model_check_outputs();

        // read data is sampled in the cycle after the address handshake
        if (read_issued) read_queue.push_back(model_read(read_issued_address));
        if (mon.s_axil_rvalid && mon.s_axil_rready) begin
          if (read_queue.size() == 0) begin
            fail("read response without a request");
          end else begin
            read_expect_t expect_read;
            expect_read = read_queue.pop_front();
            cover_reads++;
            if (mon.s_axil_rresp !== expect_read.response ||
              mon.s_axil_rdata !== expect_read.data) begin
              fail($sformatf(
                   "read %h: %h/%b, model %h/%b",
                   expect_read.address,
                   mon.s_axil_rdata,
                   mon.s_axil_rresp,
                   expect_read.data,
                   expect_read.response
                   ));
            end
          end
        end

        // handshakes of this cycle
        if (mon.s_axil_awvalid && mon.s_axil_awready) begin
          write_t write;
          write.address = mon.s_axil_awaddr;
          write.data = '0;
          write.strobe = '0;
          aw_queue.push_back(write);
        end
        if (mon.s_axil_wvalid && mon.s_axil_wready) begin
          write_t write;
          write.address = '0;
          write.data = mon.s_axil_wdata;
          write.strobe = mon.s_axil_wstrb;
          w_queue.push_back(write);
        end
        read_issued = mon.s_axil_arvalid && mon.s_axil_arready;
        read_issued_address = mon.s_axil_araddr;

        past_bvalid = mon.s_axil_bvalid;
        past_bready = mon.s_axil_bready;
        past_locked = model_commit != COMMIT_IDLE;
        past_ctx_busy = model_ctx != CTX_IDLE;
        past_deciding = model_ctx == CTX_DECIDE;
        past_init_done = mon.init_done;
        past_irq_status = model_irq_status;

        model_advance();
      end
    end

  // axi4-lite master with random timing
  int unsigned ready_percent = 70;

  task automatic send_address(input logic [AXIL_ADDR_W-1:0] address);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = address;
    s_axil_awprot  = 3'($urandom);
    do @(mon); while (!mon.s_axil_awready);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = 16'($urandom);
  endtask

  task automatic send_data(input logic [31:0] data, input logic [3:0] strobe);
    @(negedge clk);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strobe;
    do @(mon); while (!mon.s_axil_wready);
    @(negedge clk);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = $urandom;
  endtask

  task automatic wait_write_response(output logic [1:0] response);
    forever begin
      s_axil_bready = $urandom_range(0, 99) < ready_percent;
      @(mon);
      if (mon.s_axil_bvalid && mon.s_axil_bready) begin
        response = mon.s_axil_bresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_bready = $urandom_range(0, 1) != 0;
  endtask

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [1:0] response);
    int unsigned order;
    int unsigned gap;
    order = $urandom_range(0, 2);
    gap   = $urandom_range(0, 3);
    fork
      begin
        if (order == 1) repeat (gap) @(negedge clk);
        send_address(address);
      end
      begin
        if (order == 0) repeat (gap) @(negedge clk);
        send_data(data, strobe);
      end
    join
    wait_write_response(response);
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = address;
    s_axil_arprot  = 3'($urandom);
    do @(mon); while (!mon.s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 16'($urandom);
    forever begin
      s_axil_rready = $urandom_range(0, 99) < ready_percent;
      @(mon);
      if (mon.s_axil_rvalid && mon.s_axil_rready) begin
        data = mon.s_axil_rdata;
        response = mon.s_axil_rresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_rready = $urandom_range(0, 1) != 0;
  endtask

  task automatic write_word(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data);
    axil_write(address, data, 4'hF, unused_response);
  endtask

  task automatic read_word(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data);
    axil_read(address, data, unused_response);
  endtask

  // surroundings of the control plane
  int unsigned enable_percent = 80;
  int unsigned event_percent = 50;
  bit hold_in_stall = 1'b1;
  bit events_on = 1'b0;
  bit admit_every_cycle = 1'b0;
  generator_mode_e generator_mode = GENERATOR_TIED;
  int unsigned generator_delay;
  int unsigned maint_ready_percent = 50;
  int readout_countdown = -1;
  int unsigned readout_hold;
  int decide_countdown = -1;

  function automatic count_event_t random_event();
    count_event_t packet;
    packet.valid = $urandom_range(0, 99) < event_percent;
    packet.port  = 1'($urandom);
    packet.drop  = $urandom_range(0, 2) == 0;
    packet.mode  = mode_e'($urandom_range(0, 2));
    if (packet.drop) begin
      packet.reason = reason_e'($urandom_range(int'(REASON_DROP_PARSE), int'(REASON_DROP_CRC)));
    end else begin
      packet.reason = reason_e'($urandom_range(int'(REASON_NONE), int'(REASON_PASS_PROFILE)));
      if ($urandom_range(0, 5) == 0) packet.reason = REASON_PASS_EXTENSION;
    end
    packet.crc_outcome = crc_outcome_e'($urandom_range(int'(CRC_NOT_CHECKED), int'(CRC_FAIL)));
    packet.length_mismatch = $urandom_range(0, 9) == 0;
    return packet;
  endfunction

  initial
    forever begin
      @(negedge clk);
      timebase_epoch = 16'($urandom);
      timebase_sweep_ptr = LOCATION_W'($urandom);
      if (admit_every_cycle) begin
        pipe_en = 1'b1;
      end else begin
        pipe_en = $urandom_range(0, 99) < enable_percent;
      end

      // pipeline events, held or scrambled while the pipeline stands
      // feedback count masks, only ever the feedback counters
      fb_ctrl_count = '0;
      if (events_on) begin
        for (int index = int'(GCNT_FB_RX_ACK); index <= int'(GCNT_MODE_CHANGES); index++) begin
          fb_ctrl_count[index] = admit_every_cycle || ($urandom_range(0, 99) < event_percent / 4);
        end
      end

      if (!events_on) begin
        ingress_ctrl_admit_valid = 1'b0;
        realigner_ctrl_event_s48 = '0;
        lookup_ctrl_table_timeout_valid = 1'b0;
        lookup_ctrl_stash_timeout_valid = 1'b0;
        lookup_ctrl_learn_valid = 1'b0;
        lookup_ctrl_no_room_valid = 1'b0;
      end else if (admit_every_cycle) begin
        ingress_ctrl_admit_valid = 1'b1;
        ingress_ctrl_admit_port = 1'b0;
        realigner_ctrl_event_s48 = '0;
        lookup_ctrl_table_timeout_valid = 1'b1;
        lookup_ctrl_stash_timeout_valid = 1'($urandom);
        lookup_ctrl_learn_valid = 1'b0;
        lookup_ctrl_no_room_valid = 1'b0;
      end else if (pipe_en || !hold_in_stall) begin
        ingress_ctrl_admit_valid = $urandom_range(0, 99) < event_percent;
        ingress_ctrl_admit_port = 1'($urandom);
        realigner_ctrl_event_s48 = random_event();
        lookup_ctrl_table_timeout_valid = $urandom_range(0, 9) == 0;
        lookup_ctrl_stash_timeout_valid = $urandom_range(0, 9) == 0;
        lookup_ctrl_learn_valid = $urandom_range(0, 4) == 0;
        lookup_ctrl_learn_port = 1'($urandom);
        lookup_ctrl_no_room_valid = $urandom_range(0, 19) == 0;
      end

      // constant generator
      case (generator_mode)
        GENERATOR_TIED: crc_ctrl_generate_done = 1'b1;
        GENERATOR_LEVEL: begin
          if (ctrl_crc_generate_start) begin
            crc_ctrl_generate_done = 1'b0;
            generator_delay = $urandom_range(0, 12);
          end else if (generator_delay > 0) begin
            generator_delay--;
          end else begin
            crc_ctrl_generate_done = 1'b1;
          end
        end
        default: begin
          crc_ctrl_generate_done = 1'b0;
          if (ctrl_crc_generate_start) begin
            generator_delay = $urandom_range(1, 12);
          end else if (generator_delay > 0) begin
            generator_delay--;
            crc_ctrl_generate_done = generator_delay == 0;
          end
        end
      endcase

      // ingress acceptance and the readout result some cycles later
      if (ctx_ctrl_readout_valid && readout_hold > 0) begin
        readout_hold--;
      end else begin
        ctx_ctrl_readout_valid = 1'b0;
      end
      if (readout_countdown == 0) begin
        ctx_ctrl_readout_valid = 1'b1;
        for (int word = 0; word < CTX_KEY_WORDS; word++) begin
          ctx_ctrl_readout_key[32*word+:32] = $urandom;
        end
        for (int word = 0; word < CTX_STATE_WORDS; word++) begin
          ctx_ctrl_readout_state[32*word+:32] = $urandom;
        end
        ctx_ctrl_readout_error = $urandom_range(0, 3) == 0;
        readout_hold = $urandom_range(0, 2);
      end
      if (readout_countdown >= 0) readout_countdown--;

      // decision of an insert or delete, a one-cycle pulse
      lookup_ctrl_maint_result.valid = 1'b0;
      if (decide_countdown == 0) begin
        lookup_ctrl_maint_result.valid = 1'b1;
        lookup_ctrl_maint_result.placed = 1'($urandom);
        lookup_ctrl_maint_result.present = lookup_ctrl_maint_result.placed && 1'($urandom);
        lookup_ctrl_maint_result.ctx_id =
            lookup_ctrl_maint_result.placed ? ctx_id_t'($urandom) : '0;
      end else if ($urandom_range(0, 1) != 0) begin
        lookup_ctrl_maint_result.placed = 1'($urandom);
        lookup_ctrl_maint_result.present = 1'($urandom);
        lookup_ctrl_maint_result.ctx_id = ctx_id_t'($urandom);
      end
      if (decide_countdown >= 0) decide_countdown--;

      ingress_ctrl_maint_ready = $urandom_range(0, 99) < maint_ready_percent;
      if (ctrl_ingress_maint_valid && ingress_ctrl_maint_ready &&
        ctrl_ingress_maint.op == MAINT_READOUT) begin
        readout_countdown = $urandom_range(1, 20);
      end
      if (ctrl_ingress_maint_valid && ingress_ctrl_maint_ready &&
        ctrl_ingress_maint.op != MAINT_READOUT) begin
        decide_countdown = $urandom_range(1, 30);
      end
    end

  task automatic idle_master();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_araddr  = '0;
    s_axil_awprot  = '0;
    s_axil_arprot  = '0;
  endtask

  // reset, then an access presented in the first cycle after it
  task automatic reset_and_first_access(input int unsigned cycles);
    logic [31:0] scratch;
    bit write_taken;
    bit read_taken;
    logic [31:0] data;
    logic [1:0] response;
    @(negedge clk);
    rst_n = 1'b0;
    idle_master();
    readout_countdown = -1;
    ctx_ctrl_readout_valid = 1'b0;
    decide_countdown = -1;
    lookup_ctrl_maint_result.valid = 1'b0;
    repeat (cycles) @(negedge clk);
    scratch = $urandom;
    rst_n = 1'b1;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = REG_CTRL;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = scratch;
    s_axil_wstrb = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = REG_ID;
    @(mon);
    write_taken = mon.s_axil_awready && mon.s_axil_wready;
    read_taken  = mon.s_axil_arready;
    if (!write_taken || !read_taken) fail("access in the first cycle after reset not taken");
    else cover_first_cycle++;
    @(negedge clk);
    idle_master();
    fork
      wait_write_response(response);
      begin
        forever begin
          s_axil_rready = 1'b1;
          @(mon);
          if (mon.s_axil_rvalid) break;
          @(negedge clk);
        end
        @(negedge clk);
        s_axil_rready = 1'b0;
      end
    join
    if (response !== RESP_OKAY) fail("first-cycle write refused");
    read_word(REG_CTRL, data);
    if (data !== scratch) fail("first-cycle write lost");
  endtask

  // address choice across the map
  function automatic logic [AXIL_ADDR_W-1:0] random_address();
    int unsigned pick;
    logic [AXIL_ADDR_W-1:0] address;
    pick = $urandom_range(0, 99);
    if (pick < 8) address = 16'($urandom_range(0, 10) * 4);
    else if (pick < 16)
      address = REG_CRC_BASE + 16'($urandom_range(0, CRC_WIDTHS * CRC_STRIDE + 7));
    else if (pick < 24) begin
      address = REG_CTX_CMD + 16'($urandom_range(0, 'hA0));
    end else if (pick < 34) begin
      address = REG_PORT_COUNTER_BASE + 16'($urandom_range(0, 'h150));
    end else if (pick < 44) begin
      address = REG_CARRIER_BASE + 16'($urandom_range(0, CARRIERS * 4 + 8));
    end else if (pick < 54) begin
      address = REG_PARSER_BASE + 16'($urandom_range(0, PARSER_ENTRIES * PARSER_STRIDE + 8));
    end else if (pick < 64) begin
      address = REG_CLASS_BASE + 16'($urandom_range(0, CLASS_ENTRIES * CLASS_STRIDE + 8));
    end else if (pick < 72) begin
      address = REG_PROFILE_BASE + 16'($urandom_range(0, PROFILES * PROFILE_STRIDE + 8));
    end else if (pick < 80) begin
      address = REG_FORMAT_BASE + 16'($urandom_range(0, FORMATS * FORMAT_STRIDE + 8));
    end else if (pick < 88) begin
      address = ($urandom_range(0, 1) != 0) ? REG_IRQ_STATUS : REG_IRQ_ENABLE;
    end else if (pick < 92) begin
      address = REG_COMMIT;
    end else begin
      address = 16'($urandom);
    end
    // mostly aligned
    if ($urandom_range(0, 19) != 0) address[1:0] = 2'b00;
    return address;
  endfunction

  function automatic logic [3:0] random_strobe();
    return ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  function automatic logic [31:0] random_data(input logic [AXIL_ADDR_W-1:0] address);
    logic [31:0] data;
    data = $urandom;
    // commit and context commands only now and then
    if (address == REG_COMMIT && $urandom_range(0, 3) != 0) data[0] = 1'b0;
    if (address == REG_CTX_CMD && $urandom_range(0, 1) != 0) data[1:0] = 2'b00;
    return data;
  endfunction

  // random traffic from both channels at once
  bit traffic_on;

  task automatic random_writer();
    logic [AXIL_ADDR_W-1:0] address;
    while (traffic_on) begin
      address = random_address();
      axil_write(address, random_data(address), random_strobe(), unused_response);
    end
  endtask

  task automatic random_reader();
    logic [AXIL_ADDR_W-1:0] address;
    while (traffic_on) begin
      address = random_address();
      axil_read(address, unused_data, unused_response);
    end
  endtask

  // channels driven on their own, so new requests wait behind an unanswered one
  write_t pipelined_data[$];
  int unsigned writes_sent;
  int unsigned writes_answered;
  int unsigned reads_sent;
  int unsigned reads_answered;

  task automatic pipelined_writer();
    bit addresses_done;
    write_t write;
    writes_sent = 0;
    writes_answered = 0;
    addresses_done = 1'b0;
    pipelined_data.delete();
    fork
      begin
        while (traffic_on) begin
          write.address = random_address();
          write.data = random_data(write.address);
          write.strobe = random_strobe();
          pipelined_data.push_back(write);
          repeat ($urandom_range(0, 3)) @(negedge clk);
          send_address(write.address);
          writes_sent++;
        end
        addresses_done = 1'b1;
      end
      begin
        while (!addresses_done || pipelined_data.size() != 0) begin
          if (pipelined_data.size() == 0) begin
            @(negedge clk);
          end else begin
            write = pipelined_data.pop_front();
            repeat ($urandom_range(0, 3)) @(negedge clk);
            send_data(write.data, write.strobe);
          end
        end
      end
      begin
        while (!addresses_done || writes_answered != writes_sent) begin
          @(negedge clk);
          s_axil_bready = $urandom_range(0, 99) < ready_percent;
          @(mon);
          if (mon.s_axil_bvalid && mon.s_axil_bready) writes_answered++;
        end
        @(negedge clk);
        s_axil_bready = 1'b0;
      end
    join
  endtask

  task automatic pipelined_reader();
    bit addresses_done;
    reads_sent = 0;
    reads_answered = 0;
    addresses_done = 1'b0;
    fork
      begin
        while (traffic_on) begin
          repeat ($urandom_range(0, 2)) @(negedge clk);
          @(negedge clk);
          s_axil_arvalid = 1'b1;
          s_axil_araddr  = random_address();
          s_axil_arprot  = 3'($urandom);
          do @(mon); while (!mon.s_axil_arready);
          reads_sent++;
          @(negedge clk);
          s_axil_arvalid = 1'b0;
        end
        addresses_done = 1'b1;
      end
      begin
        while (!addresses_done || reads_answered != reads_sent) begin
          @(negedge clk);
          s_axil_rready = $urandom_range(0, 99) < ready_percent;
          @(mon);
          if (mon.s_axil_rvalid && mon.s_axil_rready) reads_answered++;
        end
        @(negedge clk);
        s_axil_rready = 1'b0;
      end
    join
  endtask

  task automatic random_traffic(input int unsigned cycles, input bit pipelined);
    traffic_on = 1'b1;
    fork
      if (pipelined) pipelined_writer();
      else random_writer();
      if (pipelined) pipelined_reader();
      else random_reader();
      begin
        repeat (cycles) @(negedge clk);
        traffic_on = 1'b0;
      end
    join
  endtask

  // every mapped word and a few holes
  task automatic read_range(input int first, input int last);
    for (int address = first; address < last; address += 4) begin
      axil_read(16'(address), unused_data, unused_response);
    end
  endtask

  task automatic sweep_map();
    read_range(0, 'h60);
    axil_read(REG_ID + 16'd2, unused_data, unused_response);
    read_range(int'(REG_CRC_BASE), int'(REG_CRC_BASE) + 'h50);
    read_range(int'(REG_CTX_CMD), int'(REG_CTX_STATE_BASE) + 'h30);
    read_range(int'(REG_PORT_COUNTER_BASE), int'(REG_GLOBAL_COUNTER_BASE) + 'h48);
    read_range(int'(REG_CARRIER_BASE), int'(REG_CARRIER_BASE) + CARRIERS * 4 + 8);
    read_range(int'(REG_PARSER_BASE), int'(REG_PARSER_BASE) + PARSER_ENTRIES * PARSER_STRIDE + 8);
    read_range(int'(REG_CLASS_BASE), int'(REG_CLASS_BASE) + CLASS_ENTRIES * CLASS_STRIDE + 8);
    read_range(int'(REG_PROFILE_BASE), int'(REG_PROFILE_BASE) + PROFILES * PROFILE_STRIDE + 8);
    read_range(int'(REG_FORMAT_BASE), int'(REG_FORMAT_BASE) + FORMATS * FORMAT_STRIDE + 8);
    axil_read(16'hFFFC, unused_data, unused_response);
  endtask

  task automatic wait_status_clear(input int unsigned bit_index, input int unsigned limit);
    logic [31:0] status;
    for (int attempt = 0; attempt < int'(limit); attempt++) begin
      read_word(REG_STATUS, status);
      if (!status[bit_index]) return;
    end
    fail($sformatf("status bit %0d stuck", bit_index));
  endtask

  // commit with writes hammering the closed window, then a write after it
  task automatic commit_sequence();
    logic [31:0] data;
    logic [1:0] response;
    logic [31:0] status;
    logic [31:0] late_value;
    int unsigned refused;
    int unsigned entry;

    for (int word = 0; word < int'(CRC_WORDS); word++) begin
      write_word(
          REG_CRC_BASE + 16'((word / CRC_REG_WORDS) * CRC_STRIDE + (word % CRC_REG_WORDS) * 4),
          $urandom);
    end
    repeat (24) begin
      write_word(REG_CARRIER_BASE + 16'($urandom_range(0, CARRIERS - 1) * 4), $urandom);
      write_word(REG_CLASS_BASE + 16'($urandom_range(0, CLASS_ENTRIES * CLASS_ENTRY_WORDS - 1) * 4),
                 $urandom);
    end

    axil_write(REG_COMMIT, 32'h1, 4'hF, response);
    if (response !== RESP_OKAY) fail("commit refused while idle");
    axil_write(REG_COMMIT, 32'h1, 4'hF, response);
    if (response !== RESP_SLVERR) fail("second commit not refused");

    // writes in the closed window
    refused = 0;
    do begin
      axil_write(REG_PARSER_BASE + 16'($urandom_range(0, PARSER_ENTRIES - 1) * PARSER_STRIDE),
                 $urandom, 4'hF, response);
      if (response === RESP_SLVERR) refused++;
      read_word(REG_STATUS, status);
    end while (status[STATUS_SHADOW_LOCKED_BIT]);
    if (refused == 0) fail("no write refused while the shadow was locked");

    // a write after the unlock survives the next copy
    entry = $urandom_range(0, CARRIERS - 1);
    late_value = $urandom;
    axil_write(REG_CARRIER_BASE + 16'(entry * 4), late_value, 4'hF, response);
    if (response !== RESP_OKAY) fail("write after unlock refused");
    else cover_write_after_unlock++;
    write_word(REG_COMMIT, 32'h1);
    wait_status_clear(STATUS_COMMIT_BUSY_BIT, 400);
    read_word(REG_CARRIER_BASE + 16'(entry * 4), data);
    if (data !== (late_value & defined_bits(AREA_CARRIER, 0))) begin
      fail("write after unlock lost by the copy");
    end
    if (32'(ctrl_carrier_table[ctrl_bank_active][entry]) !== (late_value & defined_bits(
            AREA_CARRIER, 0
        ))) begin
      fail("write after unlock not live after its commit");
    end
  endtask

  // context operations, the first before the key table is cleared
  task automatic context_sequence();
    logic [31:0] status;
    write_word(REG_CTX_ID, $urandom);
    for (int word = 0; word < CTX_KEY_WORDS; word++) begin
      write_word(REG_CTX_KEY_BASE + 16'(4 * word), $urandom);
    end
    write_word(REG_CTX_CMD, 32'h1);
    repeat (20) @(negedge clk);
    init_done = 1'b1;
    maint_ready_percent = 10;
    for (int operation = 0; operation < 24; operation++) begin
      if ($urandom_range(0, 1) != 0) write_word(REG_CTX_ID, $urandom);
      if ($urandom_range(0, 1) != 0) begin
        write_word(REG_CTX_KEY_BASE + 16'(4 * $urandom_range(0, CTX_KEY_WORDS - 1)), $urandom);
      end
      axil_write(REG_CTX_CMD, 32'($urandom_range(1, 3)), 4'hF, unused_response);
      axil_write(REG_CTX_CMD, 32'($urandom_range(1, 3)), 4'hF, unused_response);
      axil_write(REG_CTX_KEY_BASE, $urandom, 4'hF, unused_response);
      axil_write(REG_CTX_ID, $urandom, 4'hF, unused_response);
      do begin
        read_word(REG_CTX_STATUS, status);
      end while (status[0]);
      if (status[1] !== 1'b1 || status[31:3] !== '0) fail("context status after completion");
      if (status[2]) cover_error_seen++;
      read_word(REG_CTX_RESULT, unused_data);
      for (int word = 0; word < CTX_STATE_WORDS; word++) begin
        read_word(REG_CTX_STATE_BASE + 16'(4 * word), unused_data);
      end
    end
    maint_ready_percent = 50;
  endtask

  // a reset between the slot and the decision leaves nothing behind, and the next command runs
  task automatic reset_while_deciding();
    logic [31:0] status;
    int unsigned guard;
    init_done = 1'b1;
    maint_ready_percent = 100;
    for (int attempt = 0; attempt < 8 && cover_reset_deciding < 3; attempt++) begin
      write_word(REG_CTX_KEY_BASE + 16'(4 * $urandom_range(0, CTX_KEY_WORDS - 1)), $urandom);
      write_word(REG_CTX_CMD, 32'($urandom_range(1, 2)));
      guard = 0;
      while (model_ctx != CTX_DECIDE && model_ctx != CTX_IDLE && guard < 100) begin
        @(negedge clk);
        guard++;
      end
      if (model_ctx == CTX_DECIDE) begin
        cover_reset_deciding++;
        reset_and_first_access($urandom_range(1, 3));
        read_word(REG_CTX_STATUS, unused_data);
        read_word(REG_CTX_RESULT, unused_data);
      end
      write_word(REG_CTX_CMD, 32'($urandom_range(1, 2)));
      do begin
        read_word(REG_CTX_STATUS, status);
      end while (status[0]);
      if (status !== 32'h2) fail("insert or delete status after completion");
      read_word(REG_CTX_RESULT, unused_data);
    end
    maint_ready_percent = 50;
  endtask

  // counters wrap; the preload goes straight into the counter flops
  task automatic counter_wrap();
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    force dut.u_counters.port_count_q[1][CNT_RX_PACKETS] = 32'hFFFF_FFFC;
    force dut.u_counters.global_count_q[GCNT_TIMEOUTS] = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_counters.port_count_q[1][CNT_RX_PACKETS];
    release dut.u_counters.global_count_q[GCNT_TIMEOUTS];
    model_port_count[1][CNT_RX_PACKETS] = 32'hFFFF_FFFC;
    model_global_count[GCNT_TIMEOUTS] = 32'hFFFF_FFFE;
    events_on = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
      @(negedge clk);
      if (model_port_count[1][CNT_RX_PACKETS] < 32'h10 &&
          model_global_count[GCNT_TIMEOUTS] < 32'h10) begin
        break;
      end
    end
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    read_word(REG_PORT_COUNTER_BASE + PORT_COUNTER_STRIDE + 16'(4 * CNT_RX_PACKETS), unused_data);
    read_word(REG_GLOBAL_COUNTER_BASE + 16'(4 * GCNT_TIMEOUTS), unused_data);
    if (model_port_count[1][CNT_RX_PACKETS] >= 32'hFFFF_FFFC ||
        model_global_count[GCNT_TIMEOUTS] >= 32'hFFFF_FFFE) begin
      fail("counter wrap not reached");
    end
  endtask

  // a clear that meets an increment keeps the increment
  task automatic counter_meeting();
    events_on = 1'b1;
    admit_every_cycle = 1'b1;
    repeat (12) begin
      write_word(REG_PORT_COUNTER_BASE + 16'(4 * CNT_RX_PACKETS), $urandom);
      write_word(REG_GLOBAL_COUNTER_BASE + 16'(4 * GCNT_TIMEOUTS), $urandom);
      write_word(REG_GLOBAL_COUNTER_BASE + 16'(4 * GCNT_FB_TX_DROP), $urandom);
    end
    write_word(REG_IRQ_ENABLE, (32'd1 << IRQ_BITS) - 1);
    repeat (12) begin
      write_word(REG_IRQ_STATUS, $urandom);
      read_word(REG_IRQ_STATUS, unused_data);
    end
    admit_every_cycle = 1'b0;
    events_on = 1'b0;
    repeat (4) @(negedge clk);
    read_word(REG_PORT_COUNTER_BASE + 16'(4 * CNT_RX_PACKETS), unused_data);
    read_word(REG_GLOBAL_COUNTER_BASE + 16'(4 * GCNT_TIMEOUTS), unused_data);
    read_word(REG_GLOBAL_COUNTER_BASE + 16'(4 * GCNT_FB_TX_DROP), unused_data);
  endtask

  initial begin
    int unsigned phases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle  = 0;
    // a real falling edge, so the reset is seen before the first clock edge
    rst_n  = 1'b1;
    #0.5;
    rst_n = 1'b0;
    init_done = 1'b0;
    pipe_en = 1'b1;
    crc_ctrl_generate_done = 1'b1;
    ingress_ctrl_maint_ready = 1'b0;
    ctx_ctrl_readout_valid = 1'b0;
    ctx_ctrl_readout_key = '0;
    ctx_ctrl_readout_state = '0;
    ctx_ctrl_readout_error = 1'b0;
    readout_hold = 0;
    generator_delay = 0;
    ingress_ctrl_admit_valid = 1'b0;
    ingress_ctrl_admit_port = 1'b0;
    realigner_ctrl_event_s48 = '0;
    lookup_ctrl_table_timeout_valid = 1'b0;
    lookup_ctrl_stash_timeout_valid = 1'b0;
    lookup_ctrl_learn_valid = 1'b0;
    lookup_ctrl_learn_port = 1'b0;
    lookup_ctrl_no_room_valid = 1'b0;
    lookup_ctrl_maint_result = '0;
    fb_ctrl_count = '0;
    idle_master();

    reset_and_first_access(4);
    sweep_map();
    context_sequence();
    reset_while_deciding();
    counter_meeting();
    counter_wrap();

    generator_mode = GENERATOR_LEVEL;
    events_on = 1'b1;
    commit_sequence();
    generator_mode = GENERATOR_PULSE;
    commit_sequence();
    generator_mode = GENERATOR_TIED;
    enable_percent = 40;
    commit_sequence();
    enable_percent = 80;

    // random phases, one cut by a reset
    phases = 6;
    for (int phase = 0; phase < int'(phases); phase++) begin
      automatic bit pipelined = phase[0];
      // the generator changes only between commits
      wait_status_clear(STATUS_COMMIT_BUSY_BIT, 400);
      generator_mode = generator_mode_e'($urandom_range(0, 2));
      enable_percent = $urandom_range(30, 100);
      hold_in_stall = $urandom_range(0, 1) != 0;
      ready_percent = $urandom_range(30, 100);
      maint_ready_percent = $urandom_range(10, 100);
      if (phase == 3) begin
        sweep_map();
        fork
          random_traffic(100000, pipelined);
          begin
            repeat ($urandom_range(300, 900)) @(negedge clk);
          end
        join_any
        disable fork;
        traffic_on = 1'b0;
        cover_reset_in_traffic++;
        reset_and_first_access($urandom_range(1, 5));
        init_done = 1'b1;
      end else begin
        random_traffic(3000, pipelined);
      end
    end

    // quiet end and a last look at every word
    events_on = 1'b0;
    repeat (8) @(negedge clk);
    sweep_map();
    read_word(REG_ID, unused_data);
    repeat (8) @(negedge clk);

    if (read_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0) begin
      fail("accesses left without a response");
    end
    if (cover_reads < 1000 || cover_writes < 500 || cover_unmapped == 0 ||
        cover_misaligned == 0 || cover_locked_refused == 0 || cover_commit_refused == 0 ||
        cover_ctx_refused == 0 || cover_commits < 3 || cover_generator_wait == 0 ||
        cover_drain_stall == 0 || cover_ctx_insert == 0 || cover_ctx_delete == 0 ||
        cover_readout == 0 || cover_readout_error == 0 || cover_error_seen == 0 || cover_ctx_init_wait == 0 ||
        cover_clear_meets_event == 0 || cover_w1c_meets_set == 0 || cover_partial_strobe == 0 ||
        cover_first_cycle < 2 || cover_reset_in_traffic == 0 || cover_irq_high == 0 ||
        cover_write_after_unlock == 0 || cover_result_placed == 0 || cover_result_empty == 0 ||
        cover_result_read == 0 || cover_refused_deciding == 0 || cover_two_timeouts == 0 ||
        cover_decide_stall == 0 || cover_reset_deciding == 0 || cover_fb_frozen == 0 ||
        cover_fb_drop == 0) begin
      fail("a required case was not reached");
    end
    $display("coverage: reads %0d writes %0d unmapped %0d misaligned %0d locked %0d", cover_reads,
             cover_writes, cover_unmapped, cover_misaligned, cover_locked_refused);
    $display("coverage: commit refused %0d ctx refused %0d commits %0d generator wait %0d",
             cover_commit_refused, cover_ctx_refused, cover_commits, cover_generator_wait);
    $display("coverage: drain stalls %0d insert %0d delete %0d readout %0d readout error %0d",
             cover_drain_stall, cover_ctx_insert, cover_ctx_delete, cover_readout,
             cover_readout_error);
    $display("coverage: init wait %0d clear meets event %0d w1c meets set %0d partial strobe %0d",
             cover_ctx_init_wait, cover_clear_meets_event, cover_w1c_meets_set,
             cover_partial_strobe);
    $display("coverage: first cycle %0d reset in traffic %0d irq high %0d write after unlock %0d",
             cover_first_cycle, cover_reset_in_traffic, cover_irq_high, cover_write_after_unlock);
    $display("coverage: result placed %0d empty %0d read %0d refused deciding %0d",
             cover_result_placed, cover_result_empty, cover_result_read, cover_refused_deciding);
    $display("coverage: two timeouts %0d decision in a stall %0d reset deciding %0d",
             cover_two_timeouts, cover_decide_stall, cover_reset_deciding);
    $display("coverage: feedback events while frozen %0d feedback drops %0d", cover_fb_frozen,
             cover_fb_drop);
    if (errors == 0) begin
      $display("PASS pmap_ctrl seed %0d cycles %0d checks %0d", seed, cycle, checks);
    end else begin
      $display("FAIL pmap_ctrl seed %0d cycles %0d errors %0d", seed, cycle, errors);
    end
    $finish;
  end

endmodule
