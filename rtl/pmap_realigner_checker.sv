module pmap_realigner_checker
  import pmap_pkg::*;
  import pmap_realigner_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           pipe_en,
    input logic       [PORTS-1:0]                         ingress_pbuf_wr_en,
    input pbuf_addr_t [PORTS-1:0]                         realigner_ingress_pbuf_rd_ptr,
    input logic       [PORTS-1:0]                         realigner_egress_valid,
    input logic       [PORTS-1:0]                         realigner_egress_last,
    input logic       [PORTS-1:0][            KEEP_W-1:0] realigner_egress_keep,
    input logic                                           realigner_release_valid_s48,
    input logic                                           realigner_release_port_s48,
    input tag_t                                           realigner_release_tag_s48,
    input logic                                           realigner_release_drop_s48,
    input logic       [PORTS-1:0]                         shift_egress_first_d5,
    input tag_t       [PORTS-1:0]                         shift_egress_tag_d5,
    input logic       [PORTS-1:0][MISMATCH_PENDING_W-1:0] mismatch_pending_q
);

  localparam int unsigned OCCUPANCY_W = PBUF_ADDR_W + 2;

  typedef logic signed [OCCUPANCY_W-1:0] occupancy_t;

  default clocking cb @(posedge clk);
  endclocking

  // the checker samples the asynchronous reset only to disable its properties
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int unsigned PORT_INDEX = port;
    logic                    first_beat;
    logic                    release_here;
    logic                    in_packet_q;
    tag_t                    packet_tag_q;
    pbuf_addr_t              rd_ptr_q;
    pbuf_addr_t              released;
    occupancy_t              occupancy_q;
    logic       [KEEP_W-1:0] keep;
    logic                    last;

    assign keep = realigner_egress_keep[port];
    assign last = realigner_egress_last[port];
    assign first_beat = realigner_egress_valid[port] && shift_egress_first_d5[port];
    assign release_here = realigner_release_valid_s48 && !realigner_release_drop_s48 &&
        (realigner_release_port_s48 == PORT_W'(PORT_INDEX));
    assign released = realigner_ingress_pbuf_rd_ptr[port] - rd_ptr_q;

    // packet framing on the egress side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_packet_q  <= 1'b0;
        packet_tag_q <= '0;
      end else if (realigner_egress_valid[port]) begin
        in_packet_q <= !last;
        if (first_beat) begin
          packet_tag_q <= shift_egress_tag_d5[port];
        end
      end
    end

    // payload buffer occupancy from write strobes and the released pointer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q    <= '0;
        occupancy_q <= '0;
      end else begin
        rd_ptr_q <= realigner_ingress_pbuf_rd_ptr[port];
        occupancy_q <= occupancy_q + occupancy_t'(ingress_pbuf_wr_en[port]) -
            occupancy_t'(released);
      end
    end

    beat_enabled :
    assert property (realigner_egress_valid[port] |-> pipe_en)
    else $error("pmap_realigner: port %0d egress beat in a stalled cycle", port);

    first_beat_at_release :
    assert property (pipe_en |-> first_beat == release_here)
    else $error("pmap_realigner: port %0d first beat and S48 release disagree", port);

    first_beat_tag :
    assert property (first_beat |-> shift_egress_tag_d5[port] == realigner_release_tag_s48)
    else
      $error(
          "pmap_realigner: port %0d first beat tag %0d, S48 tag %0d",
          port,
          shift_egress_tag_d5[port],
          realigner_release_tag_s48
      );

    first_beat_opens :
    assert property (first_beat |-> !in_packet_q)
    else $error("pmap_realigner: port %0d new packet before the last beat of the previous", port);

    later_beat_inside :
    assert property (realigner_egress_valid[port] && !first_beat |->
                     in_packet_q && (shift_egress_tag_d5[port] == packet_tag_q))
    else $error("pmap_realigner: port %0d beat outside a packet or of another tag", port);

    keep_contiguous :
    assert property (realigner_egress_valid[port] |-> keep[0] && ((keep & (keep + 1'b1)) == '0))
    else $error("pmap_realigner: port %0d tkeep %h not contiguous", port, keep);

    keep_full_inside :
    assert property (realigner_egress_valid[port] && !last |-> &keep)
    else $error("pmap_realigner: port %0d partial beat before the last", port);

    occupancy_bounded :
    assert property ((occupancy_q >= 0) && (occupancy_q <= occupancy_t'(PBUF_DEPTH)))
    else $error("pmap_realigner: port %0d payload buffer occupancy %0d", port, occupancy_q);

    mismatch_room :
    assert property (mismatch_pending_q[port] != '1)
    else $error("pmap_realigner: port %0d length mismatch reports saturated", port);
  end

endmodule

bind pmap_realigner pmap_realigner_checker u_pmap_realigner_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .pipe_en                      (pipe_en),
    .ingress_pbuf_wr_en           (ingress_pbuf_wr_en),
    .realigner_ingress_pbuf_rd_ptr(realigner_ingress_pbuf_rd_ptr),
    .realigner_egress_valid       (realigner_egress_valid),
    .realigner_egress_last        ({realigner_egress_beat[1].last, realigner_egress_beat[0].last}),
    .realigner_egress_keep        ({realigner_egress_beat[1].keep, realigner_egress_beat[0].keep}),
    .realigner_release_valid_s48  (realigner_release_valid_s48),
    .realigner_release_port_s48   (realigner_release_port_s48),
    .realigner_release_tag_s48    (realigner_release_tag_s48),
    .realigner_release_drop_s48   (realigner_release_drop_s48),
    .shift_egress_first_d5        (shift_egress_first_d5),
    .shift_egress_tag_d5          (shift_egress_tag_d5),
    .mismatch_pending_q           (mismatch_pending_q)
);
