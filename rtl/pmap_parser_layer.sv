module pmap_parser_layer
  import pmap_pkg::*;
#(
    parameter bit LAST_LAYER = 1'b0
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       pipe_en,
    input  parser_entry_t [                   1:0][PARSER_ENTRIES-1:0] ctrl_parser_table,
    input  pkt_ctrl_t                                                  in_ctrl,
    input  logic          [             HDR_W-1:0]                     in_header,
    input  maint_t                                                     in_maint,
    input  phv_t                                                       in_phv,
    input  logic          [    PARSER_STATE_W-1:0]                     in_state,
    input  logic          [PARSER_LOOKAHEAD_W-1:0]                     in_lookahead,
    input  hdr_offset_t                                                in_offset,
    input  parse_status_e                                              in_status,
    output pkt_ctrl_t                                                  out_ctrl,
    output logic          [             HDR_W-1:0]                     out_header,
    output maint_t                                                     out_maint,
    output phv_t                                                       out_phv,
    output logic          [    PARSER_STATE_W-1:0]                     out_state,
    output logic          [PARSER_LOOKAHEAD_W-1:0]                     out_lookahead,
    output hdr_offset_t                                                out_offset,
    output parse_status_e                                              out_status
);

  // one byte past the 64-byte window so a lookahead at offset 63 reads two real bytes
  localparam int unsigned LAYER_WINDOW_BYTES = PARSER_WINDOW_BYTES + 1;
  localparam int unsigned LEN_X8_UNIT = 8;
  localparam int unsigned IPV4_BYTES = 20;
  localparam int unsigned IPV6_BYTES = 40;
  localparam int unsigned UDP_BYTES = 8;
  localparam int unsigned RTP_BYTES = 12;
  localparam int unsigned IPV4_ADDR_BYTES = 4;
  localparam int unsigned IPV6_ADDR_BYTES = 16;
  localparam int unsigned IPV4_SRC_BYTE = 12;
  localparam int unsigned IPV4_DST_BYTE = 16;
  localparam int unsigned IPV6_SRC_BYTE = 8;
  localparam int unsigned IPV6_DST_BYTE = 24;

  typedef logic [LAYER_WINDOW_BYTES-1:0][7:0] window_t;

  // action fields the layer uses, the reserved bits stay behind
  typedef struct packed {
    logic                      done;
    logic [5:0]                lookahead_offset;
    logic [PARSER_STATE_W-1:0] next_state;
    logic [5:0]                length_offset;
    len_mode_e                 length_mode;
    logic [7:0]                fixed_length;
    layer_e                    layer;
  } action_fields_t;

  localparam int unsigned ACTION_W = $bits(action_fields_t);

  // Room before the header vector end or the frame end, kept in bytes, 4-byte words and
  // 8-byte blocks so the extract stage compares the raw length byte without scaling it.
  // Each count saturates above the largest length its mode can express.
  localparam int unsigned ROOM_BYTES_MAX = 256;
  localparam int unsigned ROOM_WORDS_MAX = 16;
  localparam int unsigned ROOM_BLOCKS_MAX = 256;

  typedef struct packed {
    logic [8:0] bytes;
    logic [4:0] words;
    logic [8:0] blocks;
  } room_t;

  // select stage: window at the layer offset, tcam match and priority pick
  logic                                                 select_walking;
  // only the low window bytes of the shifted vector are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [         HDR_W-1:0]                   select_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  window_t                                              select_window;
  parser_entry_t [PARSER_ENTRIES-1:0]                   select_entries;
  logic          [PARSER_ENTRIES-1:0][PARSER_KEY_W-1:0] select_entry_key;
  logic          [PARSER_ENTRIES-1:0][PARSER_KEY_W-1:0] select_entry_mask;
  logic          [PARSER_ENTRIES-1:0]                   select_entry_valid;
  logic          [PARSER_ENTRIES-1:0][    ACTION_W-1:0] select_entry_action;
  parser_key_t                                          select_key;
  logic          [PARSER_ENTRIES-1:0]                   select_match;
  logic                                                 select_hit;
  logic          [      ACTION_W-1:0]                   select_action_raw;
  room_t                                                select_room_header;
  room_t                                                select_room_frame;

  assign select_walking = (in_state != PARSER_STATE_DONE) && (in_status == PARSE_OK);

  assign select_shifted = in_header >> {in_offset, 3'b000};
  assign select_window  = window_t'(select_shifted[$bits(window_t)-1:0]);

  assign select_entries = ctrl_parser_table[in_ctrl.bank];
  always_comb begin
    for (int unsigned entry = 0; entry < PARSER_ENTRIES; entry++) begin
      action_fields_t fields;
      fields.done                = select_entries[entry].action.done;
      fields.lookahead_offset    = select_entries[entry].action.lookahead_offset;
      fields.next_state          = select_entries[entry].action.next_state;
      fields.length_offset       = select_entries[entry].action.length_offset;
      fields.length_mode         = select_entries[entry].action.length_mode;
      fields.fixed_length        = select_entries[entry].action.fixed_length;
      fields.layer               = select_entries[entry].action.layer;
      select_entry_key[entry]    = select_entries[entry].key;
      select_entry_mask[entry]   = select_entries[entry].mask;
      select_entry_valid[entry]  = select_entries[entry].valid;
      select_entry_action[entry] = fields;
    end
  end

  assign select_key.state = in_state;
  assign select_key.lookahead = in_lookahead;

  pmap_tcam_match #(
      .KEY_W  (PARSER_KEY_W),
      .ENTRIES(PARSER_ENTRIES)
  ) u_match (
      .entry_key  (select_entry_key),
      .entry_mask (select_entry_mask),
      .entry_valid(select_entry_valid),
      .key        (select_key),
      .match      (select_match)
  );

  pmap_tcam_pick #(
      .ENTRIES (PARSER_ENTRIES),
      .RESULT_W(ACTION_W)
  ) u_pick (
      .match       (select_match),
      .entry_result(select_entry_action),
      .hit         (select_hit),
      .result      (select_action_raw)
  );

  assign select_room_header = room_of(frame_len_t'(HDR_BYTES) - frame_len_t'(in_offset), 1'b0);
  assign select_room_frame = room_of(
      in_ctrl.frame_length - frame_len_t'(in_offset), !in_ctrl.length_known
  );

  // select stage registers
  pkt_ctrl_t                           select_extract_ctrl;
  maint_t                              select_extract_maint;
  phv_t                                select_extract_phv;
  logic           [PARSER_STATE_W-1:0] select_extract_state;
  parse_status_e                       select_extract_status;
  hdr_offset_t                         select_extract_offset;
  logic                                select_extract_hit;
  action_fields_t                      select_extract_action;
  window_t                             select_extract_window;
  room_t                               select_extract_room_header;
  room_t                               select_extract_room_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_extract_ctrl   <= '0;
      select_extract_state  <= PARSER_STATE_DONE;
      select_extract_status <= PARSE_OK;
      select_extract_offset <= '0;
      select_extract_hit    <= 1'b0;
    end else if (pipe_en) begin
      select_extract_ctrl   <= in_ctrl;
      select_extract_state  <= in_state;
      select_extract_status <= in_status;
      select_extract_offset <= in_offset;
      select_extract_hit    <= select_walking && select_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      select_extract_maint       <= in_maint;
      select_extract_phv         <= in_phv;
      select_extract_action      <= action_fields_t'(select_action_raw);
      select_extract_window      <= select_window;
      select_extract_room_header <= select_room_header;
      select_extract_room_frame  <= select_room_frame;
    end
  end

  // extract stage: layer length, bounds, next key and field extraction
  logic                                   extract_walking;
  logic          [                   7:0] extract_length_byte;
  logic                                   extract_too_long;
  logic                                   extract_truncated;
  logic                                   extract_matched;
  logic                                   extract_apply;
  hdr_offset_t                            extract_end;
  logic          [    PARSER_STATE_W-1:0] extract_next_state;
  logic          [PARSER_LOOKAHEAD_W-1:0] extract_next_lookahead;
  parse_status_e                          extract_status;
  phv_t                                   extract_phv;

  assign extract_walking = (select_extract_state != PARSER_STATE_DONE) &&
      (select_extract_status == PARSE_OK);

  assign extract_length_byte = select_extract_window[select_extract_action.length_offset];

  // the reserved length mode measures like a fixed length
  always_comb begin
    case (select_extract_action.length_mode)
      LEN_IHL: begin
        extract_too_long  = {1'b0, extract_length_byte[3:0]} > select_extract_room_header.words;
        extract_truncated = {1'b0, extract_length_byte[3:0]} > select_extract_room_frame.words;
        extract_end       = select_extract_offset + {2'b00, extract_length_byte[3:0], 2'b00};
      end
      LEN_BYTE_X8: begin
        extract_too_long = {1'b0, extract_length_byte} >= select_extract_room_header.blocks;
        extract_truncated = {1'b0, extract_length_byte} >= select_extract_room_frame.blocks;
        extract_end       = select_extract_offset + hdr_offset_t'(LEN_X8_UNIT) +
            {extract_length_byte[4:0], 3'b000};
      end
      LEN_FIXED, LEN_RESERVED: begin
        extract_too_long  = {1'b0, select_extract_action.fixed_length} >
            select_extract_room_header.bytes;
        extract_truncated = {1'b0, select_extract_action.fixed_length} >
            select_extract_room_frame.bytes;
        extract_end = select_extract_offset + select_extract_action.fixed_length;
      end
      default: begin
        extract_too_long  = 1'b1;
        extract_truncated = 1'b0;
        extract_end       = select_extract_offset;
      end
    endcase
  end

  assign extract_matched = extract_walking && select_extract_hit;
  assign extract_apply = extract_matched && !extract_too_long && !extract_truncated;

  assign extract_next_state = select_extract_action.done ? PARSER_STATE_DONE :
      select_extract_action.next_state;
  assign extract_next_lookahead = {
    select_extract_window[select_extract_action.lookahead_offset],
    select_extract_window[{1'b0, select_extract_action.lookahead_offset}+7'd1]
  };

  // first error wins
  always_comb begin
    extract_status = select_extract_status;
    if (extract_walking) begin
      if (!select_extract_hit) begin
        extract_status = PARSE_UNMATCHED;
      end else if (extract_truncated) begin
        extract_status = PARSE_TRUNCATED;
      end else if (extract_too_long) begin
        extract_status = PARSE_TOO_LONG;
      end else if (LAST_LAYER && (extract_next_state != PARSER_STATE_DONE)) begin
        extract_status = PARSE_TOO_LONG;
      end
    end
  end

  // A layer that ends out of bounds still writes its fields and offset, so the wide phv
  // update waits only on the registered match. The header length keeps the last good end.
  always_comb begin
    extract_phv = select_extract_phv;
    if (extract_apply) begin
      extract_phv.header_length = extract_end;
    end
    if (extract_matched) begin
      case (select_extract_action.layer)
        LAYER_IPV4: begin
          extract_phv.ip_valid = 1'b1;
          extract_phv.ip_offset = select_extract_offset;
          extract_phv.ip = ipv4_fields(select_extract_window[IPV4_BYTES-1:0]);
        end
        LAYER_IPV6: begin
          extract_phv.ip_valid = 1'b1;
          extract_phv.ip_offset = select_extract_offset;
          extract_phv.ip = ipv6_fields(select_extract_window[IPV6_BYTES-1:0]);
        end
        LAYER_UDP: begin
          extract_phv.udp_valid = 1'b1;
          extract_phv.udp_offset = select_extract_offset;
          extract_phv.udp = udp_fields(select_extract_window[UDP_BYTES-1:0]);
        end
        LAYER_RTP: begin
          extract_phv.rtp_valid = 1'b1;
          extract_phv.rtp_offset = select_extract_offset;
          extract_phv.rtp = rtp_fields(select_extract_window[RTP_BYTES-1:0]);
        end
        LAYER_COMP: begin
          extract_phv.comp_valid = 1'b1;
          extract_phv.comp_offset = select_extract_offset;
          extract_phv.comp = (COMP_HDR_BYTES * 8)'(select_extract_window[COMP_HDR_BYTES-1:0]);
        end
        LAYER_NONE: begin
        end
        default: begin
        end
      endcase
    end
  end

  // extract stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ctrl   <= '0;
      out_state  <= PARSER_STATE_DONE;
      out_status <= PARSE_OK;
      out_offset <= '0;
    end else if (pipe_en) begin
      out_ctrl   <= select_extract_ctrl;
      out_status <= extract_status;
      if (extract_matched) begin
        out_state  <= extract_next_state;
        out_offset <= extract_end;
      end else begin
        out_state  <= select_extract_state;
        out_offset <= select_extract_offset;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      out_maint     <= select_extract_maint;
      out_phv       <= extract_phv;
      out_lookahead <= extract_next_lookahead;
    end
  end

  // the last layer has no later window to feed
  if (LAST_LAYER) begin : g_header_end
    assign out_header = '0;
  end else begin : g_header_pass
    logic [HDR_W-1:0] select_extract_header;

    always_ff @(posedge clk) begin
      if (pipe_en) begin
        select_extract_header <= in_header;
        out_header            <= select_extract_header;
      end
    end
  end

  function automatic room_t room_of(input frame_len_t room, input logic unlimited);
    room_t result;
    result.bytes = (unlimited || (room >= frame_len_t'(ROOM_BYTES_MAX))) ? 9'(ROOM_BYTES_MAX) :
        9'(room);
    result.words = (unlimited || ((room >> 2) >= frame_len_t'(ROOM_WORDS_MAX))) ?
        5'(ROOM_WORDS_MAX) : 5'(room >> 2);
    result.blocks = (unlimited || ((room >> 3) >= frame_len_t'(ROOM_BLOCKS_MAX))) ?
        9'(ROOM_BLOCKS_MAX) : 9'(room >> 3);
    return result;
  endfunction

  function automatic phv_ip_t ipv4_fields(input logic [IPV4_BYTES-1:0][7:0] window);
    phv_ip_t ip;
    ip          = '0;
    ip.ihl      = window[0][3:0];
    ip.tos      = window[1];
    ip.length   = {window[2], window[3]};
    ip.ip_id    = {window[4], window[5]};
    ip.flags    = window[6][7:5];
    ip.fragment = {window[6][4:0], window[7]};
    ip.ttl      = window[8];
    ip.protocol = window[9];
    ip.checksum = {window[10], window[11]};
    for (int unsigned index = 0; index < IPV4_ADDR_BYTES; index++) begin
      ip.src_addr[8*(IPV4_ADDR_BYTES-1-index)+:8] = window[IPV4_SRC_BYTE+index];
      ip.dst_addr[8*(IPV4_ADDR_BYTES-1-index)+:8] = window[IPV4_DST_BYTE+index];
    end
    return ip;
  endfunction

  function automatic phv_ip_t ipv6_fields(input logic [IPV6_BYTES-1:0][7:0] window);
    phv_ip_t ip;
    ip            = '0;
    ip.version6   = 1'b1;
    ip.tos        = {window[0][3:0], window[1][7:4]};
    ip.flow_label = {window[1][3:0], window[2], window[3]};
    ip.length     = {window[4], window[5]};
    ip.protocol   = window[6];
    ip.ttl        = window[7];
    for (int unsigned index = 0; index < IPV6_ADDR_BYTES; index++) begin
      ip.src_addr[8*(IPV6_ADDR_BYTES-1-index)+:8] = window[IPV6_SRC_BYTE+index];
      ip.dst_addr[8*(IPV6_ADDR_BYTES-1-index)+:8] = window[IPV6_DST_BYTE+index];
    end
    return ip;
  endfunction

  function automatic phv_udp_t udp_fields(input logic [UDP_BYTES-1:0][7:0] window);
    phv_udp_t udp;
    udp.src_port = {window[0], window[1]};
    udp.dst_port = {window[2], window[3]};
    udp.length   = {window[4], window[5]};
    udp.checksum = {window[6], window[7]};
    return udp;
  endfunction

  function automatic phv_rtp_t rtp_fields(input logic [RTP_BYTES-1:0][7:0] window);
    phv_rtp_t rtp;
    rtp.version         = window[0][7:6];
    rtp.padding         = window[0][5];
    rtp.extension       = window[0][4];
    rtp.csrc_count      = window[0][3:0];
    rtp.marker          = window[1][7];
    rtp.payload_type    = window[1][6:0];
    rtp.sequence_number = {window[2], window[3]};
    rtp.timestamp       = {window[4], window[5], window[6], window[7]};
    rtp.ssrc            = {window[8], window[9], window[10], window[11]};
    return rtp;
  endfunction

endmodule
