module pmap_ctrl_counters
  import pmap_pkg::*;
  import pmap_ctrl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     pipe_en,
    input  logic                                     ingress_ctrl_admit_valid,
    input  logic                                     ingress_ctrl_admit_port,
    input  count_event_t                             realigner_ctrl_event_s48,
    input  logic                                     lookup_ctrl_table_timeout_valid,
    input  logic                                     lookup_ctrl_stash_timeout_valid,
    input  logic                                     lookup_ctrl_learn_valid,
    input  logic                                     lookup_ctrl_learn_port,
    input  logic                                     lookup_ctrl_no_room_valid,
    input  global_count_mask_t                       fb_ctrl_count,
    input  logic                                     core_counters_ctx_done,
    input  logic                                     core_counters_commit_done,
    input  logic                                     core_counters_clear_en,
    input  logic                                     core_counters_clear_global,
    input  logic               [COUNTER_INDEX_W-1:0] core_counters_clear_index,
    input  logic                                     core_counters_rd_en,
    input  logic                                     core_counters_rd_global,
    input  logic               [COUNTER_INDEX_W-1:0] core_counters_rd_index,
    output logic               [    AXIL_DATA_W-1:0] counters_core_rd_data,
    output logic               [       IRQ_BITS-1:0] counters_core_irq_set
);

  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_event;
  logic [GLOBAL_COUNTERS-1:0] global_event;
  logic [IRQ_BITS-1:0] irq_event;
  logic [1:0] timeout_events;

  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_inc_q;
  logic [GLOBAL_COUNTERS-1:0] global_inc_q;
  logic [IRQ_BITS-1:0] irq_set_q;
  logic [1:0] timeout_events_q;

  logic [PORTS-1:0][PORT_COUNTERS-1:0][COUNTER_W-1:0] port_count_q;
  logic [GLOBAL_COUNTERS-1:0][COUNTER_W-1:0] global_count_q;

  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_clear;
  logic [GLOBAL_COUNTERS-1:0] global_clear;
  logic [PORTS-1:0][PORT_COUNTERS-1:0] port_count_en;
  logic [GLOBAL_COUNTERS-1:0] global_count_en;
  logic [GLOBAL_COUNTERS-1:0] global_inc;
  logic [GLOBAL_COUNTERS-1:0][1:0] global_step;

  count_event_t packet_event;
  logic packet_valid;
  logic packet_left;
  logic packet_dropped;

  // decode of the pipeline events; a held event is counted once per enabled cycle
  assign packet_event = realigner_ctrl_event_s48;
  assign packet_valid = pipe_en && packet_event.valid;
  assign packet_left = packet_valid && !packet_event.drop;
  assign packet_dropped = packet_valid && packet_event.drop;

  // a table location and a stash entry visited together count two
  assign timeout_events = 2'(pipe_en && lookup_ctrl_table_timeout_valid) +
      2'(pipe_en && lookup_ctrl_stash_timeout_valid);

  always_comb begin
    port_event = '0;
    global_event = '0;
    irq_event = '0;

    port_event[ingress_ctrl_admit_port][CNT_RX_PACKETS] = pipe_en && ingress_ctrl_admit_valid;

    // packets that leave, by mode and pass-through reason
    port_event[packet_event.port][CNT_TX_PACKETS] = packet_left;
    port_event[packet_event.port][CNT_TX_PASS] = packet_left && (packet_event.mode == MODE_PASS);
    port_event[packet_event.port][CNT_TX_COMPRESS] = packet_left &&
        (packet_event.mode == MODE_COMPRESS);
    port_event[packet_event.port][CNT_TX_DECOMPRESS] = packet_left &&
        (packet_event.mode == MODE_DECOMPRESS);
    port_event[packet_event.port][CNT_PASS_NO_ROOM] = packet_left &&
        (packet_event.reason == REASON_PASS_NO_ROOM);
    port_event[packet_event.port][CNT_PASS_GROWTH] = packet_left &&
        (packet_event.reason == REASON_PASS_GROWTH);
    port_event[packet_event.port][CNT_PASS_PROFILE] = packet_left &&
        (packet_event.reason == REASON_PASS_PROFILE);
    port_event[packet_event.port][CNT_PASS_CONFIG] = packet_left &&
        (packet_event.reason == REASON_PASS_CONFIG);
    port_event[packet_event.port][CNT_PASS_EXTENSION] = packet_left &&
        (packet_event.reason == REASON_PASS_EXTENSION);

    // dropped packets by reason
    port_event[packet_event.port][CNT_DROP_PARSE] = packet_dropped &&
        (packet_event.reason == REASON_DROP_PARSE);
    port_event[packet_event.port][CNT_DROP_TRUNC] = packet_dropped &&
        (packet_event.reason == REASON_DROP_TRUNC);
    port_event[packet_event.port][CNT_DROP_LENGTH] = packet_dropped &&
        (packet_event.reason == REASON_DROP_LENGTH);
    port_event[packet_event.port][CNT_DROP_NO_CTX] = packet_dropped &&
        (packet_event.reason == REASON_DROP_NO_CTX);
    port_event[packet_event.port][CNT_DROP_CTX_STATE] = packet_dropped &&
        (packet_event.reason == REASON_DROP_CTX_STATE);
    port_event[packet_event.port][CNT_DROP_FORMAT] = packet_dropped &&
        (packet_event.reason == REASON_DROP_FORMAT);
    port_event[packet_event.port][CNT_DROP_CRC] = packet_dropped &&
        (packet_event.reason == REASON_DROP_CRC);

    // repairs whatever the packet's fate
    port_event[packet_event.port][CNT_REPAIR_WRAP] = packet_valid &&
        (packet_event.crc_outcome == CRC_REPAIR_WRAP);
    port_event[packet_event.port][CNT_REPAIR_PREV] = packet_valid &&
        (packet_event.crc_outcome == CRC_REPAIR_PREV);
    port_event[packet_event.port][CNT_REPAIR_STRIDE] = packet_valid &&
        (packet_event.crc_outcome == CRC_REPAIR_STRIDE);

    // the mismatch strobe may come on its own, after the packet's event
    port_event[packet_event.port][CNT_LENGTH_MISMATCH] = pipe_en && packet_event.length_mismatch;

    port_event[lookup_ctrl_learn_port][CNT_LEARN] = pipe_en && lookup_ctrl_learn_valid;
    global_event[GCNT_TIMEOUTS] = timeout_events != '0;

    // feedback events come from units that run while the pipeline is frozen, so they are not
    // qualified by the enable
    for (int index = int'(GCNT_FB_RX_ACK); index <= int'(GCNT_MODE_CHANGES); index++) begin
      global_event[index] = fb_ctrl_count[index];
    end

    // sticky interrupt sources
    irq_event[IRQ_TIMEOUT_BIT] = timeout_events != '0;
    irq_event[IRQ_CRC_FAIL_BIT] = packet_dropped && (packet_event.reason == REASON_DROP_CRC);
    irq_event[IRQ_DROP_BIT] = packet_dropped;
    irq_event[IRQ_NO_ROOM_BIT] = pipe_en && lookup_ctrl_no_room_valid;
    irq_event[IRQ_LENGTH_MISMATCH_BIT] = pipe_en && packet_event.length_mismatch;
    irq_event[IRQ_FB_DROP_BIT] = fb_ctrl_count[GCNT_FB_TX_DROP];
  end

  // event register, one cycle ahead of the adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_inc_q       <= '0;
      global_inc_q     <= '0;
      irq_set_q        <= '0;
      timeout_events_q <= '0;
    end else begin
      port_inc_q       <= port_event;
      global_inc_q     <= global_event;
      irq_set_q        <= irq_event;
      timeout_events_q <= timeout_events;
    end
  end

  assign counters_core_irq_set = irq_set_q;

  // software clear, an event in the same cycle still counts after it
  always_comb begin
    port_clear   = '0;
    global_clear = '0;
    if (core_counters_clear_en) begin
      if (core_counters_clear_global) begin
        global_clear[core_counters_clear_index[GLOBAL_COUNTER_INDEX_W-1:0]] = 1'b1;
      end else begin
        port_clear[core_counters_clear_index[PORT_COUNTER_INDEX_W+:PORT_W]]
            [core_counters_clear_index[PORT_COUNTER_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    global_inc = global_inc_q;
    global_inc[GCNT_CTX_OPS] = core_counters_ctx_done;
    global_inc[GCNT_COMMITS] = core_counters_commit_done;
    for (int index = 0; index < int'(GLOBAL_COUNTERS); index++) begin
      global_step[index] = {1'b0, global_inc[index]};
    end
    global_step[GCNT_TIMEOUTS] = timeout_events_q;
  end

  // counters with enumerated events only
  always_comb begin
    port_count_en   = '0;
    global_count_en = '0;
    for (int port = 0; port < int'(PORTS); port++) begin
      for (int index = 0; index < int'(PORT_COUNTERS_USED); index++) begin
        port_count_en[port][index] = port_inc_q[port][index] || port_clear[port][index];
      end
    end
    for (int index = 0; index < int'(GLOBAL_COUNTERS_USED); index++) begin
      global_count_en[index] = global_inc[index] || global_clear[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count_q <= '0;
    end else begin
      for (int port = 0; port < int'(PORTS); port++) begin
        for (int index = 0; index < int'(PORT_COUNTERS); index++) begin
          if (port_count_en[port][index]) begin
            port_count_q[port][index] <= (port_clear[port][index] ? '0 : port_count_q[port][index])
                + COUNTER_W'(port_inc_q[port][index]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_count_q <= '0;
    end else begin
      for (int index = 0; index < int'(GLOBAL_COUNTERS); index++) begin
        if (global_count_en[index]) begin
          global_count_q[index] <= (global_clear[index] ? '0 : global_count_q[index])
              + COUNTER_W'(global_step[index]);
        end
      end
    end
  end

  // registered read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_core_rd_data <= '0;
    end else if (core_counters_rd_en) begin
      if (core_counters_rd_global) begin
        counters_core_rd_data <= global_count_q[core_counters_rd_index[GLOBAL_COUNTER_INDEX_W-1:0]];
      end else begin
        counters_core_rd_data <= port_count_q[core_counters_rd_index[PORT_COUNTER_INDEX_W+:PORT_W]]
            [core_counters_rd_index[PORT_COUNTER_INDEX_W-1:0]];
      end
    end
  end

endmodule
