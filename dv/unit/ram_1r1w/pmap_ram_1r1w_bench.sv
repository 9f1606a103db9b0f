module pmap_ram_1r1w_bench #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned COPIES = 1,
    parameter int unsigned DATA_COPIES = 1,
    parameter int unsigned STREAM = 0,
    parameter int unsigned CYCLES = 20000
) (
    input  logic               clk,
    input  logic        [63:0] seed,
    output logic               done,
    output int unsigned        error_count,
    output int unsigned        checked_reads,
    output int unsigned        collision_reads,
    output int unsigned        bypass_reads,
    output int unsigned        stalled_reads,
    output int unsigned        inflight_writes
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT_ADDRESSES = 8;
  localparam int unsigned MAX_REPORTED_ERRORS = 10;
  localparam int unsigned DRAIN_CYCLES = 4;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;

  typedef struct {
    bit          valid;
    bit          known;
    bit          checked;
    bit          collision;
    bit          bypass;
    int unsigned stalls;
    addr_t       addr;
    word_t       data;
  } read_slot_t;

  typedef enum int unsigned {
    PHASE_FILL,
    PHASE_RANDOM,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_e;

  // design under test
  logic  stage_en;
  logic  rd_en;
  addr_t rd_addr;
  word_t rd_data;
  logic  wr_en;
  addr_t wr_addr;
  word_t wr_data;

  pmap_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .COPIES(COPIES),
      .DATA_COPIES(DATA_COPIES)
  ) u_dut (
      .clk     (clk),
      .stage_en(stage_en),
      .rd_en   ({COPIES{rd_en}}),
      .rd_addr ({COPIES{rd_addr}}),
      .rd_data (rd_data),
      .wr_en   ({COPIES{wr_en}}),
      .wr_addr ({COPIES{wr_addr}}),
      .wr_data ({DATA_COPIES{wr_data}})
  );

  // random source
  longint unsigned random_state;

  function automatic longint unsigned next_random();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return 32'((next_random() >> 32) % 64'(limit));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic word_t random_word();
    word_t word;
    longint unsigned chunk;
    chunk = 0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index % 64 == 0) begin
        chunk = next_random();
      end
      word[bit_index] = chunk[bit_index%64];
    end
    return word;
  endfunction

  // addresses that meet often: array ends, the middle and typical bank edges
  addr_t hot_address[HOT_ADDRESSES];

  function automatic addr_t pick_address();
    if (chance(50)) begin
      return hot_address[random_below(HOT_ADDRESSES)];
    end
    return addr_t'(random_below(DEPTH));
  endfunction

  // reference model
  word_t       reference_memory     [addr_t];
  read_slot_t  slot_issued;
  read_slot_t  slot_returned;
  addr_t       previous_write_addr;
  bit          previous_write_valid;

  phase_e      phase;
  int unsigned phase_cycle;
  int unsigned stall_remaining;

  initial begin
    random_state = seed ^ (64'h9e37_79b9_7f4a_7c15 * (64'(STREAM) + 64'd1));
    if (random_state == 0) begin
      random_state = 64'h1;
    end
    hot_address[0] = addr_t'(0);
    hot_address[1] = addr_t'(1);
    hot_address[2] = addr_t'(DEPTH - 1);
    hot_address[3] = addr_t'(DEPTH / 2);
    hot_address[4] = addr_t'(DEPTH / 2 - 1);
    hot_address[5] = addr_t'(127 % DEPTH);
    hot_address[6] = addr_t'(128 % DEPTH);
    hot_address[7] = addr_t'(random_below(DEPTH));

    phase = PHASE_FILL;
    phase_cycle = 0;
    stall_remaining = 0;
    slot_issued = '{default: '0};
    slot_returned = '{default: '0};
    previous_write_valid = 1'b0;
    previous_write_addr = '0;
    done = 1'b0;
    error_count = 0;
    checked_reads = 0;
    collision_reads = 0;
    bypass_reads = 0;
    stalled_reads = 0;
    inflight_writes = 0;

    stage_en = 1'b1;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
  end

  // stimulus, driven away from the sampling edge
  task automatic drive_inputs();
    if (stall_remaining > 0) begin
      stall_remaining--;
    end else if (phase != PHASE_DRAIN && chance(12)) begin
      stall_remaining = chance(5) ? 20 + random_below(30) : 1 + random_below(8);
    end
    stage_en = (stall_remaining == 0);

    case (phase)
      PHASE_FILL: begin
        wr_en   = 1'b1;
        wr_addr = addr_t'(phase_cycle);
        wr_data = random_word();
        rd_en   = chance(50);
        rd_addr = pick_address();
      end
      PHASE_RANDOM: begin
        wr_en   = chance(60);
        wr_addr = pick_address();
        if (slot_issued.valid && chance(10)) begin
          wr_addr = slot_issued.addr;
        end
        wr_data = random_word();
        rd_en   = chance(70);
        rd_addr = pick_address();
        if (chance(15)) begin
          rd_addr = wr_addr;
        end else if (previous_write_valid && chance(18)) begin
          rd_addr = previous_write_addr;
        end
      end
      PHASE_DRAIN, PHASE_DONE: begin
        stage_en = 1'b1;
        wr_en    = 1'b0;
        rd_en    = 1'b0;
      end
      default: ;
    endcase
  endtask

  // checking and model update on the sampling edge
  task automatic check_and_update();
    begin
      if (slot_returned.valid && slot_returned.known) begin
        if (rd_data !== slot_returned.data) begin
          error_count++;
          if (error_count <= MAX_REPORTED_ERRORS) begin
            $display(
                "ram_1r1w %0dx%0d: mismatch at %0t addr %0d stalls %0d collision %0d bypass %0d",
                DEPTH, WIDTH, $time, slot_returned.addr, slot_returned.stalls,
                slot_returned.collision, slot_returned.bypass);
            $display("  expected %h", slot_returned.data);
            $display("  seen     %h", rd_data);
          end
        end else if (!slot_returned.checked) begin
          checked_reads++;
          if (slot_returned.collision) collision_reads++;
          if (slot_returned.bypass) bypass_reads++;
          if (slot_returned.stalls > 0) stalled_reads++;
        end
        slot_returned.checked = 1'b1;
      end

      if (wr_en && slot_issued.valid && slot_issued.addr == wr_addr) begin
        inflight_writes++;
      end

      if (stage_en) begin
        slot_returned = slot_issued;
        slot_issued   = '{default: '0};
        if (rd_en) begin
          slot_issued.valid = 1'b1;
          slot_issued.addr  = rd_addr;
          slot_issued.known = reference_memory.exists(rd_addr) != 0;
          if (slot_issued.known) begin
            slot_issued.data = reference_memory[rd_addr];
          end
          slot_issued.collision = wr_en && (wr_addr == rd_addr) && slot_issued.known &&
              (wr_data != slot_issued.data);
          slot_issued.bypass = previous_write_valid && (previous_write_addr == rd_addr);
        end
      end else if (slot_issued.valid) begin
        slot_issued.stalls++;
      end

      if (wr_en) begin
        reference_memory[wr_addr] = wr_data;
      end
      previous_write_valid = wr_en;
      previous_write_addr  = wr_addr;

      phase_cycle++;
      case (phase)
        PHASE_FILL: begin
          if (phase_cycle == DEPTH) begin
            phase = PHASE_RANDOM;
            phase_cycle = 0;
          end
        end
        PHASE_RANDOM: begin
          if (phase_cycle == CYCLES) begin
            phase = PHASE_DRAIN;
            phase_cycle = 0;
          end
        end
        PHASE_DRAIN: begin
          if (phase_cycle == DRAIN_CYCLES) begin
            phase = PHASE_DONE;
            done  = 1'b1;
          end
        end
        PHASE_DONE: ;
        default: ;
      endcase
    end
  endtask

  initial begin
    @(posedge clk);
    while (phase != PHASE_DONE) begin
      check_and_update();
      if (phase != PHASE_DONE) begin
        @(negedge clk);
        drive_inputs();
        @(posedge clk);
      end
    end
  end

endmodule
