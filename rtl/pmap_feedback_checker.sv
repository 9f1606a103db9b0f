module pmap_feedback_checker
  import pmap_pkg::*;
#(
    parameter int unsigned IN_FILL_W  = 5,
    parameter int unsigned OUT_FILL_W = 6
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                pipe_en,
    input logic                                s_fb_axis_tvalid,
    input logic                                s_fb_axis_tready,
    input logic               [      FB_W-1:0] s_fb_axis_tdata,
    input logic                                m_fb_axis_tvalid,
    input logic                                m_fb_axis_tready,
    input logic               [      FB_W-1:0] m_fb_axis_tdata,
    input logic                                feedback_ingress_valid,
    input fb_element_t                         feedback_ingress_element,
    input logic                                ingress_feedback_ready,
    input logic                                ctx_feedback_valid,
    input fb_element_t                         ctx_feedback_element,
    input global_count_mask_t                  feedback_ctrl_count,
    input logic               [ IN_FILL_W-1:0] in_fill_q,
    input logic               [OUT_FILL_W-1:0] out_fill_q
);

  localparam global_count_mask_t FEEDBACK_COUNTERS = global_count_mask_t'(
      (1 << GCNT_FB_RX_ACK) | (1 << GCNT_FB_RX_NACK) | (1 << GCNT_FB_RX_STATIC_NACK) |
      (1 << GCNT_FB_IGNORE_RESERVED) | (1 << GCNT_FB_TX_ACK) | (1 << GCNT_FB_TX_NACK) |
      (1 << GCNT_FB_TX_STATIC_NACK) | (1 << GCNT_FB_TX_DROP));

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  fb_element_t rx_element;
  fb_element_t tx_element;
  logic        rx_take;
  logic        rx_reserved;
  logic        rx_keep;
  logic        ingress_take;
  logic        tx_offer;
  logic        tx_take;
  logic        in_full;
  logic        out_full;

  assign rx_element = fb_element_t'(s_fb_axis_tdata);
  assign tx_element = fb_element_t'(m_fb_axis_tdata);
  assign rx_take = s_fb_axis_tvalid && s_fb_axis_tready;
  assign rx_reserved = (rx_element.kind == FB_KIND_RESERVED) ||
      (rx_element.mode == FB_MODE_RESERVED);
  assign rx_keep = rx_take && !rx_reserved;
  assign ingress_take = feedback_ingress_valid && ingress_feedback_ready;
  assign tx_offer = pipe_en && ctx_feedback_valid;
  assign tx_take = m_fb_axis_tvalid && m_fb_axis_tready;
  assign in_full = 32'(in_fill_q) == FB_IN_DEPTH;
  assign out_full = 32'(out_fill_q) == FB_OUT_DEPTH;

  // A simulation starts from random flop values, and a reset already low at time
  // zero gives the flops no edge, so the reset checks start at the second edge.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  // nothing taken or offered in reset
  /* verilator lint_off SYNCASYNCNET */
  ready_low_in_reset :
  assert property (disable iff (1'b0) clocked_q && !rst_n |-> !s_fb_axis_tready)
  else $error("pmap_feedback: s_fb tready high in reset");

  valid_low_in_reset :
  assert property (disable iff (1'b0) clocked_q && !rst_n |->
      !m_fb_axis_tvalid && !feedback_ingress_valid)
  else $error("pmap_feedback: m_fb or ingress valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // s_fb slave
  ready_known :
  assert property (!$isunknown(s_fb_axis_tready))
  else $error("pmap_feedback: s_fb tready unknown");

  ready_from_room :
  assert property (s_fb_axis_tready == !in_full)
  else $error("pmap_feedback: s_fb tready %b with fill %0d", s_fb_axis_tready, in_fill_q);

  // m_fb master
  tx_valid_known :
  assert property (!$isunknown(m_fb_axis_tvalid))
  else $error("pmap_feedback: m_fb tvalid unknown");

  tx_data_known :
  assert property (m_fb_axis_tvalid |-> !$isunknown(m_fb_axis_tdata))
  else $error("pmap_feedback: m_fb tdata unknown while valid");

  tx_valid_held :
  assert property (m_fb_axis_tvalid && !m_fb_axis_tready |=> m_fb_axis_tvalid)
  else $error("pmap_feedback: m_fb tvalid dropped without a handshake");

  tx_data_stable :
  assert property (m_fb_axis_tvalid && !m_fb_axis_tready |=> $stable(m_fb_axis_tdata))
  else $error("pmap_feedback: m_fb tdata changed under backpressure");

  tx_zero_fields :
  assert property (m_fb_axis_tvalid |-> (tx_element.reserved == '0) && !tx_element.cid_high)
  else $error("pmap_feedback: m_fb element with reserved bits or cid_high set");

  // offer to the ingress
  ingress_valid_held :
  assert property (feedback_ingress_valid && !ingress_feedback_ready |=>
      feedback_ingress_valid && $stable(
      feedback_ingress_element
  ))
  else $error("pmap_feedback: ingress offer withdrawn or changed before it was taken");

  ingress_take_enabled :
  assert property (ingress_take |-> pipe_en)
  else $error("pmap_feedback: element taken by the ingress in a frozen cycle");

  ingress_no_reserved :
  assert property (feedback_ingress_valid |->
      (feedback_ingress_element.kind != FB_KIND_RESERVED) &&
      (feedback_ingress_element.mode != FB_MODE_RESERVED) &&
      (feedback_ingress_element.reserved == '0))
  else $error("pmap_feedback: reserved code offered to the ingress");

  // occupancy
  in_fill_bound :
  assert property (32'(in_fill_q) <= FB_IN_DEPTH)
  else $error("pmap_feedback: input fifo fill %0d", in_fill_q);

  out_fill_bound :
  assert property (32'(out_fill_q) <= FB_OUT_DEPTH)
  else $error("pmap_feedback: output fifo fill %0d", out_fill_q);

  in_valid_from_fill :
  assert property (feedback_ingress_valid == (in_fill_q != '0))
  else $error("pmap_feedback: ingress valid does not follow the input fill");

  out_valid_from_fill :
  assert property (m_fb_axis_tvalid == (out_fill_q != '0))
  else $error("pmap_feedback: m_fb tvalid does not follow the output fill");

  in_fill_step :
  assert property (##1 in_fill_q == $past(
      in_fill_q
  ) + IN_FILL_W'($past(
      rx_keep
  )) - IN_FILL_W'($past(
      ingress_take
  )))
  else $error("pmap_feedback: input fill does not follow its transfers");

  out_fill_step :
  assert property (##1 out_fill_q == $past(
      out_fill_q
  ) + OUT_FILL_W'($past(
      tx_offer && !out_full
  )) - OUT_FILL_W'($past(
      tx_take
  )))
  else $error("pmap_feedback: output fill does not follow its transfers");

  // counter events, one cycle after the transfer
  count_rx :
  assert property (##1 (feedback_ctrl_count[GCNT_FB_RX_ACK] == $past(
      rx_keep && (rx_element.kind == FB_ACK)
  )) && (feedback_ctrl_count[GCNT_FB_RX_NACK] == $past(
      rx_keep && (rx_element.kind == FB_NACK)
  )) && (feedback_ctrl_count[GCNT_FB_RX_STATIC_NACK] == $past(
      rx_keep && (rx_element.kind == FB_STATIC_NACK)
  )) && (feedback_ctrl_count[GCNT_FB_IGNORE_RESERVED] == $past(
      rx_take && rx_reserved
  )))
  else $error("pmap_feedback: receive count mask %h wrong", feedback_ctrl_count);

  count_tx :
  assert property (##1 (feedback_ctrl_count[GCNT_FB_TX_ACK] == $past(
      tx_take && (tx_element.kind == FB_ACK)
  )) && (feedback_ctrl_count[GCNT_FB_TX_NACK] == $past(
      tx_take && (tx_element.kind == FB_NACK)
  )) && (feedback_ctrl_count[GCNT_FB_TX_STATIC_NACK] == $past(
      tx_take && (tx_element.kind == FB_STATIC_NACK)
  )) && (feedback_ctrl_count[GCNT_FB_TX_DROP] == $past(
      tx_offer && out_full
  )))
  else $error("pmap_feedback: send count mask %h wrong", feedback_ctrl_count);

  count_own_bits :
  assert property ((feedback_ctrl_count & ~FEEDBACK_COUNTERS) == '0)
  else $error("pmap_feedback: count mask %h sets another unit's counter", feedback_ctrl_count);

  // nothing lost, duplicated or reordered, against shadow queues of the elements inside
  fb_element_t in_shadow [$];
  fb_element_t out_shadow[$];

  function automatic fb_element_t cleared(input fb_element_t element, input logic keep_cid_high);
    fb_element_t result;
    result = element;
    result.reserved = '0;
    result.cid_high = element.cid_high && keep_cid_high;
    return result;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_shadow.delete();
      out_shadow.delete();
    end else begin
      if (ingress_take) begin
        if (in_shadow.size() == 0) begin
          $error("pmap_feedback: ingress took an element that never arrived");
        end else begin
          if (feedback_ingress_element != in_shadow[0]) begin
            $error("pmap_feedback: ingress took %h, expected %h", feedback_ingress_element,
                   in_shadow[0]);
          end
          void'(in_shadow.pop_front());
        end
      end
      if (rx_keep) begin
        in_shadow.push_back(cleared(rx_element, 1'b1));
      end
      if (tx_take) begin
        if (out_shadow.size() == 0) begin
          $error("pmap_feedback: m_fb sent an element that never arrived");
        end else begin
          if (tx_element != out_shadow[0]) begin
            $error("pmap_feedback: m_fb sent %h, expected %h", tx_element, out_shadow[0]);
          end
          void'(out_shadow.pop_front());
        end
      end
      if (tx_offer && !out_full) begin
        out_shadow.push_back(cleared(ctx_feedback_element, 1'b0));
      end
    end
  end

  in_shadow_fill :
  assert property (32'(in_fill_q) == in_shadow.size())
  else $error("pmap_feedback: input fill %0d, %0d elements inside", in_fill_q, in_shadow.size());

  out_shadow_fill :
  assert property (32'(out_fill_q) == out_shadow.size())
  else $error("pmap_feedback: output fill %0d, %0d elements inside", out_fill_q, out_shadow.size());

  in_full_cover :
  cover property (in_full && s_fb_axis_tvalid);

  out_drop_cover :
  cover property (tx_offer && out_full);

endmodule

bind pmap_feedback pmap_feedback_checker #(
    .IN_FILL_W (IN_FILL_W),
    .OUT_FILL_W(OUT_FILL_W)
) u_pmap_feedback_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_en                 (pipe_en),
    .s_fb_axis_tvalid        (s_fb_axis_tvalid),
    .s_fb_axis_tready        (s_fb_axis_tready),
    .s_fb_axis_tdata         (s_fb_axis_tdata),
    .m_fb_axis_tvalid        (m_fb_axis_tvalid),
    .m_fb_axis_tready        (m_fb_axis_tready),
    .m_fb_axis_tdata         (m_fb_axis_tdata),
    .feedback_ingress_valid  (feedback_ingress_valid),
    .feedback_ingress_element(feedback_ingress_element),
    .ingress_feedback_ready  (ingress_feedback_ready),
    .ctx_feedback_valid      (ctx_feedback_valid),
    .ctx_feedback_element    (ctx_feedback_element),
    .feedback_ctrl_count     (feedback_ctrl_count),
    .in_fill_q               (in_fill_q),
    .out_fill_q              (out_fill_q)
);
