module pmap_tcam_pick #(
    parameter int unsigned ENTRIES  = 16,
    parameter int unsigned RESULT_W = 32
) (
    input  logic [ ENTRIES-1:0]               match,
    input  logic [ ENTRIES-1:0][RESULT_W-1:0] entry_result,
    output logic                              hit,
    output logic [RESULT_W-1:0]               result
);

  logic [ENTRIES-1:0] select;

  // lowest matching index wins
  always_comb begin
    logic lower_match;
    lower_match = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      select[entry] = match[entry] && !lower_match;
      lower_match   = lower_match || match[entry];
    end
  end

  assign hit = |match;

  always_comb begin
    result = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      result = result | ({RESULT_W{select[entry]}} & entry_result[entry]);
    end
  end

endmodule
