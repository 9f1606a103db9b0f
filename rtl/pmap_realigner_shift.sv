module pmap_realigner_shift
  import pmap_pkg::*;
  import pmap_realigner_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        pipe_en,
    input  logic                        port_shift_valid,
    input  realign_slot_t               port_shift_slot,
    input  logic           [DATA_W-1:0] pbuf_shift_rd_data,
    output logic                        shift_mismatch_valid_d4,
    output logic                        shift_egress_valid_d5,
    output logic                        shift_egress_first_d5,
    output tag_t                        shift_egress_tag_d5,
    output beat_t                       shift_egress_beat_d5,
    output axis_user_out_t              shift_egress_user_d5
);

  localparam int unsigned WIDE_BYTES = 2 * BEAT_BYTES;
  localparam int unsigned FINE_W = $clog2(FUNNEL_COARSE_STEP);

  typedef logic signed [SOURCE_LEN_W+1:0] signed_length_t;
  typedef logic [WIDE_BYTES-1:1][7:0] wide_bytes_t;

  // Stage suffixes count enabled cycles from the beat decision. A packet's
  // first beat is decided at S43, so its d5 is S48.

  // d1: decided beat
  logic          valid_d1;
  realign_slot_t slot_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
    end else if (pipe_en) begin
      valid_d1 <= port_shift_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      slot_d1 <= port_shift_slot;
    end
  end

  // output length of the frame, used on its last beat
  signed_length_t out_length;
  funnel_t        last_offset;
  lane_count_t    last_lanes;
  logic           length_mismatch;

  always_comb begin
    out_length = signed_length_t'(slot_d1.source_length) + signed_length_t'(slot_d1.shift);
    last_offset = $unsigned(out_length[BEAT_OFFSET_W-1:0]) - funnel_t'(1);
    last_lanes = lane_count_t'(last_offset) + lane_count_t'(1);
    length_mismatch = slot_d1.check_length &&
        (out_length != signed_length_t'(slot_d1.expected_length));
  end

  // d2: payload data arrives
  logic                        valid_d2;
  logic                        first_d2;
  logic                        last_d2;
  tag_t                        tag_d2;
  lane_count_t                 header_lanes_d2;
  beat_bytes_t                 header_d2;
  funnel_t                     funnel_d2;
  lane_count_t                 last_lanes_d2;
  logic                        mismatch_d2;
  axis_user_out_t              user_d2;
  logic           [DATA_W-1:8] carry_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
    end else if (pipe_en) begin
      valid_d2 <= valid_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      first_d2        <= slot_d1.first;
      last_d2         <= slot_d1.last;
      tag_d2          <= slot_d1.tag;
      header_lanes_d2 <= slot_d1.header_lanes;
      header_d2       <= slot_d1.header;
      funnel_d2       <= slot_d1.funnel;
      last_lanes_d2   <= last_lanes;
      mismatch_d2     <= length_mismatch;
      user_d2         <= slot_d1.user;
    end
  end

  // Byte 0 of the previous beat is never needed because the funnel moves by at
  // least one byte, so only the upper lanes are carried.
  always_ff @(posedge clk) begin
    if (pipe_en && valid_d2) begin
      carry_data_q <= pbuf_shift_rd_data[DATA_W-1:8];
    end
  end

  // coarse funnel steps
  wide_bytes_t wide_data;
  logic [FUNNEL_SPAN_BYTES-1:0][7:0] coarse_data;

  int unsigned coarse_step;

  always_comb begin
    coarse_step = 32'(funnel_d2[BEAT_OFFSET_W-1:FINE_W]);
    wide_data   = wide_bytes_t'({pbuf_shift_rd_data, carry_data_q});
    for (int unsigned lane = 0; lane < FUNNEL_SPAN_BYTES; lane++) begin
      coarse_data[lane] = wide_data[lane+1+FUNNEL_COARSE_STEP*coarse_step];
    end
  end

  // d3
  logic                                        valid_d3;
  logic                                        first_d3;
  logic                                        last_d3;
  tag_t                                        tag_d3;
  lane_count_t                                 header_lanes_d3;
  beat_bytes_t                                 header_d3;
  logic           [           FINE_W-1:0]      fine_d3;
  lane_count_t                                 last_lanes_d3;
  logic                                        mismatch_d3;
  axis_user_out_t                              user_d3;
  logic           [FUNNEL_SPAN_BYTES-1:0][7:0] span_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d3 <= 1'b0;
    end else if (pipe_en) begin
      valid_d3 <= valid_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      first_d3        <= first_d2;
      last_d3         <= last_d2;
      tag_d3          <= tag_d2;
      header_lanes_d3 <= header_lanes_d2;
      header_d3       <= header_d2;
      fine_d3         <= funnel_d2[FINE_W-1:0];
      last_lanes_d3   <= last_lanes_d2;
      mismatch_d3     <= mismatch_d2;
      user_d3         <= user_d2;
      span_d3         <= coarse_data;
    end
  end

  // fine funnel steps
  beat_bytes_t fine_data;
  int unsigned fine_step;

  always_comb begin
    fine_step = 32'(fine_d3);
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      fine_data[lane] = span_d3[lane+fine_step];
    end
  end

  // d4
  logic           valid_d4;
  logic           first_d4;
  logic           last_d4;
  tag_t           tag_d4;
  lane_count_t    header_lanes_d4;
  beat_bytes_t    header_d4;
  lane_count_t    last_lanes_d4;
  logic           mismatch_d4;
  axis_user_out_t user_d4;
  beat_bytes_t    payload_d4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d4 <= 1'b0;
    end else if (pipe_en) begin
      valid_d4 <= valid_d3;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      first_d4        <= first_d3;
      last_d4         <= last_d3;
      tag_d4          <= tag_d3;
      header_lanes_d4 <= header_lanes_d3;
      header_d4       <= header_d3;
      last_lanes_d4   <= last_lanes_d3;
      mismatch_d4     <= mismatch_d3;
      user_d4         <= user_d3;
      payload_d4      <= fine_data;
    end
  end

  assign shift_mismatch_valid_d4 = valid_d4 && last_d4 && mismatch_d4;

  // header merge and keep
  beat_t          beat_merged;
  axis_user_out_t user_merged;

  always_comb begin
    beat_merged.last = last_d4;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      beat_merged.keep[lane] = !last_d4 || (lane_count_t'(lane) < last_lanes_d4);
      if (!beat_merged.keep[lane]) begin
        beat_merged.data[8*lane+:8] = '0;
      end else if (lane_count_t'(lane) < header_lanes_d4) begin
        beat_merged.data[8*lane+:8] = header_d4[lane];
      end else begin
        beat_merged.data[8*lane+:8] = payload_d4[lane];
      end
    end
    user_merged = user_d4;
    user_merged.meta.length_mismatch = last_d4 && mismatch_d4;
  end

  // d5: egress register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_egress_valid_d5 <= 1'b0;
    end else if (pipe_en) begin
      shift_egress_valid_d5 <= valid_d4;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      shift_egress_first_d5 <= first_d4;
      shift_egress_tag_d5   <= tag_d4;
      shift_egress_beat_d5  <= beat_merged;
      shift_egress_user_d5  <= user_merged;
    end
  end

endmodule
