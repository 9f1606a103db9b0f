module pmap_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned COPIES = 1,
    parameter int unsigned DATA_COPIES = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                               clk,
    input  logic                               stage_en,
    // every copy carries the same value; copies past the first drive only macro groups
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     COPIES-1:0]             rd_en,
    input  logic [     COPIES-1:0][ADDR_W-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [      WIDTH-1:0]             rd_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     COPIES-1:0]             wr_en,
    input  logic [     COPIES-1:0][ADDR_W-1:0] wr_addr,
    input  logic [DATA_COPIES-1:0][ WIDTH-1:0] wr_data
    /* verilator lint_on UNUSEDSIGNAL */
);

`ifdef PMAP_ASAP7_MACROS
  // arrays up to this size stay in flops in every build
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;

  typedef logic [1:0] macro_kind_t;

  localparam macro_kind_t MACRO_128X64 = 2'd0;
  localparam macro_kind_t MACRO_64X64 = 2'd1;
  localparam macro_kind_t MACRO_32X46 = 2'd2;

  function automatic int unsigned macro_depth(input macro_kind_t kind);
    case (kind)
      MACRO_128X64: return 128;
      MACRO_64X64:  return 64;
      MACRO_32X46:  return 32;
      default:      return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(input macro_kind_t kind);
    case (kind)
      MACRO_128X64: return 64;
      MACRO_64X64:  return 64;
      MACRO_32X46:  return 46;
      default:      return 46;
    endcase
  endfunction

  // lef outline plus the 2 um placement halo on every side, in units of 0.01 um
  function automatic longint unsigned macro_footprint(input macro_kind_t kind);
    case (kind)
      MACRO_128X64: return 64'(836 + 400) * 64'(3360 + 400);
      MACRO_64X64:  return 64'(836 + 400) * 64'(2800 + 400);
      MACRO_32X46:  return 64'(608 + 400) * 64'(1680 + 400);
      default:      return 64'(608 + 400) * 64'(1680 + 400);
    endcase
  endfunction

  function automatic longint unsigned tiling_cost(input macro_kind_t kind);
    longint unsigned banks;
    longint unsigned columns;
    banks   = (64'(DEPTH) + 64'(macro_depth(kind)) - 64'd1) / 64'(macro_depth(kind));
    columns = (64'(WIDTH) + 64'(macro_width(kind)) - 64'd1) / 64'(macro_width(kind));
    return banks * columns * macro_footprint(kind);
  endfunction

  function automatic macro_kind_t cheapest_kind();
    macro_kind_t best;
    best = MACRO_128X64;
    if (tiling_cost(MACRO_64X64) < tiling_cost(best)) begin
      best = MACRO_64X64;
    end
    if (tiling_cost(MACRO_32X46) < tiling_cost(best)) begin
      best = MACRO_32X46;
    end
    return best;
  endfunction

  localparam macro_kind_t MACRO_KIND = cheapest_kind();
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO_KIND);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO_KIND);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  // consecutive banks share one address copy and one data copy
  function automatic int unsigned bank_copy(input int unsigned bank);
    return (bank * COPIES) / BANKS;
  endfunction

  function automatic int unsigned bank_data_copy(input int unsigned bank);
    return (bank * DATA_COPIES) / BANKS;
  endfunction

`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (DEPTH < 2 || WIDTH < 1 || COPIES < 1 || DATA_COPIES < 1) begin : g_shape_check
    $error("pmap_ram_1r1w needs DEPTH >= 2, WIDTH >= 1 and at least one copy");
  end

  logic read_valid_s1;

  always_ff @(posedge clk) begin
    if (stage_en) begin
      read_valid_s1 <= rd_en[0];
    end
  end

  if (!USE_MACROS) begin : g_flop

    logic [WIDTH-1:0] memory       [DEPTH];
    logic [WIDTH-1:0] read_data_s1;
    logic             read_issue;

    assign read_issue = rd_en[0] && stage_en;

    always_ff @(posedge clk) begin
      if (wr_en[0]) begin
        memory[wr_addr[0]] <= wr_data[0];
      end
    end

    always_ff @(posedge clk) begin
      if (read_issue) begin
        read_data_s1 <= memory[rd_addr[0]];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_en && read_valid_s1) begin
        rd_data <= read_data_s1;
      end
    end

  end else begin : g_macro
`ifdef PMAP_ASAP7_MACROS

    typedef logic [MACRO_ADDR_W-1:0] macro_addr_t;
    typedef logic [PADDED_W-1:0] padded_word_t;

    // address split, each group of banks from its own address copy
    macro_addr_t [COPIES-1:0] read_row;
    macro_addr_t [COPIES-1:0] write_row;
    logic        [COPIES-1:0] read_issue_copy;
    logic        [ BANKS-1:0] read_bank_onehot;
    logic        [ BANKS-1:0] write_bank_onehot;

    always_comb begin
      for (int unsigned copy = 0; copy < COPIES; copy++) begin
        read_row[copy] = '0;
        write_row[copy] = '0;
        read_row[copy][ROW_W-1:0] = rd_addr[copy][ROW_W-1:0];
        write_row[copy][ROW_W-1:0] = wr_addr[copy][ROW_W-1:0];
        read_issue_copy[copy] = rd_en[copy] && stage_en;
      end
    end

    if (BANKS > 1) begin : g_banked
      localparam int unsigned BANK_W = ADDR_W - MACRO_ADDR_W;

      always_comb begin
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          read_bank_onehot[bank] = rd_addr[bank_copy(bank)][ADDR_W-1:MACRO_ADDR_W] == BANK_W'(bank);
          write_bank_onehot[bank] = wr_addr[bank_copy(bank)][ADDR_W-1:MACRO_ADDR_W] ==
              BANK_W'(bank);
        end
      end
    end else begin : g_single
      assign read_bank_onehot  = 1'b1;
      assign write_bank_onehot = 1'b1;
    end

    // macro array
    // A read and a write of one word on the same edge rely on the register
    // file sampling its array before the write lands, which gives old data.
    padded_word_t [DATA_COPIES-1:0] write_data_padded;
    padded_word_t                   write_mask_padded;
    padded_word_t                   bank_read_data    [BANKS];

    always_comb begin
      for (int unsigned copy = 0; copy < DATA_COPIES; copy++) begin
        write_data_padded[copy] = padded_word_t'(wr_data[copy]);
      end
    end

    assign write_mask_padded = padded_word_t'({WIDTH{1'b1}});

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_read_en;
      logic bank_write_en;

      assign bank_read_en  = read_issue_copy[bank_copy(bank)] && read_bank_onehot[bank];
      assign bank_write_en = wr_en[bank_copy(bank)] && write_bank_onehot[bank];

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_KIND == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_regfile (
              .rclk     (clk),
              .ren_in   (bank_read_en),
              .raddr_in (read_row[bank_copy(bank)]),
              .rdata_out(bank_read_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_write_en),
              .waddr_in (write_row[bank_copy(bank)]),
              .wdata_in (write_data_padded[bank_data_copy(bank)][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (write_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_KIND == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_regfile (
              .rclk     (clk),
              .ren_in   (bank_read_en),
              .raddr_in (read_row[bank_copy(bank)]),
              .rdata_out(bank_read_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_write_en),
              .waddr_in (write_row[bank_copy(bank)]),
              .wdata_in (write_data_padded[bank_data_copy(bank)][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (write_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_regfile (
              .rclk     (clk),
              .ren_in   (bank_read_en),
              .raddr_in (read_row[bank_copy(bank)]),
              .rdata_out(bank_read_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_write_en),
              .waddr_in (write_row[bank_copy(bank)]),
              .wdata_in (write_data_padded[bank_data_copy(bank)][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (write_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // the upper bits of a partly used last column stay open
    /* verilator lint_off UNUSEDSIGNAL */
    padded_word_t bank_select_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // bank select
    // Banks that were not read keep their last output, so the and-or tree
    // needs the registered one-hot select rather than a plain or.

    if (BANKS > 1) begin : g_select
      logic [BANKS-1:0] read_bank_s1;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_read_bank
        always_ff @(posedge clk) begin
          if (read_issue_copy[bank_copy(bank)]) begin
            read_bank_s1[bank] <= read_bank_onehot[bank];
          end
        end
      end

      always_comb begin
        bank_select_data = '0;
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          bank_select_data |= bank_read_data[bank] & {PADDED_W{read_bank_s1[bank]}};
        end
      end
    end else begin : g_no_select
      assign bank_select_data = bank_read_data[0];
    end

    // output register
    always_ff @(posedge clk) begin
      if (stage_en && read_valid_s1) begin
        rd_data <= bank_select_data[WIDTH-1:0];
      end
    end

`endif
  end

endmodule
