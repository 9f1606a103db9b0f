module pmap_timebase
  import pmap_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pipe_en,
    output epoch_t                             timebase_epoch,
    output logic              [LOCATION_W-1:0] timebase_sweep_ptr,
    output logic                               timebase_stash_visit_valid,
    output logic              [   STASH_W-1:0] timebase_stash_visit_index,
    input  logic                               lookup_timebase_copy_wr_en,
    input  logic              [LOCATION_W-1:0] lookup_timebase_copy_wr_addr,
    input  sweep_copy_words_t                  lookup_timebase_copy_wr_data,
    output logic                               timebase_lookup_visit_valid,
    output logic              [LOCATION_W-1:0] timebase_lookup_visit_location,
    output logic              [     EPOCH_W:0] timebase_lookup_visit_entry,
    input  logic                               lookup_timebase_invalidate_valid,
    input  maint_t                             lookup_timebase_invalidate,
    output logic                               timebase_lookup_invalidate_ready,
    output logic                               timebase_ingress_maint_valid,
    output maint_t                             timebase_ingress_maint,
    input  logic                               ingress_timebase_maint_ready,
    output logic                               timebase_lookup_clear_valid,
    output logic              [  BUCKET_W-1:0] timebase_lookup_clear_bucket,
    output logic                               timebase_init_done
);

  localparam int unsigned COPY_W = EPOCH_W + 1;
  localparam int unsigned STRIDE_SHIFT = $clog2(STASH_STRIDE);
  localparam int unsigned INVALIDATE_DEPTH = 4;
  localparam int unsigned INVALIDATE_PTR_W = $clog2(INVALIDATE_DEPTH);
  localparam int unsigned INVALIDATE_COUNT_W = $clog2(INVALIDATE_DEPTH + 1);
  localparam logic [LOCATION_W-1:0] LAST_LOCATION = LOCATION_W'(TABLE_LOCATIONS - 1);
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(BUCKETS - 1);
  localparam logic [LOCATION_W-1:0] STRIDE_MASK = LOCATION_W'(STASH_STRIDE - 1);

  typedef logic [INVALIDATE_PTR_W-1:0] invalidate_ptr_t;
  typedef logic [INVALIDATE_COUNT_W-1:0] invalidate_count_t;

  if ((1 << STRIDE_SHIFT) != STASH_STRIDE) begin : g_stride_check
    $error("pmap_timebase needs a power-of-two stash stride");
  end

  if ((1 << INVALIDATE_PTR_W) != INVALIDATE_DEPTH) begin : g_queue_check
    $error("pmap_timebase needs a power-of-two invalidate queue depth");
  end

  // clear pass, one bucket of every way per enabled cycle
  // Every way's write port has its own copy of the clear state, so the clear
  // select and address do not drive the write pins of all macros on one net.
  logic                init_done_q;
  logic [BUCKET_W-1:0] clear_bucket_q;
  logic                clear_write;
  logic                clear_last;
  logic                write_clear_done_q  [WAYS];
  logic [BUCKET_W-1:0] write_clear_bucket_q[WAYS];

  assign clear_write = !init_done_q && pipe_en;
  assign clear_last  = (clear_bucket_q == LAST_BUCKET);

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q    <= 1'b0;
      clear_bucket_q <= '0;
    end else if (clear_write) begin
      clear_bucket_q <= clear_bucket_q + 1'b1;
      if (clear_last) begin
        init_done_q <= 1'b1;
      end
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_clear_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_clear_done_q[way]   <= 1'b0;
        write_clear_bucket_q[way] <= '0;
      end else if (clear_write) begin
        write_clear_bucket_q[way] <= clear_bucket_q + 1'b1;
        if (clear_last) begin
          write_clear_done_q[way] <= 1'b1;
        end
      end
    end
  end

  assign timebase_lookup_clear_valid = clear_write;
  assign timebase_lookup_clear_bucket = clear_bucket_q;
  assign timebase_init_done = init_done_q;

  // sweep pointer and epoch
  // The pointer is held in separate copies: one for the outputs, one that the
  // increment reads and one per way for the sweep copy's read address, so no
  // net drives the address pins of every macro. The keep attribute stops
  // synthesis from merging the copies again.
  logic   [LOCATION_W-1:0] sweep_ptr_q;
  logic   [LOCATION_W-1:0] sweep_count_q;
  logic   [LOCATION_W-1:0] sweep_address_q[WAYS];
  logic   [LOCATION_W-1:0] sweep_ptr_next;
  logic                    sweep_wrap;
  epoch_t                  epoch_q;
  logic                    sweep_step;

  assign sweep_step = init_done_q && pipe_en;
  assign sweep_wrap = (sweep_count_q == LAST_LOCATION);
  assign sweep_ptr_next = sweep_wrap ? '0 : sweep_count_q + 1'b1;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count_q <= '0;
    end else if (sweep_step) begin
      sweep_count_q <= sweep_ptr_next;
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ptr_q <= '0;
    end else if (sweep_step) begin
      sweep_ptr_q <= sweep_ptr_next;
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_address_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_address_q[way] <= '0;
      end else if (sweep_step) begin
        sweep_address_q[way] <= sweep_ptr_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (sweep_step && sweep_wrap) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  assign timebase_sweep_ptr = sweep_ptr_q;
  assign timebase_epoch = epoch_q;

  // stash visit
  assign timebase_stash_visit_valid = init_done_q && ((sweep_ptr_q & STRIDE_MASK) == '0);

  if (STASH_DEPTH > 1) begin : g_stash_index
    assign timebase_stash_visit_index = sweep_ptr_q[LOCATION_W-1:STRIDE_SHIFT];
  end else begin : g_single_stash
    assign timebase_stash_visit_index = '0;
  end

  // sweep copy, one bank per way
  logic [   WAY_W-1:0] lookup_write_way;
  logic [BUCKET_W-1:0] lookup_write_bucket;
  logic [  COPY_W-1:0] copy_read_data      [WAYS];

  assign lookup_write_way = lookup_timebase_copy_wr_addr[LOCATION_W-1-:WAY_W];
  assign lookup_write_bucket = lookup_timebase_copy_wr_addr[BUCKET_W-1:0];

  for (genvar way = 0; way < WAYS; way++) begin : g_copy_way
    localparam logic [WAY_W-1:0] WAY_INDEX = WAY_W'(unsigned'(way));

    logic                                   read_en;
    logic                                   write_en;
    logic [       BUCKET_W-1:0]             write_bucket;
    logic [WAY_WORD_COPIES-1:0][COPY_W-1:0] write_entry;

    assign read_en = init_done_q && (sweep_address_q[way][LOCATION_W-1-:WAY_W] == WAY_INDEX);
    assign write_en = (!write_clear_done_q[way] && pipe_en) ||
        (lookup_timebase_copy_wr_en && (lookup_write_way == WAY_INDEX));
    assign write_bucket = write_clear_done_q[way] ? lookup_write_bucket : write_clear_bucket_q[way];

    always_comb begin
      for (int unsigned copy = 0; copy < WAY_WORD_COPIES; copy++) begin
        write_entry[copy] = write_clear_done_q[way] ? lookup_timebase_copy_wr_data[way][copy] : '0;
      end
    end

    pmap_ram_1r1w #(
        .DEPTH      (BUCKETS),
        .WIDTH      (COPY_W),
        .DATA_COPIES(WAY_WORD_COPIES)
    ) u_copy_ram (
        .clk     (clk),
        .stage_en(pipe_en),
        .rd_en   (read_en),
        .rd_addr (sweep_address_q[way][BUCKET_W-1:0]),
        .rd_data (copy_read_data[way]),
        .wr_en   (write_en),
        .wr_addr (write_bucket),
        .wr_data (write_entry)
    );
  end

  // visit pipeline, aligned with the two-cycle read
  // A visit returns the word as it was before its read cycle. A lookup write to
  // the same location in that cycle or the next is not in the visit data.
  logic                  visit_valid_s1;
  logic                  visit_valid_s2;
  logic [LOCATION_W-1:0] visit_location_s1;
  logic [LOCATION_W-1:0] visit_location_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_valid_s1 <= 1'b0;
      visit_valid_s2 <= 1'b0;
    end else if (pipe_en) begin
      visit_valid_s1 <= init_done_q;
      visit_valid_s2 <= visit_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      visit_location_s1 <= sweep_ptr_q;
      visit_location_s2 <= visit_location_s1;
    end
  end

  assign timebase_lookup_visit_valid = visit_valid_s2;
  assign timebase_lookup_visit_location = visit_location_s2;
  assign timebase_lookup_visit_entry = copy_read_data[visit_location_s2[LOCATION_W-1-:WAY_W]];

  // invalidate queue towards the maintenance slots
  maint_t            invalidate_queue   [INVALIDATE_DEPTH];
  invalidate_ptr_t   invalidate_head_q;
  invalidate_ptr_t   invalidate_tail_q;
  invalidate_count_t invalidate_count_q;
  logic              invalidate_push;
  logic              invalidate_pop;

  assign timebase_lookup_invalidate_ready = pipe_en && init_done_q &&
      (invalidate_count_q != invalidate_count_t'(INVALIDATE_DEPTH));
  assign invalidate_push = lookup_timebase_invalidate_valid && timebase_lookup_invalidate_ready;
  assign timebase_ingress_maint_valid = (invalidate_count_q != '0);
  assign timebase_ingress_maint = invalidate_queue[invalidate_head_q];
  assign invalidate_pop = timebase_ingress_maint_valid && ingress_timebase_maint_ready && pipe_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalidate_head_q  <= '0;
      invalidate_tail_q  <= '0;
      invalidate_count_q <= '0;
    end else if (pipe_en) begin
      if (invalidate_push) begin
        invalidate_tail_q <= invalidate_tail_q + 1'b1;
      end
      if (invalidate_pop) begin
        invalidate_head_q <= invalidate_head_q + 1'b1;
      end
      if (invalidate_push && !invalidate_pop) begin
        invalidate_count_q <= invalidate_count_q + 1'b1;
      end else if (invalidate_pop && !invalidate_push) begin
        invalidate_count_q <= invalidate_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (invalidate_push) begin
      invalidate_queue[invalidate_tail_q] <= lookup_timebase_invalidate;
    end
  end

endmodule
