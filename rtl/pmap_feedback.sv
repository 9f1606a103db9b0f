module pmap_feedback
  import pmap_pkg::*;
(
    input  logic                          clk,
    // rst_n also gates s_fb_axis_tready
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          pipe_en,
    input  logic                          s_fb_axis_tvalid,
    output logic                          s_fb_axis_tready,
    input  logic               [FB_W-1:0] s_fb_axis_tdata,
    output logic                          m_fb_axis_tvalid,
    input  logic                          m_fb_axis_tready,
    output logic               [FB_W-1:0] m_fb_axis_tdata,
    output logic                          feedback_ingress_valid,
    output fb_element_t                   feedback_ingress_element,
    input  logic                          ingress_feedback_ready,
    input  logic                          ctx_feedback_valid,
    input  fb_element_t                   ctx_feedback_element,
    output global_count_mask_t            feedback_ctrl_count
);

  localparam int unsigned IN_PTR_W = $clog2(FB_IN_DEPTH);
  localparam int unsigned IN_FILL_W = $clog2(FB_IN_DEPTH + 1);
  localparam int unsigned OUT_PTR_W = $clog2(FB_OUT_DEPTH);
  localparam int unsigned OUT_FILL_W = $clog2(FB_OUT_DEPTH + 1);

  // an element as stored, without its reserved bits
  typedef struct packed {
    logic [CARRIER_W-1:0]        carrier;
    logic [FB_SN_W-1:0]          sn;
    fb_mode_e                    mode;
    fb_kind_e                    kind;
    logic [FB_INCARNATION_W-1:0] incarnation;
    logic                        cid_high;
    ctx_id_t                     cid;
  } fb_entry_t;

  typedef logic [IN_PTR_W-1:0] in_ptr_t;
  typedef logic [IN_FILL_W-1:0] in_fill_t;
  typedef logic [OUT_PTR_W-1:0] out_ptr_t;
  typedef logic [OUT_FILL_W-1:0] out_fill_t;

  if (((1 << IN_PTR_W) != FB_IN_DEPTH) || ((1 << OUT_PTR_W) != FB_OUT_DEPTH)) begin : g_depth_check
    $error("pmap_feedback needs power-of-two fifo depths");
  end

  // the reserved bits are dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fb_entry_t entry_of(input fb_element_t element);
    fb_entry_t entry;
    entry.carrier = element.carrier;
    entry.sn = element.sn;
    entry.mode = element.mode;
    entry.kind = element.kind;
    entry.incarnation = element.incarnation;
    entry.cid_high = element.cid_high;
    entry.cid = element.cid;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fb_element_t element_of(input fb_entry_t entry);
    fb_element_t element;
    element.reserved = '0;
    element.carrier = entry.carrier;
    element.sn = entry.sn;
    element.mode = entry.mode;
    element.kind = entry.kind;
    element.incarnation = entry.incarnation;
    element.cid_high = entry.cid_high;
    element.cid = entry.cid;
    return element;
  endfunction

  // input fifo
  fb_element_t        rx_element;
  logic               rx_take;
  logic               rx_reserved;
  logic               in_push;
  logic               in_pop;
  fb_entry_t          in_entry      [ FB_IN_DEPTH];
  in_ptr_t            in_head_q;
  in_ptr_t            in_tail_q;
  in_fill_t           in_fill_q;

  // output fifo
  fb_entry_t          tx_arrival;
  fb_entry_t          tx_entry;
  logic               tx_offer;
  logic               tx_drop;
  logic               out_full;
  logic               out_push;
  logic               out_pop;
  fb_entry_t          out_entry     [FB_OUT_DEPTH];
  out_ptr_t           out_head_q;
  out_ptr_t           out_tail_q;
  out_fill_t          out_fill_q;

  global_count_mask_t count_event;
  global_count_mask_t count_event_q;

  // acceptance
  assign rx_element = fb_element_t'(s_fb_axis_tdata);
  assign rx_reserved = (rx_element.kind == FB_KIND_RESERVED) ||
      (rx_element.mode == FB_MODE_RESERVED);

  // Gated by the synchronized reset like the control port, so nothing is taken in reset and the
  // first cycle after it already accepts.
  /* verilator lint_off SYNCASYNCNET */
  assign s_fb_axis_tready = rst_n && (in_fill_q != in_fill_t'(FB_IN_DEPTH));
  /* verilator lint_on SYNCASYNCNET */

  assign rx_take = s_fb_axis_tvalid && s_fb_axis_tready;
  assign in_push = rx_take && !rx_reserved;

  // head offered to the ingress
  assign feedback_ingress_valid = in_fill_q != '0;
  assign feedback_ingress_element = element_of(in_entry[in_head_q]);
  assign in_pop = feedback_ingress_valid && ingress_feedback_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_head_q <= '0;
      in_tail_q <= '0;
      in_fill_q <= '0;
    end else begin
      if (in_push) begin
        in_tail_q <= in_tail_q + 1'b1;
      end
      if (in_pop) begin
        in_head_q <= in_head_q + 1'b1;
      end
      if (in_push && !in_pop) begin
        in_fill_q <= in_fill_q + 1'b1;
      end else if (in_pop && !in_push) begin
        in_fill_q <= in_fill_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_push) begin
      in_entry[in_tail_q] <= entry_of(rx_element);
    end
  end

  // The full test uses the fill at the start of the cycle, so an element offered to a full fifo
  // is dropped even when the head leaves in that cycle. This keeps m_fb_axis_tready off the
  // write path.
  assign tx_offer = pipe_en && ctx_feedback_valid;
  assign out_full = out_fill_q == out_fill_t'(FB_OUT_DEPTH);
  assign out_push = tx_offer && !out_full;
  assign tx_drop = tx_offer && out_full;

  // drain, also while the pipeline is frozen
  assign tx_entry = out_entry[out_head_q];
  assign m_fb_axis_tvalid = out_fill_q != '0;
  assign m_fb_axis_tdata = element_of(tx_entry);
  assign out_pop = m_fb_axis_tvalid && m_fb_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_q <= '0;
      out_tail_q <= '0;
      out_fill_q <= '0;
    end else begin
      if (out_push) begin
        out_tail_q <= out_tail_q + 1'b1;
      end
      if (out_pop) begin
        out_head_q <= out_head_q + 1'b1;
      end
      if (out_push && !out_pop) begin
        out_fill_q <= out_fill_q + 1'b1;
      end else if (out_pop && !out_push) begin
        out_fill_q <= out_fill_q - 1'b1;
      end
    end
  end

  // the block never sends a set cid_high
  always_comb begin
    tx_arrival = entry_of(ctx_feedback_element);
    tx_arrival.cid_high = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_entry[out_tail_q] <= tx_arrival;
    end
  end

  // counter events, one cycle after the transfer
  always_comb begin
    count_event = '0;
    count_event[GCNT_FB_RX_ACK] = in_push && (rx_element.kind == FB_ACK);
    count_event[GCNT_FB_RX_NACK] = in_push && (rx_element.kind == FB_NACK);
    count_event[GCNT_FB_RX_STATIC_NACK] = in_push && (rx_element.kind == FB_STATIC_NACK);
    count_event[GCNT_FB_IGNORE_RESERVED] = rx_take && rx_reserved;
    count_event[GCNT_FB_TX_ACK] = out_pop && (tx_entry.kind == FB_ACK);
    count_event[GCNT_FB_TX_NACK] = out_pop && (tx_entry.kind == FB_NACK);
    count_event[GCNT_FB_TX_STATIC_NACK] = out_pop && (tx_entry.kind == FB_STATIC_NACK);
    count_event[GCNT_FB_TX_DROP] = tx_drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event_q <= '0;
    end else begin
      count_event_q <= count_event;
    end
  end

  assign feedback_ctrl_count = count_event_q;

endmodule
