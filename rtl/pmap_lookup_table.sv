module pmap_lookup_table
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 pipe_en,
    input  logic                                                 timebase_lookup_clear_valid,
    input  bucket_t                                              timebase_lookup_clear_bucket,
    input  epoch_t                                               timebase_epoch,
    input  profile_raw_t      [               1:0][PROFILES-1:0] ctrl_profile_table,
    // each stage reads only the fields of the operation it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_item_t                                         front_item_s16,
    input  lookup_item_t                                         front_item_s18,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lookup_write_t     [INFLIGHT_DEPTH-1:0]               inflight_write,
    output logic              [          WAYS-1:0]               table_ram_wr_en,
    output bucket_t                                              table_ram_wr_addr,
    output lookup_word_t                                         table_ram_wr_data,
    output lookup_word_t      [          WAYS-1:0]               table_overlay_word_s18,
    output lookup_candidate_t [          WAYS-1:0]               table_decide_candidate_s19,
    output logic                                                 table_decide_found_s19,
    output logic              [         WAY_W-1:0]               table_decide_way_s19,
    output lookup_word_t                                         table_decide_word_s19,
    output lookup_context_t                                      table_decide_context_s19
);

  localparam int unsigned NEWEST = 0;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_way(input lookup_write_t write, input int unsigned way,
                                      input bucket_t bucket);
    return write.valid && !write.location.stash &&
        (32'(write.location.way) == way) && (write.location.bucket == bucket);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // key-table write port, shared by the clear pass and the in-flight table
  always_comb begin
    table_ram_wr_addr = inflight_write[NEWEST].location.bucket;
    table_ram_wr_data = inflight_write[NEWEST].word;
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_ram_wr_en[way] = pipe_en && inflight_write[NEWEST].valid &&
          !inflight_write[NEWEST].location.stash &&
          (32'(inflight_write[NEWEST].location.way) == way);
    end
    if (timebase_lookup_clear_valid) begin
      table_ram_wr_addr = timebase_lookup_clear_bucket;
      table_ram_wr_data = '0;
      table_ram_wr_en   = {WAYS{pipe_en}};
    end
  end

  // one read per way issued at S16, data at S18
  logic         read_en_s16;
  lookup_word_t ram_word_s18[WAYS];

  assign read_en_s16 = (front_item_s16.op != OP_NONE);

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    pmap_ram_1r1w #(
        .DEPTH(BUCKETS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk     (clk),
        .stage_en(pipe_en),
        .rd_en   (read_en_s16),
        .rd_addr (front_item_s16.bucket[way]),
        .rd_data (ram_word_s18[way]),
        .wr_en   (table_ram_wr_en[way]),
        .wr_addr (table_ram_wr_addr),
        .wr_data (table_ram_wr_data)
    );
  end

  // S18 newest word per way, then compare
  lookup_candidate_t [WAYS-1:0] candidate_s18;
  logic                         location_op_s18;

  assign location_op_s18 = (front_item_s18.op == OP_READOUT) ||
      (front_item_s18.op == OP_INVALIDATE);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_overlay_word_s18[way] = ram_word_s18[way];
      for (int depth = INFLIGHT_DEPTH - 1; depth >= 0; depth--) begin
        if (writes_way(inflight_write[depth], way, front_item_s18.bucket[way])) begin
          table_overlay_word_s18[way] = inflight_write[depth].word;
        end
      end
      candidate_s18[way].valid = table_overlay_word_s18[way].valid;
      candidate_s18[way].match =
          key_match(table_overlay_word_s18[way], front_item_s18.probe, front_item_s18.key_class);
      candidate_s18[way].timed_out =
          timed_out_signs(timebase_epoch, table_overlay_word_s18[way].expiry);
    end
  end

  // first valid match, or the addressed way of a location operation
  logic             found_s18;
  logic [WAY_W-1:0] first_way_s18;

  always_comb begin
    found_s18     = 1'b0;
    first_way_s18 = '0;
    if (location_op_s18) begin
      found_s18     = !front_item_s18.target.stash;
      first_way_s18 = front_item_s18.target.way;
    end else begin
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (candidate_s18[way].valid && candidate_s18[way].match) begin
          found_s18     = 1'b1;
          first_way_s18 = WAY_W'(unsigned'(way));
        end
      end
    end
  end

  lookup_context_t context_s18;

  pmap_lookup_context u_context (
      .ctrl_profile_table(ctrl_profile_table),
      .bank              (front_item_s18.bank),
      .profile_index     (table_overlay_word_s18[first_way_s18].profile),
      .kind              (table_overlay_word_s18[first_way_s18].kind),
      .ipv6              (table_overlay_word_s18[first_way_s18].ipv6),
      .decomp_length     (front_item_s18.decomp_length),
      .context_info      (context_s18)
  );

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      table_decide_candidate_s19 <= candidate_s18;
      table_decide_found_s19     <= found_s18;
      table_decide_way_s19       <= first_way_s18;
      table_decide_word_s19      <= table_overlay_word_s18[first_way_s18];
      table_decide_context_s19   <= context_s18;
    end
  end

endmodule
