module pmap_ctrl_tables
  import pmap_pkg::*;
  import pmap_ctrl_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  table_select_t                                        core_tables_wr_select,
    input  logic                                                 core_tables_wr_bank,
    input  logic           [REG_INDEX_W-1:0]                     core_tables_wr_index,
    input  logic           [ WORD_BYTES-1:0]                     core_tables_wr_strb,
    input  logic           [AXIL_DATA_W-1:0]                     core_tables_wr_data,
    input  logic                                                 core_tables_copy_en,
    input  logic                                                 core_tables_copy_source,
    input  logic                                                 core_tables_rd_en,
    input  table_select_t                                        core_tables_rd_select,
    input  logic                                                 core_tables_rd_bank,
    input  logic           [REG_INDEX_W-1:0]                     core_tables_rd_index,
    output logic           [AXIL_DATA_W-1:0]                     tables_core_rd_data,
    output carrier_entry_t [            1:0][      CARRIERS-1:0] ctrl_carrier_table,
    output parser_entry_t  [            1:0][PARSER_ENTRIES-1:0] ctrl_parser_table,
    output class_entry_t   [            1:0][ CLASS_ENTRIES-1:0] ctrl_class_table,
    output profile_raw_t   [            1:0][      PROFILES-1:0] ctrl_profile_table,
    output format_raw_t    [            1:0][       FORMATS-1:0] ctrl_format_table,
    output crc_reg_raw_t   [            1:0][    CRC_WIDTHS-1:0] ctrl_crc_regs
);

  // stored bits of each word; reserved fields are not held and read as zero
  typedef logic [CRC_REG_WORDS-1:0][AXIL_DATA_W-1:0] crc_words_t;
  typedef logic [0:0][AXIL_DATA_W-1:0] carrier_words_t;
  typedef logic [PARSER_ENTRY_WORDS-1:0][AXIL_DATA_W-1:0] parser_words_t;
  typedef logic [CLASS_ENTRY_WORDS-1:0][AXIL_DATA_W-1:0] class_words_t;
  typedef logic [PROFILE_WORDS-1:0][AXIL_DATA_W-1:0] profile_words_t;
  typedef logic [FORMAT_WORDS-1:0][AXIL_DATA_W-1:0] format_words_t;

  function automatic crc_words_t crc_mask();
    crc_words_t mask;
    mask = '0;
    mask[CRC_POLY_WORD] = '1;
    mask[CRC_INIT_WORD] = '1;
    mask[CRC_XOR_OUT_WORD] = '1;
    mask[CRC_CONFIG_WORD][CRC_REFLECT_IN_BIT] = 1'b1;
    mask[CRC_CONFIG_WORD][CRC_REFLECT_OUT_BIT] = 1'b1;
    return mask;
  endfunction

  function automatic carrier_entry_t carrier_mask();
    carrier_entry_t mask;
    mask = '1;
    mask.reserved = '0;
    return mask;
  endfunction

  function automatic parser_entry_t parser_mask();
    parser_entry_t mask;
    mask = '1;
    mask.key_pad = '0;
    mask.mask_pad = '0;
    mask.action.reserved = '0;
    return mask;
  endfunction

  function automatic class_entry_t class_mask();
    class_entry_t  mask;
    class_result_t result;
    result = '1;
    result.reserved = '0;
    mask = '0;
    mask.key[CLASS_KEY_W-1:0] = '1;
    mask.mask[CLASS_KEY_W-1:0] = '1;
    mask.result = result;
    return mask;
  endfunction

  localparam crc_words_t CRC_MASK = crc_mask();
  localparam carrier_words_t CARRIER_MASK = carrier_words_t'(carrier_mask());
  localparam parser_words_t PARSER_MASK = parser_words_t'(parser_mask());
  localparam class_words_t CLASS_MASK = class_words_t'(class_mask());
  localparam profile_words_t PROFILE_MASK = '1;
  localparam format_words_t FORMAT_MASK = '1;

  logic [TABLES-1:0][AXIL_DATA_W-1:0] table_rd_data;
  table_select_t rd_select_q;

  // crc registers
  pmap_ctrl_table #(
      .ENTRIES    (CRC_WIDTHS),
      .ENTRY_WORDS(CRC_REG_WORDS),
      .entry_t    (crc_reg_raw_t),
      .WORD_MASK  (CRC_MASK)
  ) u_crc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_table_wr_en      (core_tables_wr_select[TABLE_CRC]),
      .ctrl_table_wr_bank    (core_tables_wr_bank),
      .ctrl_table_wr_index   (core_tables_wr_index[$clog2(CRC_WIDTHS*CRC_REG_WORDS)-1:0]),
      .ctrl_table_wr_strb    (core_tables_wr_strb),
      .ctrl_table_wr_data    (core_tables_wr_data),
      .ctrl_table_copy_en    (core_tables_copy_en),
      .ctrl_table_copy_source(core_tables_copy_source),
      .ctrl_table_rd_en      (core_tables_rd_en && core_tables_rd_select[TABLE_CRC]),
      .ctrl_table_rd_bank    (core_tables_rd_bank),
      .ctrl_table_rd_index   (core_tables_rd_index[$clog2(CRC_WIDTHS*CRC_REG_WORDS)-1:0]),
      .table_ctrl_rd_data    (table_rd_data[TABLE_CRC]),
      .table_ctrl_entries    (ctrl_crc_regs)
  );

  // carrier table
  pmap_ctrl_table #(
      .ENTRIES    (CARRIERS),
      .ENTRY_WORDS(1),
      .entry_t    (carrier_entry_t),
      .WORD_MASK  (CARRIER_MASK)
  ) u_carrier (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_table_wr_en      (core_tables_wr_select[TABLE_CARRIER]),
      .ctrl_table_wr_bank    (core_tables_wr_bank),
      .ctrl_table_wr_index   (core_tables_wr_index[$clog2(CARRIERS)-1:0]),
      .ctrl_table_wr_strb    (core_tables_wr_strb),
      .ctrl_table_wr_data    (core_tables_wr_data),
      .ctrl_table_copy_en    (core_tables_copy_en),
      .ctrl_table_copy_source(core_tables_copy_source),
      .ctrl_table_rd_en      (core_tables_rd_en && core_tables_rd_select[TABLE_CARRIER]),
      .ctrl_table_rd_bank    (core_tables_rd_bank),
      .ctrl_table_rd_index   (core_tables_rd_index[$clog2(CARRIERS)-1:0]),
      .table_ctrl_rd_data    (table_rd_data[TABLE_CARRIER]),
      .table_ctrl_entries    (ctrl_carrier_table)
  );

  // parser tcam
  pmap_ctrl_table #(
      .ENTRIES    (PARSER_ENTRIES),
      .ENTRY_WORDS(PARSER_ENTRY_WORDS),
      .entry_t    (parser_entry_t),
      .WORD_MASK  (PARSER_MASK)
  ) u_parser (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_table_wr_en      (core_tables_wr_select[TABLE_PARSER]),
      .ctrl_table_wr_bank    (core_tables_wr_bank),
      .ctrl_table_wr_index   (core_tables_wr_index[$clog2(PARSER_ENTRIES*PARSER_ENTRY_WORDS)-1:0]),
      .ctrl_table_wr_strb    (core_tables_wr_strb),
      .ctrl_table_wr_data    (core_tables_wr_data),
      .ctrl_table_copy_en    (core_tables_copy_en),
      .ctrl_table_copy_source(core_tables_copy_source),
      .ctrl_table_rd_en      (core_tables_rd_en && core_tables_rd_select[TABLE_PARSER]),
      .ctrl_table_rd_bank    (core_tables_rd_bank),
      .ctrl_table_rd_index   (core_tables_rd_index[$clog2(PARSER_ENTRIES*PARSER_ENTRY_WORDS)-1:0]),
      .table_ctrl_rd_data    (table_rd_data[TABLE_PARSER]),
      .table_ctrl_entries    (ctrl_parser_table)
  );

  // classifier tcam
  pmap_ctrl_table #(
      .ENTRIES    (CLASS_ENTRIES),
      .ENTRY_WORDS(CLASS_ENTRY_WORDS),
      .entry_t    (class_entry_t),
      .WORD_MASK  (CLASS_MASK)
  ) u_class (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_table_wr_en      (core_tables_wr_select[TABLE_CLASS]),
      .ctrl_table_wr_bank    (core_tables_wr_bank),
      .ctrl_table_wr_index   (core_tables_wr_index[$clog2(CLASS_ENTRIES*CLASS_ENTRY_WORDS)-1:0]),
      .ctrl_table_wr_strb    (core_tables_wr_strb),
      .ctrl_table_wr_data    (core_tables_wr_data),
      .ctrl_table_copy_en    (core_tables_copy_en),
      .ctrl_table_copy_source(core_tables_copy_source),
      .ctrl_table_rd_en      (core_tables_rd_en && core_tables_rd_select[TABLE_CLASS]),
      .ctrl_table_rd_bank    (core_tables_rd_bank),
      .ctrl_table_rd_index   (core_tables_rd_index[$clog2(CLASS_ENTRIES*CLASS_ENTRY_WORDS)-1:0]),
      .table_ctrl_rd_data    (table_rd_data[TABLE_CLASS]),
      .table_ctrl_entries    (ctrl_class_table)
  );

  // profile table
  pmap_ctrl_table #(
      .ENTRIES    (PROFILES),
      .ENTRY_WORDS(PROFILE_WORDS),
      .entry_t    (profile_raw_t),
      .WORD_MASK  (PROFILE_MASK)
  ) u_profile (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_table_wr_en      (core_tables_wr_select[TABLE_PROFILE]),
      .ctrl_table_wr_bank    (core_tables_wr_bank),
      .ctrl_table_wr_index   (core_tables_wr_index[$clog2(PROFILES*PROFILE_WORDS)-1:0]),
      .ctrl_table_wr_strb    (core_tables_wr_strb),
      .ctrl_table_wr_data    (core_tables_wr_data),
      .ctrl_table_copy_en    (core_tables_copy_en),
      .ctrl_table_copy_source(core_tables_copy_source),
      .ctrl_table_rd_en      (core_tables_rd_en && core_tables_rd_select[TABLE_PROFILE]),
      .ctrl_table_rd_bank    (core_tables_rd_bank),
      .ctrl_table_rd_index   (core_tables_rd_index[$clog2(PROFILES*PROFILE_WORDS)-1:0]),
      .table_ctrl_rd_data    (table_rd_data[TABLE_PROFILE]),
      .table_ctrl_entries    (ctrl_profile_table)
  );

  // format table
  pmap_ctrl_table #(
      .ENTRIES    (FORMATS),
      .ENTRY_WORDS(FORMAT_WORDS),
      .entry_t    (format_raw_t),
      .WORD_MASK  (FORMAT_MASK)
  ) u_format (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_table_wr_en      (core_tables_wr_select[TABLE_FORMAT]),
      .ctrl_table_wr_bank    (core_tables_wr_bank),
      .ctrl_table_wr_index   (core_tables_wr_index[$clog2(FORMATS*FORMAT_WORDS)-1:0]),
      .ctrl_table_wr_strb    (core_tables_wr_strb),
      .ctrl_table_wr_data    (core_tables_wr_data),
      .ctrl_table_copy_en    (core_tables_copy_en),
      .ctrl_table_copy_source(core_tables_copy_source),
      .ctrl_table_rd_en      (core_tables_rd_en && core_tables_rd_select[TABLE_FORMAT]),
      .ctrl_table_rd_bank    (core_tables_rd_bank),
      .ctrl_table_rd_index   (core_tables_rd_index[$clog2(FORMATS*FORMAT_WORDS)-1:0]),
      .table_ctrl_rd_data    (table_rd_data[TABLE_FORMAT]),
      .table_ctrl_entries    (ctrl_format_table)
  );

  // read word select, a cycle after the table reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_select_q <= '0;
    end else if (core_tables_rd_en) begin
      rd_select_q <= core_tables_rd_select;
    end
  end

  always_comb begin
    tables_core_rd_data = '0;
    for (int table_id = 0; table_id < int'(TABLES); table_id++) begin
      if (rd_select_q[table_id]) begin
        tables_core_rd_data = tables_core_rd_data | table_rd_data[table_id];
      end
    end
  end

endmodule
