// a checker reads only the fields its properties name
/* verilator lint_off UNUSEDSIGNAL */
module pmap_ctx_engine_comp_formal_checker
  import pmap_pkg::*;
  import pmap_ctx_pkg::*;
  import pmap_compress_pkg::ctx_comp_prep_t;
  import pmap_compress_pkg::ctx_comp_result_t;
  import pmap_compress_pkg::comp_type_e;
  import pmap_compress_pkg::COMP_KIND_RTP;
  import pmap_compress_pkg::COMP_TYPE_IR;
  import pmap_compress_pkg::COMP_TYPE_IR_DYN;
  import pmap_compress_pkg::COMP_TYPE_COMPRESSED;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                rst_n_sample,
    input logic                                                pipe_en,
    input profile_raw_t                    [1:0][PROFILES-1:0] ctrl_profile_table,
    input format_raw_t                     [1:0][ FORMATS-1:0] ctrl_format_table,
    input pkt_ctrl_t                                           lookup_ctx_ctrl_s20,
    input pmap_lookup_pkg::lookup_result_t                     lookup_ctx_result_s20,
    input maint_t                                              lookup_ctx_maint_s20,
    input ctx_comp_prep_t                                      compress_ctx_prep_s23,
    input ctx_comp_result_t                                    ctx_compress_result_s25,
    input logic                                                ctx_ctrl_readout_valid,
    input ctx_word_t                                           ctx_ctrl_readout_state,
    input logic                                                ctx_ctrl_readout_error,
    input global_count_mask_t                                  ctx_ctrl_fb_count
);

  localparam int unsigned INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned KEY_PROFILE_LSB = 16;
  localparam int unsigned KEY_MODE_LSB = 19;
  localparam logic [13:0] UNACK_MAX = 14'h3fff;
  localparam int unsigned SN_WHOLE = 16;
  localparam int unsigned TS_WHOLE = 32;
  localparam int unsigned TS_IMPLIED_WIDTH = 16;
  localparam logic [31:0] TS_IMPLIED_OFFSET = 32'd32768;

  // profile and format table fields
  localparam int unsigned PROFILE_LOSS_LSB = 8;
  localparam int unsigned PROFILE_PACKETS_LSB = 32;
  localparam int unsigned PROFILE_TIME_LSB = 48;
  localparam int unsigned PROFILE_IR_LSB = 128;
  localparam int unsigned PROFILE_IR_DYN_LSB = 132;
  localparam int unsigned FORMAT_K_SN_LSB = 8;
  localparam int unsigned FORMAT_K_TS_LSB = 16;
  localparam int unsigned FORMAT_P_SN_LSB = 32;
  localparam int unsigned FORMAT_P_TS_LSB = 40;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic                 compress;
    logic                 learned;
    logic                 insert;
    logic                 insert_comp;
    logic                 feedback;
    fb_element_t          element;
    logic                 decompress;
    logic                 readout;
    logic                 readout_error;
    logic                 bank;
    logic [PROFILE_W-1:0] profile;
    logic [15:0]          now;
    index_t               index;
  } operation_t;

  typedef struct packed {
    logic [31:0] high;
    logic [31:0] low;
  } window_t;

  // compressor context as the specification describes it, with whole-width windows
  typedef struct packed {
    logic [1:0]  machine;
    logic [4:0]  update_repeat;
    logic [4:0]  offset_repeat;
    logic [4:0]  block_count;
    logic        df;
    logic        padding;
    logic        checksum_present;
    logic [6:0]  payload_type;
    logic [15:0] refresh_count;
    logic [15:0] refresh_time;
    window_t     sn_current;
    window_t     sn_previous;
    window_t     ts_current;
    window_t     ts_previous;
    logic [15:0] dts;
    logic [15:0] did;
    logic [15:0] residue;
    logic [7:0]  tos;
    logic [7:0]  ttl;
    logic [1:0]  mode;
    logic [3:0]  tag;
    logic [15:0] pending;
    logic [13:0] unack;
    logic [15:0] sent_high;
  } held_t;

  typedef struct packed {
    logic [1:0]          machine;
    comp_type_e          packet_type;
    logic [FORMAT_W-1:0] format;
    logic [15:0]         sn;
    logic [15:0]         did;
    held_t               next;
    logic                stale;
    logic                mode_change;
  } step_t;

  function automatic logic [31:0] field_mask(input int unsigned width);
    return (width >= 32) ? 32'hffff_ffff : ((32'd1 << width) - 32'd1);
  endfunction

  function automatic logic above(input logic [31:0] b, input logic [31:0] a,
                                 input int unsigned width);
    return ((b - a) & field_mask(width)) < (32'd1 << (width - 1));
  endfunction

  function automatic logic [31:0] offset_of(input logic [7:0] p);
    return {{24{p[7]}}, p};
  endfunction

  // conservative range, then the width rule
  function automatic window_t range_of(input window_t current, input window_t previous,
                                       input logic current_used, input int unsigned width);
    window_t range;
    range = previous;
    if (current_used) begin
      if (!above(current.low, previous.low, width)) begin
        range.low = current.low;
      end
      if (above(current.high, previous.high, width)) begin
        range.high = current.high;
      end
    end
    return range;
  endfunction

  function automatic logic fits(input logic [31:0] value, input window_t range,
                                input logic [31:0] p, input int unsigned k,
                                input int unsigned width);
    logic [31:0] a;
    logic [31:0] b;
    a = (value - range.high + p) & field_mask(width);
    b = (value - range.low + p) & field_mask(width);
    return (k >= width) || ((a <= b) && (b <= field_mask(k)));
  endfunction

  // a value joins the current block, which closes at a count of L or more
  function automatic held_t join_block(input held_t held, input logic [31:0] sn,
                                       input logic [31:0] ts, input logic [4:0] loss_window,
                                       input logic reliable);
    held_t next;
    next = held;
    if (held.block_count == '0) begin
      next.sn_current = '{high: sn, low: sn};
      next.ts_current = '{high: ts, low: ts};
    end else begin
      if (!above(sn, held.sn_current.low, SN_WHOLE)) begin
        next.sn_current.low = sn;
      end
      if (above(sn, held.sn_current.high, SN_WHOLE)) begin
        next.sn_current.high = sn;
      end
      if (!above(ts, held.ts_current.low, TS_WHOLE)) begin
        next.ts_current.low = ts;
      end
      if (above(ts, held.ts_current.high, TS_WHOLE)) begin
        next.ts_current.high = ts;
      end
    end
    next.block_count = held.block_count + 1'b1;
    if (reliable) begin
      // in R the block grows to L and only a confirming ACK closes it
      if (held.block_count >= loss_window) begin
        next.block_count = held.block_count;
      end
    end else if ((6'(held.block_count) + 6'd1) >= 6'(loss_window)) begin
      next.sn_previous = next.sn_current;
      next.ts_previous = next.ts_current;
      next.block_count = '0;
    end
    return next;
  endfunction

  // one compression packet, processed alone
  function automatic step_t compress_step(input held_t found, input logic learned,
                                          input ctx_comp_prep_t prep, input profile_raw_t profile,
                                          input format_raw_t [FORMATS-1:0] formats,
                                          input logic [15:0] now);
    step_t                  step;
    held_t                  held;
    held_t                  start;
    held_t                  after;
    logic                   rtp;
    logic    [         4:0] loss_window;
    logic    [        15:0] packets;
    logic    [        15:0] period;
    logic    [        15:0] sn;
    logic    [        31:0] ts;
    logic    [        15:0] residue;
    logic    [        15:0] dts;
    logic    [        15:0] did;
    logic                   due;
    logic                   found_format;
    logic    [FORMAT_W-1:0] chosen;
    logic                   carries_offsets;
    logic                   applied;
    window_t                sn_range;
    window_t                ts_range;
    logic    [ FORMATS-1:0] fit;
    logic                   reliable;
    logic                   limit;
    logic                   sent_past;
    logic    [        15:0] change_pending;

    rtp                    = prep.kind == COMP_KIND_RTP;
    loss_window            = profile[PROFILE_LOSS_LSB+:5];
    packets                = profile[PROFILE_PACKETS_LSB+:16];
    period                 = profile[PROFILE_TIME_LSB+:16];

    // start state from the packet's own fields; a master sequence starts at SN 0
    start                  = '0;
    start.machine          = MACHINE_NONE;
    start.update_repeat    = loss_window;
    start.refresh_time     = now;
    start.sn_current       = rtp ? '{high: 32'(prep.sn), low: 32'(prep.sn)} : '0;
    start.sn_previous      = start.sn_current;
    start.ts_current       = rtp ? '{high: prep.ts_scaled, low: prep.ts_scaled} : '0;
    start.ts_previous      = start.ts_current;
    start.dts              = rtp ? prep.ts_scaled[15:0] - prep.sn : '0;
    start.did              = prep.ipv6 ? '0 : (rtp ? prep.ip_id - prep.sn : prep.ip_id);
    start.residue          = rtp ? prep.residue : 16'hffff;
    start.df               = prep.dynamic.df;
    start.padding          = prep.dynamic.padding;
    start.checksum_present = prep.dynamic.checksum_present;
    start.payload_type     = prep.dynamic.payload_type;
    start.tos              = prep.dynamic.tos;
    start.ttl              = prep.dynamic.ttl;
    start.mode             = FB_MODE_U;
    start.tag              = next_tag(found.tag);
    start.pending          = rtp ? prep.sn : '0;
    start.sent_high        = start.pending;

    held                   = found;
    if (learned || ((found.machine == MACHINE_NONE) && (found.update_repeat == '0))) begin
      held = start;
    end

    // the packet's sequence fields
    sn = rtp ? prep.sn : held.residue + 1'b1;
    ts = rtp ? prep.ts_scaled : '0;
    residue = rtp ? prep.residue : sn;
    dts = rtp ? ts[15:0] - sn : '0;
    did = prep.ipv6 ? '0 : prep.ip_id - sn;

    // changes, refresh and the packet type; a change sets the pending SN past the highest SN sent
    sn_range = range_of(held.sn_current, held.sn_previous, held.block_count != '0, SN_WHOLE);
    ts_range = range_of(held.ts_current, held.ts_previous, held.block_count != '0, TS_WHOLE);
    sent_past = above({16'd0, sn}, {16'd0, held.sent_high + 16'd1}, SN_WHOLE);
    change_pending = sent_past ? sn : held.sent_high + 16'd1;
    if ((prep.dynamic.tos != held.tos) || (prep.dynamic.ttl != held.ttl) ||
        (prep.dynamic.df != held.df) ||
        (prep.dynamic.checksum_present != held.checksum_present) ||
        (prep.dynamic.padding != held.padding) ||
        (prep.dynamic.payload_type != held.payload_type) || (rtp && (residue != held.residue))) begin
      held.update_repeat = loss_window;
      if (held.machine == MACHINE_FULL) begin
        held.machine = MACHINE_STATIC;
      end
      held.unack   = '0;
      held.pending = change_pending;
    end
    if (prep.dynamic.checksum_present != held.checksum_present) begin
      held.machine = MACHINE_NONE;
    end
    if ((dts != held.dts) || (did != held.did)) begin
      held.offset_repeat = loss_window;
      held.pending = change_pending;
    end
    reliable = held.mode == FB_MODE_R;
    limit = reliable && (held.machine == MACHINE_FULL) && (held.unack == UNACK_MAX);
    due = ((packets != '0) && ((held.refresh_count == '0) || (held.refresh_count >= packets))) ||
        ((period != '0) && ((now - held.refresh_time) >= period));

    for (int unsigned format = 0; format < FORMATS; format++) begin
      logic [4:0] k_sn;
      logic [5:0] k_ts;
      logic       ts_fit;
      k_sn = formats[format][FORMAT_K_SN_LSB+:5];
      k_ts = formats[format][FORMAT_K_TS_LSB+:6];
      if (!rtp) begin
        ts_fit = 1'b1;
      end else if (k_ts == '0) begin
        ts_fit = (dts == held.dts) &&
            fits(ts, ts_range, TS_IMPLIED_OFFSET, TS_IMPLIED_WIDTH, TS_WHOLE);
      end else begin
        ts_fit =
            fits(ts, ts_range, offset_of(formats[format][FORMAT_P_TS_LSB+:8]), 32'(k_ts), TS_WHOLE);
      end
      fit[format] = prep.format_eligible[format] && (k_sn != '0) && (k_sn <= 5'd16) &&
          ((k_ts <= 6'd16) || (k_ts == 6'd32)) &&
          ((held.offset_repeat == '0) || prep.format_offsets[format]) &&
          fits({16'd0, sn}, sn_range, offset_of(formats[format][FORMAT_P_SN_LSB+:8]), 32'(k_sn),
               SN_WHOLE) && ts_fit;
    end
    found_format = 1'b0;
    chosen = '0;
    for (int unsigned format = FORMATS; format > 0; format--) begin
      if (fit[format-1]) begin
        found_format = 1'b1;
        chosen = FORMAT_W'(format - 1);
      end
    end

    step.machine = held.machine;
    step.sn = sn;
    step.did = did;
    if ((held.machine == MACHINE_NONE) || due) begin
      step.packet_type = COMP_TYPE_IR;
      step.format = profile[PROFILE_IR_LSB+:FORMAT_W];
      carries_offsets = 1'b1;
      applied = !prep.growth_ir;
    end else if ((held.machine == MACHINE_STATIC) || !found_format) begin
      step.packet_type = COMP_TYPE_IR_DYN;
      step.format = profile[PROFILE_IR_DYN_LSB+:FORMAT_W];
      carries_offsets = 1'b1;
      applied = !prep.growth_ir_dyn;
    end else begin
      step.packet_type = COMP_TYPE_COMPRESSED;
      step.format = chosen;
      carries_offsets = prep.format_offsets[chosen];
      applied = !prep.growth_format[chosen];
    end

    // the update
    after = join_block(held, {16'd0, sn}, ts, loss_window, reliable);
    after.df = prep.dynamic.df;
    after.padding = prep.dynamic.padding;
    after.checksum_present = prep.dynamic.checksum_present;
    after.payload_type = prep.dynamic.payload_type;
    after.tos = prep.dynamic.tos;
    after.ttl = prep.dynamic.ttl;
    after.dts = dts;
    after.did = did;
    after.residue = residue;
    if (sent_past) begin
      after.sent_high = sn;
    end
    if ((packets == '0) || ((17'(held.refresh_count) + 17'd1) >= 17'(packets))) begin
      after.refresh_count = '0;
    end else begin
      after.refresh_count = held.refresh_count + 1'b1;
    end
    if (step.packet_type == COMP_TYPE_IR) begin
      after.refresh_time = now;
    end
    if (!reliable && (step.packet_type != COMP_TYPE_COMPRESSED) && (held.update_repeat != '0)) begin
      after.update_repeat = held.update_repeat - 1'b1;
      if (after.update_repeat == '0) begin
        after.machine = MACHINE_FULL;
      end
    end
    if (!reliable && carries_offsets && (held.offset_repeat != '0)) begin
      after.offset_repeat = held.offset_repeat - 1'b1;
    end
    if (held.unack != UNACK_MAX) begin
      after.unack = held.unack + 1'b1;
    end
    if (limit) begin
      after.machine       = MACHINE_STATIC;
      after.update_repeat = loss_window;
      after.sn_current    = '{high: {16'd0, sn}, low: {16'd0, sn}};
      after.sn_previous   = after.sn_current;
      after.ts_current    = '{high: ts, low: ts};
      after.ts_previous   = after.ts_current;
      after.block_count   = '0;
      after.pending       = after.sent_high + 1'b1;
      after.unack         = '0;
    end
    if (reliable && (held.machine == MACHINE_STATIC) &&
        (after.unack >= {8'd0, loss_window, 1'b0})) begin
      after.machine = MACHINE_NONE;
    end

    // a packet passed for growth leaves the state as it found it
    if (applied) begin
      step.next = after;
    end else begin
      step.next = learned ? start : found;
    end
    step.stale = 1'b0;
    step.mode_change = 1'b0;
    return step;
  endfunction

  // one feedback element
  function automatic step_t element_step(input held_t found, input fb_element_t element,
                                         input profile_raw_t profile);
    step_t        step;
    held_t        held;
    logic  [ 4:0] loss_window;
    logic         zero_nack;
    logic  [ 1:0] asked;
    logic         acting;
    logic         confirm;
    logic  [15:0] high;
    step = '0;
    held = found;
    loss_window = profile[PROFILE_LOSS_LSB+:5];
    high = held.sent_high;
    zero_nack = (element.kind == FB_STATIC_NACK) && (element.incarnation == '0);
    if ((element.incarnation != held.tag) && !zero_nack) begin
      step.stale = 1'b1;
    end else begin
      asked = zero_nack ? held.mode : element.mode;
      if (asked != held.mode) begin
        step.mode_change = 1'b1;
        held.mode = asked;
        if (held.machine == MACHINE_FULL) begin
          held.machine = MACHINE_STATIC;
        end
        held.update_repeat = loss_window;
        held.pending = high + 1'b1;
        held.unack = '0;
      end
      acting = (held.mode == FB_MODE_O) || (held.mode == FB_MODE_R);
      confirm = acting && (element.kind == FB_ACK) &&
          above({16'd0, element.sn}, {16'd0, held.pending}, SN_WHOLE) &&
          above({16'd0, high}, {16'd0, element.sn}, SN_WHOLE);
      if (confirm) begin
        held.machine = MACHINE_FULL;
        held.update_repeat = '0;
        held.pending = element.sn;
        held.unack = '0;
        if (held.mode == FB_MODE_R) begin
          held.offset_repeat = '0;
          if ((held.block_count != '0) && above(
                  {16'd0, element.sn}, held.sn_current.low, SN_WHOLE
              ) && above(
                  held.sn_current.high, {16'd0, element.sn}, SN_WHOLE
              ) && above(
                  {16'd0, element.sn}, held.sn_previous.high + 32'd1, SN_WHOLE
              )) begin
            held.sn_previous = held.sn_current;
            held.ts_previous = held.ts_current;
            held.block_count = '0;
          end
        end
      end else if (acting && (element.kind == FB_ACK) && !step.mode_change) begin
        step.stale = 1'b1;
      end
      if (acting && (element.kind == FB_NACK)) begin
        if (held.machine == MACHINE_FULL) begin
          held.machine = MACHINE_STATIC;
        end
        held.update_repeat = loss_window;
        held.pending = high + 1'b1;
        held.unack = '0;
      end
      if (acting && (element.kind == FB_STATIC_NACK)) begin
        held.machine = MACHINE_NONE;
        held.update_repeat = loss_window;
        held.pending = high + 1'b1;
        held.unack = '0;
      end
    end
    step.next = held;
    return step;
  endfunction

  // state word layout of the specification
  function automatic ctx_word_t pack_held(input held_t held);
    ctx_word_t word;
    word          = '0;
    word[1:0]     = held.machine;
    word[8:4]     = held.update_repeat;
    word[13:9]    = held.offset_repeat;
    word[18:14]   = held.block_count;
    word[22]      = held.df;
    word[23]      = held.padding;
    word[24]      = held.checksum_present;
    word[31:25]   = held.payload_type;
    word[47:32]   = held.refresh_count;
    word[63:48]   = held.refresh_time;
    word[79:64]   = held.sn_current.low[15:0];
    word[95:80]   = held.sn_current.high[15:0];
    word[111:96]  = held.sn_previous.low[15:0];
    word[127:112] = held.sn_previous.high[15:0];
    word[159:128] = held.ts_current.low;
    word[191:160] = held.ts_current.high;
    word[223:192] = held.ts_previous.low;
    word[255:224] = held.ts_previous.high;
    word[271:256] = held.dts;
    word[287:272] = held.did;
    word[303:288] = held.residue;
    word[311:304] = held.tos;
    word[319:312] = held.ttl;
    word[3:2]     = held.mode;
    word[21:20]   = held.unack[13:12];
    word[335:320] = held.pending;
    word[339:336] = held.tag;
    word[351:340] = held.unack[11:0];
    word[367:352] = held.sent_high;
    return word;
  endfunction

  // An empty current block is never read, so its ends are left out of the readout check.
  function automatic ctx_word_t readout_mask(input held_t held, input logic tag_known);
    ctx_word_t mask;
    mask = '1;
    if (!tag_known) begin
      mask[339:336] = '0;
    end
    if (held.block_count == '0) begin
      mask[95:64]   = '0;
      mask[191:128] = '0;
    end
    return mask;
  endfunction

  // s20: classification from the engine's inputs
  operation_t op_s20;
  ctx_id_t    ctx_id_s20;
  logic       packet_s20;

  assign ctx_id_s20 = lookup_ctx_result_s20.ctx_id;
  assign packet_s20 = lookup_ctx_ctrl_s20.valid && (lookup_ctx_ctrl_s20.maint_op == MAINT_NONE) &&
      !lookup_ctx_ctrl_s20.drop && lookup_ctx_result_s20.ctx_valid;

  always_comb begin
    op_s20 = '0;
    op_s20.index = ctx_id_s20[CTX_STASH_FLAG_BIT] ?
        index_t'(TABLE_LOCATIONS + 32'(ctx_id_s20[STASH_W-1:0])) :
        index_t'(ctx_id_s20[LOCATION_W-1:0]);
    op_s20.learned = lookup_ctx_result_s20.learned;
    op_s20.compress = packet_s20 && (lookup_ctx_ctrl_s20.mode == MODE_COMPRESS);
    op_s20.decompress = packet_s20 && (lookup_ctx_ctrl_s20.mode == MODE_DECOMPRESS);
    op_s20.insert = lookup_ctx_ctrl_s20.valid && (lookup_ctx_ctrl_s20.maint_op == MAINT_INSERT) &&
        lookup_ctx_result_s20.ctx_valid;
    op_s20.insert_comp = mode_e'(lookup_ctx_result_s20.key[KEY_MODE_LSB+:2]) == MODE_COMPRESS;
    op_s20.feedback = lookup_ctx_ctrl_s20.valid &&
        (lookup_ctx_ctrl_s20.maint_op == MAINT_FEEDBACK) && lookup_ctx_result_s20.ctx_valid;
    op_s20.element = lookup_ctx_maint_s20.key[FB_W-1:0];
    op_s20.readout = lookup_ctx_ctrl_s20.valid && (lookup_ctx_ctrl_s20.maint_op == MAINT_READOUT);
    op_s20.readout_error = lookup_ctx_result_s20.readout_error;
    op_s20.bank = lookup_ctx_ctrl_s20.bank;
    op_s20.profile = lookup_ctx_result_s20.key[KEY_PROFILE_LSB+:PROFILE_W];
    op_s20.now = lookup_ctx_ctrl_s20.tod_sample[31:16];
  end

  // s20 to s25
  operation_t [CTX_WRITE_STAGE:CTX_FIRST_STAGE] op_q;
  operation_t [CTX_WRITE_STAGE-1:CTX_READ_STAGE] op_r;
  operation_t op_write_r;
  ctx_comp_prep_t [CTX_WRITE_STAGE:CTX_LOOP_STAGE] prep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r <= '0;
    end else if (pipe_en) begin
      op_r <= op_q[CTX_WRITE_STAGE-2:CTX_FIRST_STAGE];
    end
  end

  // The operation leaving S25 on the first edge after an assertion still writes its state, as
  // the store does, so its stage clears on the sampled reset.
  always_ff @(posedge clk) begin
    if (!rst_n_sample) begin
      op_write_r <= '0;
    end else if (pipe_en) begin
      op_write_r <= op_q[CTX_WRITE_STAGE-1];
    end
  end

  assign op_q[CTX_FIRST_STAGE] = op_s20;
  assign op_q[CTX_WRITE_STAGE-1:CTX_READ_STAGE] = op_r;
  assign op_q[CTX_WRITE_STAGE] = op_write_r;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      prep_q <= {prep_q[CTX_LOOP_STAGE], compress_ctx_prep_s23};
    end
  end

  operation_t     op_s25;
  ctx_comp_prep_t prep_s25;
  logic           check_s25;
  logic           comp_op_s25;

  assign op_s25      = op_q[CTX_WRITE_STAGE];
  assign prep_s25    = prep_q[CTX_WRITE_STAGE];
  assign check_s25   = rst_n && rst_n_sample && pipe_en;
  assign comp_op_s25 = op_s25.compress && prep_s25.valid;

  // sequential compressor reference, one operation at a time at S25
  // A tag is known once a decompression insert has zeroed its location; an element on a
  // context whose tag is not known leaves its state unknown.
  logic [CONTEXTS-1:0] known_q;
  logic [CONTEXTS-1:0] tag_known_q;
  held_t [CONTEXTS-1:0] held_q;

  held_t found;
  logic found_known;
  logic found_tag_known;
  step_t step;
  step_t element;
  held_t inserted;
  logic expect_known;
  logic expect_tag_known;

  assign found = held_q[op_s25.index];
  assign found_known = known_q[op_s25.index];
  assign found_tag_known = tag_known_q[op_s25.index];
  assign step = compress_step(
      found,
      op_s25.learned,
      prep_s25,
      ctrl_profile_table[op_s25.bank][op_s25.profile],
      ctrl_format_table[op_s25.bank],
      op_s25.now
  );
  assign element = element_step(
      found, op_s25.element, ctrl_profile_table[op_s25.bank][op_s25.profile]
  );

  always_comb begin
    inserted = '0;
    inserted.tag = op_s25.insert_comp ? next_tag(found.tag) : '0;
    expect_known = found_known;
    expect_tag_known = found_tag_known;
    if (op_s25.insert) begin
      expect_known = 1'b1;
      expect_tag_known = !op_s25.insert_comp || found_tag_known;
    end else if (comp_op_s25 && op_s25.learned) begin
      expect_known = 1'b1;
    end else if (op_s25.feedback) begin
      expect_known = found_known && found_tag_known;
    end else if (op_s25.decompress) begin
      expect_known = 1'b0;
      expect_tag_known = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q     <= '0;
      tag_known_q <= '0;
    end else if (pipe_en) begin
      known_q[op_s25.index]     <= expect_known;
      tag_known_q[op_s25.index] <= expect_tag_known;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      if (op_s25.insert) begin
        held_q[op_s25.index] <= inserted;
      end else if (comp_op_s25) begin
        held_q[op_s25.index] <= step.next;
      end else if (op_s25.feedback) begin
        held_q[op_s25.index] <= element.next;
      end
    end
  end

  // element counts, seen the cycle after an enabled element
  logic               counts_checked_q;
  global_count_mask_t counts_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_checked_q  <= 1'b0;
      counts_expected_q <= '0;
    end else begin
      counts_checked_q  <= !pipe_en || !op_s25.feedback || (found_known && found_tag_known);
      counts_expected_q <= '0;
      if (pipe_en && op_s25.feedback) begin
        counts_expected_q[GCNT_FB_IGNORE_STALE] <= element.stale;
        counts_expected_q[GCNT_MODE_CHANGES]    <= element.mode_change;
      end
    end
  end

  logic counts_agree;

  assign counts_agree = !counts_checked_q || (ctx_ctrl_fb_count == counts_expected_q);

  // results the engine gives at S25
  logic result_agrees;
  logic readout_agrees;
  logic compared;

  assign compared = comp_op_s25 && (found_known || op_s25.learned);

  always_comb begin
    result_agrees = ctx_compress_result_s25.valid == comp_op_s25;
    if (compared) begin
      result_agrees &= (ctx_compress_result_s25.state == step.machine) &&
          (ctx_compress_result_s25.packet_type == step.packet_type) &&
          (ctx_compress_result_s25.format == step.format) &&
          (ctx_compress_result_s25.sn == step.sn) && (ctx_compress_result_s25.did == step.did) &&
          (ctx_compress_result_s25.mode == fb_mode_e'(step.next.mode)) &&
          (!found_tag_known || (ctx_compress_result_s25.incarnation == step.next.tag));
    end

    readout_agrees = 1'b1;
    if (op_s25.readout && !op_s25.readout_error && found_known) begin
      readout_agrees = ((ctx_ctrl_readout_state ^ pack_held(found)) &
                        readout_mask(found, found_tag_known)) == '0;
    end
  end

  // Each property is one expression, so the formal harness proves this same text.
  compress_sequential :
  assert property (@(posedge clk) !check_s25 || result_agrees)
  else
    $error(
        "pmap_ctx_engine: compression on context %0d gave type %0d format %0d, expected %0d %0d",
        op_s25.index,
        ctx_compress_result_s25.packet_type,
        ctx_compress_result_s25.format,
        step.packet_type,
        step.format
    );

  compress_readout_sequential :
  assert property (@(posedge clk) !check_s25 || readout_agrees)
  else
    $error(
        "pmap_ctx_engine: readout of compressor context %0d differs from sequential processing",
        op_s25.index
    );

  element_counts_sequential :
  assert property (@(posedge clk) !rst_n || counts_agree)
  else
    $error("pmap_ctx_engine: element counts %b, expected %b", ctx_ctrl_fb_count, counts_expected_q);

  // reach: same-context packets back to back, compressed and after a refresh or a restart
  operation_t op_s26_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s26_q <= '0;
    end else if (pipe_en) begin
      op_s26_q <= op_s25;
    end
  end

  compress_back_to_back :
  cover property (@(posedge clk) check_s25 && compared && op_s26_q.compress &&
                  (op_s26_q.index == op_s25.index) &&
                  (step.packet_type == COMP_TYPE_COMPRESSED));

  element_applied :
  cover property (@(posedge clk) check_s25 && op_s25.feedback && found_known && found_tag_known &&
                  !element.stale);

  compress_readout :
  cover property (@(posedge clk) check_s25 && op_s25.readout && !op_s25.readout_error &&
                  found_known && (found.machine == MACHINE_FULL));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind pmap_ctx_engine pmap_ctx_engine_comp_formal_checker u_pmap_ctx_engine_comp_formal_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rst_n_sample           (rst_n_sample),
    .pipe_en                (pipe_en),
    .ctrl_profile_table     (ctrl_profile_table),
    .ctrl_format_table      (ctrl_format_table),
    .lookup_ctx_ctrl_s20    (lookup_ctx_ctrl_s20),
    .lookup_ctx_result_s20  (lookup_ctx_result_s20),
    .lookup_ctx_maint_s20   (lookup_ctx_maint_s20),
    .compress_ctx_prep_s23  (compress_ctx_prep_s23),
    .ctx_compress_result_s25(ctx_compress_result_s25),
    .ctx_ctrl_readout_valid (ctx_ctrl_readout_valid),
    .ctx_ctrl_readout_state (ctx_ctrl_readout_state),
    .ctx_ctrl_readout_error (ctx_ctrl_readout_error),
    .ctx_ctrl_fb_count      (ctx_ctrl_fb_count)
);
