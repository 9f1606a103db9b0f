module pmap_ram_1r1w_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned COPIES = 1,
    parameter int unsigned DATA_COPIES = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic                               clk,
    input logic                               stage_en,
    input logic [     COPIES-1:0]             rd_en_copies,
    input logic [     COPIES-1:0][ADDR_W-1:0] rd_addr_copies,
    input logic [     COPIES-1:0]             wr_en_copies,
    input logic [     COPIES-1:0][ADDR_W-1:0] wr_addr_copies,
    input logic [DATA_COPIES-1:0][ WIDTH-1:0] wr_data_copies
);

  logic              read_issue;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;

  assign rd_en      = rd_en_copies[0];
  assign rd_addr    = rd_addr_copies[0];
  assign wr_en      = wr_en_copies[0];
  assign wr_addr    = wr_addr_copies[0];
  assign read_issue = stage_en && rd_en;

  // A simulation starts from random flop values, and a reset already low at time zero
  // reaches the copies only at the first edge, so they are compared from the second.
  bit clocked_q = 1'b0;
  always @(posedge clk) clocked_q <= 1'b1;

  // copies
  read_copies_equal :
  assert property (@(posedge clk) clocked_q && stage_en |->
      (rd_en_copies == {COPIES{rd_en}}) && (!rd_en || (rd_addr_copies == {COPIES{rd_addr}})))
  else $error("pmap_ram_1r1w: read enable or address copies differ");

  write_copies_equal :
  assert property (@(posedge clk) clocked_q |->
      (wr_en_copies == {COPIES{wr_en}}) && (!wr_en || (wr_addr_copies == {COPIES{wr_addr}})))
  else $error("pmap_ram_1r1w: write enable or address copies differ");

  write_data_copies_equal :
  assert property (@(posedge clk) clocked_q && wr_en |->
      wr_data_copies == {DATA_COPIES{wr_data_copies[0]}})
  else $error("pmap_ram_1r1w: write data copies differ");

  // enables
  enables_known :
  assert property (@(posedge clk) !$isunknown(stage_en) && !$isunknown(wr_en))
  else $error("pmap_ram_1r1w: stage_en or wr_en unknown");

  read_enable_known :
  assert property (@(posedge clk) stage_en |-> !$isunknown(rd_en))
  else $error("pmap_ram_1r1w: rd_en unknown in an enabled cycle");

  // read address
  read_addr_known :
  assert property (@(posedge clk) read_issue |-> !$isunknown(rd_addr))
  else $error("pmap_ram_1r1w: rd_addr unknown on a read");

  read_addr_range :
  assert property (@(posedge clk) read_issue |-> 33'(rd_addr) < 33'(DEPTH))
  else $error("pmap_ram_1r1w: rd_addr %0d out of range (depth %0d)", rd_addr, DEPTH);

  // write address
  write_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("pmap_ram_1r1w: wr_addr unknown on a write");

  write_addr_range :
  assert property (@(posedge clk) wr_en |-> 33'(wr_addr) < 33'(DEPTH))
  else $error("pmap_ram_1r1w: wr_addr %0d out of range (depth %0d)", wr_addr, DEPTH);

  read_write_collision :
  cover property (@(posedge clk) read_issue && wr_en && (rd_addr == wr_addr));

endmodule

bind pmap_ram_1r1w pmap_ram_1r1w_checker #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .COPIES     (COPIES),
    .DATA_COPIES(DATA_COPIES)
) u_pmap_ram_1r1w_checker (
    .clk           (clk),
    .stage_en      (stage_en),
    .rd_en_copies  (rd_en),
    .rd_addr_copies(rd_addr),
    .wr_en_copies  (wr_en),
    .wr_addr_copies(wr_addr),
    .wr_data_copies(wr_data)
);
