// Design review cases

localparam int unsigned REVIEW_ENTRY_W = 86;
localparam longint unsigned REVIEW_SETTLE = CLOSE_LATENCY + 16;

// Lane queue observation points
logic [NUM_LANES-1:0][NUM_BANKS-1:0] review_pop;
logic [REVIEW_ENTRY_W-1:0] review_head[NUM_LANES][NUM_BANKS];
int unsigned review_occupancy[NUM_LANES][NUM_BANKS];

for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_review_lane
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign review_pop[lane][bank] = u_dut.u_xbar.o_pop[lane][bank];
    always_comb review_head[lane][bank] = REVIEW_ENTRY_W'(u_dut.g_lane[lane].u_queues.o_head[bank]);
    always_comb review_occupancy[lane][bank] = int'(u_dut.g_lane[lane].u_queues.o_occupancy[bank]);
  end
end

// Served records
bit review_on = 0;
longint unsigned review_served = 0;
bit review_watch = 0;
bit [31:0] review_key = '0;
longint review_pane = 0;
int unsigned review_key_served = 0;
int unsigned review_key_after = 0;
longint review_pushes[NUM_LANES][NUM_BANKS];
int review_last_occupancy[NUM_LANES][NUM_BANKS];
int review_last_pop[NUM_LANES][NUM_BANKS];
bit review_layout_error = 0;

// Watched candidate table
bit review_valid_on = 0;
int unsigned review_valid_bank = 0;
bit [HH_CANDIDATES-1:0] review_valid_last = '0;
longint unsigned review_rises[$];
longint unsigned review_falls[$];
bit [HH_CANDIDATES-1:0] review_risen = '0;
longint unsigned review_first_record = NEVER;

always @(negedge clk) begin : review_monitor
  #(SAMPLE_DELAY);
  if (rst_n !== 1'b1) begin
    foreach (review_last_occupancy[lane, bank]) begin
      review_last_occupancy[lane][bank] = 0;
      review_last_pop[lane][bank] = 0;
    end
  end else begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        int occupancy;
        bit popped;
        occupancy = int'(review_occupancy[lane][bank]);
        popped = review_pop[lane][bank] === 1'b1;

        // Count queue entries
        review_pushes[lane][bank] += occupancy - review_last_occupancy[lane][bank] + review_last_pop[lane][bank];
        review_last_occupancy[lane][bank] = occupancy;
        review_last_pop[lane][bank] = popped;

        // Count served records
        if (popped) begin
          bit [REVIEW_ENTRY_W-1:0] entry;
          bit [31:0] key;
          int unsigned records;
          entry = review_head[lane][bank];
          key = entry[REVIEW_ENTRY_W-1 -: 32];
          records = entry[36:35] + entry[34:33];
          review_served += records;
          if (review_on && !review_layout_error &&
              (records == 0 || records > 2 || (model.active && !model.run_keys.exists(key)))) begin
            review_layout_error = 1;
            tb_error($sformatf("cycle %0d: lane %0d serves bank %0d a head with key %0d and %0d records", cycle,
                               lane, bank, key, records));
          end
          if (review_watch && key == review_key) begin
            review_key_served += records;
            if (longint'(probe_cur_pane) > review_pane) review_key_after += records;
          end
        end
      end
    end

    // Note table changes
    if (review_valid_on) begin
      bit [HH_CANDIDATES-1:0] valid;
      valid = probe_cand_valid[review_valid_bank];
      if ((valid & ~review_valid_last) != 0) review_rises.push_back(cycle + 1);
      review_risen |= valid & ~review_valid_last;
      if ((~valid & review_valid_last) != 0) review_falls.push_back(cycle + 1);
      review_valid_last = valid;
      if (m_tvalid === 1'b1 && m_tready === 1'b1 && review_first_record == NEVER) review_first_record = cycle + 1;
    end
  end
end

// Draw keys whose cells no earlier key has taken, in one bank if bank is below NUM_BANKS
function automatic void review_keys(int unsigned count, int unsigned bank, ref bit taken[int unsigned],
                                    ref bit [31:0] keys[$], input bit claim = 1);
  int unsigned added = 0;
  while (added < count) begin
    bit [31:0] key = $urandom;
    bit clash = 0;
    if (bank < NUM_BANKS && bank_of(key) != bank) continue;
    foreach (keys[index]) if (keys[index] == key) clash = 1;
    for (int unsigned row = 0; row < HH_ROWS; row++)
      if (taken.exists(cell_id(bank_of(key), row, cell_of(row, key)))) clash = 1;
    if (clash) continue;
    if (claim)
      for (int unsigned row = 0; row < HH_ROWS; row++) taken[cell_id(bank_of(key), row, cell_of(row, key))] = 1;
    keys.push_back(key);
    added++;
  end
endfunction

function automatic hh_config review_config(int unsigned panes, longint unsigned threshold);
  hh_config cfg = new();
  cfg.origin = 0;
  cfg.window_len = 2_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = panes;
  cfg.threshold = threshold;
  cfg.top_k = 32;
  return cfg;
endfunction

// Build a backlog of one pane's impressions on all four lanes, beats + 1 records each, optionally ending
// with a pair of one key on lanes 0 and 1
function automatic void review_flood(gtw_script_traffic script, bit [31:0] fillers[$], int unsigned beats,
                                     longint unsigned time_ms, bit [31:0] key, bit with_key);
  int unsigned next = 0;
  for (int unsigned beat = 0; beat <= beats; beat++) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      bit [RECORD_W-1:0] first;
      bit [RECORD_W-1:0] second;
      if (with_key && beat == beats && port == 0) begin
        first = make_event(TYPE_IMPRESSION, 2, key, time_ms, 7);
        second = make_event(TYPE_IMPRESSION, 3, key, time_ms + 1, 7);
      end else begin
        first = make_event(TYPE_IMPRESSION, 1, fillers[next % fillers.size()], time_ms, beat);
        second = make_event(TYPE_IMPRESSION, 1, fillers[(next + 1) % fillers.size()], time_ms, beat);
        next += 2;
      end
      script.push_pair(port, first, second);
    end
  end
endfunction

task automatic review_start(hh_config cfg);
  review_on = 1;
  review_served = 0;
  start_run(cfg);
endtask

// Wait until the report of a pane has released its slot
task automatic review_wait_done(longint pane, longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  forever begin
    foreach (model.handovers[index])
      if (model.handovers[index].pane == pane && model.handovers[index].done_cycle != NEVER) return;
    @(negedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("the report of pane %0d did not finish within %0d cycles", pane, limit));
      return;
    end
  end
endtask

// Offer a script and return at once
task automatic review_offer(gtw_script_traffic script);
  traffic = script;
  source_run = 1;
endtask

task automatic review_offer_end(gtw_script_traffic script, longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  while (!script.finished() || source_pending[0] || source_pending[1]) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("traffic not accepted within %0d cycles", limit));
      break;
    end
  end
  source_run = 0;
  repeat (2) @(negedge clk);
endtask

function automatic int review_count_listed(longint pane, bit [31:0] key);
  hh_result_t results[$];
  int listed = 0;
  if (!model.results_of.exists(pane)) return 0;
  results = model.results_of[pane];
  foreach (results[index]) if (results[index].ad == key) listed++;
  return listed;
endfunction

// Expect a key listed once with an exact estimate
function automatic void review_expect_estimate(longint pane, bit [31:0] key, longint unsigned expected, string what);
  hh_result_t found;
  int listed = review_count_listed(pane, key);
  if (listed != 1) begin
    tb_error($sformatf("report of pane %0d lists ad %0d %0d times, expected once (%s)", pane, key, listed, what));
    return;
  end
  void'(hh_steps::find_result(pane, key, found));
  if (found.estimate != expected)
    tb_error($sformatf("report of pane %0d gives ad %0d estimate %0d, expected %0d (%s)", pane, key, found.estimate,
                       expected, what));
endfunction

function automatic void review_expect_served();
  if (review_served != last_counters[HH_CNT_EVENTS_COUNTED])
    tb_error($sformatf("the banks were served %0d records, EVENTS_COUNTED reads %0d", review_served,
                       last_counters[HH_CNT_EVENTS_COUNTED]));
endfunction

task automatic review_read_counter(int unsigned index, output longint unsigned value);
  reg_read_wide(REG_COUNTER + 12'(8 * index), value);
endtask

// Events of a pane that reach their bank after the pane has closed are admitted against their own pane
task automatic test_review_own_pane_admission();
  hh_config cfg = review_config(1, 8);
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] watched[$];
  bit [31:0] fillers[$];
  bit [31:0] closers[$];
  bit [31:0] key;
  int unsigned bank;
  int unsigned trials = 0;
  int unsigned reached = 0;
  int unsigned listed = 0;
  longint unsigned wait_start;
  deadline = cycle + 3_000_000;
  review_keys(1, NUM_BANKS, taken, watched);
  key = watched[0];
  bank = bank_of(key);
  review_keys(256, bank, taken, fillers, 0);
  review_keys(1, (bank + 1) % NUM_BANKS, taken, closers);
  wait_init();
  review_start(cfg);
  source_probability = '{1.0, 1.0};
  review_key = key;

  for (longint pane = 0; pane < 26; pane++) begin
    int unsigned beats;
    bit forced = pane == 0;
    if (pane == 1) begin
      close_pane(cfg, 1, 0, 3);
      review_wait_done(1);
      continue;
    end

    // Send six impressions well before the close
    review_watch = 1;
    review_pane = pane;
    review_key_served = 0;
    review_key_after = 0;
    push_key(script, key, 6, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    send_script(script);
    repeat (REVIEW_SETTLE) @(negedge clk);

    // Back up the key's bank from all four lanes, with the key's last two impressions at the tail of
    // lanes 0 and 1. Pane 0 is closed by an event of pane 2 once both have entered their queues, the
    // later panes by watermarks sent ahead of a backlog that grows by 12 records a pane, so that the
    // close lands in the queue wait of the two impressions in some of them.
    beats = forced ? 11 : 3 + 3 * (pane - 2);
    if (forced) begin
      longint pushed[NUM_LANES];
      bit entered = 0;
      foreach (pushed[lane]) pushed[lane] = review_pushes[lane][bank];
      review_flood(script, fillers, beats, cfg.start_of(pane) + 500, key, 1);
      review_offer(script);
      wait_start = cycle;
      while (!entered && cycle - wait_start < 5_000) begin
        @(negedge clk);
        entered = 1;
        foreach (pushed[lane]) if (review_pushes[lane][bank] - pushed[lane] < beats + 1) entered = 0;
      end
      if (!entered) tb_error("the flood of pane 0 did not enter the queues");
      script.push_lane(2, make_event(TYPE_IMPRESSION, 4, closers[0], cfg.start_of(pane + 2) + 5, 1));
      review_offer_end(script);
    end else begin
      push_watermarks(script, 0, 3, cfg.start_of(pane + 1) + cfg.lateness);
      review_flood(script, fillers, beats, cfg.start_of(pane) + 500, key, 1);
      send_script(script);
    end
    wait_report(pane, 20_000);
    review_wait_done(pane);
    review_watch = 0;

    // Check the key against what reached its bank
    trials++;
    if (review_key_after == 2 && review_key_served == 8) reached++;
    $display("own pane admission: pane %0d closed by %s, %0d of 8 impressions counted, %0d after the close",
             pane, forced ? "an event of pane 2" : "a watermark", review_key_served, review_key_after);
    if (review_key_served < 6 || review_key_served > 8)
      tb_error($sformatf("pane %0d: %0d impressions of ad %0d reached its bank, expected 6 to 8", pane,
                         review_key_served, key));
    if (review_key_served >= cfg.threshold) begin
      listed++;
      review_expect_estimate(pane, key, review_key_served, "counted in full, part after the close");
      expect_report(pane, -1, 0, cfg.threshold, "own pane admission");
    end else begin
      expect_listed(pane, key, 0, "some impressions were late");
    end
    if (forced && review_key_after != 2)
      tb_error($sformatf("pane 0: %0d of the last two impressions reached the bank after the close", review_key_after));
  end
  source_probability = '{0.5, 0.5};
  finish_run();

  if (reached < 2) tb_error($sformatf("only %0d panes had both late impressions counted after the close", reached));
  review_expect_served();
  expect_counter(HH_CNT_REFUSALS, 0);
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);
  expect_counter(HH_CNT_FORCE_CLOSES, 1);
  $display("MEASURED review_own_pane_admission panes=%0d after_close=%0d listed=%0d late=%0d", trials, reached, listed,
           last_counters[HH_CNT_EVENTS_LATE]);
  print_measured("review_own_pane_admission");
  run_groupby();
endtask

// A skip-ahead maps its new pane to its own slot, and no slot keeps data from before the skip
task automatic test_review_skip_slots();
  hh_config cfg = review_config(3, 4);
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] early[$];
  bit [31:0] later[$];
  bit [31:0] shared;
  bit [31:0] fresh;
  bit [31:0] value;
  hh_report_end_t found;
  deadline = cycle + 2_000_000;
  cfg.window_len = 1_000;
  review_keys(8, NUM_BANKS, taken, early);
  review_keys(2, NUM_BANKS, taken, later);
  shared = later[0];
  fresh = later[1];
  wait_init();

  for (int unsigned round = 0; round < 2; round++) begin
    $display("skip slots: run %0d, data in panes 0 to 7", round);
    if (round == 1) begin
      read_status(value);
      if ((value & (STATUS_IDLE | STATUS_DRAIN_DONE)) != (STATUS_IDLE | STATUS_DRAIN_DONE))
        tb_error($sformatf("STATUS reads %h after the drain, before the new run", value));
    end
    review_start(cfg);

    // Fill panes 0 to 7, then let reports 8 and 9 clear the last slots
    for (longint pane = 0; pane < 10; pane++) begin
      if (pane < 8) begin
        push_key(script, early[pane], 6, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
        push_key(script, shared, 5, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
        send_script(script);
      end
      close_pane(cfg, pane, 0, 3);
    end
    review_wait_done(9);
    read_status(value);
    if ((value & STATUS_DATA) != 0)
      tb_error($sformatf("STATUS reads %h at pane 10, some slot still holds data", value));

    // Jump from pane 10 (slot 2) to pane 20 (slot 4)
    $display("skip slots: run %0d, skip from pane 10 to pane 20", round);
    push_watermarks(script, 0, 3, cfg.start_of(20) + cfg.lateness);
    send_script(script);
    wait_report(19, 5_000);
    expect_cur_pane(20, "after the skip");
    if (!hh_steps::find_report_end(10, found) || (found.flags & FLAG_REPORT_SKIP) == 0 || found.covered != 10)
      tb_error($sformatf("no skip report-end for panes 10 to 19 (flags %0h, covered %0d)", found.flags,
                         found.covered));

    // Reuse the slots of panes 4 and 2 in panes 20 and 26
    for (longint pane = 20; pane < 29; pane++) begin
      push_key(script, shared, 5, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
      if (pane == 20) begin
        push_key(script, fresh, 6, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
        push_key(script, early[4], 5, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
      end
      if (pane == 26) push_key(script, early[2], 5, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
      send_script(script);
      close_pane(cfg, pane, 0, 3);
    end
    finish_run();

    // Check reports after the skip
    review_expect_estimate(20, fresh, 6, "first pane after the skip");
    review_expect_estimate(20, early[4], 5, "slot of pane 4 reused by pane 20");
    for (longint pane = 20; pane < 29; pane++) begin
      longint unsigned expected = 5 * ((pane - 20 < 2) ? pane - 19 : 3);
      review_expect_estimate(pane, shared, expected, "shared key after the skip");
      for (int unsigned index = 0; index < 8; index++) begin
        bit hot = (index == 4 && pane <= 22) || (index == 2 && pane >= 26);
        if (!hot) expect_listed(pane, early[index], 0, "key from before the skip");
      end
    end
    for (longint pane = 26; pane < 29; pane++) review_expect_estimate(pane, early[2], 5, "slot of pane 2 reused");
    review_expect_estimate(7, shared, 15, "before the skip");
    review_expect_estimate(7, early[5], 6, "before the skip");
    review_expect_served();
    expect_counter(HH_CNT_SKIP_AHEADS, 1);
    expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);
    print_measured($sformatf("review_skip_slots_run%0d", round));
  end
  run_groupby();
endtask

// A refusal of pane q marks the reports of panes q to q+P and no later one
task automatic test_review_refusal_marks();
  hh_config cfg = review_config(2, 4);
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] crowd[$];
  bit [31:0] watched[$];
  bit [31:0] other[$];
  bit [31:0] key;
  int unsigned bank;
  int unsigned counts[$];
  longint unsigned refusals_before;
  longint unsigned refusals_after;
  longint unsigned refusals_end;
  longint pane_refused = 3;
  deadline = cycle + 1_000_000;
  cfg.window_len = 1_000;
  review_keys(1, NUM_BANKS, taken, watched);
  key = watched[0];
  bank = bank_of(key);
  review_keys(32, bank, taken, crowd);
  review_keys(1, (bank + 2) % NUM_BANKS, taken, other);
  wait_init();
  review_start(cfg);

  for (longint pane = 0; pane < 9; pane++) begin
    $display("refusal marks: pane %0d", pane);
    push_key(script, other[0], 5, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);

    // Fill the bank's table in pane 3 with keys that report 3 evicts. Three impressions in pane 2 and
    // one in pane 3 give each an admission estimate of 4 and a keep estimate of 1.
    if (pane == pane_refused - 1) begin
      counts.delete();
      foreach (crowd[index]) counts.push_back(3);
      push_events(script, crowd, counts, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    end
    if (pane == pane_refused) begin
      counts.delete();
      foreach (crowd[index]) counts.push_back(1);
      push_events(script, crowd, counts, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    end
    send_script(script);

    // Refuse X in pane 3 and admit it in pane 4 once report 3 has freed the table
    if (pane == pane_refused) begin
      repeat (REVIEW_SETTLE) @(negedge clk);
      if (probe_cand_valid[bank] !== '1)
        tb_error($sformatf("candidate table of bank %0d is not full before the refusal: %h", bank,
                           probe_cand_valid[bank]));
      review_read_counter(HH_CNT_REFUSALS, refusals_before);
      push_key(script, key, 6, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
      send_script(script);
      repeat (REVIEW_SETTLE) @(negedge clk);
      review_read_counter(HH_CNT_REFUSALS, refusals_after);
      if (refusals_after == refusals_before) tb_error("ad X was not refused by the full table");
      if (probe_cand_valid[bank] !== '1)
        tb_error($sformatf("candidate table of bank %0d changed with the refusal: %h", bank, probe_cand_valid[bank]));
      model.expect_marks(pane, pane + cfg.panes);
    end
    if (pane == pane_refused + 1) begin
      if (probe_cand_valid[bank] !== '0)
        tb_error($sformatf("report %0d left candidates %h in bank %0d", pane_refused, probe_cand_valid[bank], bank));
      push_key(script, key, 6, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
      send_script(script);
      repeat (REVIEW_SETTLE) @(negedge clk);
      review_read_counter(HH_CNT_REFUSALS, refusals_end);
      if (refusals_end != refusals_after)
        tb_error($sformatf("REFUSALS went from %0d to %0d in pane %0d with room in the table", refusals_after,
                           refusals_end, pane));
    end
    close_pane(cfg, pane, 0, 3);
    review_wait_done(pane);
  end
  finish_run();

  for (longint pane = 0; pane < 9; pane++) begin
    bit marked = pane >= pane_refused && pane <= pane_refused + cfg.panes;
    expect_report(pane, -1, marked, cfg.threshold, marked ? "within q to q+P of the refusal" : "outside the marks");
  end
  expect_listed(pane_refused, key, 0, "refused key");
  review_expect_estimate(pane_refused + 1, key, 12, "admitted after the refusal");
  review_expect_estimate(pane_refused + 2, key, 6, "admitted after the refusal");
  review_expect_served();
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 3);
  $display("MEASURED review_refusal_marks refusals=%0d admissions=%0d evictions=%0d", last_counters[HH_CNT_REFUSALS],
           last_counters[HH_CNT_ADMISSIONS], last_counters[HH_CNT_EVICTIONS]);
  print_measured("review_refusal_marks");
  run_groupby();
endtask

// A key evicted by its probe and admitted again before the report's probes end is listed once and kept
task automatic test_review_evict_readmit();
  hh_config cfg = review_config(2, 100);
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] watched[$];
  bit [31:0] keepers[$];
  bit [31:0] newcomers[$];
  bit [31:0] key;
  bit [31:0] newcomer;
  int unsigned counts[$];
  int unsigned bank = 0;
  longint pane_probed = 1;
  longint unsigned evictions;
  longint unsigned admissions_before;
  longint unsigned admissions_after;
  longint unsigned wait_start;
  int unsigned early_rises = 0;
  hh_report_end_t found;
  deadline = cycle + 2_000_000;
  cfg.window_len = 1_000;
  cfg.top_k = 32;
  review_keys(1, bank, taken, watched);
  key = watched[0];
  review_keys(1, bank, taken, newcomers);
  newcomer = newcomers[0];
  review_keys(27, bank, taken, keepers);
  for (int unsigned other = 1; other < NUM_BANKS; other++) review_keys(32, other, taken, keepers);
  wait_init();
  review_start(cfg);

  // Admit X into entry 0 of bank 0 with one impression in pane 0 and 99 in pane 1
  $display("evict readmit: X admitted in pane 1");
  push_key(script, key, 1, cfg.start_of(0), cfg.window_len, TYPE_IMPRESSION);
  send_script(script);
  close_pane(cfg, 0, 0, 3);
  review_wait_done(0);
  push_key(script, key, 99, cfg.start_of(1), cfg.window_len, TYPE_IMPRESSION);
  send_script(script);
  repeat (REVIEW_SETTLE) @(negedge clk);
  if (probe_cand_valid[bank] !== HH_CANDIDATES'(1))
    tb_error($sformatf("candidates of bank %0d read %h after X was admitted, expected entry 0 only", bank,
                       probe_cand_valid[bank]));

  // Fill every table but entries 28 to 31 of bank 0 with keepers of pane 2, and bring the newcomer
  // to one short of T
  $display("evict readmit: 123 keepers and the newcomer in pane 2");
  counts.delete();
  foreach (keepers[index]) counts.push_back(100);
  push_events(script, keepers, counts, cfg.start_of(2), cfg.window_len, TYPE_IMPRESSION);
  push_key(script, newcomer, 99, cfg.start_of(2), cfg.window_len, TYPE_IMPRESSION);
  send_script(script, 100_000);
  repeat (REVIEW_SETTLE) @(negedge clk);
  if (probe_cand_valid[bank] !== HH_CANDIDATES'(32'h0FFF_FFFF))
    tb_error($sformatf("candidates of bank %0d read %h before the close of pane 1", bank, probe_cand_valid[bank]));
  for (int unsigned other = 1; other < NUM_BANKS; other++)
    if (probe_cand_valid[other] !== '1)
      tb_error($sformatf("candidates of bank %0d read %h before the close of pane 1", other, probe_cand_valid[other]));
  review_read_counter(HH_CNT_ADMISSIONS, admissions_before);

  // Close pane 1, wait for the eviction of X, then send pane 2 impressions of the newcomer and X
  $display("evict readmit: report of pane 1");
  review_rises.delete();
  review_falls.delete();
  review_risen = '0;
  review_valid_bank = bank;
  review_valid_last = probe_cand_valid[bank];
  review_first_record = NEVER;
  review_valid_on = 1;
  push_watermarks(script, 0, 3, cfg.start_of(2) + cfg.lateness);
  send_script(script);
  wait_handover(pane_probed, 5_000);
  wait_start = cycle;
  while (probe_cand_valid[bank][0] !== 1'b0 && model.next_pane <= pane_probed && cycle - wait_start < 5_000)
    @(negedge clk);
  if (probe_cand_valid[bank][0] !== 1'b0) tb_error("X was not evicted during the report of pane 1");
  push_key(script, newcomer, 21, cfg.start_of(2), cfg.window_len, TYPE_IMPRESSION);
  source_probability = '{1.0, 1.0};
  review_offer(script);
  repeat (10) @(negedge clk);
  push_key(script, key, 30, cfg.start_of(2), cfg.window_len, TYPE_IMPRESSION);
  review_offer_end(script);
  source_probability = '{0.5, 0.5};
  wait_report(pane_probed, 5_000);
  review_wait_done(pane_probed);
  review_valid_on = 0;
  review_read_counter(HH_CNT_EVICTIONS, evictions);
  review_read_counter(HH_CNT_ADMISSIONS, admissions_after);
  foreach (review_rises[index]) if (review_rises[index] < review_first_record) early_rises++;
  $display("evict readmit: hand-over at cycle %0d, entries freed at %p, taken at %p (%h), first record at cycle %0d",
           model.handovers[$].cycle, review_falls, review_rises, review_risen, review_first_record);
  if (evictions != 1) tb_error($sformatf("EVICTIONS reads %0d after report 1, expected X alone", evictions));
  if (admissions_after != admissions_before + 2)
    tb_error($sformatf("ADMISSIONS went from %0d to %0d in report 1, expected the newcomer and X", admissions_before,
                       admissions_after));
  if (early_rises < 2)
    tb_error($sformatf("only %0d admissions in bank %0d came before the first record of report 1", early_rises,
                       bank));
  if (review_risen != HH_CANDIDATES'(32'h1000_0001))
    tb_error($sformatf("report 1 admitted into entries %h of bank %0d, expected the two lowest free, 0 and 28",
                       review_risen, bank));
  if ($countones(probe_cand_valid[bank]) != 29)
    tb_error($sformatf("candidates of bank %0d read %h after report 1, expected 29 entries", bank,
                       probe_cand_valid[bank]));

  // Close pane 2 and drain
  close_pane(cfg, 2, 0, 3);
  finish_run();

  review_expect_estimate(pane_probed, key, 100, "evicted and admitted again in its own report");
  if (hh_steps::find_report_end(pane_probed, found) && (found.above != 1 || found.results != 1))
    tb_error($sformatf("report of pane 1 counts %0d keys above T and %0d results, expected X alone", found.above,
                       found.results));
  expect_report(pane_probed, 1, 0, cfg.threshold, "evicted and admitted again");
  review_expect_estimate(pane_probed + 1, key, 129, "X kept after its readmission");
  review_expect_estimate(pane_probed + 1, newcomer, 120, "newcomer admitted during the report");
  expect_report(pane_probed + 1, 32, 0, cfg.threshold, "full copy");
  review_expect_served();
  expect_counter(HH_CNT_REFUSALS, 0);
  $display("MEASURED review_evict_readmit evictions=%0d admissions=%0d early_admissions=%0d", evictions,
           admissions_after, early_rises);
  print_measured("review_evict_readmit");
  run_groupby();
endtask

// A lower T marks the reports from the oldest pane not handed over up to c+P
task automatic test_review_threshold_lowered();
  hh_config cfg = review_config(3, 100);
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] watched[$];
  bit [31:0] steady[$];
  bit [31:0] fillers[$];
  bit [31:0] key;
  bit [1:0] response;
  longint pane_lowered = 2;
  longint unsigned wait_start;
  longint unsigned handover_cycle = NEVER;
  longint unsigned write_first = 0;
  longint unsigned write_last = 0;
  bit waiting_reached = 0;
  hh_report_end_t found;
  deadline = cycle + 2_000_000;
  cfg.window_len = 1_000;
  review_keys(2, NUM_BANKS, taken, watched);
  key = watched[0];
  review_keys(1, (bank_of(key) + 1) % NUM_BANKS, taken, steady);
  review_keys(256, (bank_of(key) + 2) % NUM_BANKS, taken, fillers, 0);
  wait_init();

  // Lower T in the middle of pane 2, after 80 impressions of X judged against 100
  $display("threshold lowered: in the middle of pane %0d", pane_lowered);
  review_start(cfg);
  for (longint pane = 0; pane < 10; pane++) begin
    push_key(script, steady[0], 40, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    if (pane == pane_lowered) push_key(script, key, 80, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    if (pane == pane_lowered + 1) push_key(script, key, 10, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    send_script(script);
    if (pane == pane_lowered) begin
      repeat (REVIEW_SETTLE) @(negedge clk);
      if (probe_cand_valid[bank_of(key)] !== '0)
        tb_error($sformatf("bank %0d holds candidates %h before T is lowered", bank_of(key),
                           probe_cand_valid[bank_of(key)]));
      reg_write_ok(REG_THRESHOLD, 50);

      // Try a configuration write
      reg_write(REG_WEIGHT_SEL, 1, response);
      expect_response(response, RESP_SLVERR, "WEIGHT_SEL write while enabled");
      expect_read(REG_WEIGHT_SEL, 3, "WEIGHT_SEL after a refused write");
    end
    close_pane(cfg, pane, 0, 3);
    review_wait_done(pane);
  end
  finish_run();

  for (longint pane = 0; pane < 10; pane++) begin
    bit marked = pane >= pane_lowered && pane <= pane_lowered + cfg.panes;
    expect_report(pane, -1, marked, (pane < pane_lowered) ? 100 : 50,
                  marked ? "oldest pane not handed over to c+P" : "outside the marks");
  end
  expect_listed(pane_lowered, key, 0, "judged against T of 100");
  review_expect_estimate(pane_lowered + 1, key, 90, "admitted in the next pane");
  review_expect_served();
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 4);
  print_measured("review_threshold_lowered_mid_pane");

  // Lower T while closed pane 0 waits for its hand-over behind a backlog
  $display("threshold lowered: while pane 0 waits for its hand-over");
  key = watched[1];
  review_start(cfg);
  source_probability = '{1.0, 1.0};
  push_key(script, key, 80, cfg.start_of(0), cfg.window_len, TYPE_IMPRESSION);
  send_script(script);
  repeat (REVIEW_SETTLE) @(negedge clk);
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  review_flood(script, fillers, 60, cfg.start_of(0) + 900, key, 0);
  review_offer(script);
  wait_start = cycle;
  wait (probe_cur_pane != 0 || cycle - wait_start > 20_000);
  #(0.1ns);
  reg_write_strobe(REG_THRESHOLD, 50, 4'hF, response, 1);
  write_first = model.threshold_log.first_cycle[$];
  write_last = model.threshold_log.last_cycle[$];
  review_offer_end(script);
  source_probability = '{0.5, 0.5};
  wait_report(0, 20_000);
  foreach (model.handovers[index]) if (model.handovers[index].pane == 0) handover_cycle = model.handovers[index].cycle;
  waiting_reached = handover_cycle > write_last + HANDOVER_SLACK;
  $display("threshold lowered: pane 0 closed, T written in cycles %0d to %0d, hand-over at cycle %0d", write_first,
           write_last, handover_cycle);
  if (!waiting_reached) tb_error("pane 0 was handed over before the write of T took effect");
  for (longint pane = 1; pane < 7; pane++) begin
    push_key(script, steady[0], 40, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    send_script(script);
    close_pane(cfg, pane, 0, 3);
  end
  finish_run();

  // Expect marks from the waiting pane 0 to the current pane 1 plus P
  for (longint pane = 0; pane < 7; pane++)
    expect_report(pane, -1, pane <= 1 + cfg.panes, 50, "written while pane 0 waited for its hand-over");
  if (hh_steps::find_report_end(0, found) && found.threshold == 50 && (found.flags & FLAG_INCOMPLETE) == 0)
    tb_error("report 0 took the lower T and is not flagged incomplete");
  expect_listed(0, key, 0, "judged against T of 100");
  review_expect_served();
  $display("MEASURED review_threshold_lowered waiting_pane_reached=%0d handover_after_write=%0d", waiting_reached,
           (handover_cycle > write_last) ? handover_cycle - write_last : 0);
  print_measured("review_threshold_lowered_waiting_pane");
  run_groupby();
endtask

// An enable between drain rounds ends the drain after the report in progress
task automatic test_review_drain_enable();
  hh_config cfg = review_config(6, 4);
  gtw_script_traffic script = new();
  gtw_script_traffic waiting = new();
  bit taken[int unsigned];
  bit [31:0] keys[$];
  bit [31:0] value;
  longint unsigned late;
  longint unsigned events_in;
  longint unsigned counted;
  deadline = cycle + 1_000_000;
  cfg.window_len = 1_000;
  review_keys(7, NUM_BANKS, taken, keys);
  wait_init();
  review_start(cfg);
  model.check_drain_count = 1;

  // Fill panes 0 to 3 and close 0 and 1
  $display("drain enable: data in panes 0 to 3");
  for (longint pane = 0; pane < 4; pane++) begin
    push_key(script, keys[pane], 5, cfg.start_of(pane), cfg.window_len, TYPE_IMPRESSION);
    send_script(script);
    if (pane < 2) close_pane(cfg, pane, 0, 3);
  end
  stop_run();

  // Queue events of panes 4 and 5 at the disabled ports
  push_key(waiting, keys[4], 6, cfg.start_of(4), cfg.window_len, TYPE_IMPRESSION);
  push_key(waiting, keys[5], 5, cfg.start_of(5), cfg.window_len, TYPE_IMPRESSION);
  push_key(waiting, keys[6], 4, cfg.start_of(4), cfg.window_len, TYPE_IMPRESSION);
  review_offer(waiting);

  // Drain from pane 2, hold report 3 at the output and enable during it
  $display("drain enable: drain from pane 2, enable during report 3");
  drain_run();
  wait_report(2, 20_000);
  sink_hold = 1;
  wait_handover(3, 20_000);
  repeat (20) @(negedge clk);
  if (model.next_pane != 3) tb_error($sformatf("report %0d came out while the output was held", model.next_pane - 1));
  if (backpressure_cycles[0] + backpressure_cycles[1] == 0) tb_error("no beat waited at the disabled ports");
  reg_write_ok(REG_CTRL, CTRL_ENABLE);
  model.note_resume();
  ingest_on = 1;
  repeat (100) @(negedge clk);
  sink_hold = 0;
  wait_report(3, 20_000);
  review_offer_end(waiting);

  // Expect no close without a watermark while slots hold data
  repeat (3_000) @(negedge clk);
  if (model.next_pane != 4)
    tb_error($sformatf("the drain went on to pane %0d after the enable", model.next_pane - 1));
  expect_cur_pane(4, "after the drain ended");
  read_status(value);
  if ((value & (STATUS_ENABLED | STATUS_DRAIN_DONE | STATUS_DATA)) != (STATUS_ENABLED | STATUS_DATA))
    tb_error($sformatf("STATUS reads %h after an enable ended the drain", value));
  review_read_counter(HH_CNT_EVENTS_LATE, late);
  review_read_counter(HH_CNT_EVENTS_IN, events_in);
  review_read_counter(HH_CNT_EVENTS_COUNTED, counted);
  if (late != 0 || counted != events_in)
    tb_error($sformatf("after the resume EVENTS_IN reads %0d, EVENTS_COUNTED %0d and EVENTS_LATE %0d", events_in,
                       counted, late));

  // Close panes 4 and 5 by watermarks
  $display("drain enable: panes 4 and 5 after the resume");
  close_pane(cfg, 4, 0, 3);
  close_pane(cfg, 5, 0, 3);
  expect_cur_pane(6, "after the watermark closes");
  finish_run();

  expect_report(2, 3, 0, 4, "first drain report");
  expect_report(3, 4, 0, 4, "report in progress at the enable");
  for (int unsigned index = 0; index < 4; index++) review_expect_estimate(3, keys[index], 5, "drained pane 3");
  review_expect_estimate(4, keys[4], 6, "waited at the ports for pane 4");
  review_expect_estimate(4, keys[6], 4, "waited at the ports for pane 4");
  review_expect_estimate(5, keys[5], 5, "waited at the ports for pane 5");
  expect_listed(6, keys[0], 0, "pane 0 outside the window of pane 6");
  review_expect_served();
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_FORCE_CLOSES, 0);
  $display("MEASURED review_drain_enable reports=%0d final_drain_reports=%0d", last_counters[HH_CNT_REPORTS],
           model.out_drain_reports);
  print_measured("review_drain_enable");
  run_groupby();
endtask
