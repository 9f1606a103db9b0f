module pmap_ctx_engine_track
  import pmap_ctx_pkg::*;
#(
    parameter type value_t = ctx_value_t,
    parameter type gaps_t  = ctx_gaps_t,
    parameter type track_t = ctx_track_t
) (
    input  track_t row_track,
    input  logic   block_fresh,
    input  logic   block_complete,
    input  logic   block_empty_next,
    input  value_t value,
    input  value_t value_delta,
    input  value_t value_delta_negated,
    input  logic   move_anchor,
    output track_t next_track
);

  localparam int unsigned VALUE_W = $bits(value_t);

  // serial order over the field's own width
  function automatic logic above(input value_t difference);
    return !difference[VALUE_W-1];
  endfunction

  // ends of the windows a joining value can leave
  typedef enum logic [2:0] {
    END_PREVIOUS_LOW  = 3'd0,
    END_PREVIOUS_HIGH = 3'd1,
    END_CURRENT_LOW   = 3'd2,
    END_CURRENT_HIGH  = 3'd3,
    END_VALUE         = 3'd4
  } end_e;

  // the row's own range is the fit test's, not the join's
  /* verilator lint_off UNUSEDSIGNAL */
  gaps_t gaps;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gaps = row_track.gaps;

  // every difference the join needs, each one add from the row's gaps
  value_t value_less_current_low;
  value_t value_less_current_high;
  value_t value_less_previous_low;
  value_t value_less_previous_high;
  value_t current_low_less_previous_low;
  value_t current_high_less_previous_high;
  value_t previous_high_less_previous_low;
  value_t previous_high_less_current_low;
  value_t current_high_less_previous_low;
  value_t current_high_less_current_low;
  value_t previous_high_less_value;
  value_t current_high_less_value;

  assign value_less_current_low = value_delta + gaps.current_low;
  assign value_less_current_high = value_delta + gaps.current_high;
  assign value_less_previous_low = value_delta + gaps.previous_low;
  assign value_less_previous_high = value_delta + gaps.previous_high;
  assign current_low_less_previous_low = gaps.previous_low - gaps.current_low;
  assign current_high_less_previous_high = gaps.previous_high - gaps.current_high;
  assign previous_high_less_previous_low = gaps.previous_low - gaps.previous_high;
  assign previous_high_less_current_low = gaps.current_low - gaps.previous_high;
  assign current_high_less_previous_low = gaps.previous_low - gaps.current_high;
  assign current_high_less_current_low = gaps.current_low - gaps.current_high;
  assign previous_high_less_value = value_delta_negated - gaps.previous_high;
  assign current_high_less_value = value_delta_negated - gaps.current_high;

  // current block after the join
  end_e current_low_end;
  end_e current_high_end;

  assign current_low_end = (block_fresh || !above(
      value_less_current_low
  )) ? END_VALUE : END_CURRENT_LOW;
  assign current_high_end = (block_fresh || above(
      value_less_current_high
  )) ? END_VALUE : END_CURRENT_HIGH;

  // previous block and conservative range after the join
  end_e previous_low_end;
  end_e previous_high_end;
  end_e low_end;
  end_e high_end;
  logic current_low_above;
  logic current_high_above;

  assign previous_low_end = block_complete ? current_low_end : END_PREVIOUS_LOW;
  assign previous_high_end = block_complete ? current_high_end : END_PREVIOUS_HIGH;

  assign current_low_above = (current_low_end == END_VALUE) ? above(
      value_less_previous_low
  ) : above(
      current_low_less_previous_low
  );
  assign current_high_above = (current_high_end == END_VALUE) ? above(
      value_less_previous_high
  ) : above(
      current_high_less_previous_high
  );

  always_comb begin
    if (block_empty_next) begin
      low_end  = previous_low_end;
      high_end = previous_high_end;
    end else begin
      low_end  = current_low_above ? END_PREVIOUS_LOW : current_low_end;
      high_end = current_high_above ? current_high_end : END_PREVIOUS_HIGH;
    end
  end

  // values and gaps of each end against the new anchor
  function automatic value_t end_value(input end_e end_select);
    value_t result;
    case (end_select)
      END_PREVIOUS_LOW:  result = row_track.previous.low;
      END_PREVIOUS_HIGH: result = row_track.previous.high;
      END_CURRENT_LOW:   result = row_track.current.low;
      END_CURRENT_HIGH:  result = row_track.current.high;
      END_VALUE:         result = value;
      default:           result = value;
    endcase
    return result;
  endfunction

  // The gaps and the span are picked by and-or on one-hot ends. A case here lets synthesis
  // share the add of arms with a common operand and put the late end select ahead of it,
  // which makes the path two adds deep.
  localparam int unsigned END_WAYS = 32'(END_VALUE) + 1;

  typedef logic [END_WAYS-1:0] end_hot_t;

  function automatic end_hot_t end_hot(input end_e end_select);
    end_hot_t hot;
    hot = '0;
    hot[end_select] = 1'b1;
    return hot;
  endfunction

  value_t [END_WAYS-1:0] gap_ways;

  always_comb begin
    gap_ways[END_PREVIOUS_LOW]  = move_anchor ? value_less_previous_low : gaps.previous_low;
    gap_ways[END_PREVIOUS_HIGH] = move_anchor ? value_less_previous_high : gaps.previous_high;
    gap_ways[END_CURRENT_LOW]   = move_anchor ? value_less_current_low : gaps.current_low;
    gap_ways[END_CURRENT_HIGH]  = move_anchor ? value_less_current_high : gaps.current_high;
    gap_ways[END_VALUE]         = move_anchor ? '0 : value_delta_negated;
  end

  function automatic value_t end_gap(input end_e end_select);
    end_hot_t hot;
    value_t   result;
    hot = end_hot(end_select);
    result = '0;
    for (int unsigned way = 0; way < END_WAYS; way++) begin
      result = result | ({VALUE_W{hot[way]}} & gap_ways[way]);
    end
    return result;
  endfunction

  // span by the ends chosen; a high end never comes from a low and the reverse
  function automatic value_t end_span(input end_e high_select, input end_e low_select);
    // the low ends of high and the high ends of low are never read
    /* verilator lint_off UNUSEDSIGNAL */
    end_hot_t high;
    end_hot_t low;
    /* verilator lint_on UNUSEDSIGNAL */
    high = end_hot(high_select);
    low  = end_hot(low_select);
    return ({VALUE_W{high[END_PREVIOUS_HIGH] && low[END_PREVIOUS_LOW]}} &
            previous_high_less_previous_low) |
        ({VALUE_W{high[END_PREVIOUS_HIGH] && low[END_CURRENT_LOW]}} &
         previous_high_less_current_low) |
        ({VALUE_W{high[END_PREVIOUS_HIGH] && low[END_VALUE]}} & previous_high_less_value) |
        ({VALUE_W{high[END_CURRENT_HIGH] && low[END_PREVIOUS_LOW]}} &
         current_high_less_previous_low) |
        ({VALUE_W{high[END_CURRENT_HIGH] && low[END_CURRENT_LOW]}} &
         current_high_less_current_low) |
        ({VALUE_W{high[END_CURRENT_HIGH] && low[END_VALUE]}} & current_high_less_value) |
        ({VALUE_W{high[END_VALUE] && low[END_PREVIOUS_LOW]}} & value_less_previous_low) |
        ({VALUE_W{high[END_VALUE] && low[END_CURRENT_LOW]}} & value_less_current_low);
  endfunction

  always_comb begin
    next_track.current.low        = end_value(current_low_end);
    next_track.current.high       = end_value(current_high_end);
    next_track.previous.low       = end_value(previous_low_end);
    next_track.previous.high      = end_value(previous_high_end);
    next_track.gaps.current_low   = end_gap(current_low_end);
    next_track.gaps.current_high  = end_gap(current_high_end);
    next_track.gaps.previous_low  = end_gap(previous_low_end);
    next_track.gaps.previous_high = end_gap(previous_high_end);
    next_track.gaps.low           = end_gap(low_end);
    next_track.gaps.high          = end_gap(high_end);
    next_track.gaps.span          = end_span(high_end, low_end);
  end

endmodule
