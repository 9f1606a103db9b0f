module pmap_ctx_engine_store
  import pmap_pkg::*;
  import pmap_ctx_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       rst_n_sample,
    input  logic       pipe_en,
    // only the operation, context and key mode of S20, S21 and S24 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_slots_t engine_store_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_word_t  engine_store_comp_final_s25,
    input  ctx_word_t  engine_store_decomp_final_s25,
    output ctx_word_t  store_engine_word_s23
);

  // Every 512 locations of the state memory (24 register-file macros, whose address pins
  // are a heavy load) have their own copy of the read and write access, and each 48 bits
  // of the stash their own entry selects, registered from the stage before, so no slot
  // register drives the whole array. The copies hold the complement, so that the slot
  // register with the same inputs cannot be merged into one of them.
  localparam int unsigned MEMORY_COPY_LOCATIONS = 512;
  localparam int unsigned MEMORY_COPIES =
      (TABLE_LOCATIONS + MEMORY_COPY_LOCATIONS - 1) / MEMORY_COPY_LOCATIONS;
  localparam int unsigned STASH_SLICE_W = 48;
  localparam int unsigned STASH_SLICES = CTX_STATE_W / STASH_SLICE_W;

  if (STASH_SLICES * STASH_SLICE_W != CTX_STATE_W) begin : g_slice_check
    $error("stash slices must cover the state word");
  end

  typedef struct packed {
    logic                  enable;
    logic [LOCATION_W-1:0] location;
  } memory_access_t;

  typedef logic [STASH_DEPTH-1:0] stash_select_t;

  function automatic memory_access_t memory_access(input ctx_id_t ctx_id, input logic enable);
    memory_access_t access;
    access.enable   = enable && !ctx_id[CTX_STASH_FLAG_BIT];
    access.location = ctx_id[LOCATION_W-1:0];
    return access;
  endfunction

  function automatic stash_select_t stash_select(input logic [STASH_W-1:0] index,
                                                 input logic enable);
    stash_select_t select;
    for (int unsigned entry = 0; entry < STASH_DEPTH; entry++) begin
      select[entry] = enable && (index == STASH_W'(entry));
    end
    return select;
  endfunction

  // access copies
  memory_access_t [MEMORY_COPIES-1:0] memory_read_n_s21;
  memory_access_t [MEMORY_COPIES-1:0] memory_write_n_s25;
  stash_select_t  [ STASH_SLICES-1:0] stash_read_n_s21;
  stash_select_t  [ STASH_SLICES-1:0] stash_write_n_s25;

  for (genvar copy = 0; copy < MEMORY_COPIES; copy++) begin : g_memory_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        memory_read_n_s21[copy] <= '1;
      end else if (pipe_en) begin
        memory_read_n_s21[copy] <= ~memory_access(engine_store_slot[CTX_FIRST_STAGE].ctx_id,
                                                  engine_store_slot[CTX_FIRST_STAGE].read);
      end
    end
  end

  for (genvar slice = 0; slice < STASH_SLICES; slice++) begin : g_stash_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_read_n_s21[slice] <= ~stash_select_t'(1);
      end else if (pipe_en) begin
        stash_read_n_s21[slice] <=
            ~stash_select(engine_store_slot[CTX_FIRST_STAGE].ctx_id[STASH_W-1:0], 1'b1);
      end
    end
  end

  // write copies
  // Every flop that reaches a write pin has no asynchronous reset and is cleared by the
  // sampled reset instead, because a clear that lands inside the reset tree's skew would
  // hand the macros a mixed enable, address and word. The S24 registers are still cleared
  // at once, so the copies can take a mixed write on the edge after an assertion. The
  // sampled reset shuts the write pins from the next edge on, which holds while it sees
  // the reset no later than any clear pin of the pipeline.
  for (genvar copy = 0; copy < MEMORY_COPIES; copy++) begin : g_memory_write_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n_sample) begin
        memory_write_n_s25[copy] <= '1;
      end else if (pipe_en) begin
        memory_write_n_s25[copy] <= ~memory_access(engine_store_slot[CTX_LOOP_STAGE].ctx_id,
                                                   engine_store_slot[CTX_LOOP_STAGE].write);
      end
    end
  end

  for (genvar slice = 0; slice < STASH_SLICES; slice++) begin : g_stash_write_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n_sample) begin
        stash_write_n_s25[slice] <= '1;
      end else if (pipe_en) begin
        stash_write_n_s25[slice] <= ~stash_select(
            engine_store_slot[CTX_LOOP_STAGE].ctx_id[STASH_W-1:0],
            engine_store_slot[CTX_LOOP_STAGE].write && engine_store_slot[CTX_LOOP_STAGE].ctx_id[CTX_STASH_FLAG_BIT]
        );
      end
    end
  end

  // Each 8 banks of the memory and the stash form their write data from the two loops'
  // final states with kept selects of their own, so that no final-state net drives every
  // macro and the engine's forwarding registers sit on a short net. Like the engine's
  // final-state selects, they hold the complement.
  localparam int unsigned DATA_COPY_LOCATIONS = 1024;
  localparam int unsigned DATA_COPIES =
      (TABLE_LOCATIONS + DATA_COPY_LOCATIONS - 1) / DATA_COPY_LOCATIONS;

  function automatic ctx_word_t final_word(input ctx_final_select_t select_n,
                                           input ctx_word_t comp_state,
                                           input ctx_word_t decomp_state);
    return ({CTX_STATE_W{!select_n.comp}} & comp_state) |
        ({CTX_STATE_W{!select_n.decomp}} & decomp_state);
  endfunction

  ctx_final_select_t [DATA_COPIES-1:0] memory_select_n_s25;
  ctx_final_select_t                   stash_select_n_s25;

  for (genvar copy = 0; copy < DATA_COPIES; copy++) begin : g_data_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n_sample) begin
        memory_select_n_s25[copy] <= '1;
      end else if (pipe_en) begin
        memory_select_n_s25[copy] <= ~final_select(engine_store_slot[CTX_LOOP_STAGE]);
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n_sample) begin
      stash_select_n_s25 <= '1;
    end else if (pipe_en) begin
      stash_select_n_s25 <= ~final_select(engine_store_slot[CTX_LOOP_STAGE]);
    end
  end

  ctx_word_t [DATA_COPIES-1:0] memory_data_s25;
  ctx_word_t                   stash_data_s25;

  always_comb begin
    for (int unsigned copy = 0; copy < DATA_COPIES; copy++) begin
      memory_data_s25[copy] = final_word(memory_select_n_s25[copy], engine_store_comp_final_s25,
                                         engine_store_decomp_final_s25);
    end
    stash_data_s25 =
        final_word(stash_select_n_s25, engine_store_comp_final_s25, engine_store_decomp_final_s25);
  end

  // state memory
  logic      [MEMORY_COPIES-1:0]                 memory_read_en;
  logic      [MEMORY_COPIES-1:0][LOCATION_W-1:0] memory_read_location;
  logic      [MEMORY_COPIES-1:0]                 memory_write_en;
  logic      [MEMORY_COPIES-1:0][LOCATION_W-1:0] memory_write_location;
  ctx_word_t                                     memory_data_s23;

  always_comb begin
    for (int unsigned copy = 0; copy < MEMORY_COPIES; copy++) begin
      memory_read_en[copy]        = !memory_read_n_s21[copy].enable;
      memory_read_location[copy]  = ~memory_read_n_s21[copy].location;
      memory_write_en[copy]       = rst_n_sample && pipe_en && !memory_write_n_s25[copy].enable;
      memory_write_location[copy] = ~memory_write_n_s25[copy].location;
    end
  end

  pmap_ram_1r1w #(
      .DEPTH      (TABLE_LOCATIONS),
      .WIDTH      (CTX_STATE_W),
      .COPIES     (MEMORY_COPIES),
      .DATA_COPIES(DATA_COPIES)
  ) u_state (
      .clk     (clk),
      .stage_en(pipe_en),
      .rd_en   (memory_read_en),
      .rd_addr (memory_read_location),
      .rd_data (memory_data_s23),
      .wr_en   (memory_write_en),
      .wr_addr (memory_write_location),
      .wr_data (memory_data_s25)
  );

  // stash states are read with the memory's two-cycle timing, so one forwarding
  // window serves both
  ctx_word_t [STASH_DEPTH-1:0] stash_state;
  ctx_word_t                   stash_pick_s21;
  ctx_word_t                   stash_read_s22;
  ctx_word_t                   stash_read_s23;
  logic                        stash_s22;
  logic                        stash_s23;

  for (genvar entry = 0; entry < STASH_DEPTH; entry++) begin : g_stash_entry
    for (genvar slice = 0; slice < STASH_SLICES; slice++) begin : g_slice
      always_ff @(posedge clk) begin
        if (rst_n_sample && pipe_en && !stash_write_n_s25[slice][entry]) begin
          stash_state[entry][slice*STASH_SLICE_W+:STASH_SLICE_W] <=
              stash_data_s25[slice*STASH_SLICE_W+:STASH_SLICE_W];
        end
      end
    end
  end

  always_comb begin
    stash_pick_s21 = '0;
    for (int unsigned slice = 0; slice < STASH_SLICES; slice++) begin
      for (int unsigned entry = 0; entry < STASH_DEPTH; entry++) begin
        stash_pick_s21[slice*STASH_SLICE_W+:STASH_SLICE_W] |=
            {STASH_SLICE_W{!stash_read_n_s21[slice][entry]}} &
            stash_state[entry][slice*STASH_SLICE_W+:STASH_SLICE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      stash_s22      <= engine_store_slot[CTX_READ_STAGE].ctx_id[CTX_STASH_FLAG_BIT];
      stash_read_s22 <= stash_pick_s21;
      stash_s23      <= stash_s22;
      stash_read_s23 <= stash_read_s22;
    end
  end

  assign store_engine_word_s23 = stash_s23 ? stash_read_s23 : memory_data_s23;

endmodule
