package pmap_lookup_pkg;

  import pmap_pkg::*;

  // key word fields and widths
  localparam int unsigned CID_W = 15;
  localparam int unsigned KIND_W = 2;
  localparam int unsigned TIMEOUT_W = 23;
  localparam int unsigned KEY_SW_W = CTX_KEY_WORDS * 32;
  localparam int unsigned IMAGE_WORDS = 13;
  localparam int unsigned IMAGE_W = IMAGE_WORDS * 32;
  localparam int unsigned IPV4_ADDR_W = 32;
  localparam int unsigned PACKET_LEN_W = 17;

  localparam logic [KIND_W-1:0] KIND_UDP = 2'd1;
  localparam logic [KIND_W-1:0] KIND_RTP = 2'd2;

  // compressed header bytes
  localparam int unsigned COMP_CID_HIGH_BYTE = 0;
  localparam int unsigned COMP_CID_LOW_BYTE = 1;
  localparam int unsigned COMP_TYPE_BYTE = 2;
  localparam int unsigned COMP_IR_KIND_BYTE = 3;
  localparam logic [1:0] COMP_TYPE_IR = 2'd2;
  localparam logic [1:0] COMP_TYPE_UNUSED = 2'd3;

  // rebuilt header lengths
  localparam int unsigned IPV4_HEADER_BYTES = 20;
  localparam int unsigned IPV6_HEADER_BYTES = 40;
  localparam int unsigned UDP_HEADER_BYTES = 8;
  localparam int unsigned RTP_HEADER_BYTES = 12;

  // timed-out flags for a visit epoch of E - 1, E and E + 1
  localparam int unsigned SIGN_OPTIONS = 3;
  localparam logic [EPOCH_W-1:0] EPOCH_HALF = EPOCH_W'(1 << (EPOCH_W - 1));

  // in-flight table: the read at S16 sees writes issued up to S17, and a write
  // is issued one stage after its decision
  localparam int unsigned INFLIGHT_DEPTH = 3;

  // key word positions of the expiry and the timeout
  localparam int unsigned KEY_EXPIRY_WORD = 13;
  localparam int unsigned PROFILE_TIMEOUT_WORD = 6;

  // one crc-32 polynomial per way, normal form
  localparam int unsigned HASH_POLYNOMIALS = 4;
  localparam logic [HASH_POLYNOMIALS-1:0][31:0] HASH_POLYNOMIAL = {
    32'h8141_41AB, 32'h741B_8CD7, 32'h1EDC_6F41, 32'h04C1_1DB7
  };
  localparam int unsigned HASH_MESSAGE_BYTES = IMAGE_W / 8;

  typedef logic [TIMEOUT_W-1:0] timeout_t;
  typedef logic [KEY_SW_W-1:0] key_sw_t;
  typedef logic [IMAGE_W-1:0] image_t;
  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [WAYS-1:0][BUCKET_W-1:0] way_buckets_t;
  typedef logic [PACKET_LEN_W-1:0] packet_len_t;
  typedef logic [SIGN_OPTIONS-1:0] signs_t;

  // key word as held in a key table location or a stash entry
  typedef struct packed {
    logic                 valid;
    epoch_t               expiry;
    logic [PROFILE_W-1:0] profile;
    logic [1:0]           mode;
    logic [KIND_W-1:0]    kind;
    logic                 ipv6;
    logic                 checksum_present;
    logic [CARRIER_W-1:0] carrier;
    logic [7:0]           protocol;
    logic [CID_W-1:0]     cid;
    logic [15:0]          src_port;
    logic [15:0]          dst_port;
    logic [31:0]          ssrc;
    logic [127:0]         src_addr;
    logic [127:0]         dst_addr;
    logic [19:0]          flow_label;
  } lookup_word_t;

  localparam int unsigned WORD_W = $bits(lookup_word_t);

  // match set of a key
  typedef struct packed {
    logic decomp;
    logic ports;
    logic ssrc;
    logic flow;
  } lookup_class_t;

  // kind of operation at S16 to S19
  typedef enum logic [2:0] {
    OP_NONE         = 3'd0,
    OP_COMPRESS     = 3'd1,
    OP_DECOMP_IR    = 3'd2,
    OP_DECOMP_OTHER = 3'd3,
    OP_INSERT       = 3'd4,
    OP_DELETE       = 3'd5,
    OP_READOUT      = 3'd6,
    OP_INVALIDATE   = 3'd7
  } lookup_op_e;

  // a location of the key table or the stash
  typedef struct packed {
    logic               stash;
    logic [WAY_W-1:0]   way;
    bucket_t            bucket;
    logic [STASH_W-1:0] index;
  } lookup_location_t;

  // packet length inputs of a decompressed packet that is not an IR, without and with the
  // udp checksum of a compressed format, whether that checksum runs past the frame end, and
  // the checksum flag an IR writes
  typedef struct packed {
    logic        carried;
    logic [15:0] ip_length;
    frame_len_t  payload_length;
    frame_len_t  payload_length_checksum;
    logic        checksum_past_end;
    logic        checksum_present;
  } lookup_decomp_length_t;

  // operation record from S16 to S19
  typedef struct packed {
    lookup_op_e            op;
    logic                  port;
    logic                  bank;
    lookup_class_t         key_class;
    lookup_word_t          probe;
    way_buckets_t          bucket;
    lookup_location_t      target;
    logic                  target_error;
    logic                  feedback;
    timeout_t              timeout;
    logic                  length_pass;
    lookup_decomp_length_t decomp_length;
  } lookup_item_t;

  // one candidate location as seen at S18, registered for S19
  typedef struct packed {
    logic   valid;
    logic   match;
    signs_t timed_out;
  } lookup_candidate_t;

  // pass covers both the format and the length check, so the touch waits on one bit
  typedef struct packed {
    logic pass;
    logic format_pass;
  } lookup_verdict_t;

  // profile data of the context a packet hits
  typedef struct packed {
    lookup_verdict_t verdict;
    timeout_t        timeout;
  } lookup_context_t;

  // verdicts of an operation against every profile, kind, ip version and
  // udp checksum flag
  localparam int unsigned KINDS = 1 << KIND_W;
  typedef lookup_verdict_t [PROFILES-1:0][KINDS-1:0][1:0][1:0] lookup_verdict_set_t;

  // Each way of the key table takes its read and write address from one register copy per 1,024
  // buckets, so that no address flop drives the pins of more than 56 register-file macros.
  localparam int unsigned ADDRESS_COPY_BUCKETS = 1024;
  localparam int unsigned WAY_ADDRESS_COPIES =
      (BUCKETS + ADDRESS_COPY_BUCKETS - 1) / ADDRESS_COPY_BUCKETS;

  typedef enum logic [1:0] {
    WRITE_TOUCH = 2'd0,
    WRITE_OWN   = 2'd1,
    WRITE_CLEAR = 2'd2
  } lookup_write_e;

  // key-table or stash write, from its decision until every read sees it
  typedef struct packed {
    logic             valid;
    lookup_write_e    kind;
    lookup_location_t location;
    logic             zero_timeout;
    logic             passed;
    lookup_word_t     word;
  } lookup_write_t;

  // counter events, one stage after the decision
  typedef struct packed {
    logic learn;
    logic port;
    logic no_room;
  } lookup_event_t;

  // result handed to the context engine at S19
  typedef struct packed {
    logic    valid;
    logic    hit;
    logic    learned;
    logic    no_room;
    logic    timed_out;
    logic    ctx_valid;
    ctx_id_t ctx_id;
    logic    readout_error;
    key_sw_t key;
  } lookup_result_t;

  // profile fields the lookup reads
  typedef struct packed {
    logic [KIND_W-1:0] kind;
    logic              ipv6;
    timeout_t          timeout;
    logic [7:0]        max_header;
    logic [15:0]       max_packet;
  } lookup_profile_t;

  // profile words hold fields the lookup does not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lookup_profile_t profile_fields(input profile_raw_t raw);
    lookup_profile_t profile;
    profile.kind       = raw[1:0];
    profile.ipv6       = raw[2];
    profile.timeout    = raw[PROFILE_TIMEOUT_WORD*32+:TIMEOUT_W];
    profile.max_header = raw[3*32+:8];
    profile.max_packet = raw[3*32+16+:16];
    return profile;
  endfunction

  function automatic timeout_t profile_timeout(input profile_raw_t raw);
    return raw[PROFILE_TIMEOUT_WORD*32+:TIMEOUT_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // software layout of a key word
  function automatic key_sw_t word_to_sw(input lookup_word_t word);
    key_sw_t sw;
    sw            = '0;
    sw[18:16]     = word.profile;
    sw[20:19]     = word.mode;
    sw[22:21]     = word.kind;
    sw[23]        = word.ipv6;
    sw[24]        = word.checksum_present;
    sw[31]        = word.valid;
    sw[32+:8]     = word.carrier;
    sw[40+:8]     = word.protocol;
    sw[48+:CID_W] = word.cid;
    sw[64+:16]    = word.src_port;
    sw[80+:16]    = word.dst_port;
    sw[96+:32]    = word.ssrc;
    for (int unsigned index = 0; index < 4; index++) begin
      sw[(4+index)*32+:32] = word.src_addr[(3-index)*32+:32];
      sw[(8+index)*32+:32] = word.dst_addr[(3-index)*32+:32];
    end
    sw[12*32+:20] = word.flow_label;
    sw[KEY_EXPIRY_WORD*32+:EPOCH_W] = word.expiry;
    return sw;
  endfunction

  function automatic lookup_word_t word_from_sw(input key_sw_t sw);
    lookup_word_t word;
    word.expiry           = sw[KEY_EXPIRY_WORD*32+:EPOCH_W];
    word.profile          = sw[18:16];
    word.mode             = sw[20:19];
    word.kind             = sw[22:21];
    word.ipv6             = sw[23];
    word.checksum_present = sw[24];
    word.valid            = sw[31];
    word.carrier          = sw[32+:8];
    word.protocol         = sw[40+:8];
    word.cid              = sw[48+:CID_W];
    word.src_port         = sw[64+:16];
    word.dst_port         = sw[80+:16];
    word.ssrc             = sw[96+:32];
    for (int unsigned index = 0; index < 4; index++) begin
      word.src_addr[(3-index)*32+:32] = sw[(4+index)*32+:32];
      word.dst_addr[(3-index)*32+:32] = sw[(8+index)*32+:32];
    end
    word.flow_label = sw[12*32+:20];
    return word;
  endfunction

  function automatic lookup_class_t class_of(input logic [1:0] mode, input logic [KIND_W-1:0] kind,
                                             input logic ipv6);
    lookup_class_t key_class;
    key_class.decomp = (mode == MODE_DECOMPRESS);
    key_class.ports  = !key_class.decomp && ((kind == KIND_UDP) || (kind == KIND_RTP));
    key_class.ssrc   = !key_class.decomp && (kind == KIND_RTP);
    key_class.flow   = !key_class.decomp && ipv6;
    return key_class;
  endfunction

  // only the fields a key of this class matches on
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lookup_word_t match_view(input lookup_word_t word,
                                              input lookup_class_t key_class);
    lookup_word_t view;
    view         = '0;
    view.mode    = word.mode;
    view.carrier = word.carrier;
    if (key_class.decomp) begin
      view.cid = word.cid;
    end else begin
      view.profile  = word.profile;
      view.kind     = word.kind;
      view.ipv6     = word.ipv6;
      view.protocol = word.protocol;
      view.src_addr = word.src_addr;
      view.dst_addr = word.dst_addr;
      if (key_class.ports) begin
        view.src_port = word.src_port;
        view.dst_port = word.dst_port;
      end
      if (key_class.ssrc) begin
        view.ssrc = word.ssrc;
      end
      if (key_class.flow) begin
        view.flow_label = word.flow_label;
      end
    end
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic key_match(input lookup_word_t entry, input lookup_word_t probe,
                                     input lookup_class_t key_class);
    return match_view(entry, key_class) == match_view(probe, key_class);
  endfunction

  function automatic image_t hash_image(input lookup_word_t word);
    return IMAGE_W'(word_to_sw(word));
  endfunction

  // Each way hashes the image with a reflected crc-32 of its own polynomial.
  // The register is linear in the image, so a matrix per way and the crc of an
  // all-zero image give every bucket bit as a parity plus a constant.
  typedef logic [BUCKET_W-1:0][IMAGE_W-1:0] hash_matrix_t;
  typedef logic [WAYS-1:0][BUCKET_W-1:0][IMAGE_W-1:0] hash_matrices_t;

  function automatic logic [31:0] reflected_polynomial(input int unsigned way);
    logic [31:0] reflected;
    for (int unsigned index = 0; index < 32; index++) begin
      reflected[index] = HASH_POLYNOMIAL[way][31-index];
    end
    return reflected;
  endfunction

  function automatic logic [31:0] crc32_zero_step(input logic [31:0] state,
                                                  input logic [31:0] polynomial);
    return state[0] ? ((state >> 1) ^ polynomial) : (state >> 1);
  endfunction

  function automatic hash_matrix_t hash_matrix(input int unsigned way);
    hash_matrix_t matrix;
    logic [31:0] polynomial;
    logic [31:0] response;
    int unsigned image_byte;
    logic [$clog2(IMAGE_W)-1:0] image_bit;
    matrix     = '0;
    polynomial = reflected_polynomial(way);
    // a message bit moves the register to the polynomial, then zero bits follow
    response   = polynomial;
    for (int message_bit = HASH_MESSAGE_BYTES * 8 - 1; message_bit >= 0; message_bit--) begin
      image_byte = unsigned'(message_bit) / 8;
      image_bit = $clog2(IMAGE_W)
          '(32 * (image_byte / 4) + 8 * (3 - image_byte % 4) + unsigned'(message_bit) % 8);
      for (int unsigned out_bit = 0; out_bit < BUCKET_W; out_bit++) begin
        matrix[out_bit][image_bit] = response[out_bit];
      end
      response = crc32_zero_step(response, polynomial);
    end
    return matrix;
  endfunction

  function automatic logic [31:0] crc32_zero_image(input int unsigned way);
    logic [31:0] state;
    logic [31:0] polynomial;
    polynomial = reflected_polynomial(way);
    state      = '1;
    for (int unsigned step = 0; step < HASH_MESSAGE_BYTES * 8; step++) begin
      state = crc32_zero_step(state, polynomial);
    end
    return ~state;
  endfunction

  function automatic hash_matrices_t hash_matrices();
    hash_matrices_t matrices;
    for (int unsigned way = 0; way < WAYS; way++) begin
      matrices[way] = hash_matrix(way);
    end
    return matrices;
  endfunction

  function automatic way_buckets_t way_constants();
    way_buckets_t constants;
    for (int unsigned way = 0; way < WAYS; way++) begin
      constants[way] = BUCKET_W'(crc32_zero_image(way));
    end
    return constants;
  endfunction

  localparam hash_matrices_t HASH_MATRICES = hash_matrices();
  localparam way_buckets_t WAY_CONSTANTS = way_constants();

  function automatic bucket_t hash_linear(input int unsigned way, input image_t image);
    bucket_t bucket;
    for (int unsigned out_bit = 0; out_bit < BUCKET_W; out_bit++) begin
      bucket[out_bit] = ^(image & HASH_MATRICES[way][out_bit]);
    end
    return bucket;
  endfunction

  // full hash of a key, for checks
  function automatic way_buckets_t key_buckets(input lookup_word_t word,
                                               input lookup_class_t key_class);
    way_buckets_t buckets;
    image_t       image;
    image = hash_image(match_view(word, key_class));
    for (int unsigned way = 0; way < WAYS; way++) begin
      buckets[way] = hash_linear(way, image) ^ WAY_CONSTANTS[way];
    end
    return buckets;
  endfunction

  // timed-out flags of an expiry against the visit epochs E - 1, E and E + 1
  function automatic signs_t timed_out_signs(input epoch_t epoch, input epoch_t expiry);
    epoch_t distance;
    signs_t signs;
    distance = epoch - expiry;
    signs[1] = !distance[EPOCH_W-1];
    signs[0] = (distance == '0) ? 1'b0 : ((distance == EPOCH_HALF) ? 1'b1 : signs[1]);
    signs[2] = (distance == '1) ? 1'b1 : ((distance == (EPOCH_HALF - 1'b1)) ? 1'b0 : signs[1]);
    return signs;
  endfunction

  // profile fields of a hit context, from the checks made a stage ahead
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lookup_context_t context_of(
      input lookup_verdict_set_t verdict_set, input profile_raw_t [PROFILES-1:0] profiles,
      input logic [PROFILE_W-1:0] profile, input logic [KIND_W-1:0] kind, input logic ipv6,
      input logic checksum_present);
    lookup_context_t context_info;
    context_info.verdict = verdict_set[profile][kind][ipv6][checksum_present];
    context_info.timeout = profile_timeout(profiles[profile]);
    return context_info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [7:0] rebuilt_header_length(input logic [KIND_W-1:0] kind,
                                                       input logic ipv6);
    int unsigned length;
    length = ipv6 ? IPV6_HEADER_BYTES : IPV4_HEADER_BYTES;
    if ((kind == KIND_UDP) || (kind == KIND_RTP)) begin
      length += UDP_HEADER_BYTES;
    end
    if (kind == KIND_RTP) begin
      length += RTP_HEADER_BYTES;
    end
    return 8'(length);
  endfunction

  // both limits inclusive, a zero limit fails every packet
  function automatic logic length_fits(input logic [7:0] max_header, input logic [15:0] max_packet,
                                       input logic [7:0] header_length,
                                       input packet_len_t packet_length);
    return (max_header != '0) && (max_packet != '0) && (header_length <= max_header) &&
        (packet_length <= packet_len_t'(max_packet));
  endfunction

  function automatic logic [7:0] comp_byte(input logic [COMP_HDR_BYTES*8-1:0] comp,
                                           input int unsigned index);
    return comp[8*index+:8];
  endfunction

endpackage
