module pmap_compress_reciprocal
  import pmap_pkg::*;
  import pmap_compress_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  profile_raw_t     [1:0][PROFILES-1:0] ctrl_profile_table,
    input  logic                                 ctrl_bank_active,
    input  logic                                 ctrl_crc_generate_start,
    output comp_reciprocal_t [1:0][PROFILES-1:0] reciprocal_prepare_table,
    output logic                                 reciprocal_busy
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned QUOTIENT_W = RECIPROCAL_W + 1;
  localparam logic [DIVIDE_STEP_W-1:0] LAST_STEP = DIVIDE_STEP_W'(DIVIDE_STEPS - 1);

  // Runs on every clock, like the CRC constant generator it starts with, and ends
  // 33 cycles after the start pulse, well before the generator lets the bank flip.
  logic                     busy_q;
  logic [DIVIDE_STEP_W-1:0] step_q;
  logic                     target_q;
  logic                     numerator_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      step_q   <= '0;
      target_q <= 1'b0;
    end else if (ctrl_crc_generate_start) begin
      busy_q   <= 1'b1;
      step_q   <= '0;
      target_q <= !ctrl_bank_active;
    end else if (busy_q) begin
      busy_q <= step_q != LAST_STEP;
      step_q <= step_q + 1'b1;
    end
  end

  assign reciprocal_busy = busy_q;

  // the numerator 2^32 has its one bit in the first step only
  assign numerator_bit   = step_q == '0;

  for (genvar profile = 0; profile < PROFILES; profile++) begin : g_profile
    logic [  STRIDE_W-1:0] shadow_stride;
    logic [  STRIDE_W-1:0] divisor_q;
    logic [  STRIDE_W-1:0] remainder_q;
    logic [    STRIDE_W:0] partial;
    logic [    STRIDE_W:0] difference;
    logic                  quotient_bit;
    logic [QUOTIENT_W-1:0] quotient_q    [BANKS];

    assign shadow_stride = profile_stride(ctrl_profile_table[!ctrl_bank_active][profile]);

    // restoring division, one quotient bit per cycle
    assign partial = {remainder_q, numerator_bit};
    assign difference = partial - {1'b0, divisor_q};
    assign quotient_bit = !difference[STRIDE_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        divisor_q   <= STRIDE_W'(1);
        remainder_q <= '0;
      end else if (ctrl_crc_generate_start) begin
        divisor_q   <= (shadow_stride == '0) ? STRIDE_W'(1) : shadow_stride;
        remainder_q <= '0;
      end else if (busy_q) begin
        remainder_q <= quotient_bit ? difference[STRIDE_W-1:0] : partial[STRIDE_W-1:0];
      end
    end

    // the quotient shifts into the target bank's own entry; stride 0 and 1 leave 2^32
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quotient_q[bank] <= QUOTIENT_W'(1) << RECIPROCAL_W;
        end else if (busy_q && (target_q == (bank != 0))) begin
          quotient_q[bank] <= {quotient_q[bank][QUOTIENT_W-2:0], quotient_bit};
        end
      end

      assign reciprocal_prepare_table[bank][profile].unit = quotient_q[bank][RECIPROCAL_W];
      assign reciprocal_prepare_table[bank][profile].multiplier =
          quotient_q[bank][RECIPROCAL_W-1:0];
    end
  end

endmodule
