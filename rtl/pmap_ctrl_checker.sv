module pmap_ctrl_checker
  import pmap_pkg::*;
  import pmap_ctrl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axil_awvalid,
    input logic                                 s_axil_awready,
    input logic               [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic               [            2:0] s_axil_awprot,
    input logic                                 s_axil_wvalid,
    input logic                                 s_axil_wready,
    input logic               [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic               [ WORD_BYTES-1:0] s_axil_wstrb,
    input logic                                 s_axil_bvalid,
    input logic                                 s_axil_bready,
    input logic               [            1:0] s_axil_bresp,
    input logic                                 s_axil_arvalid,
    input logic                                 s_axil_arready,
    input logic               [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic               [            2:0] s_axil_arprot,
    input logic                                 s_axil_rvalid,
    input logic                                 s_axil_rready,
    input logic               [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic               [            1:0] s_axil_rresp,
    input logic                                 irq,
    input logic                                 pipe_en,
    input logic                                 ctrl_bank_active,
    input logic                                 ctrl_crc_generate_start,
    input logic                                 crc_ctrl_generate_done,
    input logic                                 ctrl_ingress_maint_valid,
    input maint_t                               ctrl_ingress_maint,
    input logic                                 ingress_ctrl_maint_ready,
    input logic                                 maint_result_valid,
    input logic                                 ctx_decide_wait,
    input logic                                 event_valid,
    input logic                                 event_drop,
    input mode_e                                event_mode,
    input reason_e                              event_reason,
    input crc_outcome_e                         event_crc_outcome,
    input logic                                 shadow_locked,
    input logic                                 wr_accept,
    input logic                                 wr_table,
    input logic                                 bank_copy,
    input logic               [   IRQ_BITS-1:0] irq_status_q,
    input logic               [   IRQ_BITS-1:0] irq_enable_q,
    // only the bits outside the feedback counters and the drop bit are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input global_count_mask_t                   fb_ctrl_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam logic [OUTSTANDING_W-1:0] WRITE_LIMIT = 3'd2;
  localparam logic [OUTSTANDING_W-1:0] READ_LIMIT = 3'd1;

  logic [OUTSTANDING_W-1:0] aw_outstanding_q;
  logic [OUTSTANDING_W-1:0] w_outstanding_q;
  logic [OUTSTANDING_W-1:0] ar_outstanding_q;
  logic                     generate_pending_q;
  logic                     bank_q;
  logic                     flipped_q;
  logic [              7:0] enabled_since_flip_q;

  logic                     aw_take;
  logic                     w_take;
  logic                     ar_take;
  logic                     b_take;
  logic                     r_take;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take  = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_take  = s_axil_bvalid && s_axil_bready;
  assign r_take  = s_axil_rvalid && s_axil_rready;

  // requests not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_outstanding_q <= '0;
      w_outstanding_q  <= '0;
      ar_outstanding_q <= '0;
    end else begin
      aw_outstanding_q <= aw_outstanding_q + OUTSTANDING_W'(aw_take) - OUTSTANDING_W'(b_take);
      w_outstanding_q  <= w_outstanding_q + OUTSTANDING_W'(w_take) - OUTSTANDING_W'(b_take);
      ar_outstanding_q <= ar_outstanding_q + OUTSTANDING_W'(ar_take) - OUTSTANDING_W'(r_take);
    end
  end

  // generator busy from its start until it reports done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generate_pending_q <= 1'b0;
    end else if (ctrl_crc_generate_start || crc_ctrl_generate_done) begin
      generate_pending_q <= ctrl_crc_generate_start;
    end
  end

  // enabled cycles since the bank flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else begin
      bank_q <= ctrl_bank_active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flipped_q <= 1'b0;
      enabled_since_flip_q <= '0;
    end else if (ctrl_bank_active != bank_q) begin
      flipped_q <= 1'b1;
      enabled_since_flip_q <= 8'(pipe_en);
    end else if (bank_copy) begin
      flipped_q <= 1'b0;
      enabled_since_flip_q <= '0;
    end else if (flipped_q && pipe_en) begin
      enabled_since_flip_q <= enabled_since_flip_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A simulation starts from random flop values, and a reset already low at time
  // zero gives the flops no edge, so the reset checks start at the second edge.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  // nothing taken or answered in reset
  // responses are checked from the second edge in reset, after the reset has surely been seen
  a_reset_no_ready :
  assert property (disable iff (1'b0) clocked_q && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_reset_no_response :
  assert property (disable iff (1'b0) clocked_q && !rst_n ##1 !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  // master side of the handshakes
  a_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ));
  a_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ));

  // slave side of the handshakes
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_b_legal :
  assert property (s_axil_bvalid |-> (s_axil_bresp == RESP_OKAY) || (s_axil_bresp == RESP_SLVERR));
  a_r_legal :
  assert property (s_axil_rvalid |-> (s_axil_rresp == RESP_OKAY) || (s_axil_rresp == RESP_SLVERR));
  a_r_error_zero :
  assert property (s_axil_rvalid && (s_axil_rresp == RESP_SLVERR) |-> s_axil_rdata == '0);

  // one response per request, none without one
  a_b_requested :
  assert property (s_axil_bvalid |-> (aw_outstanding_q != '0) && (w_outstanding_q != '0));
  a_r_requested :
  assert property (s_axil_rvalid |-> ar_outstanding_q != '0);
  a_write_bound :
  assert property ((aw_outstanding_q <= WRITE_LIMIT) && (w_outstanding_q <= WRITE_LIMIT));
  a_read_bound :
  assert property (ar_outstanding_q <= READ_LIMIT);

  // maintenance request
  a_maint_held :
  assert property (ctrl_ingress_maint_valid && !ingress_ctrl_maint_ready |=>
      ctrl_ingress_maint_valid && $stable(
      ctrl_ingress_maint
  ));
  a_maint_op :
  assert property (ctrl_ingress_maint_valid |->
      (ctrl_ingress_maint.op == MAINT_INSERT) || (ctrl_ingress_maint.op == MAINT_DELETE) ||
      (ctrl_ingress_maint.op == MAINT_READOUT));

  // a decision returns only for the insert or delete that waits for it
  a_result_awaited :
  assert property (maint_result_valid |-> ctx_decide_wait);

  // commit ordering
  a_start_once :
  assert property (ctrl_crc_generate_start |=> !ctrl_crc_generate_start);
  a_start_locked :
  assert property (ctrl_crc_generate_start |-> shadow_locked);
  a_flip_after_generate :
  assert property ($changed(
      ctrl_bank_active
  ) |-> $past(
      pipe_en
  ) && $past(
      shadow_locked
  ) && !$past(
      ctrl_crc_generate_start
  ) && (!$past(
      generate_pending_q
  ) || $past(
      crc_ctrl_generate_done
  )));
  a_copy_after_drain :
  assert property (bank_copy |-> pipe_en && flipped_q && (enabled_since_flip_q == 8'(PIPE_DEPTH)));
  a_locked_until_copy :
  assert property (shadow_locked && !bank_copy |=> shadow_locked);
  a_shadow_closed :
  assert property (wr_accept && wr_table |-> !shadow_locked);

  // interrupt line
  a_irq :
  assert property (##1 irq == $past(|(irq_status_q & irq_enable_q)));

  // feedback counter events name only the feedback counters, and a drop raises its interrupt
  // two edges later, after the event register
  a_fb_count_range :
  assert property (fb_ctrl_count[int'(GCNT_FB_RX_ACK)-1:0] == '0 &&
      fb_ctrl_count[GLOBAL_COUNTERS-1:int'(GCNT_MODE_CHANGES)+1] == '0);
  a_fb_drop_irq :
  assert property (fb_ctrl_count[GCNT_FB_TX_DROP] |=> ##1 irq_status_q[IRQ_FB_DROP_BIT]);

  // every counted packet lands in exactly one drop or mode counter
  a_drop_reason :
  assert property (pipe_en && event_valid && event_drop |->
      event_reason inside {REASON_DROP_PARSE, REASON_DROP_TRUNC, REASON_DROP_LENGTH,
      REASON_DROP_NO_CTX, REASON_DROP_CTX_STATE, REASON_DROP_FORMAT, REASON_DROP_CRC});
  a_leave_mode :
  assert property (pipe_en && event_valid && !event_drop |->
      event_mode inside {MODE_PASS, MODE_COMPRESS, MODE_DECOMPRESS});
  a_crc_outcome :
  assert property (pipe_en && event_valid |->
      event_crc_outcome inside {CRC_NOT_CHECKED, CRC_PASS, CRC_REPAIR_WRAP, CRC_REPAIR_PREV,
      CRC_REPAIR_STRIDE, CRC_FAIL});

endmodule

bind pmap_ctrl pmap_ctrl_checker u_pmap_ctrl_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_axil_awvalid          (s_axil_awvalid),
    .s_axil_awready          (s_axil_awready),
    .s_axil_awaddr           (s_axil_awaddr),
    .s_axil_awprot           (s_axil_awprot),
    .s_axil_wvalid           (s_axil_wvalid),
    .s_axil_wready           (s_axil_wready),
    .s_axil_wdata            (s_axil_wdata),
    .s_axil_wstrb            (s_axil_wstrb),
    .s_axil_bvalid           (s_axil_bvalid),
    .s_axil_bready           (s_axil_bready),
    .s_axil_bresp            (s_axil_bresp),
    .s_axil_arvalid          (s_axil_arvalid),
    .s_axil_arready          (s_axil_arready),
    .s_axil_araddr           (s_axil_araddr),
    .s_axil_arprot           (s_axil_arprot),
    .s_axil_rvalid           (s_axil_rvalid),
    .s_axil_rready           (s_axil_rready),
    .s_axil_rdata            (s_axil_rdata),
    .s_axil_rresp            (s_axil_rresp),
    .irq                     (irq),
    .pipe_en                 (pipe_en),
    .ctrl_bank_active        (ctrl_bank_active),
    .ctrl_crc_generate_start (ctrl_crc_generate_start),
    .crc_ctrl_generate_done  (crc_ctrl_generate_done),
    .ctrl_ingress_maint_valid(ctrl_ingress_maint_valid),
    .ctrl_ingress_maint      (ctrl_ingress_maint),
    .ingress_ctrl_maint_ready(ingress_ctrl_maint_ready),
    .maint_result_valid      (lookup_ctrl_maint_result.valid),
    .ctx_decide_wait         (ctx_state_q == CTX_DECIDE),
    .event_valid             (realigner_ctrl_event_s48.valid),
    .event_drop              (realigner_ctrl_event_s48.drop),
    .event_mode              (realigner_ctrl_event_s48.mode),
    .event_reason            (realigner_ctrl_event_s48.reason),
    .event_crc_outcome       (realigner_ctrl_event_s48.crc_outcome),
    .shadow_locked           (shadow_locked),
    .wr_accept               (wr_accept),
    .wr_table                (wr_table),
    .bank_copy               (bank_copy),
    .irq_status_q            (irq_status_q),
    .irq_enable_q            (irq_enable_q),
    .fb_ctrl_count           (fb_ctrl_count)
);
