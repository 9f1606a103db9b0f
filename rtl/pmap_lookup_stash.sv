module pmap_lookup_stash
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                pipe_en,
    input  epoch_t                                              timebase_epoch,
    input  epoch_t                                              time_stash_epoch_s18,
    input  logic                                                timebase_lookup_clear_valid,
    input  bucket_t                                             timebase_lookup_clear_bucket,
    input  logic                                                timebase_stash_visit_valid,
    input  logic                [    STASH_W-1:0]               timebase_stash_visit_index,
    input  profile_raw_t        [            1:0][PROFILES-1:0] ctrl_profile_table,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_item_t                                        front_item_s17,
    input  lookup_item_t                                        front_item_s18,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lookup_write_t                                       decide_stash_write_s19,
    input  logic                                                newest_stash_match_s18,
    input  lookup_verdict_set_t                                 context_stash_verdict_set_s18,
    output lookup_candidate_t   [STASH_DEPTH-1:0]               stash_decide_candidate_s19,
    output logic                                                stash_decide_found_s19,
    output logic                [    STASH_W-1:0]               stash_decide_index_s19,
    output lookup_word_t                                        stash_decide_word_s19,
    output lookup_context_t                                     stash_decide_context_s19,
    output logic                                                stash_sweep_visit_valid,
    output logic                [    STASH_W-1:0]               stash_sweep_visit_index,
    output epoch_t                                              stash_sweep_visit_epoch,
    output lookup_word_t                                        stash_sweep_visit_word
);

  // newest in-flight write, one copy for the entries and one for the compares
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_write_t write;
  lookup_write_t compare_write;
  /* verilator lint_on UNUSEDSIGNAL */

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write <= '0;
    end else if (pipe_en) begin
      write <= decide_stash_write_s19;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_write <= '0;
    end else if (pipe_en) begin
      compare_write <= decide_stash_write_s19;
    end
  end

  // entries, valid bits reset and words unreset
  logic         [STASH_DEPTH-1:0] entry_valid;
  lookup_word_t [STASH_DEPTH-1:0] entry_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (pipe_en && write.valid && write.location.stash) begin
      entry_valid[write.location.index] <= write.word.valid;
    end
  end

  // The clear pass also empties the words, one entry per cycle, so a readout
  // after reset finds every stash entry zero like the key table.
  always_ff @(posedge clk) begin
    if (pipe_en && timebase_lookup_clear_valid) begin
      for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
        if (32'(timebase_lookup_clear_bucket) == index) begin
          entry_word[index] <= '0;
        end
      end
    end else if (pipe_en && write.valid && write.location.stash) begin
      entry_word[write.location.index] <= write.word;
    end
  end

  // an index past the stash reads as an empty entry
  function automatic lookup_word_t entry_at(input int unsigned index);
    lookup_word_t word;
    word = '0;
    for (int unsigned entry = 0; entry < STASH_DEPTH; entry++) begin
      if (entry == index) begin
        word       = entry_word[entry];
        word.valid = entry_valid[entry];
      end
    end
    return word;
  endfunction

  // S17 compare against the entries as the next stage will hold them
  logic [STASH_DEPTH-1:0] entry_match_s17;
  logic [STASH_DEPTH-1:0] entry_match_s18;

  always_comb begin
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      if (compare_write.valid && compare_write.location.stash && (32'(compare_write.location.index) == index)) begin
        entry_match_s17[index] =
            key_match(compare_write.word, front_item_s17.probe, front_item_s17.key_class);
      end else begin
        entry_match_s17[index] =
            key_match(entry_word[index], front_item_s17.probe, front_item_s17.key_class);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      entry_match_s18 <= entry_match_s17;
    end
  end

  // S18 candidates, with the write issued in this cycle laid over its entry
  logic                                write_here_s18;
  lookup_candidate_t                   write_candidate_s18;
  lookup_candidate_t [STASH_DEPTH-1:0] candidate_s18;
  logic                                location_op_s18;
  logic                                found_s18;
  logic              [    STASH_W-1:0] first_s18;
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_word_t                        first_word_s18;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_here_s18 = compare_write.valid && compare_write.location.stash;
  assign write_candidate_s18.valid = compare_write.word.valid;
  assign write_candidate_s18.match = newest_stash_match_s18;
  assign write_candidate_s18.timed_out = timed_out_signs(
      time_stash_epoch_s18, compare_write.word.expiry
  );
  assign location_op_s18 = (front_item_s18.op == OP_READOUT) ||
      (front_item_s18.op == OP_INVALIDATE);

  always_comb begin
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      if (write_here_s18 && (32'(compare_write.location.index) == index)) begin
        candidate_s18[index] = write_candidate_s18;
      end else begin
        candidate_s18[index].valid = entry_valid[index];
        candidate_s18[index].match = entry_match_s18[index];
        candidate_s18[index].timed_out =
            timed_out_signs(time_stash_epoch_s18, entry_word[index].expiry);
      end
    end
  end

  always_comb begin
    found_s18 = 1'b0;
    first_s18 = '0;
    if (location_op_s18) begin
      found_s18 = front_item_s18.target.stash && !front_item_s18.target_error;
      first_s18 = front_item_s18.target.index;
    end else begin
      for (int index = STASH_DEPTH - 1; index >= 0; index--) begin
        if (candidate_s18[index].valid && candidate_s18[index].match) begin
          found_s18 = 1'b1;
          first_s18 = STASH_W'(unsigned'(index));
        end
      end
    end
  end

  always_comb begin
    first_word_s18 = entry_at(32'(first_s18));
    if (write_here_s18 && (compare_write.location.index == first_s18)) begin
      first_word_s18 = compare_write.word;
    end
  end

  lookup_context_t context_s18;

  assign context_s18 = context_of(
      context_stash_verdict_set_s18,
      ctrl_profile_table[front_item_s18.bank],
      first_word_s18.profile,
      first_word_s18.kind,
      first_word_s18.ipv6,
      first_word_s18.checksum_present
  );

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      stash_decide_candidate_s19 <= candidate_s18;
      stash_decide_found_s19     <= found_s18;
      stash_decide_index_s19     <= first_s18;
      stash_decide_context_s19   <= context_s18;
    end
  end

  // The entries already hold every write decided before this stage, so the
  // word is read here instead of being carried from S18.
  assign stash_decide_word_s19 = entry_at(32'(stash_decide_index_s19));

  // stash visit, two stages after the pointer like the table visit
  logic                 visit_valid_s1;
  logic   [STASH_W-1:0] visit_index_s1;
  epoch_t               visit_epoch_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_s1          <= 1'b0;
      stash_sweep_visit_valid <= 1'b0;
    end else if (pipe_en) begin
      visit_valid_s1          <= timebase_stash_visit_valid;
      stash_sweep_visit_valid <= visit_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      visit_index_s1          <= timebase_stash_visit_index;
      visit_epoch_s1          <= timebase_epoch;
      stash_sweep_visit_index <= visit_index_s1;
      stash_sweep_visit_epoch <= visit_epoch_s1;
    end
  end

  assign stash_sweep_visit_word = entry_at(32'(stash_sweep_visit_index));

endmodule
