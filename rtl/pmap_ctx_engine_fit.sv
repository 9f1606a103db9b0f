module pmap_ctx_engine_fit
  import pmap_pkg::*;
  import pmap_ctx_pkg::*;
(
    // the window ends of a range are not read here, only its gaps and span
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_gaps_t                       sn_gaps,
    input  ctx_ts_gaps_t                    ts_gaps,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_value_t   [FORMATS-1:0]      sn_offset,
    input  ctx_ts_t      [FORMATS-1:0]      ts_offset,
    input  logic         [FORMATS-1:0][4:0] sn_width,
    input  logic         [FORMATS-1:0][5:0] ts_width,
    output logic         [FORMATS-1:0]      fit
);

  localparam int unsigned SN_WHOLE = 16;
  localparam int unsigned TS_NARROW = 16;
  localparam int unsigned TS_WHOLE = 32;

  // With a = v - high + p and b = v - low + p, a width k below the field's own fits when
  // a, b and the span are all below 2^k, because then b - a equals the span without wrapping.
  function automatic logic sn_narrow_fit(input ctx_value_t to_high, input ctx_value_t to_low,
                                         input ctx_value_t span, input int unsigned width);
    return ((to_high | to_low | span) >> width) == '0;
  endfunction

  function automatic logic ts_narrow_fit(input ctx_ts_t to_high, input ctx_ts_t to_low,
                                         input ctx_ts_t span, input int unsigned width);
    return ((to_high | to_low | span) >> width) == '0;
  endfunction

  for (genvar format = 0; format < FORMATS; format++) begin : g_format
    ctx_value_t sn_to_high;
    ctx_value_t sn_to_low;
    ctx_ts_t    ts_to_high;
    ctx_ts_t    ts_to_low;
    logic       sn_fit;
    logic       ts_fit;

    assign sn_to_high = sn_offset[format] + sn_gaps.high;
    assign sn_to_low  = sn_offset[format] + sn_gaps.low;
    assign ts_to_high = ts_offset[format] + ts_gaps.high;
    assign ts_to_low  = ts_offset[format] + ts_gaps.low;

    always_comb begin
      if (32'(sn_width[format]) >= SN_WHOLE) begin
        sn_fit = 1'b1;
      end else begin
        sn_fit = sn_narrow_fit(sn_to_high, sn_to_low, sn_gaps.span, 32'(sn_width[format]));
      end

      if ((ts_width[format] == '0) || (32'(ts_width[format]) == TS_WHOLE)) begin
        ts_fit = 1'b1;
      end else if (32'(ts_width[format]) <= TS_NARROW) begin
        ts_fit = ts_narrow_fit(ts_to_high, ts_to_low, ts_gaps.span, 32'(ts_width[format]));
      end else begin
        ts_fit = 1'b0;
      end
    end

    assign fit[format] = sn_fit && ts_fit;
  end

endmodule
