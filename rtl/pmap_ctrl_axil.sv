module pmap_ctrl_axil
  import pmap_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     axil_core_wr_valid,
    output logic [  AXIL_ADDR_W-1:0] axil_core_wr_addr,
    output logic [  AXIL_DATA_W-1:0] axil_core_wr_data,
    output logic [AXIL_DATA_W/8-1:0] axil_core_wr_strb,
    input  logic                     core_axil_wr_error,
    output logic                     axil_core_rd_valid,
    output logic [  AXIL_ADDR_W-1:0] axil_core_rd_addr,
    input  logic                     core_axil_rd_valid,
    input  logic [  AXIL_DATA_W-1:0] core_axil_rd_data,
    input  logic                     core_axil_rd_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                     aw_full_q;
  logic [  AXIL_ADDR_W-1:0] aw_addr_q;
  logic                     w_full_q;
  logic [  AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_DATA_W/8-1:0] w_strb_q;
  logic                     b_valid_q;
  logic [              1:0] b_resp_q;
  logic                     ar_busy_q;
  logic                     ar_issue_q;
  logic [  AXIL_ADDR_W-1:0] ar_addr_q;
  logic                     r_valid_q;
  logic [  AXIL_DATA_W-1:0] r_data_q;
  logic [              1:0] r_resp_q;

  logic                     aw_take;
  logic                     w_take;
  logic                     ar_take;
  logic                     wr_execute;
  logic                     b_done;
  logic                     r_done;

  // The readies are gated by the synchronized reset, so nothing is taken in reset and the
  // first cycle after reset already accepts. rst_n comes from the reset synchronizer flop.
  /* verilator lint_off SYNCASYNCNET */
  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_busy_q;
  /* verilator lint_on SYNCASYNCNET */

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_done = b_valid_q && s_axil_bready;
  assign r_done = r_valid_q && s_axil_rready;

  // write address and data holding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
    end else if (aw_take || wr_execute) begin
      aw_full_q <= aw_take;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_full_q <= 1'b0;
    end else if (w_take || wr_execute) begin
      w_full_q <= w_take;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // write execution and response
  assign wr_execute = aw_full_q && w_full_q && !b_valid_q;
  assign axil_core_wr_valid = wr_execute;
  assign axil_core_wr_addr = aw_addr_q;
  assign axil_core_wr_data = w_data_q;
  assign axil_core_wr_strb = w_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else if (wr_execute || b_done) begin
      b_valid_q <= wr_execute;
      b_resp_q  <= core_axil_wr_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  // read request, one outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_busy_q <= 1'b0;
    end else if (ar_take || r_done) begin
      ar_busy_q <= ar_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_issue_q <= 1'b0;
    end else begin
      ar_issue_q <= ar_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  assign axil_core_rd_valid = ar_issue_q;
  assign axil_core_rd_addr  = ar_addr_q;

  // read response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (core_axil_rd_valid || r_done) begin
      r_valid_q <= core_axil_rd_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_data_q <= '0;
      r_resp_q <= RESP_OKAY;
    end else if (core_axil_rd_valid) begin
      r_data_q <= core_axil_rd_error ? '0 : core_axil_rd_data;
      r_resp_q <= core_axil_rd_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

endmodule
