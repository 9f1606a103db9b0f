package pmap_realigner_pkg;

  import pmap_pkg::*;

  // enabled cycles from a beat decision to the egress register
  localparam int unsigned SLOT_LEAD = 5;

  // The decision runs SLOT_LEAD cycles ahead of the egress, so it looks at the
  // write strobes that far ahead of the 48-cycle presence point.
  localparam int unsigned PRESENT_TAP = PIPE_DEPTH - SLOT_LEAD - 1;

  localparam int unsigned BEAT_INDEX_W = FRAME_LEN_W - BEAT_OFFSET_W + 2;
  localparam int unsigned SOURCE_LEN_W = FRAME_LEN_W + 1;
  localparam int unsigned LANE_COUNT_W = BEAT_OFFSET_W + 1;
  localparam int unsigned BYTE_SHIFT_W = 10;
  localparam int unsigned NEW_LENGTH_W = 8;
  localparam int unsigned END_FIFO_DEPTH = PBUF_DEPTH;
  localparam int unsigned END_PTR_W = $clog2(END_FIFO_DEPTH);
  localparam int unsigned MISMATCH_PENDING_W = 4;
  localparam int unsigned FUNNEL_COARSE_STEP = 8;
  localparam int unsigned FUNNEL_SPAN_BYTES = BEAT_BYTES + FUNNEL_COARSE_STEP - 1;

  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef logic [SOURCE_LEN_W-1:0] source_len_t;
  typedef logic [LANE_COUNT_W-1:0] lane_count_t;
  typedef logic signed [BYTE_SHIFT_W-1:0] byte_shift_t;
  typedef logic [BEAT_OFFSET_W-1:0] funnel_t;
  typedef logic [BEAT_BYTES-1:0][7:0] beat_bytes_t;

  // counters a port scheduler starts a packet with
  typedef struct packed {
    logic        drop;
    pbuf_addr_t  first_addr;
    beat_index_t first_index;
    source_len_t first_next_byte;
  } realign_start_t;

  // packet fields a port scheduler holds from S43
  typedef struct packed {
    tag_t                    tag;
    pbuf_addr_t              start_addr;
    beat_index_t             skip_beats;
    funnel_t                 funnel;
    byte_shift_t             shift;
    logic [NEW_LENGTH_W-1:0] source_skip;
    lane_count_t             header_lanes_first;
    lane_count_t             header_lanes_second;
    logic                    check_length;
    egress_len_t             expected_length;
    axis_user_out_t          user;
    logic [HDR_W-1:0]        header;
  } realign_packet_t;

  typedef struct packed {
    realign_start_t  start;
    realign_packet_t packet;
  } realign_plan_t;

  // one decided output beat, from the scheduler to the shifter
  typedef struct packed {
    logic           first;
    logic           last;
    tag_t           tag;
    lane_count_t    header_lanes;
    beat_bytes_t    header;
    funnel_t        funnel;
    source_len_t    source_length;
    byte_shift_t    shift;
    logic           check_length;
    egress_len_t    expected_length;
    axis_user_out_t user;
  } realign_slot_t;

  // a frame end as it becomes present
  typedef struct packed {
    beat_index_t beats;
    source_len_t length;
  } frame_end_t;

endpackage
