module pmap_ram_1r1w_checker #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              stage_en,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  logic read_issue;

  assign read_issue = stage_en && rd_en;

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
    .DEPTH(DEPTH)
) u_pmap_ram_1r1w_checker (
    .clk     (clk),
    .stage_en(stage_en),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .wr_en   (wr_en),
    .wr_addr (wr_addr)
);
