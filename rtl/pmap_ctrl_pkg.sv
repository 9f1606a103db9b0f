package pmap_ctrl_pkg;

  import pmap_pkg::*;

  localparam int unsigned REG_INDEX_W = 8;
  localparam int unsigned WORD_BYTES = AXIL_DATA_W / 8;
  localparam int unsigned WORD_SHIFT = $clog2(WORD_BYTES);

  // what a register address selects
  typedef enum logic [4:0] {
    GROUP_NONE           = 5'd0,
    GROUP_ID             = 5'd1,
    GROUP_VERSION        = 5'd2,
    GROUP_CTRL           = 5'd3,
    GROUP_STATUS         = 5'd4,
    GROUP_COMMIT         = 5'd5,
    GROUP_IRQ_STATUS     = 5'd6,
    GROUP_IRQ_ENABLE     = 5'd7,
    GROUP_EPOCH          = 5'd8,
    GROUP_SWEEP          = 5'd9,
    GROUP_CTX_CMD        = 5'd10,
    GROUP_CTX_ID         = 5'd11,
    GROUP_CTX_STATUS     = 5'd12,
    GROUP_CTX_KEY        = 5'd13,
    GROUP_CTX_STATE      = 5'd14,
    GROUP_PORT_COUNTER   = 5'd15,
    GROUP_GLOBAL_COUNTER = 5'd16,
    GROUP_CRC            = 5'd17,
    GROUP_CARRIER        = 5'd18,
    GROUP_PARSER         = 5'd19,
    GROUP_CLASS          = 5'd20,
    GROUP_PROFILE        = 5'd21,
    GROUP_FORMAT         = 5'd22,
    GROUP_CTX_RESULT     = 5'd23
  } reg_group_e;

  typedef struct packed {
    reg_group_e             group;
    logic [REG_INDEX_W-1:0] index;
  } reg_decode_t;

  // banked tables, in the order of the table select vector
  localparam int unsigned TABLE_CRC = 0;
  localparam int unsigned TABLE_CARRIER = 1;
  localparam int unsigned TABLE_PARSER = 2;
  localparam int unsigned TABLE_CLASS = 3;
  localparam int unsigned TABLE_PROFILE = 4;
  localparam int unsigned TABLE_FORMAT = 5;
  localparam int unsigned TABLES = 6;

  typedef logic [TABLES-1:0] table_select_t;

  // commit sequence
  typedef enum logic [1:0] {
    COMMIT_IDLE  = 2'd0,
    COMMIT_START = 2'd1,
    COMMIT_WAIT  = 2'd2,
    COMMIT_DRAIN = 2'd3
  } commit_state_e;

  // context operation
  typedef enum logic [2:0] {
    CTX_IDLE      = 3'd0,
    CTX_WAIT_INIT = 3'd1,
    CTX_ISSUE     = 3'd2,
    CTX_READOUT   = 3'd3,
    CTX_DECIDE    = 3'd4
  } ctx_state_e;

  localparam int unsigned COMMIT_START_BIT = 0;
  localparam int unsigned CTX_STATUS_BUSY_BIT = 0;
  localparam int unsigned CTX_STATUS_DONE_BIT = 1;
  localparam int unsigned CTX_STATUS_ERROR_BIT = 2;
  localparam int unsigned CTX_RESULT_PLACED_BIT = 0;
  localparam int unsigned CTX_RESULT_PRESENT_BIT = 1;
  localparam int unsigned CTX_RESULT_ID_LSB = 16;
  localparam int unsigned CTX_CMD_OP_W = 2;
  localparam logic [CTX_CMD_OP_W-1:0] CTX_OP_INSERT = 2'd1;
  localparam logic [CTX_CMD_OP_W-1:0] CTX_OP_DELETE = 2'd2;
  localparam logic [CTX_CMD_OP_W-1:0] CTX_OP_READOUT = 2'd3;
  localparam int unsigned CRC_POLY_WORD = 0;
  localparam int unsigned CRC_INIT_WORD = 1;
  localparam int unsigned CRC_XOR_OUT_WORD = 2;
  localparam int unsigned CRC_CONFIG_WORD = 3;
  localparam int unsigned CRC_REFLECT_IN_BIT = 0;
  localparam int unsigned CRC_REFLECT_OUT_BIT = 1;

  // enumerated counters actually held
  localparam int unsigned PORT_COUNTERS_USED = int'(CNT_PASS_EXTENSION) + 1;
  localparam int unsigned GLOBAL_COUNTERS_USED = int'(GCNT_MODE_CHANGES) + 1;
  localparam int unsigned PORT_COUNTER_INDEX_W = $clog2(PORT_COUNTERS);
  localparam int unsigned GLOBAL_COUNTER_INDEX_W = $clog2(GLOBAL_COUNTERS);
  localparam int unsigned COUNTER_INDEX_W = PORT_COUNTER_INDEX_W + PORT_W;

  // a strided table of entries of whole words, base aligned to its size
  function automatic logic in_table(input logic [AXIL_ADDR_W-1:0] address,
                                    input logic [AXIL_ADDR_W-1:0] base, input int unsigned entries,
                                    input int unsigned stride_shift, input int unsigned words);
    int unsigned offset;
    int unsigned word;
    offset = 32'(address) - 32'(base);
    word   = (offset & ((32'd1 << stride_shift) - 1)) >> WORD_SHIFT;
    return (address >= base) && ((offset >> stride_shift) < entries) && (word < words);
  endfunction

  function automatic logic [REG_INDEX_W-1:0] table_index(
      input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_ADDR_W-1:0] base,
      input int unsigned stride_shift, input int unsigned words);
    int unsigned offset;
    int unsigned entry;
    int unsigned word;
    offset = 32'(address) - 32'(base);
    entry  = offset >> stride_shift;
    word   = (offset & ((32'd1 << stride_shift) - 1)) >> WORD_SHIFT;
    return REG_INDEX_W'((entry << $clog2(words)) | word);
  endfunction

  function automatic reg_decode_t reg_decode(input logic [AXIL_ADDR_W-1:0] address);
    reg_decode_t decode;
    decode.group = GROUP_NONE;
    decode.index = '0;

    // single registers
    case (address)
      REG_ID:         decode.group = GROUP_ID;
      REG_VERSION:    decode.group = GROUP_VERSION;
      REG_CTRL:       decode.group = GROUP_CTRL;
      REG_STATUS:     decode.group = GROUP_STATUS;
      REG_COMMIT:     decode.group = GROUP_COMMIT;
      REG_IRQ_STATUS: decode.group = GROUP_IRQ_STATUS;
      REG_IRQ_ENABLE: decode.group = GROUP_IRQ_ENABLE;
      REG_EPOCH:      decode.group = GROUP_EPOCH;
      REG_SWEEP:      decode.group = GROUP_SWEEP;
      REG_CTX_CMD:    decode.group = GROUP_CTX_CMD;
      REG_CTX_ID:     decode.group = GROUP_CTX_ID;
      REG_CTX_STATUS: decode.group = GROUP_CTX_STATUS;
      REG_CTX_RESULT: decode.group = GROUP_CTX_RESULT;
      default:        decode.group = GROUP_NONE;
    endcase

    // word arrays
    if (in_table(address, REG_CTX_KEY_BASE, CTX_KEY_WORDS, WORD_SHIFT, 1)) begin
      decode.group = GROUP_CTX_KEY;
      decode.index = table_index(address, REG_CTX_KEY_BASE, WORD_SHIFT, 1);
    end
    if (in_table(address, REG_CTX_STATE_BASE, CTX_STATE_WORDS, WORD_SHIFT, 1)) begin
      decode.group = GROUP_CTX_STATE;
      decode.index = table_index(address, REG_CTX_STATE_BASE, WORD_SHIFT, 1);
    end
    if (in_table(
            address, REG_PORT_COUNTER_BASE, PORTS, $clog2(PORT_COUNTER_STRIDE), PORT_COUNTERS
        )) begin
      decode.group = GROUP_PORT_COUNTER;
      decode.index =
          table_index(address, REG_PORT_COUNTER_BASE, $clog2(PORT_COUNTER_STRIDE), PORT_COUNTERS);
    end
    if (in_table(address, REG_GLOBAL_COUNTER_BASE, GLOBAL_COUNTERS, WORD_SHIFT, 1)) begin
      decode.group = GROUP_GLOBAL_COUNTER;
      decode.index = table_index(address, REG_GLOBAL_COUNTER_BASE, WORD_SHIFT, 1);
    end
    if (in_table(address, REG_CRC_BASE, CRC_WIDTHS, $clog2(CRC_STRIDE), CRC_REG_WORDS)) begin
      decode.group = GROUP_CRC;
      decode.index = table_index(address, REG_CRC_BASE, $clog2(CRC_STRIDE), CRC_REG_WORDS);
    end
    if (in_table(address, REG_CARRIER_BASE, CARRIERS, WORD_SHIFT, 1)) begin
      decode.group = GROUP_CARRIER;
      decode.index = table_index(address, REG_CARRIER_BASE, WORD_SHIFT, 1);
    end
    if (in_table(
            address, REG_PARSER_BASE, PARSER_ENTRIES, $clog2(PARSER_STRIDE), PARSER_ENTRY_WORDS
        )) begin
      decode.group = GROUP_PARSER;
      decode.index =
          table_index(address, REG_PARSER_BASE, $clog2(PARSER_STRIDE), PARSER_ENTRY_WORDS);
    end
    if (in_table(
            address, REG_CLASS_BASE, CLASS_ENTRIES, $clog2(CLASS_STRIDE), CLASS_ENTRY_WORDS
        )) begin
      decode.group = GROUP_CLASS;
      decode.index = table_index(address, REG_CLASS_BASE, $clog2(CLASS_STRIDE), CLASS_ENTRY_WORDS);
    end
    if (in_table(address, REG_PROFILE_BASE, PROFILES, $clog2(PROFILE_STRIDE), PROFILE_WORDS)) begin
      decode.group = GROUP_PROFILE;
      decode.index = table_index(address, REG_PROFILE_BASE, $clog2(PROFILE_STRIDE), PROFILE_WORDS);
    end
    if (in_table(address, REG_FORMAT_BASE, FORMATS, $clog2(FORMAT_STRIDE), FORMAT_WORDS)) begin
      decode.group = GROUP_FORMAT;
      decode.index = table_index(address, REG_FORMAT_BASE, $clog2(FORMAT_STRIDE), FORMAT_WORDS);
    end

    // only whole aligned words are mapped
    if (address[WORD_SHIFT-1:0] != '0) begin
      decode.group = GROUP_NONE;
      decode.index = '0;
    end
    return decode;
  endfunction

endpackage
