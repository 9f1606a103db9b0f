module pmap_tcam_checker #(
    parameter int unsigned ENTRIES  = 16,
    parameter int unsigned RESULT_W = 32
) (
    input logic [ ENTRIES-1:0]               match,
    input logic [ ENTRIES-1:0][RESULT_W-1:0] entry_result,
    input logic [ ENTRIES-1:0]               select,
    input logic                              hit,
    input logic [RESULT_W-1:0]               result
);

  logic [RESULT_W-1:0] chosen_result;

  always_comb begin
    chosen_result = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (select[entry]) begin
        chosen_result = entry_result[entry];
      end
    end
  end

  // one-hot or empty pick of the lowest match
  always_comb begin
    if (!$isunknown(match)) begin
      a_select_onehot :
      assert final ($onehot0(select))
      else $error("tcam pick selects more than one entry");
      a_select_matches :
      assert final ((select & ~match) == '0)
      else $error("tcam pick selects an entry that does not match");
      a_select_lowest :
      assert final ((match & (select - 1'b1)) == '0)
      else $error("tcam pick skips a lower matching entry");
      a_hit :
      assert final (hit == (select != '0))
      else $error("tcam hit disagrees with the pick");
      a_result :
      assert final (result == chosen_result)
      else $error("tcam result is not the picked entry's");
    end
  end

endmodule

bind pmap_tcam_pick pmap_tcam_checker #(
    .ENTRIES (ENTRIES),
    .RESULT_W(RESULT_W)
) u_tcam_checker (
    .match       (match),
    .entry_result(entry_result),
    .select      (select),
    .hit         (hit),
    .result      (result)
);
