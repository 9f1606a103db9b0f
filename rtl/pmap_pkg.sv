package pmap_pkg;

  // build configuration
`ifdef PMAP_PROOF
  localparam int unsigned WAYS = 2;
  localparam int unsigned BUCKET_W = 1;
  localparam int unsigned STASH_DEPTH = 1;
  localparam int unsigned EPOCH_W = 8;
`elsif PMAP_LAYOUT
  localparam int unsigned WAYS = 4;
  localparam int unsigned BUCKET_W = 8;
  localparam int unsigned STASH_DEPTH = 4;
  localparam int unsigned EPOCH_W = 24;
`else
  localparam int unsigned WAYS = 4;
  localparam int unsigned BUCKET_W = 12;
  localparam int unsigned STASH_DEPTH = 32;
  localparam int unsigned EPOCH_W = 24;
`endif

  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned BUCKETS = 1 << BUCKET_W;
  localparam int unsigned TABLE_LOCATIONS = WAYS * BUCKETS;
  localparam int unsigned LOCATION_W = WAY_W + BUCKET_W;
  localparam int unsigned STASH_W = (STASH_DEPTH > 1) ? $clog2(STASH_DEPTH) : 1;
  localparam int unsigned CONTEXTS = TABLE_LOCATIONS + STASH_DEPTH;

  // context id: {stash flag, location} where location is {way, bucket}
  localparam int unsigned CTX_ID_W = 15;
  localparam int unsigned STASH_STRIDE = TABLE_LOCATIONS / STASH_DEPTH;

  // stream widths
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned KEEP_W = BEAT_BYTES;
  localparam int unsigned BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned CARRIER_W = 8;
  localparam int unsigned TOD_W = 64;
  localparam int unsigned META_W = 32;
  localparam int unsigned FRAME_LEN_W = 14;
  localparam int unsigned EGRESS_LEN_W = FRAME_LEN_W + 1;
  localparam int unsigned MIN_FRAME_BYTES = 64;
  localparam int unsigned MAX_GROWTH_BYTES = 64;

  // header window and pipeline
  localparam int unsigned WINDOW_BEATS = 3;
  localparam int unsigned WINDOW_BYTES = WINDOW_BEATS * BEAT_BYTES;
  localparam int unsigned HDR_BYTES = 128;
  localparam int unsigned HDR_W = HDR_BYTES * 8;
  localparam int unsigned HDR_OFFSET_W = $clog2(HDR_BYTES) + 1;
  localparam int unsigned PIPE_DEPTH = 48;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_W = 1;

  // payload buffer per port
  localparam int unsigned PBUF_DEPTH = 64;
  localparam int unsigned PBUF_ADDR_W = $clog2(PBUF_DEPTH);
  localparam int unsigned PBUF_W = DATA_W + KEEP_W + 1;

  // slot frame
  localparam int unsigned SLOT_FRAME_W = 6;
  localparam int unsigned MAINT_SLOT_EVEN = 30;
  localparam int unsigned MAINT_SLOT_ODD = 63;

  // sweep invalidate queue
  // With control operations waiting, the sweep wins every other maintenance
  // slot, one in 64 enabled cycles, and the 20 cycles take it from the slot to
  // its decision at S19.
  localparam int unsigned INVALIDATE_DEPTH = 4;
  localparam int unsigned INVALIDATE_DECISION_LIMIT = INVALIDATE_DEPTH * (1 << SLOT_FRAME_W) + 20;

  // global enable fan-out copies
  localparam int unsigned PIPE_EN_COPIES = 4;

  // control port
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  // table depths
  localparam int unsigned CARRIERS = 1 << CARRIER_W;
  localparam int unsigned PARSER_ENTRIES = 16;
  localparam int unsigned PARSER_ENTRY_W = $clog2(PARSER_ENTRIES);
  localparam int unsigned PARSER_STATE_W = 4;
  localparam int unsigned PARSER_LOOKAHEAD_W = 16;
  localparam int unsigned PARSER_LAYERS = 6;
  localparam int unsigned PARSER_WINDOW_BYTES = 64;
  localparam int unsigned CLASS_ENTRIES = 16;
  localparam int unsigned CLASS_ENTRY_W = $clog2(CLASS_ENTRIES);
  localparam int unsigned PROFILES = 8;
  localparam int unsigned PROFILE_W = $clog2(PROFILES);
  localparam int unsigned FORMATS = 16;
  localparam int unsigned FORMAT_W = $clog2(FORMATS);
  localparam int unsigned CRC_WIDTHS = 4;
  localparam int unsigned COMP_HDR_BYTES = 32;

  // raw table words as software writes them
  localparam int unsigned CLASS_KEY_WORDS = 4;
  localparam int unsigned CLASS_ENTRY_WORDS = 16;
  localparam int unsigned PROFILE_WORDS = 8;
  localparam int unsigned FORMAT_WORDS = 4;
  localparam int unsigned CRC_REG_WORDS = 4;
  localparam int unsigned PARSER_ENTRY_WORDS = 4;

  // context operation words
  localparam int unsigned CTX_KEY_WORDS = 16;
  localparam int unsigned CTX_STATE_WORDS = 12;

  // counters
  localparam int unsigned PORT_COUNTERS = 32;
  localparam int unsigned GLOBAL_COUNTERS = 16;
  localparam int unsigned COUNTER_W = 32;

  typedef logic [CTX_ID_W-1:0] ctx_id_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [FRAME_LEN_W-1:0] frame_len_t;
  typedef logic [EGRESS_LEN_W-1:0] egress_len_t;
  typedef logic [PBUF_ADDR_W-1:0] pbuf_addr_t;
  typedef logic [HDR_OFFSET_W-1:0] hdr_offset_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // The key table and the sweep copy take their write word from one register copy per 2,048
  // buckets of a way, so that no word bit drives the data pins of more than 16 macros.
  localparam int unsigned WORD_COPY_BUCKETS = 2048;
  localparam int unsigned WAY_WORD_COPIES = (BUCKETS + WORD_COPY_BUCKETS - 1) / WORD_COPY_BUCKETS;

  typedef logic [WAYS-1:0][WAY_WORD_COPIES-1:0][EPOCH_W:0] sweep_copy_words_t;

  // modes and reasons
  typedef enum logic [1:0] {
    MODE_PASS       = 2'd0,
    MODE_COMPRESS   = 2'd1,
    MODE_DECOMPRESS = 2'd2,
    MODE_RESERVED   = 2'd3
  } mode_e;

  typedef enum logic [3:0] {
    REASON_NONE          = 4'd0,
    REASON_PASS_CONFIG   = 4'd1,
    REASON_PASS_NO_ROOM  = 4'd2,
    REASON_PASS_GROWTH   = 4'd3,
    REASON_PASS_PROFILE  = 4'd4,
    REASON_DROP_PARSE    = 4'd5,
    REASON_DROP_TRUNC    = 4'd6,
    REASON_DROP_LENGTH   = 4'd7,
    REASON_DROP_NO_CTX   = 4'd8,
    REASON_DROP_CTX_STATE = 4'd9,
    REASON_DROP_FORMAT   = 4'd10,
    REASON_DROP_CRC      = 4'd11,
    REASON_PASS_EXTENSION = 4'd12
  } reason_e;

  typedef enum logic [2:0] {
    CRC_NOT_CHECKED   = 3'd0,
    CRC_PASS          = 3'd1,
    CRC_REPAIR_WRAP   = 3'd2,
    CRC_REPAIR_PREV   = 3'd3,
    CRC_REPAIR_STRIDE = 3'd4,
    CRC_FAIL          = 3'd5
  } crc_outcome_e;

  // axi4-stream sideband
  typedef struct packed {
    logic [TOD_W-1:0]     tod;
    logic                 direction;
    logic [CARRIER_W-1:0] carrier;
  } axis_user_in_t;

  typedef struct packed {
    logic [1:0]         reserved;
    logic               length_mismatch;
    mode_e              mode;
    reason_e            reason;
    crc_outcome_e       crc_outcome;
    logic [FORMAT_W-1:0] format;
    logic               ctx_valid;
    ctx_id_t            ctx_id;
  } meta_t;

  typedef struct packed {
    meta_t         meta;
    axis_user_in_t user;
  } axis_user_out_t;

  localparam int unsigned USER_IN_W = $bits(axis_user_in_t);
  localparam int unsigned USER_OUT_W = $bits(axis_user_out_t);

  // payload buffer entry
  typedef struct packed {
    logic              last;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
  } beat_t;

  // parser program
  typedef enum logic [2:0] {
    LAYER_NONE = 3'd0,
    LAYER_IPV4 = 3'd1,
    LAYER_IPV6 = 3'd2,
    LAYER_UDP  = 3'd3,
    LAYER_RTP  = 3'd4,
    LAYER_COMP = 3'd5
  } layer_e;

  typedef enum logic [1:0] {
    LEN_FIXED     = 2'd0,
    LEN_IHL       = 2'd1,
    LEN_BYTE_X8   = 2'd2,
    LEN_RESERVED  = 2'd3
  } len_mode_e;

  localparam logic [PARSER_STATE_W-1:0] PARSER_STATE_DONE = '1;

  typedef struct packed {
    logic [PARSER_STATE_W-1:0]     state;
    logic [PARSER_LOOKAHEAD_W-1:0] lookahead;
  } parser_key_t;

  localparam int unsigned PARSER_KEY_W = $bits(parser_key_t);

  typedef struct packed {
    logic [33:0]               reserved;
    logic                      done;
    logic [5:0]                lookahead_offset;
    logic [PARSER_STATE_W-1:0] next_state;
    logic [5:0]                length_offset;
    len_mode_e                 length_mode;
    logic [7:0]                fixed_length;
    layer_e                    layer;
  } parser_action_t;

  // words: 0 key and valid, 1 mask, 2 and 3 action
  typedef struct packed {
    parser_action_t                action;
    logic [31-PARSER_KEY_W:0]      mask_pad;
    parser_key_t                   mask;
    logic                          valid;
    logic [30-PARSER_KEY_W:0]      key_pad;
    parser_key_t                   key;
  } parser_entry_t;

  // carrier table
  typedef struct packed {
    logic [14:0]               reserved;
    logic [6:0]                growth_bytes;
    logic [PARSER_STATE_W-1:0] parse_start;
    logic [PROFILE_W-1:0]      profile;
    mode_e                     mode;
    logic                      enable;
  } carrier_entry_t;

  // classification key and table
  typedef struct packed {
    logic [31:0]          dst_addr_low;
    logic [31:0]          src_addr_low;
    logic [15:0]          dst_port;
    logic [15:0]          src_port;
    logic [7:0]           protocol;
    logic                 ip_version6;
    logic                 direction;
    logic                 port;
    logic [CARRIER_W-1:0] carrier;
  } class_key_t;

  localparam int unsigned CLASS_KEY_W = $bits(class_key_t);

  typedef struct packed {
    logic [25:0]          reserved;
    logic [PROFILE_W-1:0] profile;
    mode_e                mode;
    logic                 valid;
  } class_result_t;

  // raw table words as held by the control plane
  typedef logic [PROFILE_WORDS*32-1:0] profile_raw_t;
  typedef logic [FORMAT_WORDS*32-1:0] format_raw_t;
  typedef logic [CRC_REG_WORDS*32-1:0] crc_reg_raw_t;
  typedef logic [CLASS_ENTRY_WORDS*32-1:0] class_raw_t;
  typedef logic [PARSER_ENTRY_WORDS*32-1:0] parser_raw_t;

  // words: 0 to 3 key, 4 to 7 mask, 8 result, 9 to 15 reserved
  typedef struct packed {
    logic [7*32-1:0] reserved;
    logic [31:0]     result;
    logic [CLASS_KEY_WORDS*32-1:0] mask;
    logic [CLASS_KEY_WORDS*32-1:0] key;
  } class_entry_t;

  // packet header vector
  typedef struct packed {
    logic         version6;
    logic [7:0]   tos;
    logic [7:0]   ttl;
    logic [7:0]   protocol;
    logic [15:0]  length;
    logic [3:0]   ihl;
    logic [15:0]  ip_id;
    logic [2:0]   flags;
    logic [12:0]  fragment;
    logic [15:0]  checksum;
    logic [19:0]  flow_label;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
  } phv_ip_t;

  typedef struct packed {
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [15:0] length;
    logic [15:0] checksum;
  } phv_udp_t;

  typedef struct packed {
    logic [1:0]  version;
    logic        padding;
    logic        extension;
    logic [3:0]  csrc_count;
    logic        marker;
    logic [6:0]  payload_type;
    logic [15:0] sequence_number;
    logic [31:0] timestamp;
    logic [31:0] ssrc;
  } phv_rtp_t;

  typedef struct packed {
    logic                  ip_valid;
    logic                  udp_valid;
    logic                  rtp_valid;
    logic                  comp_valid;
    hdr_offset_t           ip_offset;
    hdr_offset_t           udp_offset;
    hdr_offset_t           rtp_offset;
    hdr_offset_t           comp_offset;
    hdr_offset_t           header_length;
    phv_ip_t               ip;
    phv_udp_t              udp;
    phv_rtp_t              rtp;
    logic [COMP_HDR_BYTES*8-1:0] comp;
  } phv_t;

  typedef enum logic [1:0] {
    PARSE_OK        = 2'd0,
    PARSE_UNMATCHED = 2'd1,
    PARSE_TRUNCATED = 2'd2,
    PARSE_TOO_LONG  = 2'd3
  } parse_status_e;

  // maintenance operations in the slot frame
  typedef enum logic [2:0] {
    MAINT_NONE       = 3'd0,
    MAINT_INSERT     = 3'd1,
    MAINT_DELETE     = 3'd2,
    MAINT_READOUT    = 3'd3,
    MAINT_INVALIDATE = 3'd4,
    MAINT_FEEDBACK   = 3'd5
  } maint_op_e;

  typedef struct packed {
    maint_op_e                   op;
    ctx_id_t                     ctx_id;
    logic [CTX_KEY_WORDS*32-1:0] key;
  } maint_t;

  // feedback channel
  localparam int unsigned FB_W = 64;
  localparam int unsigned FB_SN_W = 16;
  localparam int unsigned FB_INCARNATION_W = 4;
  localparam int unsigned FB_IN_DEPTH = 16;
  localparam int unsigned FB_OUT_DEPTH = 32;
  localparam int unsigned FB_SLOT_EVEN = 62;
  localparam int unsigned FB_SLOT_ODD = 31;

  typedef enum logic [1:0] {
    FB_ACK          = 2'd0,
    FB_NACK         = 2'd1,
    FB_STATIC_NACK  = 2'd2,
    FB_KIND_RESERVED = 2'd3
  } fb_kind_e;

  typedef enum logic [1:0] {
    FB_MODE_U        = 2'd0,
    FB_MODE_O        = 2'd1,
    FB_MODE_R        = 2'd2,
    FB_MODE_RESERVED = 2'd3
  } fb_mode_e;

  // one element per transfer on s_fb_axis and m_fb_axis; it rides the pipeline in the key field
  // of a MAINT_FEEDBACK operation, with the CID as its context ID
  typedef struct packed {
    logic [15:0]                 reserved;
    logic [CARRIER_W-1:0]        carrier;
    logic [FB_SN_W-1:0]          sn;
    fb_mode_e                    mode;
    fb_kind_e                    kind;
    logic [FB_INCARNATION_W-1:0] incarnation;
    logic                        cid_high;
    ctx_id_t                     cid;
  } fb_element_t;

  // outcome of a control insert or delete, one cycle after its lookup decision
  typedef struct packed {
    logic    valid;
    logic    placed;
    logic    present;
    ctx_id_t ctx_id;
  } maint_result_t;

  // per-packet control, travels beside the header through every stage
  typedef struct packed {
    logic            valid;
    logic            port;
    tag_t            tag;
    logic            bank;
    axis_user_in_t   user;
    logic [TOD_W-1:0] tod_sample;
    frame_len_t      frame_length;
    logic            length_known;
    pbuf_addr_t      pbuf_start;
    logic [1:0]      window_beats;
    logic [2:0]      reserved_beats;
    logic [6:0]      growth_bytes;
    carrier_entry_t  carrier_cfg;
    maint_op_e       maint_op;
    mode_e           mode;
    logic [PROFILE_W-1:0] profile;
    logic            drop;
    reason_e         reason;
    logic [FORMAT_W-1:0] format;
    logic            ctx_valid;
    ctx_id_t         ctx_id;
    crc_outcome_e    crc_outcome;
  } pkt_ctrl_t;

  // header edit handed from the action units to the deparser
  typedef enum logic [1:0] {
    EDIT_KEEP       = 2'd0,
    EDIT_COMPRESSED = 2'd1,
    EDIT_REBUILD    = 2'd2
  } edit_e;

  typedef struct packed {
    edit_e                        kind;
    logic [6:0]                   comp_length;
    logic [COMP_HDR_BYTES*8-1:0]  comp_bytes;
  } edit_t;

  // realigner request per packet at S42
  localparam int unsigned NEW_HDR_BYTES = HDR_BYTES;

  typedef struct packed {
    logic                       valid;
    logic                       port;
    tag_t                       tag;
    logic                       drop;
    pbuf_addr_t                 pbuf_start;
    logic [7:0]                 source_skip;
    logic [7:0]                 new_length;
    logic [NEW_HDR_BYTES*8-1:0] new_header;
    logic                       check_length;
    egress_len_t                expected_length;
    axis_user_out_t             user;
  } realign_req_t;

  // counter events
  typedef struct packed {
    logic    valid;
    logic    port;
    logic    drop;
    mode_e   mode;
    reason_e reason;
    crc_outcome_e crc_outcome;
    logic    length_mismatch;
  } count_event_t;

  // register map, byte addresses
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT = 16'h0010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0014;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0018;
  localparam logic [AXIL_ADDR_W-1:0] REG_EPOCH = 16'h001C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SWEEP = 16'h0020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CRC_BASE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_CMD = 16'h0200;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_ID = 16'h0204;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_STATUS = 16'h0208;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_RESULT = 16'h020C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_KEY_BASE = 16'h0240;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_STATE_BASE = 16'h0280;
  localparam logic [AXIL_ADDR_W-1:0] REG_PORT_COUNTER_BASE = 16'h0400;
  localparam logic [AXIL_ADDR_W-1:0] REG_GLOBAL_COUNTER_BASE = 16'h0500;
  localparam logic [AXIL_ADDR_W-1:0] REG_CARRIER_BASE = 16'h1000;
  localparam logic [AXIL_ADDR_W-1:0] REG_PARSER_BASE = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CLASS_BASE = 16'h3000;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROFILE_BASE = 16'h4000;
  localparam logic [AXIL_ADDR_W-1:0] REG_FORMAT_BASE = 16'h5000;

  localparam int unsigned CRC_STRIDE = 'h10;
  localparam int unsigned PORT_COUNTER_STRIDE = 'h80;
  localparam int unsigned PARSER_STRIDE = 'h10;
  localparam int unsigned CLASS_STRIDE = 'h40;
  localparam int unsigned PROFILE_STRIDE = 'h20;
  localparam int unsigned FORMAT_STRIDE = 'h10;

  localparam logic [31:0] ID_VALUE = 32'h504D_4150;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // control and status bits
  localparam int unsigned STATUS_INIT_DONE_BIT = 0;
  localparam int unsigned STATUS_ACTIVE_BANK_BIT = 1;
  localparam int unsigned STATUS_COMMIT_BUSY_BIT = 2;
  localparam int unsigned STATUS_SHADOW_LOCKED_BIT = 3;
  localparam int unsigned STATUS_CTX_BUSY_BIT = 4;

  // interrupt status bits
  localparam int unsigned IRQ_TIMEOUT_BIT = 0;
  localparam int unsigned IRQ_CRC_FAIL_BIT = 1;
  localparam int unsigned IRQ_DROP_BIT = 2;
  localparam int unsigned IRQ_COMMIT_DONE_BIT = 3;
  localparam int unsigned IRQ_NO_ROOM_BIT = 4;
  localparam int unsigned IRQ_LENGTH_MISMATCH_BIT = 5;
  localparam int unsigned IRQ_CTX_DONE_BIT = 6;
  localparam int unsigned IRQ_FB_DROP_BIT = 7;
  localparam int unsigned IRQ_BITS = 8;

  // per-port counter index
  typedef enum logic [4:0] {
    CNT_RX_PACKETS      = 5'd0,
    CNT_TX_PACKETS      = 5'd1,
    CNT_TX_PASS         = 5'd2,
    CNT_TX_COMPRESS     = 5'd3,
    CNT_TX_DECOMPRESS   = 5'd4,
    CNT_DROP_PARSE      = 5'd5,
    CNT_DROP_TRUNC      = 5'd6,
    CNT_DROP_LENGTH     = 5'd7,
    CNT_DROP_NO_CTX     = 5'd8,
    CNT_DROP_CTX_STATE  = 5'd9,
    CNT_DROP_FORMAT     = 5'd10,
    CNT_DROP_CRC        = 5'd11,
    CNT_PASS_NO_ROOM    = 5'd12,
    CNT_PASS_GROWTH     = 5'd13,
    CNT_PASS_PROFILE    = 5'd14,
    CNT_PASS_CONFIG     = 5'd15,
    CNT_LENGTH_MISMATCH = 5'd16,
    CNT_REPAIR_WRAP     = 5'd17,
    CNT_REPAIR_PREV     = 5'd18,
    CNT_REPAIR_STRIDE   = 5'd19,
    CNT_LEARN           = 5'd20,
    CNT_PASS_EXTENSION  = 5'd21
  } port_counter_e;

  // global counter index
  typedef enum logic [3:0] {
    GCNT_TIMEOUTS      = 4'd0,
    GCNT_CTX_OPS       = 4'd1,
    GCNT_COMMITS       = 4'd2,
    GCNT_FB_RX_ACK     = 4'd3,
    GCNT_FB_RX_NACK    = 4'd4,
    GCNT_FB_RX_STATIC_NACK = 4'd5,
    GCNT_FB_IGNORE_NO_CTX  = 4'd6,
    GCNT_FB_IGNORE_NOT_COMP = 4'd7,
    GCNT_FB_IGNORE_STALE   = 4'd8,
    GCNT_FB_IGNORE_RESERVED = 4'd9,
    GCNT_FB_TX_ACK     = 4'd10,
    GCNT_FB_TX_NACK    = 4'd11,
    GCNT_FB_TX_STATIC_NACK = 4'd12,
    GCNT_FB_TX_DROP    = 4'd13,
    GCNT_MODE_CHANGES  = 4'd14
  } global_counter_e;

  // one increment per set bit, one source per counter
  typedef logic [GLOBAL_COUNTERS-1:0] global_count_mask_t;

endpackage
