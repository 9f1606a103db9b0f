module pmap_crc_constgen
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  crc_reg_raw_t   [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs,
    input  logic                                 ctrl_bank_active,
    input  logic                                 ctrl_crc_generate_start,
    output logic                                 crc_ctrl_generate_done,
    output crc_constants_t [1:0]                 constgen_lane_constants
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned STEPS = 8;
  localparam logic [CRC_GROUP_W-1:0] LAST_GROUP = CRC_GROUP_W'(CRC_GENERATE_CYCLES - 1);

  logic                   busy_q;
  logic [CRC_GROUP_W-1:0] group_q;
  logic                   target_q;
  logic [      BANKS-1:0] bank_write;
  logic                   shadow_bank;

  assign shadow_bank = !ctrl_bank_active;

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      group_q  <= '0;
      target_q <= 1'b0;
    end else if (ctrl_crc_generate_start) begin
      busy_q   <= 1'b1;
      group_q  <= '0;
      target_q <= shadow_bank;
    end else if (busy_q) begin
      busy_q  <= group_q != LAST_GROUP;
      group_q <= group_q + 1'b1;
    end
  end

  assign crc_ctrl_generate_done = !busy_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_write
    assign bank_write[bank] = busy_q && (target_q == (bank != 0));
  end

  // The store is a shift chain of byte groups. Group e (distances 8e to 8e + 7) is made in
  // cycle e and enters at the bottom, so after the last cycle it sits at byte 71 - e, where
  // the lane's alignment puts the image byte e bytes before the end. Reflect input and
  // reflect output are applied here, so the lane needs neither.
  for (genvar width = 0; width < CRC_WIDTHS; width++) begin : g_width
    localparam int unsigned W = CRC_WIDTH_BITS[width];
    localparam int unsigned SEED_BYTES = (W + 7) / 8;

    // register bits above the width and reserved bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    crc_reg_t                           shadow_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     [           W-1:0]        polynomial_q;
    logic     [           W-1:0]        initial_q;
    logic     [           W-1:0]        final_xor_q;
    logic                               reflect_in_q;
    logic                               reflect_out_q;
    logic     [           W-1:0]        column_q;
    logic     [         STEPS:0][W-1:0] chain;
    logic     [           W-1:0][  7:0] group_bits;
    logic     [SEED_BYTES*8-1:0]        seed;
    logic     [   CRC_TAILS-1:0][W-1:0] tail;

    assign shadow_reg = crc_reg_t'(ctrl_crc_regs[shadow_bank][width]);

    // registers latched at the start pulse
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        polynomial_q  <= '0;
        initial_q     <= '0;
        final_xor_q   <= '0;
        reflect_in_q  <= 1'b0;
        reflect_out_q <= 1'b0;
      end else if (ctrl_crc_generate_start) begin
        polynomial_q  <= shadow_reg.polynomial[W-1:0];
        initial_q     <= shadow_reg.initial_value[W-1:0];
        final_xor_q   <= shadow_reg.final_xor[W-1:0];
        reflect_in_q  <= shadow_reg.reflect_in;
        reflect_out_q <= shadow_reg.reflect_out;
      end
    end

    // eight register steps per cycle, column of distance d + 1 from distance d
    assign chain[0] = column_q;
    for (genvar step = 0; step < STEPS; step++) begin : g_step
      assign chain[step+1] = {chain[step][W-2:0], 1'b0} ^ (chain[step][W-1] ? polynomial_q : '0);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        column_q <= '0;
      end else if (ctrl_crc_generate_start) begin
        column_q <= shadow_reg.polynomial[W-1:0];
      end else if (busy_q) begin
        column_q <= chain[STEPS];
      end
    end

    // group for the byte at this distance, row per output bit
    always_comb begin
      for (int unsigned row = 0; row < W; row++) begin
        for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
          group_bits[row][bit_index] =
              chain[reflect_in_q ? 7 - bit_index : bit_index][reflect_out_q ? W - 1 - row : row];
        end
      end
    end

    // initial value over the first image bytes, in processing order
    always_comb begin
      seed = '0;
      for (int unsigned byte_index = 0; byte_index < SEED_BYTES; byte_index++) begin
        for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
          int unsigned position;
          position = 8 * byte_index + (reflect_in_q ? bit_index : 7 - bit_index);
          if (position < W) begin
            seed[8*byte_index+bit_index] = initial_q[W-1-position];
          end
        end
      end
    end

    // part of the initial value still in the register after a short image, plus final xor
    for (genvar length = 0; length < CRC_TAILS; length++) begin : g_tail
      logic [W-1:0] remainder;
      logic [W-1:0] reflected;
      localparam int unsigned SHIFT_BITS = 8 * unsigned'(length);
      if (SHIFT_BITS < W) begin : g_shift
        assign remainder = initial_q << SHIFT_BITS;
      end else begin : g_empty
        assign remainder = '0;
      end
      assign reflected = {<<{remainder}};
      assign tail[length] = final_xor_q ^ (reflect_out_q ? reflected : remainder);
    end

    // store
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic [           W-1:0][CRC_IMAGE_W-1:0] columns_q;
      logic [   CRC_TAILS-1:0][          W-1:0] tail_q;
      logic [SEED_BYTES*8-1:0]                  seed_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int unsigned row = 0; row < W; row++) begin
            columns_q[row] <= '0;
          end
          tail_q <= '0;
          seed_q <= '0;
        end else if (bank_write[bank]) begin
          for (int unsigned row = 0; row < W; row++) begin
            columns_q[row] <= {columns_q[row][CRC_IMAGE_W-9:0], group_bits[row]};
          end
          tail_q <= tail;
          seed_q <= seed;
        end
      end

      for (genvar row = 0; row < W; row++) begin : g_row
        assign constgen_lane_constants[bank].columns[CRC_ROW_BASE[width]+row] = columns_q[row];
        for (genvar length = 0; length < CRC_TAILS; length++) begin : g_tail_out
          assign constgen_lane_constants[bank].tail[length][CRC_ROW_BASE[width]+row] =
              tail_q[length][row];
        end
      end

      if (W < CRC_MAX_W) begin : g_pad
        assign constgen_lane_constants[bank].seed[width] = {
          (CRC_SEED_W - SEED_BYTES * 8)'(0), seed_q
        };
      end else begin : g_full
        assign constgen_lane_constants[bank].seed[width] = seed_q;
      end
    end
  end

endmodule
