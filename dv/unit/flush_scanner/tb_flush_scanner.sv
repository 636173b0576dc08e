// Flush scanner unit test

module tb_flush_scanner;
  import gtw_pkg::*;

  localparam int unsigned SEED = 1;
  localparam int unsigned NUM_BANKS = NUM_BANKS_DEF;
  localparam int unsigned BUCKETS = BUCKETS_DEF;
  localparam int unsigned WAYS = WAYS_DEF;
  localparam int unsigned FLUSH_FIFO_DEPTH = FLUSH_FIFO_DEPTH_DEF;
  localparam int unsigned LIVE_W = $clog2(2 * BUCKETS * WAYS + 1);
  localparam int unsigned TABLE_SIZE = NUM_BANKS * 2 * BUCKETS * WAYS;
  localparam int unsigned SCAN_READS = NUM_BANKS * 2 * BUCKETS;
  localparam int unsigned COMMAND_LIMIT = 200000;
  localparam int unsigned WATCHDOG_CYCLES = 1500000;
  localparam int unsigned MAX_ERRORS = 20;
  // Pipeline fill and the window-end hand-off on top of one cycle per read or result
  localparam int unsigned RATE_SLACK = 16;
  // Flush-duration allowance over max(reads, ceil(8K/7)) with the output always ready
  localparam int unsigned DURATION_SLACK = 64;
  localparam int unsigned DURATION_KEYS[6] = '{500, 1000, 1500, 1792, 2048, TABLE_SIZE};

  logic                                                    clk;
  logic                                                    rst_n;
  logic                                                    start;
  logic                                                    parity;
  logic         [      WINDOW_W-1:0]                       window;
  logic         [        TIME_W-1:0]                       window_start;
  logic         [              31:0]                       windows_covered;
  logic                                                    scan;
  logic         [     NUM_BANKS-1:0][     1:0][LIVE_W-1:0] live_count;
  logic         [     NUM_BANKS-1:0][     1:0][      31:0] spill_events;
  logic         [     NUM_BANKS-1:0]                       fl_rd_en;
  logic         [     NUM_BANKS-1:0]                       fl_clear;
  logic                                                    fl_parity;
  logic                                                    fl_sub;
  logic         [BUCKET_FIELD_W-1:0]                       fl_bucket;
  logic                                                    fl_init;
  logic         [     NUM_BANKS-1:0]                       fl_rd_valid;
  table_entry_t [     NUM_BANKS-1:0][WAYS-1:0]             fl_rd_data;
  logic                                                    done;
  logic                                                    init_done;
  logic                                                    active;
  logic                                                    rec_valid;
  logic         [         OUT_W-1:0]                       rec_data;
  logic                                                    rec_ready;
  logic                                                    cnt_results;

  gtw_flush_scanner #(
      .NUM_BANKS       (NUM_BANKS),
      .BUCKETS         (BUCKETS),
      .WAYS            (WAYS),
      .FLUSH_FIFO_DEPTH(FLUSH_FIFO_DEPTH)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_parity         (parity),
      .i_window         (window),
      .i_window_start   (window_start),
      .i_windows_covered(windows_covered),
      .i_scan           (scan),
      .i_live_count     (live_count),
      .i_spill_events   (spill_events),
      .o_fl_rd_en       (fl_rd_en),
      .o_fl_clear       (fl_clear),
      .o_fl_parity      (fl_parity),
      .o_fl_sub         (fl_sub),
      .o_fl_bucket      (fl_bucket),
      .o_fl_init        (fl_init),
      .i_fl_rd_valid    (fl_rd_valid),
      .i_fl_rd_data     (fl_rd_data),
      .o_done           (done),
      .o_init_done      (init_done),
      .o_active         (active),
      .o_rec_valid      (rec_valid),
      .o_rec_data       (rec_data),
      .i_rec_ready      (rec_ready),
      .o_cnt_results    (cnt_results)
  );

  // Bank flush ports: every way of every bucket of both parities
  table_entry_t mem[NUM_BANKS][2][2][BUCKETS][WAYS];
  table_entry_t snapshot[NUM_BANKS][2][2][BUCKETS][WAYS];
  int unsigned read_count[NUM_BANKS][2][BUCKETS];

  // Reference state of the running command
  table_entry_t expected[logic [KEY_W-1:0]];
  logic [KEY_W-1:0] expected_order[$];
  out_window_end_t expected_end;
  bit cmd_open;
  bit cmd_scans;
  bit cmd_parity;
  bit end_seen;
  bit active_expect;
  int unsigned cmd_results;
  int unsigned outstanding;
  int unsigned peak_outstanding;

  // Checker state
  int unsigned errors;
  int unsigned cycle;
  int unsigned init_count;
  bit in_init;
  bit prev_hold;
  logic [OUT_W-1:0] prev_data;
  int unsigned ready_pct;
  bit ready_hold_low;
  int unsigned done_count;
  int unsigned total_results;
  int unsigned commands_done;
  bit timing;
  int unsigned cmd_elapsed;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // A way is free when it holds neither an impression nor a click
  function automatic bit way_used(input table_entry_t entry);
    return (entry.impressions != '0) || (entry.clicks != '0);
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  // Reads are checked here, before the model clears the bucket
  task automatic check_reads();
    if (fl_clear != fl_rd_en) begin
      fail("clear differs from read enable");
    end
    if (fl_rd_en != '0) begin
      int b;
      b = -1;
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (fl_rd_en[i]) begin
          if (b >= 0) begin
            fail("reads to two banks in one cycle");
          end
          b = i;
        end
      end
      if (!cmd_open || !cmd_scans) begin
        fail("read outside a scan");
      end else if (fl_parity != cmd_parity) begin
        fail("read of the wrong parity");
      end else if (32'(fl_bucket) >= BUCKETS) begin
        fail("bucket out of range");
      end else begin
        read_count[b][fl_sub][fl_bucket]++;
        if (read_count[b][fl_sub][fl_bucket] != 1) begin
          fail($sformatf("bank %0d sub %0d bucket %0d read twice", b, fl_sub, fl_bucket));
        end
        for (int w = 0; w < WAYS; w++) begin
          outstanding += 32'(way_used(mem[b][fl_parity][fl_sub][fl_bucket][w]));
        end
        if (outstanding > peak_outstanding) begin
          peak_outstanding = outstanding;
        end
        if (outstanding > FLUSH_FIFO_DEPTH) begin
          fail($sformatf("%0d entries read ahead of the output", outstanding));
        end
      end
    end
  endtask

  // Bank model: one-cycle read, clear and init zero the word after the read
  always @(posedge clk) begin
    if (rst_n) begin
      check_reads();
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      fl_rd_valid[b] <= fl_rd_en[b];
      if (fl_rd_en[b]) begin
        for (int w = 0; w < WAYS; w++) begin
          fl_rd_data[b][w] <= mem[b][fl_parity][fl_sub][fl_bucket][w];
        end
      end else begin
        fl_rd_data[b] <= {(WAYS * TABLE_ENTRY_W) {1'bx}};
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (fl_clear[b]) begin
        for (int w = 0; w < WAYS; w++) begin
          mem[b][fl_parity][fl_sub][fl_bucket][w] = '0;
        end
      end
    end
    if (fl_init) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int p = 0; p < 2; p++) begin
          for (int s = 0; s < 2; s++) begin
            for (int w = 0; w < WAYS; w++) begin
              mem[b][p][s][fl_bucket][w] = '0;
            end
          end
        end
      end
    end
  end

  // Output readiness
  always @(negedge clk) begin
    rec_ready <= !ready_hold_low && ($urandom_range(99) < ready_pct);
  end

  function automatic logic [7:0] sat_flags(input table_entry_t entry);
    logic [7:0] flags;
    flags = '0;
    flags[FLAG_SAT_IMPRESSIONS] = (entry.impressions == '1);
    flags[FLAG_SAT_CLICKS] = (entry.clicks == '1);
    flags[FLAG_SAT_COST] = (entry.cost == '1);
    return flags;
  endfunction

  // Init sequence, reads and records, sampled before the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      in_init = 1'b1;
      init_count = 0;
      prev_hold = 1'b0;
      timing = 1'b0;
    end else begin
      // Time the command from the edge that takes it to the edge of o_done
      if (timing) begin
        cmd_elapsed++;
      end
      if (start && cmd_open && !timing) begin
        timing = 1'b1;
        cmd_elapsed = 0;
      end
      if (done) begin
        timing = 1'b0;
      end

      if (in_init) begin
        if (!fl_init || (32'(fl_bucket) != init_count)) begin
          fail($sformatf("init step %0d: init %0b bucket %0d", init_count, fl_init, fl_bucket));
        end
        if (init_done || rec_valid || active || (fl_rd_en != '0)) begin
          fail("scanner busy or done during the init clear");
        end
        init_count++;
        if (init_count == BUCKETS) begin
          in_init = 1'b0;
        end
      end else begin
        if (fl_init) begin
          fail("init strobe after the init clear");
        end
        if (!init_done) begin
          fail("init done not held after the init clear");
        end
        if (active != active_expect) begin
          fail($sformatf("active %0b, expected %0b", active, active_expect));
        end
      end

      // Output stability
      if (prev_hold && (!rec_valid || (rec_data != prev_data))) begin
        fail("record changed or dropped while not accepted");
      end
      prev_hold = rec_valid && !rec_ready;
      prev_data = rec_data;

      // Records
      if (cnt_results != (rec_valid && rec_ready && (rec_data[7:0] == OUT_KIND_RESULT))) begin
        fail("result count pulse wrong");
      end
      if (done != (rec_valid && rec_ready && (rec_data[7:0] == OUT_KIND_WINDOW_END))) begin
        fail("done pulse does not match the window-end hand-off");
      end
      if (rec_valid && !cmd_open) begin
        fail("record outside a command");
      end
      if (rec_valid && rec_ready && cmd_open) begin
        check_record(rec_data);
      end
      if (done) begin
        active_expect = 1'b0;
      end
    end
  end

  task automatic check_record(input logic [OUT_W-1:0] data);
    out_record_t rec;
    out_window_end_t fin;
    rec = out_record_t'(data);
    fin = out_window_end_t'(data);
    if (rec.kind == OUT_KIND_RESULT) begin
      table_entry_t entry;
      if (end_seen) begin
        fail("result after the window end");
      end
      if (!expected.exists(rec.key)) begin
        fail($sformatf("unexpected or repeated key %08h", rec.key));
        return;
      end
      if ((expected_order.size() == 0) || (expected_order[0] != rec.key)) begin
        fail($sformatf("key %08h out of scan order", rec.key));
      end
      foreach (expected_order[i]) begin
        if (expected_order[i] == rec.key) begin
          expected_order.delete(i);
          break;
        end
      end
      entry = expected[rec.key];
      expected.delete(rec.key);
      cmd_results++;
      total_results++;
      outstanding--;
      if (rec.flags != sat_flags(
              entry
          ) || rec.source != '0 || rec.window != expected_end.window ||
              rec.impressions != entry.impressions || rec.clicks != entry.clicks ||
              rec.cost != entry.cost || rec.time_ms != expected_end.window_start) begin
        fail($sformatf("key %08h: result fields wrong (%h)", rec.key, data));
      end
    end else if (rec.kind == OUT_KIND_WINDOW_END) begin
      if (end_seen) begin
        fail("second window end");
      end
      end_seen = 1'b1;
      if (expected.num() != 0) begin
        fail($sformatf("window end with %0d results missing", expected.num()));
      end
      if (fin != expected_end) begin
        fail($sformatf("window end wrong: got %h expected %h", fin, expected_end));
      end
      if (fin.result_records != cmd_results) begin
        fail("window-end result count differs from results seen");
      end
      done_count++;
    end else begin
      fail($sformatf("unknown record kind %0d", rec.kind));
    end
  endtask

  // Table fill helpers
  task automatic clear_tables();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < 2; s++) begin
          for (int k = 0; k < BUCKETS; k++) begin
            for (int w = 0; w < WAYS; w++) begin
              mem[b][p][s][k][w] = '0;
            end
          end
        end
      end
    end
  endtask

  task automatic randomize_tables();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < 2; s++) begin
          for (int k = 0; k < BUCKETS; k++) begin
            for (int w = 0; w < WAYS; w++) begin
              mem[b][p][s][k][w] = random_entry($urandom(), 16);
            end
          end
        end
      end
    end
  endtask

  // Make an entry in use, some with only impressions or only clicks
  function automatic table_entry_t random_entry(input logic [KEY_W-1:0] key, input int sat_one_in);
    table_entry_t entry;
    int unsigned  mix;
    entry.key = key;
    entry.impressions = ($urandom_range(sat_one_in - 1) == 0) ? '1 : $urandom();
    entry.clicks = ($urandom_range(sat_one_in - 1) == 0) ? '1 : $urandom();
    entry.cost = ($urandom_range(sat_one_in - 1) == 0) ? '1 : COST_W'({$urandom(), $urandom()});
    mix = $urandom_range(7);
    if (mix == 0) begin
      entry.impressions = '0;
      entry.clicks = (entry.clicks == '0) ? 1 : entry.clicks;
    end else if (mix == 1) begin
      entry.clicks = '0;
      entry.impressions = (entry.impressions == '0) ? 1 : entry.impressions;
    end else if (!way_used(entry)) begin
      entry.impressions = 1;
    end
    return entry;
  endfunction

  // Make a free way, whose key and cost are left as noise
  function automatic table_entry_t free_entry();
    table_entry_t entry;
    entry = random_entry($urandom(), 16);
    entry.impressions = '0;
    entry.clicks = '0;
    return entry;
  endfunction

  function automatic int unsigned bucket_fill(input bit p, input int b, input int s, input int k);
    int unsigned n;
    n = 0;
    for (int w = 0; w < WAYS; w++) begin
      n += 32'(way_used(mem[b][p][s][k][w]));
    end
    return n;
  endfunction

  // Put an entry with a fresh key into a random free way of one bucket
  task automatic place_key(input bit p, input int b, input int s, input int k,
                           ref bit used_key[logic [KEY_W-1:0]]);
    logic [KEY_W-1:0] key;
    int w;
    forever begin
      key = $urandom();
      if (!used_key.exists(key)) begin
        break;
      end
    end
    forever begin
      w = $urandom_range(WAYS - 1);
      if (!way_used(mem[b][p][s][k][w])) begin
        break;
      end
    end
    used_key[key] = 1'b1;
    mem[b][p][s][k][w] = random_entry(key, 8);
  endtask

  task automatic clear_parity(input bit p);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < BUCKETS; k++) begin
          for (int w = 0; w < WAYS; w++) begin
            mem[b][p][s][k][w] = free_entry();
          end
        end
      end
    end
  endtask

  // Fill one parity with unique keys, in buckets drawn uniformly or one per bucket
  task automatic fill_parity(input bit p, input int unsigned count, input bit one_per_bucket);
    bit used_key[logic [KEY_W-1:0]];
    clear_parity(p);
    if (count > (one_per_bucket ? SCAN_READS : TABLE_SIZE)) begin
      count = one_per_bucket ? SCAN_READS : TABLE_SIZE;
    end
    for (int unsigned placed = 0; placed < count; placed++) begin
      int b, s, k;
      if (one_per_bucket) begin
        b = placed % NUM_BANKS;
        s = (placed / NUM_BANKS) % 2;
        k = (placed / (2 * NUM_BANKS)) % BUCKETS;
      end else begin
        forever begin
          b = $urandom_range(NUM_BANKS - 1);
          s = $urandom_range(1);
          k = $urandom_range(BUCKETS - 1);
          if (bucket_fill(p, b, s, k) < WAYS) begin
            break;
          end
        end
      end
      place_key(p, b, s, k, used_key);
    end
  endtask

  // Fill buckets in read order with a repeating pattern of entry counts
  task automatic fill_pattern(input bit p, input int unsigned pattern[$],
                              output int unsigned count);
    bit used_key[logic [KEY_W-1:0]];
    clear_parity(p);
    count = 0;
    for (int unsigned n = 0; n < SCAN_READS; n++) begin
      int b, s, k;
      b = n % NUM_BANKS;
      s = (n / NUM_BANKS) % 2;
      k = n / (2 * NUM_BANKS);
      repeat (pattern[n%pattern.size()]) begin
        place_key(p, b, s, k, used_key);
        count++;
      end
    end
  endtask

  task automatic update_live_counts();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < 2; p++) begin
        int unsigned n;
        n = 0;
        for (int s = 0; s < 2; s++) begin
          for (int k = 0; k < BUCKETS; k++) begin
            for (int w = 0; w < WAYS; w++) begin
              n += 32'(way_used(mem[b][p][s][k][w]));
            end
          end
        end
        live_count[b][p] = LIVE_W'(n);
      end
    end
  endtask

  // Issue a command at the falling edge and build its expected output
  task automatic start_command(input bit p, input bit do_scan);
    bit live;
    @(negedge clk);
    live = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      live |= (live_count[b][p] != '0);
      for (int q = 0; q < 2; q++) begin
        spill_events[b][q] = $urandom_range(1 << 24);
      end
    end
    expected.delete();
    expected_order.delete();
    snapshot = mem;
    // Expect banks fastest, then sub-tables, then buckets, lowest way first
    for (int k = 0; k < BUCKETS; k++) begin
      for (int s = 0; s < 2; s++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          read_count[b][s][k] = 0;
          if (do_scan && live) begin
            for (int w = 0; w < WAYS; w++) begin
              if (way_used(mem[b][p][s][k][w])) begin
                expected[mem[b][p][s][k][w].key] = mem[b][p][s][k][w];
                expected_order.push_back(mem[b][p][s][k][w].key);
              end
            end
          end
        end
      end
    end
    parity = p;
    scan = do_scan;
    window = $urandom();
    window_start = TIME_W'({$urandom(), $urandom()});
    windows_covered = do_scan ? 1 : $urandom_range(1, 1000);
    expected_end = '0;
    expected_end.kind = OUT_KIND_WINDOW_END;
    expected_end.flags[FLAG_SKIP] = !do_scan;
    expected_end.window = window;
    expected_end.result_records = expected.num();
    expected_end.windows_covered = windows_covered;
    expected_end.window_start = window_start;
    for (int b = 0; b < NUM_BANKS; b++) begin
      expected_end.spilled_events += spill_events[b][p];
    end
    cmd_open = 1'b1;
    cmd_scans = do_scan && live;
    cmd_parity = p;
    cmd_results = 0;
    end_seen = 1'b0;
    outstanding = 0;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    active_expect = 1'b1;
  endtask

  // Wait for the window end, then check the tables
  task automatic finish_command(output int unsigned cycles);
    int unsigned begin_cycle;
    begin_cycle = cycle;
    while (!end_seen && (cycle - begin_cycle < COMMAND_LIMIT)) begin
      @(negedge clk);
    end
    cycles = cmd_elapsed;
    if (!end_seen) begin
      fail("command did not finish");
      cycles = cycle - begin_cycle;
    end
    cmd_open = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < 2; s++) begin
        for (int k = 0; k < BUCKETS; k++) begin
          if (read_count[b][s][k] != (cmd_scans ? 1 : 0)) begin
            fail($sformatf(
                 "bank %0d sub %0d bucket %0d read %0d times", b, s, k, read_count[b][s][k]));
          end
          for (int w = 0; w < WAYS; w++) begin
            if (cmd_scans && way_used(mem[b][cmd_parity][s][k][w])) begin
              fail($sformatf("bank %0d sub %0d bucket %0d way %0d not cleared", b, s, k, w));
            end
            if (!cmd_scans && mem[b][cmd_parity][s][k][w] != snapshot[b][cmd_parity][s][k][w]) begin
              fail("table changed by a command that must not read it");
            end
            if (mem[b][!cmd_parity][s][k][w] != snapshot[b][!cmd_parity][s][k][w]) begin
              fail("other parity changed by the scan");
            end
          end
        end
      end
    end
    commands_done++;
    update_live_counts();
  endtask

  task automatic run_command(input string name, input bit p, input bit do_scan,
                             output int unsigned cycles);
    start_command(p, do_scan);
    finish_command(cycles);
    $display("[%0d] %s: parity %0d, %0d results, %0d cycles", cycle, name, p, cmd_results, cycles);
  endtask

  // Fail a flush that overruns max(reads, ceil(8K/7)) + 64 cycles. SCAN_READS stands for the 2,048
  // bucket reads of the full size, so a smaller build scales with it.
  task automatic check_duration(input string name, input int unsigned keys,
                                input int unsigned cycles);
    int unsigned limit;
    limit = (8 * keys + 6) / 7;
    if (limit < SCAN_READS) begin
      limit = SCAN_READS;
    end
    limit += DURATION_SLACK;
    $display("MEASURED flush_cycles_%s=%0d keys=%0d limit=%0d", name, cycles, keys, limit);
    if (cmd_results != keys) begin
      fail($sformatf("%s: %0d results for %0d keys", name, cmd_results, keys));
    end
    if (cycles > limit) begin
      fail($sformatf("%s: flush took %0d cycles, limit %0d", name, cycles, limit));
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    start = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    cmd_open = 1'b0;
    active_expect = 1'b0;
  endtask

  task automatic wait_init();
    int unsigned begin_cycle;
    begin_cycle = cycle;
    while (!init_done && (cycle - begin_cycle < 2 * BUCKETS + 10)) begin
      @(negedge clk);
    end
    if (!init_done) begin
      fail("init clear did not finish");
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int s = 0; s < 2; s++) begin
          for (int k = 0; k < BUCKETS; k++) begin
            for (int w = 0; w < WAYS; w++) begin
              if (way_used(mem[b][p][s][k][w])) begin
                fail($sformatf(
                     "bank %0d parity %0d sub %0d bucket %0d way %0d left in use by init",
                     b,
                     p,
                     s,
                     k,
                     w
                     ));
              end
            end
          end
        end
      end
    end
    update_live_counts();
  endtask

  initial begin
    int unsigned cycles;
    int unsigned keys;
    int unsigned results_before;
    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    start = 1'b0;
    parity = 1'b0;
    scan = 1'b0;
    window = '0;
    window_start = '0;
    windows_covered = '0;
    spill_events = '0;
    ready_pct = 100;
    ready_hold_low = 1'b0;
    cmd_open = 1'b0;
    active_expect = 1'b0;
    fl_rd_valid = '0;
    randomize_tables();
    update_live_counts();

    $display("[%0d] init clear after reset", cycle);
    apply_reset(4);
    wait_init();

    $display("[%0d] empty tables", cycle);
    run_command("empty", 1'b0, 1'b1, cycles);

    fill_parity(1'b1, 300, 1'b0);
    fill_parity(1'b0, 500, 1'b0);
    update_live_counts();
    $display("[%0d] end-only command over a live table", cycle);
    run_command("end only", 1'b1, 1'b0, cycles);

    $display("[%0d] sparse table, output always ready", cycle);
    clear_tables();
    fill_parity(1'b0, 6, 1'b0);
    fill_parity(1'b1, 100, 1'b0);
    update_live_counts();
    run_command("sparse", 1'b0, 1'b1, cycles);
    $display("MEASURED flush_cycles_sparse_table=%0d reads=%0d", cycles, SCAN_READS);
    if (cycles > SCAN_READS + RATE_SLACK) begin
      fail($sformatf("sparse table took %0d cycles for %0d bucket reads", cycles, SCAN_READS));
    end

    $display("[%0d] one entry per bucket, output always ready", cycle);
    fill_parity(1'b1, SCAN_READS, 1'b1);
    update_live_counts();
    run_command("one per bucket", 1'b1, 1'b1, cycles);
    $display("MEASURED flush_cycles_one_per_bucket=%0d results=%0d", cycles, SCAN_READS);
    if (cycles > SCAN_READS + RATE_SLACK) begin
      fail($sformatf("one entry per bucket took %0d cycles", cycles));
    end

    $display("[%0d] three quarters full, output always ready", cycle);
    fill_parity(1'b0, TABLE_SIZE * 3 / 4, 1'b0);
    update_live_counts();
    run_command("75% full", 1'b0, 1'b1, cycles);
    $display("MEASURED flush_results_per_cycle=%0.3f", real'(cmd_results) / real'(cycles));
    if (cycles > TABLE_SIZE * 3 / 4 + RATE_SLACK) begin
      fail($sformatf("%0d results took %0d cycles", TABLE_SIZE * 3 / 4, cycles));
    end

    $display("[%0d] flush duration, output always ready", cycle);
    ready_pct = 100;
    foreach (DURATION_KEYS[i]) begin
      bit p;
      string name;
      p = i[0];
      keys = (DURATION_KEYS[i] < TABLE_SIZE) ? DURATION_KEYS[i] : TABLE_SIZE;
      name = (keys == TABLE_SIZE) ? "full_table" : $sformatf("k%0d", keys);
      fill_parity(p, keys, 1'b0);
      update_live_counts();
      run_command($sformatf("%0d keys", keys), p, 1'b1, cycles);
      check_duration(name, keys, cycles);
    end

    // Alternate a bucket of two entries with two empty ones, which starves the output if reads
    // wait for room
    fill_pattern(1'b1, '{2, 0, 0}, keys);
    update_live_counts();
    run_command("pattern 2, 0, 0", 1'b1, 1'b1, cycles);
    check_duration("pattern_200", keys, cycles);

    $display("[%0d] full table, random back-pressure", cycle);
    fill_parity(1'b1, TABLE_SIZE, 1'b0);
    update_live_counts();
    ready_pct = 60;
    run_command("full", 1'b1, 1'b1, cycles);

    $display("[%0d] long back-pressure during a scan", cycle);
    fill_parity(1'b0, TABLE_SIZE / 2, 1'b0);
    update_live_counts();
    ready_pct = 100;
    ready_hold_low = 1'b1;
    start_command(1'b0, 1'b1);
    repeat (3000) @(negedge clk);
    $display("MEASURED flush_entries_read_ahead_peak=%0d", peak_outstanding);
    ready_hold_low = 1'b0;
    ready_pct = 30;
    finish_command(cycles);
    $display("[%0d] back-pressure scan done: %0d results", cycle, cmd_results);

    $display("[%0d] start while busy is ignored", cycle);
    fill_parity(1'b1, 2000, 1'b0);
    update_live_counts();
    ready_pct = 70;
    ready_hold_low = 1'b1;
    start_command(1'b1, 1'b1);
    repeat (3) @(negedge clk);
    parity = 1'b0;
    window = ~window;
    start  = 1'b1;
    @(negedge clk);
    start = 1'b0;
    parity = 1'b1;
    window = ~window;
    ready_hold_low = 1'b0;
    finish_command(cycles);
    repeat (20) @(negedge clk);

    $display("[%0d] random commands", cycle);
    for (int n = 0; n < 6; n++) begin
      bit p;
      p = n[0];
      fill_parity(p, $urandom_range(TABLE_SIZE / 4), 1'b0);
      update_live_counts();
      ready_pct = $urandom_range(20, 100);
      run_command($sformatf("random %0d", n), p, ($urandom_range(5) != 0), cycles);
      repeat ($urandom_range(5)) @(negedge clk);
    end

    $display("[%0d] reset in the middle of a scan", cycle);
    fill_parity(1'b0, 4000, 1'b0);
    update_live_counts();
    ready_pct = 50;
    results_before = total_results;
    start_command(1'b0, 1'b1);
    while (cmd_results < expected_end.result_records / 2) begin
      @(negedge clk);
    end
    apply_reset(3);
    wait_init();
    $display("[%0d] reset dropped the scan after %0d results", cycle,
             total_results - results_before);
    fill_parity(1'b1, 1000, 1'b0);
    update_live_counts();
    run_command("after reset", 1'b1, 1'b1, cycles);

    repeat (10) @(negedge clk);
    if (done_count != commands_done) begin
      fail($sformatf("%0d window ends for %0d commands", done_count, commands_done));
    end
    $display("[%0d] %0d commands, %0d results checked", cycle, commands_done, total_results);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
