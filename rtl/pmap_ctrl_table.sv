module pmap_ctrl_table
  import pmap_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned ENTRY_WORDS = 4,
    parameter type entry_t = logic [ENTRY_WORDS*AXIL_DATA_W-1:0],
    parameter logic [ENTRY_WORDS-1:0][AXIL_DATA_W-1:0] WORD_MASK = '1,
    localparam int unsigned WORDS = ENTRIES * ENTRY_WORDS,
    localparam int unsigned WORD_INDEX_W = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned BYTES = AXIL_DATA_W / 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   ctrl_table_wr_en,
    input  logic                                   ctrl_table_wr_bank,
    input  logic   [WORD_INDEX_W-1:0]              ctrl_table_wr_index,
    input  logic   [       BYTES-1:0]              ctrl_table_wr_strb,
    input  logic   [ AXIL_DATA_W-1:0]              ctrl_table_wr_data,
    input  logic                                   ctrl_table_copy_en,
    input  logic                                   ctrl_table_copy_source,
    input  logic                                   ctrl_table_rd_en,
    input  logic                                   ctrl_table_rd_bank,
    input  logic   [WORD_INDEX_W-1:0]              ctrl_table_rd_index,
    output logic   [ AXIL_DATA_W-1:0]              table_ctrl_rd_data,
    output entry_t [             1:0][ENTRIES-1:0] table_ctrl_entries
);

  typedef entry_t [1:0][ENTRIES-1:0] banks_t;

  logic [1:0][WORDS-1:0][AXIL_DATA_W-1:0] words_q;
  logic [1:0][WORDS-1:0][BYTES-1:0] byte_en;
  logic [1:0][WORDS-1:0][AXIL_DATA_W-1:0] word_d;

  // byte enables and next words of both banks
  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned word = 0; word < WORDS; word++) begin
        if (ctrl_table_copy_en && (bank[0] != ctrl_table_copy_source)) begin
          byte_en[bank][word] = '1;
          word_d[bank][word]  = words_q[!bank[0]][word] & WORD_MASK[word%ENTRY_WORDS];
        end else begin
          byte_en[bank][word] = (ctrl_table_wr_en && (bank[0] == ctrl_table_wr_bank) &&
                                 (ctrl_table_wr_index == WORD_INDEX_W'(word))) ?
                                 ctrl_table_wr_strb : '0;
          word_d[bank][word] = ctrl_table_wr_data & WORD_MASK[word%ENTRY_WORDS];
        end
      end
    end
  end

  // storage, reserved bits never written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          words_q[bank][word] <= '0;
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          for (int unsigned lane = 0; lane < BYTES; lane++) begin
            if (byte_en[bank][word][lane]) begin
              words_q[bank][word][8*lane+:8] <= word_d[bank][word][8*lane+:8];
            end
          end
        end
      end
    end
  end

  assign table_ctrl_entries = banks_t'(words_q);

  // registered read of one word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ctrl_rd_data <= '0;
    end else if (ctrl_table_rd_en) begin
      table_ctrl_rd_data <= words_q[ctrl_table_rd_bank][ctrl_table_rd_index];
    end
  end

endmodule
