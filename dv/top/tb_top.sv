module tb_top;

  import pmap_pkg::*;
  import pmap_model_pkg::*;
  import pmap_model_context_pkg::*;

  // integer arguments and sampled words are used in part
  /* verilator lint_off UNUSEDSIGNAL */

  // a beat written to the payload buffer is present for the realigner this many enabled cycles on
  localparam int unsigned PRESENT_DELAY = PIPE_DEPTH;
  localparam int unsigned CLEAR_CYCLES = BUCKETS;
  localparam int unsigned AXIL_TIMEOUT = 4 * BUCKETS + 2000;

  // clock and reset; the testbench samples the reset on the clock as well
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ingress streams
  logic           [      PORTS-1:0] ingress_tvalid;
  logic           [      PORTS-1:0] ingress_tready;
  logic           [     DATA_W-1:0] ingress_tdata  [PORTS];
  logic           [     KEEP_W-1:0] ingress_tkeep  [PORTS];
  logic           [      PORTS-1:0] ingress_tlast;
  axis_user_in_t                    ingress_tuser  [PORTS];

  // egress streams
  logic           [      PORTS-1:0] egress_tvalid;
  logic           [      PORTS-1:0] egress_tready;
  logic           [     DATA_W-1:0] egress_tdata   [PORTS];
  logic           [     KEEP_W-1:0] egress_tkeep   [PORTS];
  logic           [      PORTS-1:0] egress_tlast;
  axis_user_out_t                   egress_tuser   [PORTS];

  // control port
  logic                             axil_awvalid;
  logic                             axil_awready;
  logic           [AXIL_ADDR_W-1:0] axil_awaddr;
  logic           [            2:0] axil_awprot;
  logic                             axil_wvalid;
  logic                             axil_wready;
  logic           [AXIL_DATA_W-1:0] axil_wdata;
  logic           [            3:0] axil_wstrb;
  logic                             axil_bvalid;
  logic                             axil_bready;
  logic           [            1:0] axil_bresp;
  logic                             axil_arvalid;
  logic                             axil_arready;
  logic           [AXIL_ADDR_W-1:0] axil_araddr;
  logic           [            2:0] axil_arprot;
  logic                             axil_rvalid;
  logic                             axil_rready;
  logic           [AXIL_DATA_W-1:0] axil_rdata;
  logic           [            1:0] axil_rresp;

  // feedback channel
  logic                             fb_in_tvalid;
  logic                             fb_in_tready;
  logic           [       FB_W-1:0] fb_in_tdata;
  logic                             fb_out_tvalid;
  logic                             fb_out_tready;
  logic           [       FB_W-1:0] fb_out_tdata;

  logic           [      TOD_W-1:0] tod;
  logic                             irq;

  pmap_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s0_axis_tvalid(ingress_tvalid[0]),
      .s0_axis_tready(ingress_tready[0]),
      .s0_axis_tdata(ingress_tdata[0]),
      .s0_axis_tkeep(ingress_tkeep[0]),
      .s0_axis_tlast(ingress_tlast[0]),
      .s0_axis_tuser(ingress_tuser[0]),
      .s1_axis_tvalid(ingress_tvalid[1]),
      .s1_axis_tready(ingress_tready[1]),
      .s1_axis_tdata(ingress_tdata[1]),
      .s1_axis_tkeep(ingress_tkeep[1]),
      .s1_axis_tlast(ingress_tlast[1]),
      .s1_axis_tuser(ingress_tuser[1]),
      .m0_axis_tvalid(egress_tvalid[0]),
      .m0_axis_tready(egress_tready[0]),
      .m0_axis_tdata(egress_tdata[0]),
      .m0_axis_tkeep(egress_tkeep[0]),
      .m0_axis_tlast(egress_tlast[0]),
      .m0_axis_tuser(egress_tuser[0]),
      .m1_axis_tvalid(egress_tvalid[1]),
      .m1_axis_tready(egress_tready[1]),
      .m1_axis_tdata(egress_tdata[1]),
      .m1_axis_tkeep(egress_tkeep[1]),
      .m1_axis_tlast(egress_tlast[1]),
      .m1_axis_tuser(egress_tuser[1]),
      .s_fb_axis_tvalid(fb_in_tvalid),
      .s_fb_axis_tready(fb_in_tready),
      .s_fb_axis_tdata(fb_in_tdata),
      .m_fb_axis_tvalid(fb_out_tvalid),
      .m_fb_axis_tready(fb_out_tready),
      .m_fb_axis_tdata(fb_out_tdata),
      .tod(tod),
      .s_axil_awvalid(axil_awvalid),
      .s_axil_awready(axil_awready),
      .s_axil_awaddr(axil_awaddr),
      .s_axil_awprot(axil_awprot),
      .s_axil_wvalid(axil_wvalid),
      .s_axil_wready(axil_wready),
      .s_axil_wdata(axil_wdata),
      .s_axil_wstrb(axil_wstrb),
      .s_axil_bvalid(axil_bvalid),
      .s_axil_bready(axil_bready),
      .s_axil_bresp(axil_bresp),
      .s_axil_arvalid(axil_arvalid),
      .s_axil_arready(axil_arready),
      .s_axil_araddr(axil_araddr),
      .s_axil_arprot(axil_arprot),
      .s_axil_rvalid(axil_rvalid),
      .s_axil_rready(axil_rready),
      .s_axil_rdata(axil_rdata),
      .s_axil_rresp(axil_rresp),
      .irq(irq)
  );

  // observation points
  wire  probe_pipe_en = dut.pipe_en;
  wire  probe_admit_valid = dut.admit_valid_s0;
  wire  probe_admit_port = dut.admit_port_s0;
  tag_t probe_admit_tag;
  wire  probe_release_valid = dut.release_valid_s48;
  wire  probe_release_port = dut.release_port_s48;
  tag_t probe_release_tag;
  wire  probe_release_drop = dut.release_drop_s48;

  assign probe_admit_tag   = dut.admit_tag_s0;
  assign probe_release_tag = dut.release_tag_s48;

  `include "tb_top_machinery.svh"
  `include "tb_top_tests.svh"

  // The tag of a new context follows the state its location held before, so the model starts
  // from the power-up contents of the state memory and the stash state. They are read once,
  // before any operation or packet can write them, and no later reset clears them.
  bit power_up_known = 1'b0;

`ifdef PMAP_ASAP7_MACROS
  // The macro build tiles the state memory in 128 x 64 register files, a bank to every 128
  // consecutive locations, so the power-up words are gathered from the tiles at time zero.
  localparam int STATE_TILE_DEPTH = 128;
  localparam int STATE_TILE_WIDTH = 64;
  localparam int STATE_BANKS = TABLE_LOCATIONS / STATE_TILE_DEPTH;
  localparam int STATE_COLUMNS = (pmap_ctx_pkg::CTX_STATE_W + STATE_TILE_WIDTH - 1) /
      STATE_TILE_WIDTH;

  logic [STATE_COLUMNS*STATE_TILE_WIDTH-1:0] state_power_up[TABLE_LOCATIONS];

  for (genvar bank = 0; bank < STATE_BANKS; bank++) begin : g_state_bank
    for (genvar column = 0; column < STATE_COLUMNS; column++) begin : g_state_column
      initial begin
        for (int row = 0; row < STATE_TILE_DEPTH; row++) begin
          state_power_up[bank*STATE_TILE_DEPTH+row][column*STATE_TILE_WIDTH+:STATE_TILE_WIDTH] =
              dut.u_ctx_engine.u_store.u_state.g_macro.g_bank[bank].g_column[column].g_128x64
              .u_regfile.u_model.memory[row];
        end
      end
    end
  end
`endif

  function automatic void read_power_up_state();
    if (power_up_known) return;
    for (int i = 0; i < int'(TABLE_LOCATIONS); i++) begin
`ifdef PMAP_ASAP7_MACROS
      model.power_up_state(i, pmap_model_fields_pkg::state_word_t'(
                           state_power_up[i][pmap_ctx_pkg::CTX_STATE_W-1:0]));
`else
      model.power_up_state(i, pmap_model_fields_pkg::state_word_t'(
                           dut.u_ctx_engine.u_store.u_state.g_flop.memory[i]));
`endif
    end
    for (int i = 0; i < int'(STASH_DEPTH); i++)
      model.power_up_state(int'(TABLE_LOCATIONS) + i, pmap_model_fields_pkg::state_word_t'(
                           dut.u_ctx_engine.u_store.stash_state[i]));
    power_up_known = 1'b1;
  endfunction

endmodule
