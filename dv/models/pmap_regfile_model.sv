module pmap_regfile_model #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 46,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

`ifdef VERILATOR
  // the unit testbench counts tiles through this registry
  initial begin
    pmap_regfile_model_pkg::register_instance($sformatf("%m"), DEPTH, WIDTH);
  end
`endif

  function automatic logic [WIDTH-1:0] undefined_word();
    logic [WIDTH-1:0] word;
`ifdef VERILATOR
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
`else
    word = 'x;
`endif
    return word;
  endfunction

  // write port, bit mask active high
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        memory[row] <= undefined_word();
      end
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // read port, output held while ren_in is low
  // The array is sampled at the rclk edge before a write on the same edge
  // lands, so a read of the word being written returns its old contents.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= undefined_word();
    end else if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
