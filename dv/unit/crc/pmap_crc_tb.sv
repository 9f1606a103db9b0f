module pmap_crc_tb;
  import pmap_pkg::*;
  import pmap_crc_pkg::*;

  localparam string CASE_FILES[4] = '{"check.txt", "lengths.txt", "random.txt", "zlib.txt"};
  localparam string ZERO_FILE = "zero.txt";
  localparam int LANES = CRC_LANES;
  localparam int BASE_LANE = 1;
  localparam int REORDER_WINDOW = 4;
  localparam int LEFTOVER_MAX = 6;
  localparam int GENERATE_LIMIT = 1000;
  localparam int DRAIN_LIMIT = 100000;
  localparam int ERROR_LIMIT = 10;
  localparam int FIELD_TRIES = 12;
  localparam int WORD_W = 32;

  string lane_names[LANES] = '{"ir", "base", "out"};

  logic clk;
  logic rst_n;
  logic pipe_en;
  crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs;
  logic ctrl_bank_active;
  logic ctrl_crc_generate_start;
  logic crc_ctrl_generate_done;
  // request to result, S16 to S19, S21 to S23 and S26 to S29
  localparam int LANE_LATENCY[LANES] = '{3, 2, 3};

  crc_request_t lane_request[LANES];
  crc_result_t lane_result[LANES];
  crc_columns_request_t columns_request;
  crc_columns_result_t columns_result;

  pmap_crc u_dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_en                        (pipe_en),
      .ctrl_crc_regs                  (ctrl_crc_regs),
      .ctrl_bank_active               (ctrl_bank_active),
      .ctrl_crc_generate_start        (ctrl_crc_generate_start),
      .crc_ctrl_generate_done         (crc_ctrl_generate_done),
      .decompress_crc_ir_request_s16  (lane_request[0]),
      .crc_decompress_ir_result_s19   (lane_result[0]),
      .decompress_crc_base_request_s21(lane_request[1]),
      .crc_decompress_base_result_s23 (lane_result[1]),
      .compress_crc_out_request_s26   (lane_request[2]),
      .crc_compress_out_result_s29    (lane_result[2]),
      .ctx_crc_columns_request_s23    (columns_request),
      .crc_ctx_columns_result_s24     (columns_result)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // vectors as the model wrote them
  typedef struct {
    int                     select;
    crc_reg_t               register_words;
    int                     length;
    logic [CRC_IMAGE_W-1:0] image;
    logic [WORD_W-1:0]      expected;
  } vector_t;

  // consecutive vectors of one width under one register setting
  typedef struct {
    int       select;
    crc_reg_t register_words;
    int       first;
    int       count;
  } setting_t;

  typedef setting_t setting_list_t[$];

  // one request through one lane
  // The members are read through handles, which the unused-signal check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class item_c;
    int                              vector;
    logic                            bank;
    logic          [CRC_IMAGE_W-1:0] image;
    int                              fields;
    crc_distance_t                   distance     [CRC_COLUMN_FIELDS];
    logic          [CRC_FIELD_W-1:0] field_value  [CRC_COLUMN_FIELDS];
    bit                              end_zeroed;
    logic          [            7:0] end_value    [    CRC_END_BYTES];
    crc_value_t                      columns_term;
    longint                          accepted_at;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  vector_t  vectors           [         $];
  setting_t settings          [CRC_WIDTHS] [$];
  setting_t zero_settings     [         $];

  item_c    pending           [     LANES] [$];
  item_c    in_flight         [     LANES] [$];
  item_c    driven            [     LANES];
  item_c    columns_waiting;

  int       seed;
  int       errors;
  int       checked           [     LANES];
  int       field_checks;
  int       fields_zeroed;
  int       end_checks;
  longint   cycle;
  longint   enabled_cycles;
  int       valid_percent;
  int       enable_percent;
  int       generate_runs;
  int       generate_cycles;
  int       overlap_cycles;
  int       mixed_bank_cycles;
  int       reg_scrambles;
  int       resets;
  logic     generating;
  logic     generating_bank;

  function automatic void report_error(string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // reading the case files
  function automatic void read_cases(string path, bit zero_group);
    int                         handle;
    string                      line;
    int                         fields;
    int                         select;
    int                         length;
    logic     [     WORD_W-1:0] polynomial;
    logic     [     WORD_W-1:0] initial_value;
    logic     [     WORD_W-1:0] final_xor;
    logic     [            1:0] config_word;
    logic     [     WORD_W-1:0] expected;
    logic     [CRC_IMAGE_W-1:0] image_text;
    vector_t                    vector;
    setting_t                   setting;
    bit                         open_setting;

    handle = $fopen(path, "r");
    if (handle == 0) begin
      report_error($sformatf("cannot open %s", path));
      return;
    end
    open_setting = 0;
    while ($fgets(
        line, handle
    ) > 0) begin
      if ((line.len() == 0) || (line[0] == "#") || (line[0] == "\n")) continue;
      fields = $sscanf(
          line,
          "%d %h %h %h %h %d %h %h",
          select,
          polynomial,
          initial_value,
          final_xor,
          config_word,
          length,
          image_text,
          expected
      );
      if ((fields != 8) || (select < 0) || (select >= CRC_WIDTHS) || (length < 0) ||
          (length > CRC_IMAGE_BYTES)) begin
        report_error($sformatf("bad line in %s: %s", path, line));
        continue;
      end
      vector.select = select;
      vector.register_words = '0;
      vector.register_words.polynomial = polynomial;
      vector.register_words.initial_value = initial_value;
      vector.register_words.final_xor = final_xor;
      vector.register_words.reflect_in = config_word[0];
      vector.register_words.reflect_out = config_word[1];
      vector.length = length;
      vector.expected = expected;
      vector.image = '0;
      for (int index = 0; index < length; index++) begin
        vector.image[8*index+:8] = image_text[8*(length-1-index)+:8];
      end
      if (!open_setting || (setting.select != select) ||
          (setting.register_words != vector.register_words)) begin
        if (open_setting) store_setting(setting, zero_group);
        setting.select = select;
        setting.register_words = vector.register_words;
        setting.first = vectors.size();
        setting.count = 0;
        open_setting = 1;
      end
      setting.count++;
      vectors.push_back(vector);
    end
    if (open_setting) store_setting(setting, zero_group);
    $fclose(handle);
  endfunction

  function automatic void store_setting(setting_t setting, bit zero_group);
    if (zero_group) zero_settings.push_back(setting);
    else settings[setting.select].push_back(setting);
  endfunction

  // Fields of the base lane's image replaced by zero, each a 16-bit field inside the image, and
  // in some items the last twelve bytes as well, whose columns the helper always returns.
  function automatic void choose_fields(item_c item, int length);
    bit used[CRC_IMAGE_BYTES];
    int wanted;
    int reach;
    int nearest;
    for (int index = 0; index < CRC_IMAGE_BYTES; index++) used[index] = 0;
    item.fields = 0;
    for (int field = 0; field < CRC_COLUMN_FIELDS; field++) begin
      item.distance[field] = crc_distance_t'($urandom());
      item.field_value[field] = '0;
    end
    item.end_zeroed = 0;
    if ((length >= int'(CRC_END_BYTES)) && ($urandom_range(0, 99) < 40)) begin
      item.end_zeroed = 1;
      for (int distance = 0; distance < CRC_END_BYTES; distance++) begin
        item.end_value[distance] = item.image[8*(length-1-distance)+:8];
        item.image[8*(length-1-distance)+:8] = '0;
        used[length-1-distance] = 1;
      end
    end
    nearest = item.end_zeroed ? CRC_END_BYTES : 0;
    reach = (length - 2 < int'(CRC_COLUMN_REACH_BYTES) - 2) ? length - 2 :
        int'(CRC_COLUMN_REACH_BYTES) - 2;
    if ((reach < nearest) || ($urandom_range(0, 99) < 30)) return;
    wanted = $urandom_range(1, CRC_COLUMN_FIELDS);
    for (int attempt = 0; (attempt < FIELD_TRIES) && (item.fields < wanted); attempt++) begin
      int distance;
      int low_byte;
      distance = $urandom_range(nearest, reach);
      low_byte = length - 1 - distance;
      if (used[low_byte] || used[low_byte-1]) continue;
      used[low_byte] = 1;
      used[low_byte-1] = 1;
      item.distance[item.fields] = crc_distance_t'(distance);
      item.field_value[item.fields] = {item.image[8*(low_byte-1)+:8], item.image[8*low_byte+:8]};
      item.image[8*(low_byte-1)+:8] = '0;
      item.image[8*low_byte+:8] = '0;
      item.fields++;
    end
    fields_zeroed += item.fields;
  endfunction

  function automatic item_c make_item(int vector, logic bank, int lane);
    item_c item;
    item = new();
    item.vector = vector;
    item.bank = bank;
    item.image = vectors[vector].image;
    item.columns_term = '0;
    item.fields = 0;
    item.end_zeroed = 0;
    for (int field = 0; field < CRC_COLUMN_FIELDS; field++) begin
      item.distance[field] = '0;
      item.field_value[field] = '0;
    end
    if (lane == BASE_LANE) choose_fields(item, vectors[vector].length);
    return item;
  endfunction

  // every vector of the settings, to every lane, in its own order per lane
  function automatic void queue_settings(setting_list_t chosen, logic bank);
    int order[$];
    foreach (chosen[index]) begin
      for (int offset = 0; offset < chosen[index].count; offset++) begin
        order.push_back(chosen[index].first + offset);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      order.shuffle();
      foreach (order[index]) pending[lane].push_back(make_item(order[index], bank, lane));
    end
  endfunction

  function automatic bit bank_in_use(logic bank);
    for (int lane = 0; lane < LANES; lane++) begin
      foreach (pending[lane][index]) if (pending[lane][index].bank == bank) return 1;
      foreach (in_flight[lane][index]) if (in_flight[lane][index].bank == bank) return 1;
      if ((driven[lane] != null) && (driven[lane].bank == bank)) return 1;
    end
    return 0;
  endfunction

  // the most requests of a bank still waiting in any one lane
  function automatic int most_pending(logic bank);
    int most;
    most = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      int count;
      count = 0;
      foreach (pending[lane][index]) if (pending[lane][index].bank == bank) count++;
      if (count > most) most = count;
    end
    return most;
  endfunction

  function automatic bit lanes_idle();
    for (int lane = 0; lane < LANES; lane++) begin
      if ((pending[lane].size() != 0) || (in_flight[lane].size() != 0) || (driven[lane] != null))
        return 0;
    end
    return columns_waiting == null;
  endfunction

  function automatic crc_request_t idle_request();
    crc_request_t request;
    request = crc_request_t'({$urandom(), $urandom()});
    request.valid = 1'b0;
    request.image = {CRC_IMAGE_W / WORD_W{$urandom()}};
    return request;
  endfunction

  function automatic crc_request_t item_request(item_c item);
    crc_request_t request;
    request.valid  = 1'b1;
    request.bank   = item.bank;
    request.select = crc_select_e'(vectors[item.vector].select);
    request.length = CRC_LENGTH_W'(vectors[item.vector].length);
    request.image  = item.image;
    // bytes past the image end are ignored, so fill them
    for (int index = vectors[item.vector].length; index < CRC_IMAGE_BYTES; index++) begin
      request.image[8*index+:8] = 8'($urandom());
    end
    return request;
  endfunction

  function automatic crc_value_t columns_term(item_c item, crc_columns_result_t result);
    crc_value_t term;
    term = '0;
    for (int field = 0; field < item.fields; field++) begin
      for (int field_bit = 0; field_bit < CRC_FIELD_W; field_bit++) begin
        if (item.field_value[field][field_bit]) term ^= result.columns[field][field_bit];
      end
    end
    if (item.end_zeroed) begin
      for (int distance = 0; distance < CRC_END_BYTES; distance++) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          if (item.end_value[distance][bit_index]) term ^= result.end_columns[distance][bit_index];
        end
      end
    end
    return term;
  endfunction

  // lanes: accept, check, drive
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lane_request[lane] <= idle_request();
        end
        columns_request <= '0;
      end else begin
        cycle++;

        // column result of the base item accepted at the last enabled edge
        if (columns_waiting != null) begin
          if (!columns_result.valid) begin
            report_error("column result not valid one enabled cycle after its request");
          end
          columns_waiting.columns_term = columns_term(columns_waiting, columns_result);
          field_checks += columns_waiting.fields;
          if (columns_waiting.end_zeroed) end_checks++;
          columns_waiting = null;
        end

        for (int lane = 0; lane < LANES; lane++) begin
          if (pipe_en && lane_result[lane].valid) begin
            if (in_flight[lane].size() == 0) begin
              report_error($sformatf("%s lane result with nothing in flight", lane_names[lane]));
            end else begin
              item_c    item;
              vector_t  vector;
              crc_value_t expected;
              item = in_flight[lane].pop_front();
              vector = vectors[item.vector];
              expected = vector.expected ^ item.columns_term;
              if (enabled_cycles - item.accepted_at != longint'(LANE_LATENCY[lane])) begin
                report_error($sformatf(
                             "%s lane latency %0d enabled cycles",
                             lane_names[lane],
                             enabled_cycles - item.accepted_at
                             ));
              end
              if (lane_result[lane].value !== expected) begin
                report_error($sformatf(
                             "%s lane vector %0d CRC-%0d bank %0d length %0d fields %0d: got %h expected %h",
                             lane_names[lane],
                             item.vector,
                             CRC_WIDTH_BITS[vector.select],
                             item.bank,
                             vector.length,
                             item.fields,
                             lane_result[lane].value,
                             expected
                             ));
              end
              checked[lane]++;
            end
          end

          if (pipe_en && lane_request[lane].valid) begin
            driven[lane].accepted_at = enabled_cycles;
            in_flight[lane].push_back(driven[lane]);
            if (lane == BASE_LANE) columns_waiting = driven[lane];
            driven[lane] = null;
          end

          if (driven[lane] == null) begin
            if ((pending[lane].size() != 0) && ($urandom_range(0, 99) < valid_percent)) begin
              int pick;
              pick = $urandom_range(
                  0,
                  (pending[lane].size() < REORDER_WINDOW) ?
                                  pending[lane].size() - 1 : REORDER_WINDOW - 1
              );
              driven[lane] = pending[lane][pick];
              pending[lane].delete(pick);
              lane_request[lane] <= item_request(driven[lane]);
            end else begin
              lane_request[lane] <= idle_request();
            end
          end
        end

        // the column request travels with the base lane's request
        if (driven[BASE_LANE] != null) begin
          crc_columns_request_t request;
          request.valid  = 1'b1;
          request.bank   = driven[BASE_LANE].bank;
          request.select = crc_select_e'(vectors[driven[BASE_LANE].vector].select);
          for (int field = 0; field < CRC_COLUMN_FIELDS; field++) begin
            request.distance[field] = driven[BASE_LANE].distance[field];
          end
          columns_request <= request;
        end else begin
          crc_columns_request_t request;
          request = crc_columns_request_t'($urandom());
          request.valid = 1'b0;
          columns_request <= request;
        end

        // mixed banks in flight and generation under traffic
        begin
          bit bank_seen[2];
          bank_seen[0] = 0;
          bank_seen[1] = 0;
          for (int lane = 0; lane < LANES; lane++) begin
            foreach (in_flight[lane][index]) bank_seen[in_flight[lane][index].bank] = 1;
          end
          if (bank_seen[0] && bank_seen[1]) mixed_bank_cycles++;
          if (generating && bank_seen[!generating_bank]) overlap_cycles++;
        end

        if (pipe_en) enabled_cycles++;
        pipe_en <= ($urandom_range(0, 99) < enable_percent);
      end
    end

  // The whole vector is written because Verilator loses a partial nonblocking write to a
  // packed array from a suspended process.
  crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] register_words;

  function automatic void write_register(logic bank, int width, crc_reg_raw_t value);
    register_words[bank][width] = value;
    ctrl_crc_regs <= register_words;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic generate_bank(logic bank, setting_list_t chosen);
    int low_cycles;

    // software edits the shadow bank while its old packets drain
    while (bank_in_use(
        bank
    )) begin
      if ($urandom_range(0, 99) < 10) begin
        for (int width = 0; width < CRC_WIDTHS; width++) begin
          write_register(bank, width, {$urandom(), $urandom(), $urandom(), $urandom()});
        end
        reg_scrambles++;
      end
      @(posedge clk);
    end

    generating = 1'b1;
    generating_bank = bank;
    @(posedge clk);
    ctrl_bank_active <= !bank;
    foreach (chosen[index]) begin
      write_register(bank, chosen[index].select, crc_reg_raw_t'(chosen[index].register_words));
    end
    @(posedge clk);
    ctrl_crc_generate_start <= 1'b1;
    @(posedge clk);
    ctrl_crc_generate_start <= 1'b0;
    low_cycles = 0;
    @(posedge clk);
    while (!crc_ctrl_generate_done && (low_cycles < GENERATE_LIMIT)) begin
      low_cycles++;
      @(posedge clk);
    end
    if (low_cycles == 0) report_error("generator reported done in the cycle after its start");
    if (low_cycles >= GENERATE_LIMIT) report_error("generator never reported done");
    if ((generate_cycles != 0) && (low_cycles != generate_cycles)) begin
      report_error($sformatf("generator took %0d cycles, earlier %0d", low_cycles, generate_cycles
                   ));
    end
    generate_cycles = low_cycles;
    generate_runs++;
    generating = 1'b0;
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (!lanes_idle() && (waited < DRAIN_LIMIT)) begin
      waited++;
      @(posedge clk);
    end
    if (waited >= DRAIN_LIMIT) report_error("lanes did not drain");
  endtask

  // after reset both banks hold the constants of all-zero registers
  task automatic run_zero_vectors();
    setting_list_t chosen;
    foreach (zero_settings[index]) chosen.push_back(zero_settings[index]);
    queue_settings(chosen, 1'b0);
    queue_settings(chosen, 1'b1);
    wait_idle();
  endtask

  // one generation per setting of each width, the next one generated under traffic
  task automatic run_settings(int loads);
    setting_list_t load;
    setting_list_t next;
    logic          bank;

    bank = 1'b0;
    load = pick_load(0);
    generate_bank(bank, load);
    for (int index = 0; index < loads; index++) begin
      int leftover;
      ctrl_bank_active <= bank;
      @(posedge clk);
      queue_settings(load, bank);
      if (index + 1 < loads) begin
        next = pick_load(index + 1);
        generate_bank(!bank, next);
      end
      leftover = $urandom_range(0, LEFTOVER_MAX);
      while (most_pending(bank) > leftover) @(posedge clk);
      valid_percent = $urandom_range(40, 100);
      enable_percent = $urandom_range(50, 100);
      bank = !bank;
      load = next;
    end
    wait_idle();
  endtask

  function automatic setting_list_t pick_load(int index);
    setting_list_t load;
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      if (index < settings[width].size()) load.push_back(settings[width][index]);
    end
    return load;
  endfunction

  int loads;

  initial begin
    string directory;
    string summary;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", directory)) directory = "dv/tests/cases/crc";
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    enabled_cycles = 0;
    valid_percent = 70;
    enable_percent = 75;
    generating = 1'b0;
    generating_bank = 1'b0;
    columns_waiting = null;
    for (int lane = 0; lane < LANES; lane++) begin
      driven[lane]  = null;
      checked[lane] = 0;
    end

    foreach (CASE_FILES[index]) read_cases({directory, "/", CASE_FILES[index]}, 1'b0);
    read_cases({directory, "/", ZERO_FILE}, 1'b1);
    loads = 0;
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      if (settings[width].size() > loads) loads = settings[width].size();
    end
    if ((vectors.size() == 0) || (zero_settings.size() == 0) || (loads == 0)) begin
      report_error("no vectors read");
    end

    rst_n = 1'b0;
    pipe_en = 1'b0;
    ctrl_bank_active = 1'b0;
    ctrl_crc_generate_start = 1'b0;
    register_words = '0;
    ctrl_crc_regs = '0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!crc_ctrl_generate_done) report_error("generator not done after reset");

    run_zero_vectors();
    run_settings(loads);

    // reset in the middle of a generation with traffic in flight
    begin
      setting_list_t chosen;
      generate_bank(1'b0, pick_load(0));
      ctrl_bank_active <= 1'b0;
      queue_settings(pick_load(0), 1'b0);
      chosen = pick_load(1);
      generating = 1'b1;
      generating_bank = 1'b1;
      @(posedge clk);
      foreach (chosen[index]) begin
        write_register(1'b1, chosen[index].select, crc_reg_raw_t'(chosen[index].register_words));
      end
      @(posedge clk);
      ctrl_crc_generate_start <= 1'b1;
      @(posedge clk);
      ctrl_crc_generate_start <= 1'b0;
      wait_cycles($urandom_range(5, 60));
      #2 rst_n = 1'b0;
      resets++;
      generating = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        pending[lane].delete();
        in_flight[lane].delete();
        driven[lane] = null;
      end
      columns_waiting = null;
      register_words = '0;
      ctrl_crc_regs = '0;
      ctrl_bank_active = 1'b0;
      wait_cycles(2);
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      if (!crc_ctrl_generate_done) report_error("generator not done after a reset mid-run");
      run_zero_vectors();
      run_settings(2);
    end

    if (overlap_cycles == 0) report_error("no generation ran with the other bank in flight");
    if (mixed_bank_cycles == 0) report_error("never had both banks in flight");
    for (int lane = 0; lane < LANES; lane++) begin
      if (checked[lane] == 0) report_error($sformatf("%s lane checked nothing", lane_names[lane]));
    end
    if (field_checks == 0) report_error("no column helper checks");
    if (end_checks == 0) report_error("no checks of the image end columns");

    if (errors == 0) begin
      summary = $sformatf(
          "seed=%0d vectors=%0d checked=%0d/%0d/%0d fields=%0d ends=%0d",
          seed,
          vectors.size(),
          checked[0],
          checked[1],
          checked[2],
          field_checks,
          end_checks
      );
      summary = {
        summary, $sformatf(" generations=%0d generate_cycles=%0d", generate_runs, generate_cycles)
      };
      summary = {
        summary,
        $sformatf(" overlap_cycles=%0d mixed_bank_cycles=%0d", overlap_cycles, mixed_bank_cycles)
      };
      summary = {
        summary,
        $sformatf(
            " cycles=%0d enabled=%0d scrambles=%0d resets=%0d",
            cycle,
            enabled_cycles,
            reg_scrambles,
            resets
        )
      };
      $display("PASS crc %s", summary);
    end else begin
      $display("FAIL crc seed=%0d errors=%0d checked=%0d/%0d/%0d fields=%0d", seed, errors,
               checked[0], checked[1], checked[2], field_checks);
    end
    $finish;
  end

endmodule
