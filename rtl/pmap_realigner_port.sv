module pmap_realigner_port
  import pmap_pkg::*;
  import pmap_realigner_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pipe_en,
    input  logic                       ingress_port_wr_en,
    input  logic                       ingress_port_wr_last,
    input  logic          [KEEP_W-1:0] ingress_port_wr_keep,
    input  logic                       plan_port_load_s42,
    input  realign_plan_t              plan_port_s42,
    output logic                       port_pbuf_rd_en,
    output pbuf_addr_t                 port_pbuf_rd_addr,
    output pbuf_addr_t                 port_ingress_rd_ptr,
    output logic                       port_shift_valid,
    output realign_slot_t              port_shift_slot
);

  typedef enum logic [1:0] {
    PHASE_FIRST,
    PHASE_SECOND,
    PHASE_LATER
  } beat_phase_e;

  localparam beat_index_t INDEX_LIMIT = '1;

  // write strobe delay
  logic        [PRESENT_TAP:1] tap_valid_q;
  logic        [PRESENT_TAP:1] tap_last_q;
  logic        [   KEEP_W-1:0] tap_keep_q;
  lane_count_t [PRESENT_TAP:2] tap_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= '0;
    end else if (pipe_en) begin
      tap_valid_q <= {tap_valid_q[PRESENT_TAP-1:1], ingress_port_wr_en};
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      tap_last_q     <= {tap_last_q[PRESENT_TAP-1:1], ingress_port_wr_last};
      tap_keep_q     <= ingress_port_wr_keep;
      tap_bytes_q[2] <= lane_count_t'($countones(tap_keep_q));
      for (int unsigned stage = 3; stage <= PRESENT_TAP; stage++) begin
        tap_bytes_q[stage] <= tap_bytes_q[stage-1];
      end
    end
  end

  logic        present_valid;
  logic        present_last;
  lane_count_t present_bytes;

  assign present_valid = tap_valid_q[PRESENT_TAP];
  assign present_last  = tap_last_q[PRESENT_TAP];
  assign present_bytes = tap_bytes_q[PRESENT_TAP];

  // frame ends in presence order
  // The oldest end sits in its own register, so the beat decision reads a flop
  // rather than a 64-way multiplexer.
  frame_end_t                  end_fifo_q      [END_FIFO_DEPTH];
  logic        [END_PTR_W-1:0] end_wr_ptr_q;
  logic        [END_PTR_W-1:0] end_rd_ptr_q;
  logic        [  END_PTR_W:0] end_count_q;
  logic                        end_known_q;
  frame_end_t                  end_head_q;
  beat_index_t                 run_beats_q;
  frame_end_t                  end_new;
  logic                        end_push;
  logic                        end_head_free;
  logic                        end_head_load;
  logic                        end_head_bypass;
  logic                        end_fifo_write;
  logic                        complete;

  assign end_push = present_valid && present_last;
  assign end_new.beats = run_beats_q + 1'b1;
  assign end_new.length = (source_len_t'(run_beats_q) << BEAT_OFFSET_W) +
      source_len_t'(present_bytes);

  assign end_head_free = !end_known_q || complete;
  assign end_head_load = end_head_free && (end_count_q != '0);
  assign end_head_bypass = end_head_free && (end_count_q == '0) && end_push;
  assign end_fifo_write = end_push && !end_head_bypass;

  always_ff @(posedge clk) begin
    if (pipe_en && end_fifo_write) begin
      end_fifo_q[end_wr_ptr_q] <= end_new;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      if (end_head_load) begin
        end_head_q <= end_fifo_q[end_rd_ptr_q];
      end else if (end_head_bypass) begin
        end_head_q <= end_new;
      end
    end
  end

  // scheduler state
  // present_count_q counts the present beats from the start of the current
  // frame, later frames included.
  logic            busy_q;
  logic            dropping_q;
  beat_phase_e     phase_q;
  beat_index_t     next_index_q;
  pbuf_addr_t      next_addr_q;
  source_len_t     next_byte_q;
  beat_index_t     present_count_q;
  pbuf_addr_t      frame_start_q;
  pbuf_addr_t      rd_ptr_q;
  realign_packet_t plan_q;

  always_ff @(posedge clk) begin
    if (pipe_en && plan_port_load_s42) begin
      plan_q <= plan_port_s42.packet;
    end
  end

  // beat decision
  // The first beat leaves at S48 unconditionally, because the header window
  // beats are present by then. A later beat waits for the payload beat that
  // fills its lane 63, or for the frame end, which also settles its tlast.
  logic ready;
  logic take;
  logic last;
  logic index_present;

  assign index_present = (next_index_q < present_count_q);
  assign ready = (phase_q == PHASE_FIRST) || index_present || end_known_q;
  assign take = busy_q && ready;
  assign last = end_known_q && (next_byte_q >= end_head_q.length);
  assign complete = (take && last) || (dropping_q && end_known_q);

  // counts with and without the frame that ends now
  beat_index_t present_arrived;
  beat_index_t present_released;
  pbuf_addr_t  frame_start_released;

  assign present_arrived = present_count_q + beat_index_t'(present_valid);
  assign present_released = present_arrived - end_head_q.beats;
  assign frame_start_released = frame_start_q + end_head_q.beats[PBUF_ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_wr_ptr_q    <= '0;
      end_rd_ptr_q    <= '0;
      end_count_q     <= '0;
      end_known_q     <= 1'b0;
      run_beats_q     <= '0;
      present_count_q <= '0;
      frame_start_q   <= '0;
    end else if (pipe_en) begin
      if (end_fifo_write) begin
        end_wr_ptr_q <= end_wr_ptr_q + 1'b1;
      end
      if (end_head_load) begin
        end_rd_ptr_q <= end_rd_ptr_q + 1'b1;
      end
      end_count_q <= end_count_q + (END_PTR_W + 1)'(end_fifo_write) -
          (END_PTR_W + 1)'(end_head_load);
      if (end_head_free) begin
        end_known_q <= end_head_load || end_head_bypass;
      end

      if (present_valid) begin
        run_beats_q <= present_last ? '0 : run_beats_q + 1'b1;
      end
      present_count_q <= complete ? present_released : present_arrived;
      if (complete) begin
        frame_start_q <= frame_start_released;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      dropping_q   <= 1'b0;
      phase_q      <= PHASE_FIRST;
      next_index_q <= '0;
      next_addr_q  <= '0;
      next_byte_q  <= '0;
    end else if (pipe_en) begin
      if (plan_port_load_s42) begin
        busy_q       <= !plan_port_s42.start.drop;
        dropping_q   <= plan_port_s42.start.drop;
        phase_q      <= PHASE_FIRST;
        next_index_q <= plan_port_s42.start.first_index;
        next_addr_q  <= plan_port_s42.start.first_addr;
        next_byte_q  <= plan_port_s42.start.first_next_byte;
      end else begin
        if (complete) begin
          busy_q     <= 1'b0;
          dropping_q <= 1'b0;
        end
        if (take) begin
          phase_q      <= (phase_q == PHASE_FIRST) ? PHASE_SECOND : PHASE_LATER;
          next_index_q <= next_index_q + 1'b1;
          next_addr_q  <= next_addr_q + 1'b1;
          next_byte_q  <= next_byte_q + source_len_t'(BEAT_BYTES);
        end
      end
    end
  end

  // oldest beat still held
  // Beats below the skipped ones are never read and go at once, as do a
  // dropped packet's beats once present. A first index of minus one counts
  // as zero. The pointer never passes a beat that is not yet present.
  beat_index_t needed_index;
  beat_index_t held_beats;

  always_comb begin
    needed_index = next_index_q[BEAT_INDEX_W-1] ? '0 : next_index_q;
    if (needed_index < plan_q.skip_beats) begin
      needed_index = plan_q.skip_beats;
    end

    if (busy_q) begin
      held_beats = needed_index;
    end else if (dropping_q) begin
      held_beats = INDEX_LIMIT;
    end else begin
      held_beats = '0;
    end
    if (held_beats > present_count_q) begin
      held_beats = present_count_q;
    end
    if (end_known_q && (held_beats > end_head_q.beats)) begin
      held_beats = end_head_q.beats;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pipe_en) begin
      rd_ptr_q <= frame_start_q + held_beats[PBUF_ADDR_W-1:0];
    end
  end

  assign port_ingress_rd_ptr = rd_ptr_q;

  // payload read and decided beat
  assign port_pbuf_rd_en = take;
  assign port_pbuf_rd_addr = next_addr_q;
  assign port_shift_valid = take;

  always_comb begin
    port_shift_slot.first           = (phase_q == PHASE_FIRST);
    port_shift_slot.last            = last;
    port_shift_slot.tag             = plan_q.tag;
    port_shift_slot.funnel          = plan_q.funnel;
    port_shift_slot.source_length   = end_head_q.length;
    port_shift_slot.shift           = plan_q.shift;
    port_shift_slot.check_length    = plan_q.check_length;
    port_shift_slot.expected_length = plan_q.expected_length;
    port_shift_slot.user            = plan_q.user;
    port_shift_slot.header_lanes    = '0;
    port_shift_slot.header          = beat_bytes_t'(plan_q.header[HDR_W-1:DATA_W]);
    case (phase_q)
      PHASE_FIRST: begin
        port_shift_slot.header_lanes = plan_q.header_lanes_first;
        port_shift_slot.header       = beat_bytes_t'(plan_q.header[DATA_W-1:0]);
      end
      PHASE_SECOND: begin
        port_shift_slot.header_lanes = plan_q.header_lanes_second;
        port_shift_slot.header       = beat_bytes_t'(plan_q.header[HDR_W-1:DATA_W]);
      end
      PHASE_LATER: begin
      end
      default: begin
      end
    endcase
  end

endmodule
