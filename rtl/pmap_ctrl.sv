module pmap_ctrl
  import pmap_pkg::*;
  import pmap_ctrl_pkg::*;
(
    input logic clk,
    // rst_n also gates the AXI readies, see pmap_ctrl_axil
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [WORD_BYTES-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,
    input logic pipe_en,
    input logic init_done,
    output logic ctrl_bank_active,
    output carrier_entry_t [1:0][CARRIERS-1:0] ctrl_carrier_table,
    output parser_entry_t [1:0][PARSER_ENTRIES-1:0] ctrl_parser_table,
    output class_entry_t [1:0][CLASS_ENTRIES-1:0] ctrl_class_table,
    output profile_raw_t [1:0][PROFILES-1:0] ctrl_profile_table,
    output format_raw_t [1:0][FORMATS-1:0] ctrl_format_table,
    output crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs,
    output logic ctrl_crc_generate_start,
    input logic crc_ctrl_generate_done,
    output logic ctrl_ingress_maint_valid,
    output maint_t ctrl_ingress_maint,
    input logic ingress_ctrl_maint_ready,
    input logic ctx_ctrl_readout_valid,
    input logic [CTX_KEY_WORDS*32-1:0] ctx_ctrl_readout_key,
    input logic [CTX_STATE_WORDS*32-1:0] ctx_ctrl_readout_state,
    input logic ctx_ctrl_readout_error,
    input logic ingress_ctrl_admit_valid,
    input logic ingress_ctrl_admit_port,
    input count_event_t realigner_ctrl_event_s48,
    input logic lookup_ctrl_table_timeout_valid,
    input logic lookup_ctrl_stash_timeout_valid,
    input logic lookup_ctrl_learn_valid,
    input logic lookup_ctrl_learn_port,
    input logic lookup_ctrl_no_room_valid,
    input maint_result_t lookup_ctrl_maint_result,
    input epoch_t timebase_epoch,
    input logic [LOCATION_W-1:0] timebase_sweep_ptr,
    input global_count_mask_t fb_ctrl_count
);

  localparam int unsigned DRAIN_COUNT_W = $clog2(PIPE_DEPTH + 1);
  localparam int unsigned CTX_KEY_INDEX_W = $clog2(CTX_KEY_WORDS);
  localparam int unsigned CTX_STATE_INDEX_W = $clog2(CTX_STATE_WORDS);

  typedef logic [CTX_KEY_WORDS-1:0][AXIL_DATA_W-1:0] ctx_key_words_t;
  typedef logic [CTX_STATE_WORDS-1:0][AXIL_DATA_W-1:0] ctx_state_words_t;
  typedef logic [CTX_KEY_WORDS*AXIL_DATA_W-1:0] ctx_key_flat_t;

  // access paths between the slave and the register file
  logic                                 axil_core_wr_valid;
  logic             [  AXIL_ADDR_W-1:0] axil_core_wr_addr;
  logic             [  AXIL_DATA_W-1:0] axil_core_wr_data;
  logic             [   WORD_BYTES-1:0] axil_core_wr_strb;
  logic                                 core_axil_wr_error;
  logic                                 axil_core_rd_valid;
  logic             [  AXIL_ADDR_W-1:0] axil_core_rd_addr;
  logic                                 core_axil_rd_valid;
  logic             [  AXIL_DATA_W-1:0] core_axil_rd_data;
  logic                                 core_axil_rd_error;

  // register state
  logic             [  AXIL_DATA_W-1:0] ctrl_scratch_q;
  logic             [     IRQ_BITS-1:0] irq_status_q;
  logic             [     IRQ_BITS-1:0] irq_enable_q;
  logic                                 irq_q;
  logic                                 bank_active_q;
  commit_state_e                        commit_state_q;
  logic                                 generate_done_seen_q;
  logic             [DRAIN_COUNT_W-1:0] drain_count_q;
  ctx_state_e                           ctx_state_q;
  logic             [ CTX_CMD_OP_W-1:0] ctx_op_q;
  logic                                 ctx_done_q;
  logic                                 ctx_error_q;
  ctx_id_t                              ctx_id_q;
  logic                                 ctx_placed_q;
  logic                                 ctx_present_q;
  ctx_id_t                              ctx_result_id_q;
  ctx_key_words_t                       ctx_key_q;
  ctx_state_words_t                     ctx_state_words_q;

  // write decode
  reg_decode_t                          wr_decode;
  logic                                 wr_table;
  logic                                 wr_error;
  logic                                 wr_accept;
  logic             [  AXIL_DATA_W-1:0] wr_byte_mask;
  table_select_t                        wr_table_select;
  logic                                 shadow_locked;
  logic                                 commit_busy;
  logic                                 ctx_busy;
  logic                                 commit_request;
  logic                                 ctx_request;
  logic                                 counter_clear;

  // commit and context sequencing
  logic                                 bank_flip;
  logic                                 bank_copy;
  logic                                 read_bank;
  logic                                 commit_done;
  logic                                 ctx_decide_done;
  logic                                 ctx_readout_done;
  logic                                 ctx_done;
  logic             [     IRQ_BITS-1:0] counters_core_irq_set;
  logic             [     IRQ_BITS-1:0] irq_set;
  logic             [     IRQ_BITS-1:0] irq_clear;

  // read decode and staging
  reg_decode_t                          rd_decode;
  table_select_t                        rd_table_select;
  logic                                 rd_counter;
  logic             [  AXIL_DATA_W-1:0] rd_local;
  logic                                 rd_stage_q;
  reg_group_e                           rd_group_q;
  logic             [  AXIL_DATA_W-1:0] rd_local_q;
  logic                                 rd_table_q;
  logic                                 rd_counter_q;
  logic             [  AXIL_DATA_W-1:0] tables_core_rd_data;
  logic             [  AXIL_DATA_W-1:0] counters_core_rd_data;

  // protection types travel with the address and are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [  AXIL_ADDR_W+2:0] write_request;
  logic             [  AXIL_ADDR_W+2:0] read_request;
  /* verilator lint_on UNUSEDSIGNAL */
  assign write_request = {s_axil_awprot, s_axil_awaddr};
  assign read_request  = {s_axil_arprot, s_axil_araddr};

  // axi4-lite slave
  pmap_ctrl_axil u_axil (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (write_request[AXIL_ADDR_W-1:0]),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (read_request[AXIL_ADDR_W-1:0]),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .axil_core_wr_valid(axil_core_wr_valid),
      .axil_core_wr_addr (axil_core_wr_addr),
      .axil_core_wr_data (axil_core_wr_data),
      .axil_core_wr_strb (axil_core_wr_strb),
      .core_axil_wr_error(core_axil_wr_error),
      .axil_core_rd_valid(axil_core_rd_valid),
      .axil_core_rd_addr (axil_core_rd_addr),
      .core_axil_rd_valid(core_axil_rd_valid),
      .core_axil_rd_data (core_axil_rd_data),
      .core_axil_rd_error(core_axil_rd_error)
  );

  // write decode and refusal
  assign shadow_locked = commit_state_q != COMMIT_IDLE;
  assign commit_busy = commit_state_q != COMMIT_IDLE;
  assign ctx_busy = ctx_state_q != CTX_IDLE;
  assign wr_decode = reg_decode(axil_core_wr_addr);

  always_comb begin
    wr_table_select = '0;
    wr_table_select[TABLE_CRC] = wr_decode.group == GROUP_CRC;
    wr_table_select[TABLE_CARRIER] = wr_decode.group == GROUP_CARRIER;
    wr_table_select[TABLE_PARSER] = wr_decode.group == GROUP_PARSER;
    wr_table_select[TABLE_CLASS] = wr_decode.group == GROUP_CLASS;
    wr_table_select[TABLE_PROFILE] = wr_decode.group == GROUP_PROFILE;
    wr_table_select[TABLE_FORMAT] = wr_decode.group == GROUP_FORMAT;
  end

  assign wr_table = |wr_table_select;

  always_comb begin
    if (wr_decode.group == GROUP_NONE) begin
      wr_error = 1'b1;
    end else if (wr_decode.group == GROUP_COMMIT) begin
      wr_error = commit_busy;
    end else if ((wr_decode.group == GROUP_CTX_CMD) || (wr_decode.group == GROUP_CTX_ID) ||
                 (wr_decode.group == GROUP_CTX_KEY)) begin
      wr_error = ctx_busy;
    end else begin
      wr_error = wr_table && shadow_locked;
    end
  end

  assign core_axil_wr_error = wr_error;
  assign wr_accept = axil_core_wr_valid && !wr_error;

  always_comb begin
    for (int lane = 0; lane < int'(WORD_BYTES); lane++) begin
      wr_byte_mask[8*lane+:8] = {8{axil_core_wr_strb[lane]}};
    end
  end

  assign commit_request = wr_accept && (wr_decode.group == GROUP_COMMIT) &&
      axil_core_wr_strb[COMMIT_START_BIT/8] && axil_core_wr_data[COMMIT_START_BIT];
  assign ctx_request = wr_accept && (wr_decode.group == GROUP_CTX_CMD) &&
      axil_core_wr_strb[0] && (axil_core_wr_data[CTX_CMD_OP_W-1:0] != '0);
  assign counter_clear = wr_accept && (|axil_core_wr_strb) &&
      ((wr_decode.group == GROUP_PORT_COUNTER) || (wr_decode.group == GROUP_GLOBAL_COUNTER));

  // scratch and interrupt enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_scratch_q <= '0;
    end else if (wr_accept && (wr_decode.group == GROUP_CTRL)) begin
      ctrl_scratch_q <= (ctrl_scratch_q & ~wr_byte_mask) | (axil_core_wr_data & wr_byte_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_accept && (wr_decode.group == GROUP_IRQ_ENABLE)) begin
      irq_enable_q <= (irq_enable_q & ~wr_byte_mask[IRQ_BITS-1:0]) |
          (axil_core_wr_data[IRQ_BITS-1:0] & wr_byte_mask[IRQ_BITS-1:0]);
    end
  end

  // commit sequence
  assign bank_flip = (commit_state_q == COMMIT_WAIT) && pipe_en &&
      (crc_ctrl_generate_done || generate_done_seen_q);
  assign bank_copy = (commit_state_q == COMMIT_DRAIN) && pipe_en &&
      (drain_count_q == DRAIN_COUNT_W'(PIPE_DEPTH));
  assign commit_done = bank_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
    end else begin
      case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_request) begin
            commit_state_q <= COMMIT_START;
          end
        end
        COMMIT_START: commit_state_q <= COMMIT_WAIT;
        COMMIT_WAIT: begin
          if (bank_flip) begin
            commit_state_q <= COMMIT_DRAIN;
          end
        end
        COMMIT_DRAIN: begin
          if (bank_copy) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  // the generator's done is looked at from the cycle after the start pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generate_done_seen_q <= 1'b0;
    end else if ((commit_state_q == COMMIT_START) ||
                 ((commit_state_q == COMMIT_WAIT) && crc_ctrl_generate_done)) begin
      generate_done_seen_q <= commit_state_q == COMMIT_WAIT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (bank_flip || ((commit_state_q == COMMIT_DRAIN) && pipe_en)) begin
      drain_count_q <= bank_flip ? '0 : drain_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_q <= 1'b0;
    end else if (bank_flip) begin
      bank_active_q <= !bank_active_q;
    end
  end

  assign ctrl_bank_active = bank_active_q;
  assign ctrl_crc_generate_start = commit_state_q == COMMIT_START;

  // reads return the bank software last wrote, the active one while the old bank drains
  assign read_bank = (commit_state_q == COMMIT_DRAIN) ? bank_active_q : !bank_active_q;

  // table banks
  always_comb begin
    rd_table_select = '0;
    rd_table_select[TABLE_CRC] = rd_decode.group == GROUP_CRC;
    rd_table_select[TABLE_CARRIER] = rd_decode.group == GROUP_CARRIER;
    rd_table_select[TABLE_PARSER] = rd_decode.group == GROUP_PARSER;
    rd_table_select[TABLE_CLASS] = rd_decode.group == GROUP_CLASS;
    rd_table_select[TABLE_PROFILE] = rd_decode.group == GROUP_PROFILE;
    rd_table_select[TABLE_FORMAT] = rd_decode.group == GROUP_FORMAT;
  end

  pmap_ctrl_tables u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .core_tables_wr_select  (wr_accept ? wr_table_select : '0),
      .core_tables_wr_bank    (!bank_active_q),
      .core_tables_wr_index   (wr_decode.index),
      .core_tables_wr_strb    (axil_core_wr_strb),
      .core_tables_wr_data    (axil_core_wr_data),
      .core_tables_copy_en    (bank_copy),
      .core_tables_copy_source(bank_active_q),
      .core_tables_rd_en      (axil_core_rd_valid),
      .core_tables_rd_select  (rd_table_select),
      .core_tables_rd_bank    (read_bank),
      .core_tables_rd_index   (rd_decode.index),
      .tables_core_rd_data    (tables_core_rd_data),
      .ctrl_carrier_table     (ctrl_carrier_table),
      .ctrl_parser_table      (ctrl_parser_table),
      .ctrl_class_table       (ctrl_class_table),
      .ctrl_profile_table     (ctrl_profile_table),
      .ctrl_format_table      (ctrl_format_table),
      .ctrl_crc_regs          (ctrl_crc_regs)
  );

  // context operations, an insert or delete finishes one cycle after its lookup decision
  assign ctx_decide_done = (ctx_state_q == CTX_DECIDE) && lookup_ctrl_maint_result.valid;
  assign ctx_readout_done = (ctx_state_q == CTX_READOUT) && ctx_ctrl_readout_valid;
  assign ctx_done = ctx_decide_done || ctx_readout_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q <= CTX_IDLE;
    end else begin
      case (ctx_state_q)
        CTX_IDLE: begin
          if (ctx_request) begin
            ctx_state_q <= init_done ? CTX_ISSUE : CTX_WAIT_INIT;
          end
        end
        CTX_WAIT_INIT: begin
          if (init_done) begin
            ctx_state_q <= CTX_ISSUE;
          end
        end
        CTX_ISSUE: begin
          if (ingress_ctrl_maint_ready) begin
            ctx_state_q <= (ctx_op_q == CTX_OP_READOUT) ? CTX_READOUT : CTX_DECIDE;
          end
        end
        CTX_READOUT: begin
          if (ctx_ctrl_readout_valid) begin
            ctx_state_q <= CTX_IDLE;
          end
        end
        CTX_DECIDE: begin
          if (lookup_ctrl_maint_result.valid) begin
            ctx_state_q <= CTX_IDLE;
          end
        end
        default: ctx_state_q <= CTX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_op_q <= '0;
    end else if (ctx_request) begin
      ctx_op_q <= axil_core_wr_data[CTX_CMD_OP_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_done_q  <= 1'b0;
      ctx_error_q <= 1'b0;
    end else if (ctx_request || ctx_done) begin
      ctx_done_q  <= ctx_done;
      ctx_error_q <= ctx_readout_done && ctx_ctrl_readout_error;
    end
  end

  // a readout leaves the result cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_placed_q    <= 1'b0;
      ctx_present_q   <= 1'b0;
      ctx_result_id_q <= '0;
    end else if (ctx_request || ctx_decide_done) begin
      ctx_placed_q    <= ctx_decide_done && lookup_ctrl_maint_result.placed;
      ctx_present_q   <= ctx_decide_done && lookup_ctrl_maint_result.present;
      ctx_result_id_q <= ctx_decide_done ? lookup_ctrl_maint_result.ctx_id : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_id_q <= '0;
    end else if (wr_accept && (wr_decode.group == GROUP_CTX_ID)) begin
      ctx_id_q <= (ctx_id_q & ~wr_byte_mask[CTX_ID_W-1:0]) |
          (axil_core_wr_data[CTX_ID_W-1:0] & wr_byte_mask[CTX_ID_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_key_q <= '0;
    end else if (ctx_readout_done && !ctx_ctrl_readout_error) begin
      ctx_key_q <= ctx_key_words_t'(ctx_ctrl_readout_key);
    end else if (wr_accept && (wr_decode.group == GROUP_CTX_KEY)) begin
      ctx_key_q[wr_decode.index[CTX_KEY_INDEX_W-1:0]] <=
          (ctx_key_q[wr_decode.index[CTX_KEY_INDEX_W-1:0]] & ~wr_byte_mask) |
          (axil_core_wr_data & wr_byte_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_words_q <= '0;
    end else if (ctx_readout_done && !ctx_ctrl_readout_error) begin
      ctx_state_words_q <= ctx_state_words_t'(ctx_ctrl_readout_state);
    end
  end

  // command words are frozen while the operation is busy, so the request is stable
  always_comb begin
    ctrl_ingress_maint = '0;
    case (ctx_op_q)
      CTX_OP_INSERT:  ctrl_ingress_maint.op = MAINT_INSERT;
      CTX_OP_DELETE:  ctrl_ingress_maint.op = MAINT_DELETE;
      CTX_OP_READOUT: ctrl_ingress_maint.op = MAINT_READOUT;
      default:        ctrl_ingress_maint.op = MAINT_NONE;
    endcase
    ctrl_ingress_maint.ctx_id = ctx_id_q;
    ctrl_ingress_maint.key = ctx_key_flat_t'(ctx_key_q);
  end

  assign ctrl_ingress_maint_valid = ctx_state_q == CTX_ISSUE;

  // counters
  pmap_ctrl_counters u_counters (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_en                        (pipe_en),
      .ingress_ctrl_admit_valid       (ingress_ctrl_admit_valid),
      .ingress_ctrl_admit_port        (ingress_ctrl_admit_port),
      .realigner_ctrl_event_s48       (realigner_ctrl_event_s48),
      .lookup_ctrl_table_timeout_valid(lookup_ctrl_table_timeout_valid),
      .lookup_ctrl_stash_timeout_valid(lookup_ctrl_stash_timeout_valid),
      .lookup_ctrl_learn_valid        (lookup_ctrl_learn_valid),
      .lookup_ctrl_learn_port         (lookup_ctrl_learn_port),
      .lookup_ctrl_no_room_valid      (lookup_ctrl_no_room_valid),
      .fb_ctrl_count                  (fb_ctrl_count),
      .core_counters_ctx_done         (ctx_done),
      .core_counters_commit_done      (commit_done),
      .core_counters_clear_en         (counter_clear),
      .core_counters_clear_global     (wr_decode.group == GROUP_GLOBAL_COUNTER),
      .core_counters_clear_index      (wr_decode.index[COUNTER_INDEX_W-1:0]),
      .core_counters_rd_en            (axil_core_rd_valid && rd_counter),
      .core_counters_rd_global        (rd_decode.group == GROUP_GLOBAL_COUNTER),
      .core_counters_rd_index         (rd_decode.index[COUNTER_INDEX_W-1:0]),
      .counters_core_rd_data          (counters_core_rd_data),
      .counters_core_irq_set          (counters_core_irq_set)
  );

  // interrupts, a source in the same cycle as its clear stays set
  always_comb begin
    irq_set = counters_core_irq_set;
    irq_set[IRQ_COMMIT_DONE_BIT] = commit_done;
    irq_set[IRQ_CTX_DONE_BIT] = ctx_done;
    irq_clear = '0;
    if (wr_accept && (wr_decode.group == GROUP_IRQ_STATUS)) begin
      irq_clear = axil_core_wr_data[IRQ_BITS-1:0] & wr_byte_mask[IRQ_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((|irq_set) || (|irq_clear)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // read decode, sampled in the cycle after the address handshake
  assign rd_decode = reg_decode(axil_core_rd_addr);
  assign rd_counter = (rd_decode.group == GROUP_PORT_COUNTER) ||
      (rd_decode.group == GROUP_GLOBAL_COUNTER);

  always_comb begin
    rd_local = '0;
    case (rd_decode.group)
      GROUP_ID: rd_local = ID_VALUE;
      GROUP_VERSION: rd_local = VERSION_VALUE;
      GROUP_CTRL: rd_local = ctrl_scratch_q;
      GROUP_STATUS: begin
        rd_local[STATUS_INIT_DONE_BIT] = init_done;
        rd_local[STATUS_ACTIVE_BANK_BIT] = bank_active_q;
        rd_local[STATUS_COMMIT_BUSY_BIT] = commit_busy;
        rd_local[STATUS_SHADOW_LOCKED_BIT] = shadow_locked;
        rd_local[STATUS_CTX_BUSY_BIT] = ctx_busy;
      end
      GROUP_IRQ_STATUS: rd_local[IRQ_BITS-1:0] = irq_status_q;
      GROUP_IRQ_ENABLE: rd_local[IRQ_BITS-1:0] = irq_enable_q;
      GROUP_EPOCH: rd_local[EPOCH_W-1:0] = timebase_epoch;
      GROUP_SWEEP: rd_local[LOCATION_W-1:0] = timebase_sweep_ptr;
      GROUP_CTX_ID: rd_local[CTX_ID_W-1:0] = ctx_id_q;
      GROUP_CTX_STATUS: begin
        rd_local[CTX_STATUS_BUSY_BIT]  = ctx_busy;
        rd_local[CTX_STATUS_DONE_BIT]  = ctx_done_q;
        rd_local[CTX_STATUS_ERROR_BIT] = ctx_error_q;
      end
      GROUP_CTX_RESULT: begin
        rd_local[CTX_RESULT_PLACED_BIT] = ctx_placed_q;
        rd_local[CTX_RESULT_PRESENT_BIT] = ctx_present_q;
        rd_local[CTX_RESULT_ID_LSB+:CTX_ID_W] = ctx_result_id_q;
      end
      GROUP_CTX_KEY: rd_local = ctx_key_q[rd_decode.index[CTX_KEY_INDEX_W-1:0]];
      GROUP_CTX_STATE: rd_local = ctx_state_words_q[rd_decode.index[CTX_STATE_INDEX_W-1:0]];
      GROUP_NONE, GROUP_COMMIT, GROUP_CTX_CMD, GROUP_PORT_COUNTER, GROUP_GLOBAL_COUNTER,
      GROUP_CRC, GROUP_CARRIER, GROUP_PARSER, GROUP_CLASS, GROUP_PROFILE, GROUP_FORMAT:
      rd_local = '0;
      default: rd_local = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stage_q <= 1'b0;
    end else begin
      rd_stage_q <= axil_core_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_group_q <= GROUP_NONE;
      rd_local_q <= '0;
    end else if (axil_core_rd_valid) begin
      rd_group_q <= rd_decode.group;
      rd_local_q <= rd_local;
    end
  end

  // word select, registered again in the slave
  assign rd_table_q = (rd_group_q == GROUP_CRC) || (rd_group_q == GROUP_CARRIER) ||
      (rd_group_q == GROUP_PARSER) || (rd_group_q == GROUP_CLASS) ||
      (rd_group_q == GROUP_PROFILE) || (rd_group_q == GROUP_FORMAT);
  assign rd_counter_q = (rd_group_q == GROUP_PORT_COUNTER) || (rd_group_q == GROUP_GLOBAL_COUNTER);

  always_comb begin
    if (rd_table_q) begin
      core_axil_rd_data = tables_core_rd_data;
    end else if (rd_counter_q) begin
      core_axil_rd_data = counters_core_rd_data;
    end else begin
      core_axil_rd_data = rd_local_q;
    end
  end

  assign core_axil_rd_valid = rd_stage_q;
  assign core_axil_rd_error = rd_group_q == GROUP_NONE;

endmodule
