module pmap_deparser
  import pmap_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     pipe_en,
    input  logic                     ingress_hdrbuf_wr_en,
    input  tag_t                     ingress_hdrbuf_wr_addr,
    input  logic         [HDR_W-1:0] ingress_hdrbuf_wr_data,
    input  pkt_ctrl_t                action_deparser_ctrl_s34,
    input  phv_t                     action_deparser_phv_s34,
    input  edit_t                    action_deparser_edit_s34,
    output realign_req_t             deparser_realigner_req_s41
);

  localparam int unsigned REBUILD_BYTES = BEAT_BYTES;
  localparam int unsigned INSERT_W = $clog2(REBUILD_BYTES) + 1;
  localparam int unsigned COUNT_W = HDR_OFFSET_W + 1;
  localparam int unsigned ROTATE_W = $clog2(HDR_BYTES);
  localparam int unsigned ROTATE_FIRST_LEVELS = 3;
  localparam int unsigned IPV6_FIXED_BYTES = 40;
  localparam int unsigned EXPECTED_W = 18;

  typedef logic [HDR_BYTES-1:0][7:0] header_bytes_t;
  typedef logic [HDR_W-1:0] header_vector_t;
  typedef logic [REBUILD_BYTES-1:0][7:0] insert_bytes_t;
  typedef logic [HDR_BYTES-1:0] byte_mask_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [COUNT_W:0] signed_count_t;
  typedef logic [ROTATE_W-1:0] rotate_t;

  // request fields that only travel
  typedef struct packed {
    logic           port;
    tag_t           tag;
    logic           drop;
    pbuf_addr_t     pbuf_start;
    logic           check_length;
    egress_len_t    expected_length;
    axis_user_out_t user;
  } request_side_t;

  // s34: edit decode
  // The deparser takes only the request fields of the per-packet control and
  // header vector; the rest ends here.
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_ctrl_t                               ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  phv_t                                    phv;
  edit_t                                   edit;
  logic                                    packet;
  count_t                                  window_length;
  count_t                                  replace_start;
  count_t                                  replace_end;
  logic          [COMP_HDR_BYTES-1:0][7:0] comp_masked;
  logic          [    EXPECTED_W-1:0]      expected_base;
  logic          [    EXPECTED_W-1:0]      expected_change;
  request_side_t                           side_next;

  assign ctrl = action_deparser_ctrl_s34;
  assign phv = action_deparser_phv_s34;
  assign edit = action_deparser_edit_s34;
  assign packet = ctrl.valid && (ctrl.maint_op == MAINT_NONE);

  always_comb begin
    window_length = count_t'(HDR_BYTES);
    if (ctrl.length_known && (ctrl.frame_length < frame_len_t'(HDR_BYTES))) begin
      window_length = count_t'(ctrl.frame_length);
    end

    case (edit.kind)
      EDIT_COMPRESSED: begin
        replace_start = count_t'(phv.ip_offset);
        replace_end   = count_t'(phv.header_length);
      end
      EDIT_REBUILD: begin
        replace_start = count_t'(phv.comp_offset);
        replace_end   = count_t'(phv.header_length);
      end
      EDIT_KEEP: begin
        replace_start = '0;
        replace_end   = '0;
      end
      default: begin
        replace_start = '0;
        replace_end   = '0;
      end
    endcase

    for (int unsigned index = 0; index < COMP_HDR_BYTES; index++) begin
      comp_masked[index] = (7'(index) < edit.comp_length) ? edit.comp_bytes[8*index+:8] : '0;
    end

    // A rebuilt header states the egress frame length through its IP length field. A compressed
    // one is checked on the ingress frame, which differs from the egress frame by the edit.
    // The two parts are summed and clamped at s35.
    if (edit.kind == EDIT_COMPRESSED) begin
      expected_base   = EXPECTED_W'(phv.ip_offset) + EXPECTED_W'(phv.ip.length);
      expected_change = EXPECTED_W'(edit.comp_length) - EXPECTED_W'(replace_end - replace_start);
    end else begin
      expected_base   = EXPECTED_W'(phv.comp_offset) + EXPECTED_W'(phv.ip.length);
      expected_change = '0;
    end
    if (phv.ip.version6) begin
      expected_base = expected_base + EXPECTED_W'(IPV6_FIXED_BYTES);
    end

    side_next.port = ctrl.port;
    side_next.tag = ctrl.tag;
    side_next.drop = ctrl.drop;
    side_next.pbuf_start = ctrl.pbuf_start;
    side_next.check_length = ((edit.kind == EDIT_REBUILD) || (edit.kind == EDIT_COMPRESSED)) &&
        phv.ip_valid;
    side_next.expected_length = '0;
    side_next.user.user = ctrl.user;
    side_next.user.meta = '0;
    side_next.user.meta.ctx_id = ctrl.ctx_id;
    side_next.user.meta.ctx_valid = ctrl.ctx_valid;
    side_next.user.meta.format = ctrl.format;
    side_next.user.meta.crc_outcome = ctrl.crc_outcome;
    side_next.user.meta.reason = ctrl.reason;
    side_next.user.meta.mode = ctrl.mode;
  end

  // header rebuild and its checksum, s35 and s36
  logic          [INSERT_W-1:0] rebuild_length_s34;
  insert_bytes_t                rebuild_header_s36;

  pmap_deparser_rebuild #(
      .REBUILD_BYTES(REBUILD_BYTES)
  ) u_rebuild (
      .clk                   (clk),
      .pipe_en               (pipe_en),
      .action_rebuild_phv_s34(phv),
      .rebuild_length_s34    (rebuild_length_s34),
      .rebuild_header_s36    (rebuild_header_s36)
  );

  // The source skip equals the kept window end when the new header fits in
  // the window, or the window size plus the length change when it is cut
  // there, so both candidates are prepared here and s35 only picks one.
  count_t              insert_length;
  count_t              tail_length;
  count_t              insert_end;
  signed_count_t       skip_delta;
  signed_count_t       cut_skip;
  logic          [7:0] cut_skip_clamped;
  logic          [7:0] window_skip;

  always_comb begin
    case (edit.kind)
      EDIT_COMPRESSED: insert_length = count_t'(edit.comp_length);
      EDIT_REBUILD:    insert_length = count_t'(rebuild_length_s34);
      EDIT_KEEP:       insert_length = '0;
      default:         insert_length = '0;
    endcase
    tail_length = (window_length > replace_end) ? window_length - replace_end : '0;
    insert_end = replace_start + insert_length;
    skip_delta = signed_count_t'(replace_end) - signed_count_t'(insert_end);
    cut_skip = signed_count_t'(HDR_BYTES) + skip_delta;
    if (cut_skip < 0) begin
      cut_skip_clamped = '0;
    end else if (cut_skip > signed_count_t'(8'hff)) begin
      cut_skip_clamped = '1;
    end else begin
      cut_skip_clamped = $unsigned(cut_skip[7:0]);
    end
    window_skip = (window_length > replace_end) ? window_length[7:0] : replace_end[7:0];
  end

  // s35
  logic                                    packet_s35;
  edit_e                                   kind_s35;
  count_t                                  replace_start_s35;
  count_t                                  insert_end_s35;
  count_t                                  tail_length_s35;
  rotate_t                                 rotate_s35;
  logic          [               7:0]      cut_skip_s35;
  logic          [               7:0]      window_skip_s35;
  logic          [COMP_HDR_BYTES-1:0][7:0] comp_s35;
  logic          [    EXPECTED_W-1:0]      expected_base_s35;
  logic          [    EXPECTED_W-1:0]      expected_change_s35;
  request_side_t                           side_s35;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s35 <= 1'b0;
    end else if (pipe_en) begin
      packet_s35 <= packet;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      kind_s35            <= edit.kind;
      replace_start_s35   <= replace_start;
      insert_end_s35      <= insert_end;
      tail_length_s35     <= tail_length;
      rotate_s35          <= $unsigned(skip_delta[ROTATE_W-1:0]);
      cut_skip_s35        <= cut_skip_clamped;
      window_skip_s35     <= window_skip;
      comp_s35            <= comp_masked;
      expected_base_s35   <= expected_base;
      expected_change_s35 <= expected_change;
      side_s35            <= side_next;
    end
  end

  // header buffer, read two enabled cycles ahead of s37
  logic [HDR_W-1:0] parked_s37;

  pmap_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(HDR_W)
  ) u_hdrbuf (
      .clk     (clk),
      .stage_en(pipe_en),
      .rd_en   (packet_s35),
      .rd_addr (side_s35.tag),
      .rd_data (parked_s37),
      .wr_en   (ingress_hdrbuf_wr_en),
      .wr_addr (ingress_hdrbuf_wr_addr),
      .wr_data (ingress_hdrbuf_wr_data)
  );

  // output lengths
  count_t                         available_length;
  logic                           window_cut;
  logic          [EXPECTED_W-1:0] expected_full;
  request_side_t                  side_s35_next;

  always_comb begin
    available_length = insert_end_s35 + tail_length_s35;
    window_cut = (available_length > count_t'(HDR_BYTES));

    expected_full = expected_base_s35 + expected_change_s35;
    side_s35_next = side_s35;
    side_s35_next.expected_length = (expected_full > EXPECTED_W'({EGRESS_LEN_W{1'b1}})) ?
        '1 : egress_len_t'(expected_full);
  end

  // s36
  logic                                    packet_s36;
  edit_e                                   kind_s36;
  count_t                                  replace_start_s36;
  count_t                                  insert_end_s36;
  logic          [               7:0]      new_length_s36;
  logic          [               7:0]      source_skip_s36;
  rotate_t                                 rotate_s36;
  logic          [COMP_HDR_BYTES-1:0][7:0] comp_s36;
  request_side_t                           side_s36;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s36 <= 1'b0;
    end else if (pipe_en) begin
      packet_s36 <= packet_s35;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      kind_s36          <= kind_s35;
      replace_start_s36 <= replace_start_s35;
      insert_end_s36    <= insert_end_s35;
      new_length_s36    <= window_cut ? 8'(HDR_BYTES) : available_length[7:0];
      source_skip_s36   <= window_cut ? cut_skip_s35 : window_skip_s35;
      rotate_s36        <= rotate_s35;
      comp_s36          <= comp_s35;
      side_s36          <= side_s35_next;
    end
  end

  // inserted header placed after the kept prefix
  insert_bytes_t insert_bytes;
  header_bytes_t insert_placed;
  byte_mask_t    prefix_mask;
  byte_mask_t    tail_mask;

  always_comb begin
    case (kind_s36)
      EDIT_REBUILD:    insert_bytes = rebuild_header_s36;
      EDIT_COMPRESSED: insert_bytes = insert_bytes_t'((REBUILD_BYTES * 8)'(comp_s36));
      EDIT_KEEP:       insert_bytes = '0;
      default:         insert_bytes = '0;
    endcase
    insert_placed = header_bytes_t'(HDR_W'(insert_bytes)) << (8 * replace_start_s36);
    for (int unsigned index = 0; index < HDR_BYTES; index++) begin
      prefix_mask[index] = count_t'(index) < replace_start_s36;
      tail_mask[index] = (count_t'(index) >= insert_end_s36) &&
          (count_t'(index) < count_t'(new_length_s36));
    end
  end

  // s37
  logic                packet_s37;
  header_bytes_t       insert_placed_s37;
  byte_mask_t          prefix_mask_s37;
  byte_mask_t          tail_mask_s37;
  rotate_t             rotate_s37;
  logic          [7:0] new_length_s37;
  logic          [7:0] source_skip_s37;
  request_side_t       side_s37;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s37 <= 1'b0;
    end else if (pipe_en) begin
      packet_s37 <= packet_s36;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      insert_placed_s37 <= insert_placed;
      prefix_mask_s37   <= prefix_mask;
      tail_mask_s37     <= tail_mask;
      rotate_s37        <= rotate_s36;
      new_length_s37    <= new_length_s36;
      source_skip_s37   <= source_skip_s36;
      side_s37          <= side_s36;
    end
  end

  // kept prefix merged, parked tail rotated by its high rotate bits
  header_bytes_t parked;
  header_bytes_t front;
  header_bytes_t tail_coarse;
  rotate_t       rotate_coarse;

  always_comb begin
    parked = header_bytes_t'(parked_s37);
    for (int unsigned index = 0; index < HDR_BYTES; index++) begin
      front[index] = insert_placed_s37[index] | (prefix_mask_s37[index] ? parked[index] : '0);
    end
    rotate_coarse = rotate_s37 &
        {{ROTATE_FIRST_LEVELS{1'b1}}, {(ROTATE_W - ROTATE_FIRST_LEVELS) {1'b0}}};
    tail_coarse = rotate_down(parked, rotate_coarse);
  end

  function automatic header_bytes_t rotate_down(input header_bytes_t bytes, input rotate_t amount);
    header_bytes_t rotated;
    for (int unsigned index = 0; index < HDR_BYTES; index++) begin
      rotated[index] = bytes[(index+32'(amount))%HDR_BYTES];
    end
    return rotated;
  endfunction

  // s38
  logic                packet_s38;
  header_bytes_t       front_s38;
  header_bytes_t       tail_s38;
  byte_mask_t          tail_mask_s38;
  rotate_t             rotate_fine_s38;
  logic          [7:0] new_length_s38;
  logic          [7:0] source_skip_s38;
  request_side_t       side_s38;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s38 <= 1'b0;
    end else if (pipe_en) begin
      packet_s38 <= packet_s37;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      front_s38       <= front;
      tail_s38        <= tail_coarse;
      tail_mask_s38   <= tail_mask_s37;
      rotate_fine_s38 <= rotate_s37 & ~rotate_coarse;
      new_length_s38  <= new_length_s37;
      source_skip_s38 <= source_skip_s37;
      side_s38        <= side_s37;
    end
  end

  // s39
  logic                packet_s39;
  header_bytes_t       front_s39;
  header_bytes_t       tail_s39;
  byte_mask_t          tail_mask_s39;
  logic          [7:0] new_length_s39;
  logic          [7:0] source_skip_s39;
  request_side_t       side_s39;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s39 <= 1'b0;
    end else if (pipe_en) begin
      packet_s39 <= packet_s38;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      front_s39       <= front_s38;
      tail_s39        <= rotate_down(tail_s38, rotate_fine_s38);
      tail_mask_s39   <= tail_mask_s38;
      new_length_s39  <= new_length_s38;
      source_skip_s39 <= source_skip_s38;
      side_s39        <= side_s38;
    end
  end

  // s40: parked bytes after the replaced headers joined
  logic                packet_s40;
  header_bytes_t       header_s40;
  logic          [7:0] new_length_s40;
  logic          [7:0] source_skip_s40;
  request_side_t       side_s40;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_s40 <= 1'b0;
    end else if (pipe_en) begin
      packet_s40 <= packet_s39;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      for (int unsigned index = 0; index < HDR_BYTES; index++) begin
        header_s40[index] <= front_s39[index] | (tail_mask_s39[index] ? tail_s39[index] : '0);
      end
      new_length_s40  <= new_length_s39;
      source_skip_s40 <= source_skip_s39;
      side_s40        <= side_s39;
    end
  end

  // s41 request
  logic         request_valid_s41;
  realign_req_t request_s41;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_s41 <= 1'b0;
    end else if (pipe_en) begin
      request_valid_s41 <= packet_s40;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      request_s41.valid           <= 1'b0;
      request_s41.port            <= side_s40.port;
      request_s41.tag             <= side_s40.tag;
      request_s41.drop            <= side_s40.drop;
      request_s41.pbuf_start      <= side_s40.pbuf_start;
      request_s41.source_skip     <= source_skip_s40;
      request_s41.new_length      <= new_length_s40;
      request_s41.new_header      <= header_vector_t'(header_s40);
      request_s41.check_length    <= side_s40.check_length;
      request_s41.expected_length <= side_s40.expected_length;
      request_s41.user            <= side_s40.user;
    end
  end

  always_comb begin
    deparser_realigner_req_s41       = request_s41;
    deparser_realigner_req_s41.valid = request_valid_s41;
  end

endmodule
