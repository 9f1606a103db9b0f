package pmap_crc_pkg;
  import pmap_pkg::*;

  // widths and image
  localparam int unsigned CRC_MAX_W = 32;
  localparam int unsigned CRC_SELECT_W = $clog2(CRC_WIDTHS);
  localparam int unsigned CRC_IMAGE_BYTES = 72;
  localparam int unsigned CRC_IMAGE_W = CRC_IMAGE_BYTES * 8;
  localparam int unsigned CRC_LENGTH_W = $clog2(CRC_IMAGE_BYTES + 1);
  localparam int unsigned CRC_SHIFT_W = $clog2(CRC_IMAGE_BYTES + 1);

  // the initial value is folded into the first bytes of the image
  localparam int unsigned CRC_SEED_BYTES = CRC_MAX_W / 8;
  localparam int unsigned CRC_SEED_W = CRC_SEED_BYTES * 8;

  // lengths 0 to 3 leave part of a 32-bit initial value unshifted; index 4 covers the rest
  localparam int unsigned CRC_TAILS = CRC_SEED_BYTES + 1;
  localparam int unsigned CRC_TAIL_W = $clog2(CRC_TAILS);

  // constant generator, one byte of distances per cycle
  localparam int unsigned CRC_GENERATE_CYCLES = CRC_IMAGE_BYTES;
  localparam int unsigned CRC_GROUP_W = $clog2(CRC_GENERATE_CYCLES);

  // lane
  localparam int unsigned CRC_LANES = 3;
  localparam int unsigned CRC_LANE_STAGES = 3;
  localparam int unsigned CRC_BASE_LANE_STAGES = 2;
  localparam int unsigned CRC_PARTIAL_BITS = 64;
  localparam int unsigned CRC_PARTIALS = CRC_IMAGE_W / CRC_PARTIAL_BITS;

  // column helper; the last twelve bytes of every image sit at fixed distances
  localparam int unsigned CRC_FIELD_W = 16;
  localparam int unsigned CRC_COLUMN_FIELDS = 5;
  localparam int unsigned CRC_COLUMN_REACH_BYTES = 24;
  localparam int unsigned CRC_DISTANCE_W = $clog2(CRC_COLUMN_REACH_BYTES);
  localparam int unsigned CRC_COLUMN_STAGES = 1;
  localparam int unsigned CRC_END_BYTES = 12;

  typedef enum logic [CRC_SELECT_W-1:0] {
    CRC_SELECT_3  = 2'd0,
    CRC_SELECT_7  = 2'd1,
    CRC_SELECT_8  = 2'd2,
    CRC_SELECT_32 = 2'd3
  } crc_select_e;

  localparam int unsigned CRC_WIDTH_BITS[CRC_WIDTHS] = '{3, 7, 8, 32};

  // constant sets, one per bank and width
  localparam int unsigned CRC_BANKS = 2;
  localparam int unsigned CRC_SETS = CRC_BANKS * CRC_WIDTHS;

  // the store keeps only the rows a width has, CRC-3 first
  localparam int unsigned CRC_ROW_BASE[CRC_WIDTHS] = '{
      0,
      CRC_WIDTH_BITS[0],
      CRC_WIDTH_BITS[0] + CRC_WIDTH_BITS[1],
      CRC_WIDTH_BITS[0] + CRC_WIDTH_BITS[1] + CRC_WIDTH_BITS[2]
  };
  localparam int unsigned CRC_STORED_ROWS =
      CRC_ROW_BASE[CRC_WIDTHS-1] + CRC_WIDTH_BITS[CRC_WIDTHS-1];

  typedef logic [CRC_MAX_W-1:0] crc_value_t;

  // register words 0 to 3 of one width, as software writes them
  typedef struct packed {
    logic [29:0] reserved;
    logic        reflect_out;
    logic        reflect_in;
    logic [31:0] final_xor;
    logic [31:0] initial_value;
    logic [31:0] polynomial;
  } crc_reg_t;

  // lane request and result
  typedef struct packed {
    logic                    valid;
    logic                    bank;
    crc_select_e             select;
    logic [CRC_LENGTH_W-1:0] length;
    logic [CRC_IMAGE_W-1:0]  image;
  } crc_request_t;

  typedef struct packed {
    logic       valid;
    crc_value_t value;
  } crc_result_t;

  // column helper request and result
  typedef logic [CRC_DISTANCE_W-1:0] crc_distance_t;

  typedef struct packed {
    logic                                  valid;
    logic                                  bank;
    crc_select_e                           select;
    crc_distance_t [CRC_COLUMN_FIELDS-1:0] distance;
  } crc_columns_request_t;

  typedef crc_value_t [CRC_FIELD_W-1:0] crc_field_columns_t;
  typedef crc_value_t [7:0] crc_byte_columns_t;

  typedef struct packed {
    logic                                       valid;
    crc_field_columns_t [CRC_COLUMN_FIELDS-1:0] columns;
    crc_byte_columns_t [CRC_END_BYTES-1:0]      end_columns;
  } crc_columns_result_t;

  // constant store of one bank; a column row holds one CRC bit over the aligned image
  typedef logic [CRC_IMAGE_W-1:0] crc_column_row_t;

  typedef struct packed {
    crc_column_row_t [CRC_STORED_ROWS-1:0]     columns;
    logic [CRC_TAILS-1:0][CRC_STORED_ROWS-1:0] tail;
    logic [CRC_WIDTHS-1:0][CRC_SEED_W-1:0]     seed;
  } crc_constants_t;

endpackage
