module pmap_realigner_port_checker
  import pmap_pkg::*;
  import pmap_realigner_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pipe_en,
    input logic                           ingress_port_wr_en,
    input logic                           plan_port_load_s42,
    input logic                           busy_q,
    input logic                           dropping_q,
    input logic                           complete,
    input logic                           take,
    input logic                           first_phase,
    input logic                           index_present,
    input logic                           end_known,
    input logic                           end_fifo_write,
    input logic                           end_head_load,
    input beat_index_t                    next_index_q,
    input logic        [     END_PTR_W:0] end_count_q,
    input pbuf_addr_t                     frame_start_q,
    input pbuf_addr_t                     plan_start_addr_q,
    input logic        [NEW_LENGTH_W-1:0] plan_source_skip_q,
    input source_len_t                    end_length
);

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  write_enabled :
  assert property (ingress_port_wr_en |-> pipe_en)
  else $error("pmap_realigner: payload write in a stalled cycle");

  port_free_at_load :
  assert property (pipe_en && plan_port_load_s42 |-> !(busy_q || dropping_q) || complete)
  else $error("pmap_realigner: a packet reached S43 before the previous packet of its port ended");

  start_matches_frame :
  assert property (pipe_en && plan_port_load_s42 |=> plan_start_addr_q == frame_start_q)
  else
    $error(
        "pmap_realigner: pbuf_start %0d differs from the frame start %0d",
        plan_start_addr_q,
        frame_start_q
    );

  first_beat_present :
  assert property (pipe_en && take && first_phase |->
                   next_index_q[BEAT_INDEX_W-1] || index_present || end_known)
  else $error("pmap_realigner: first output beat needs a payload beat that is not present at S48");

  // the output length is taken as frame length plus shift, which holds only
  // when the new header covers no more source bytes than the frame has
  skip_inside_frame :
  assert property (pipe_en && take && end_known |-> end_length >= source_len_t'(plan_source_skip_q))
  else
    $error(
        "pmap_realigner: source_skip %0d beyond the frame length %0d",
        plan_source_skip_q,
        end_length
    );

  end_fifo_room :
  assert property (pipe_en && end_fifo_write && !end_head_load |->
                   end_count_q < (END_PTR_W + 1)'(END_FIFO_DEPTH))
  else $error("pmap_realigner: frame end list overflow");

endmodule

bind pmap_realigner_port pmap_realigner_port_checker u_pmap_realigner_port_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_en           (pipe_en),
    .ingress_port_wr_en(ingress_port_wr_en),
    .plan_port_load_s42(plan_port_load_s42),
    .busy_q            (busy_q),
    .dropping_q        (dropping_q),
    .complete          (complete),
    .take              (take),
    .first_phase       (port_shift_slot.first),
    .index_present     (index_present),
    .end_known         (end_known_q),
    .end_fifo_write    (end_fifo_write),
    .end_head_load     (end_head_load),
    .next_index_q      (next_index_q),
    .end_count_q       (end_count_q),
    .frame_start_q     (frame_start_q),
    .plan_start_addr_q (plan_q.start_addr),
    .plan_source_skip_q(plan_q.source_skip),
    .end_length        (end_head_q.length)
);
