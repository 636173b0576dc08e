// Storm and report duration tests

localparam longint unsigned STORM_HOT_CYCLES = 10_000;
localparam longint unsigned STORM_SPREAD_CYCLES = 12_000;
localparam int unsigned STORM_SPREAD_KEYS = 4_096;
localparam longint unsigned STORM_PANE_LEN = 5_000;
localparam longint unsigned STORM_LATENESS = 200;
localparam longint unsigned STORM_JITTER = 20;
localparam longint unsigned STORM_WM_INTERVAL = 64;
localparam int unsigned DURATION_HOT_COUNT = 70;
localparam int unsigned DURATION_INGEST_KEYS = 4_096;

// Helpers, kept in a class so that each is compiled once
class storm_steps;
  // Hand-overs and done cycles of the reports handed over between two cycles
  static function automatic int unsigned phase_reports(string label, longint unsigned first, longint unsigned last,
                                                       output longint unsigned longest);
    int unsigned count = 0;
    longint unsigned duration;
    longest = 0;
    foreach (model.handovers[index]) begin
      hh_handover item = model.handovers[index];
      if (item.cycle < first || item.cycle > last || item.done_cycle == NEVER) continue;
      duration = item.done_cycle - item.cycle;
      $display("MEASURED storm_%s report pane=%0d handover=%0d done=%0d cycles=%0d held=%0d", label, item.pane,
               item.cycle, item.done_cycle, duration, item.held);
      if (item.held) tb_error($sformatf("storm: report of pane %0d saw the output held", item.pane));
      if (duration > REPORT_LIMIT)
        tb_error($sformatf("storm: report of pane %0d took %0d cycles from its hand-over, above %0d", item.pane,
                           duration, REPORT_LIMIT));
      if (duration > longest) longest = duration;
      count++;
    end
    return count;
  endfunction

  // Records served at the observation points against the events accepted, lane by lane and bank by bank
  static function automatic void check_served();
    longint unsigned accepted[NUM_LANES][NUM_BANKS];
    longint unsigned total = 0;
    foreach (accepted[lane, bank]) accepted[lane][bank] = 0;
    foreach (model.ingest.events[index])
      accepted[model.ingest.events[index].lane][bank_of(model.ingest.events[index].ad)]++;
    foreach (accepted[lane, bank]) begin
      total += served_records[lane][bank];
      if (served_records[lane][bank] != accepted[lane][bank])
        tb_error($sformatf("storm: lane %0d bank %0d served %0d records at the observation points, %0d were accepted",
                           lane, bank, served_records[lane][bank], accepted[lane][bank]));
    end
    if (total != last_counters[HH_CNT_EVENTS_COUNTED])
      tb_error($sformatf("storm: %0d records served, EVENTS_COUNTED reads %0d", total,
                         last_counters[HH_CNT_EVENTS_COUNTED]));
  endfunction

  // With no event late or early, every event was counted in its own pane, so each estimate and
  // each key of the guarantee follow exactly from the accepted events
  static function automatic void check_exact(string label, hh_config cfg);
    longint unsigned cells[longint][int unsigned];
    longint unsigned counts[longint][bit [31:0]];
    int unsigned checked = 0;
    int unsigned guaranteed = 0;
    if (last_counters[HH_CNT_EVENTS_LATE] != 0 || last_counters[HH_CNT_EVENTS_EARLY] != 0) begin
      tb_error($sformatf("%s: events were dropped, so the exact check cannot run", label));
      return;
    end

    // Sum every slot and every key by pane
    foreach (model.ingest.events[index]) begin
      event_t item = model.ingest.events[index];
      longint pane = cfg.window_of(item.time_ms);
      if (cfg.weight_of(item.record_type) == 0) continue;
      for (int unsigned row = 0; row < HH_ROWS; row++) begin
        int unsigned id = cell_id(bank_of(item.ad), row, cell_of(row, item.ad));
        if (cells.exists(pane) && cells[pane].exists(id)) cells[pane][id] += cfg.weight_of(item.record_type);
        else cells[pane][id] = cfg.weight_of(item.record_type);
      end
      if (counts.exists(pane) && counts[pane].exists(item.ad)) counts[pane][item.ad] += cfg.weight_of(item.record_type);
      else counts[pane][item.ad] = cfg.weight_of(item.record_type);
    end

    // Every result has the exact estimate, and every key whose count reaches T is listed
    foreach (model.report_ends[position]) begin
      hh_report_end_t report = model.report_ends[position];
      longint first = report.pane - longint'(cfg.panes) + 1;
      longint unsigned window[bit [31:0]];
      hh_result_t results[$];
      if ((report.flags & FLAG_REPORT_SKIP) != 0) continue;
      results = model.results_of[report.pane];
      foreach (results[index]) begin
        longint unsigned exact = NEVER;
        for (int unsigned row = 0; row < HH_ROWS; row++) begin
          int unsigned id = cell_id(bank_of(results[index].ad), row, cell_of(row, results[index].ad));
          longint unsigned sum = 0;
          for (longint pane = first; pane <= report.pane; pane++)
            if (cells.exists(pane) && cells[pane].exists(id)) sum += cells[pane][id];
          if (sum < exact) exact = sum;
        end
        checked++;
        if (results[index].estimate != exact)
          tb_error($sformatf("%s: report of pane %0d gives ad %0d the estimate %0d, the events give %0d", label,
                             report.pane, results[index].ad, results[index].estimate, exact));
      end
      for (longint pane = first; pane <= report.pane; pane++) begin
        longint unsigned pane_counts[bit [31:0]];
        if (!counts.exists(pane)) continue;
        pane_counts = counts[pane];
        foreach (pane_counts[key]) window[key] = (window.exists(key) ? window[key] : 0) + pane_counts[key];
      end
      foreach (window[key]) begin
        hh_result_t found;
        if (window[key] < report.threshold) continue;
        guaranteed++;
        if (!hh_steps::find_result(report.pane, key, found) && results.size() < cfg.top_k)
          tb_error($sformatf("%s: report of pane %0d leaves out ad %0d, whose count %0d reaches T %0d", label,
                             report.pane, key, window[key], report.threshold));
      end
    end
    $display("MEASURED %s exact_estimates=%0d exact_guarantee_keys=%0d", label, checked, guaranteed);
    if (checked == 0) tb_error($sformatf("%s: no result to check", label));
  endfunction

  static function automatic void print_holds(string label);
    $display("MEASURED %s cycles=%0d held_cycles=%0d,%0d,%0d,%0d busy_cycles=%0d,%0d,%0d,%0d %s", label,
             fairness_cycles, held_cycles[0], held_cycles[1], held_cycles[2], held_cycles[3], busy_cycles[0],
             busy_cycles[1], busy_cycles[2], busy_cycles[3],
             $sformatf("backlog_cycles=%0d,%0d,%0d,%0d", backlog_cycles[0], backlog_cycles[1], backlog_cycles[2],
                       backlog_cycles[3]));
  endfunction
endclass

// All four lanes send one key, then Zipf keys that all land in one bank, with a report every pane
task automatic test_storm();
  hh_config cfg = new();
  gtw_stream_traffic stream = new();
  bit [31:0] hot_key;
  int unsigned spread_bank;
  longint unsigned hot_start;
  longint unsigned spread_start;
  longint unsigned storm_end;
  longint unsigned hot_longest;
  longint unsigned spread_longest;
  int unsigned hot_reports;
  int unsigned spread_reports;
  deadline = cycle + 600_000;
  cfg.origin = 0;
  cfg.window_len = STORM_PANE_LEN;
  cfg.lateness = STORM_LATENESS;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 100;
  cfg.top_k = HH_TOPK_MAX;
  hot_key = $urandom;
  spread_bank = (bank_of(hot_key) + 1) % NUM_BANKS;

  // Events advance 1 ms per cycle and the watermarks trail them by the jitter and one interval
  if (STORM_PANE_LEN - STORM_LATENESS - STORM_JITTER - STORM_WM_INTERVAL < REPORT_LIMIT + CLOSE_LATENCY +
                                                                           HANDOVER_LATENCY)
    tb_error($sformatf("storm: panes of %0d ms are too short for the report bound", STORM_PANE_LEN));
  wait_init();
  start_run(cfg);
  model.check_latency = 1;
  model.check_drain_count = 1;
  stream.time_base = cfg.start_of(0) + 2_000;
  stream.cycle_base = cycle + 1;
  stream.jitter = STORM_JITTER;
  stream.events_left = 64'd1_000_000_000;
  stream.start_watermarks(4, STORM_WM_INTERVAL, cycle + 1);
  source_probability = '{1.0, 1.0};
  fairness_clear();
  first_head_key = hot_key;
  head_checked = 0;
  fairness_on = 1;

  // All four lanes send one key
  $display("storm: hot key %h in bank %0d for %0d cycles", hot_key, bank_of(hot_key), STORM_HOT_CYCLES);
  hot_start = cycle;
  stream.keys.push_back(hot_key);
  run_traffic_for(stream, STORM_HOT_CYCLES);

  // Then Zipf keys that all land in one bank
  $display("storm: %0d keys of bank %0d for %0d cycles", STORM_SPREAD_KEYS, spread_bank, STORM_SPREAD_CYCLES);
  spread_start = cycle;
  stream.keys.delete();
  make_hh_keys(STORM_SPREAD_KEYS, spread_bank, stream.keys);
  stream.make_zipf(1.0);
  run_traffic_for(stream, STORM_SPREAD_CYCLES);
  storm_end = cycle;
  stream.events_left = 0;
  source_probability = '{0.5, 0.5};
  finish_run();
  fairness_on = 0;

  // Fairness, served records and reports under the storm
  hot_reports = storm_steps::phase_reports("hot", hot_start, spread_start, hot_longest);
  spread_reports = storm_steps::phase_reports("spread", spread_start, storm_end, spread_longest);
  storm_steps::check_served();
  storm_steps::check_exact("storm", cfg);
  storm_steps::print_holds("storm");
  $display("MEASURED storm spread=%0d (limit %0d) head_wait=%0d (limit %0d) head_wait_total=%0d (limit %0d)",
           fair_spread_max, FAIR_SPREAD_LIMIT, head_wait_max, HEAD_WAIT_LIMIT, head_total_max, HEAD_WAIT_TOTAL_LIMIT);
  $display("MEASURED storm events=%0d backpressure=%0d/%0d reports=%0d results=%0d", last_counters[HH_CNT_EVENTS_IN],
           last_counters[HH_CNT_BACKPRESSURE_PORT0], last_counters[HH_CNT_BACKPRESSURE_PORT1],
           last_counters[HH_CNT_REPORTS], last_counters[HH_CNT_RESULT_RECORDS]);
  $display("MEASURED storm report_cycles_hot=%0d report_cycles_spread=%0d (limit %0d)", hot_longest, spread_longest,
           REPORT_LIMIT);
  if (!head_checked) tb_error("storm: no queue head was served");
  if (fair_spread_max > FAIR_SPREAD_LIMIT)
    tb_error($sformatf("storm: records served to backlogged lanes differ by %0d", fair_spread_max));
  if (head_wait_max > HEAD_WAIT_LIMIT)
    tb_error($sformatf("storm: a queue head waited %0d unheld cycles", head_wait_max));
  if (head_total_max > HEAD_WAIT_TOTAL_LIMIT)
    tb_error($sformatf("storm: a queue head waited %0d cycles in all", head_total_max));
  if (hot_reports < 2 || spread_reports < 2)
    tb_error($sformatf("storm: %0d reports ran in the hot phase and %0d in the spread phase, 2 each were planned",
                       hot_reports, spread_reports));
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_EVENTS_EARLY, 0);
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);
  expect_listed(0, hot_key, 1, "hot key");
  expect_listed(1, hot_key, 1, "hot key");
  print_measured("storm");
  run_groupby();
endtask

// A report of 128 candidates under heavy ingest with one saturated bank, then a report of an
// empty pane with no candidate
task automatic test_report_duration();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  gtw_stream_traffic stream = new();
  bit [31:0] hot[$];
  bit [31:0] light[$];
  bit [31:0] other[$];
  int unsigned counts[$];
  int unsigned light_counts[$];
  int unsigned saturated_bank;
  longint unsigned handover;
  longint unsigned duration;
  longint unsigned empty_duration;
  longint unsigned held_saturated;
  longint unsigned backlog_saturated;
  hh_report_end_t found;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 10_000;
  cfg.lateness = 50;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 1;
  cfg.threshold = 64;
  cfg.top_k = HH_TOPK_MAX;
  saturated_bank = $urandom_range(NUM_BANKS - 1);

  // 32 keys in every bank above T, ingest keys half in one bank, and light keys for pane 3
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++) make_hh_keys(HH_CANDIDATES * (bank + 1), bank, hot);
  foreach (hot[index]) counts.push_back(DURATION_HOT_COUNT);
  make_hh_keys(DURATION_INGEST_KEYS, saturated_bank, stream.keys);
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++)
    if (bank != saturated_bank) make_hh_keys(other.size() + DURATION_INGEST_KEYS / 3, bank, other);
  foreach (other[index]) stream.keys.push_back(other[index]);
  make_hh_keys(6, NUM_BANKS, light);
  foreach (light[index]) light_counts.push_back(10);
  wait_init();
  start_run(cfg);
  model.check_latency = 1;
  model.check_drain_count = 1;

  // Pane 0 fills every candidate table
  $display("report duration: %0d keys with %0d events each in pane 0", hot.size(), DURATION_HOT_COUNT);
  push_events(script, hot, counts, cfg.start_of(0), cfg.window_len);
  send_script(script, 50_000);
  repeat (CLOSE_LATENCY + 16) @(negedge clk);
  if (count_valid(probe_cand_valid) != NUM_BANKS * HH_CANDIDATES)
    tb_error($sformatf("report duration: %0d candidates before the close, expected %0d", count_valid(probe_cand_valid),
                       NUM_BANKS * HH_CANDIDATES));

  // Heavy ingest into pane 1 closes pane 0 at once and goes on through its report
  $display("report duration: ingest with bank %0d saturated during the report of pane 0", saturated_bank);
  stream.time_base = cfg.start_of(1) + 100;
  stream.cycle_base = cycle + 1;
  stream.jitter = 20;
  stream.events_left = 64'd1_000_000_000;
  stream.start_watermarks(4, 64, cycle + 1);
  source_probability = '{1.0, 1.0};
  fork
    run_traffic_for(stream, REPORT_LIMIT + 1_000);
    begin
      wait_handover(0, 2_000);
      handover = cycle;
      fairness_clear();
      head_checked = 1;
      fairness_on = 1;
      while (model.handovers.size() == 0 || model.handovers[0].done_cycle == NEVER) begin
        @(negedge clk);
        if (cycle - handover > 2 * REPORT_LIMIT) break;
      end
      fairness_on = 0;
      held_saturated = held_cycles[saturated_bank];
      backlog_saturated = backlog_cycles[saturated_bank];
      storm_steps::print_holds("report_duration");
    end
  join
  stream.events_left = 0;
  source_probability = '{0.5, 0.5};
  wait_report(0, 5_000);

  // Pane 1 closes with its data, and pane 3 gets a few events below T while pane 2 stays empty
  $display("report duration: empty pane 2");
  close_pane(cfg, 1, 0, 3);
  push_events(script, light, light_counts, cfg.start_of(3), cfg.window_len);
  send_script(script);
  close_pane(cfg, 2, 0, 3);
  finish_run();

  // Report of pane 0: 128 keys in the copy, output always ready, one bank saturated
  if (model.handovers.size() < 3) begin
    tb_error("report duration: fewer than three reports were handed over");
  end else begin
    hh_handover first = model.handovers[0];
    hh_handover empty = model.handovers[2];
    duration = first.done_cycle - first.cycle;
    empty_duration = empty.done_cycle - empty.cycle;
    $display("MEASURED report_duration copy=%0d handover_to_done=%0d (limit %0d) held=%0d backlog=%0d",
             first.copy_bound, duration, REPORT_LIMIT, held_saturated, backlog_saturated);
    $display("MEASURED report_duration empty_copy=%0d empty_handover_to_done=%0d (limit under %0d)", empty.copy_bound,
             empty_duration, EMPTY_REPORT_LIMIT);
    if (first.pane != 0 || empty.pane != 2 || !first.scan || !empty.scan)
      tb_error("report duration: the first and third hand-overs are not the reports of panes 0 and 2");
    if (first.held || empty.held) tb_error("report duration: the output was held during a timed report");
    if (first.copy_bound != NUM_BANKS * HH_CANDIDATES)
      tb_error($sformatf("report duration: %0d candidates in the copy of pane 0, expected %0d", first.copy_bound,
                         NUM_BANKS * HH_CANDIDATES));
    if (duration > REPORT_LIMIT)
      tb_error($sformatf("report duration: report of pane 0 took %0d cycles, above %0d", duration, REPORT_LIMIT));
    if (backlog_saturated + 8 < duration)
      tb_error($sformatf("report duration: bank %0d was backlogged in only %0d of %0d cycles", saturated_bank,
                         backlog_saturated, duration));
    if (empty.copy_bound != 0)
      tb_error($sformatf("report duration: %0d candidates in the copy of pane 2", empty.copy_bound));
    if (empty_duration >= EMPTY_REPORT_LIMIT)
      tb_error($sformatf("report duration: report of the empty pane 2 took %0d cycles, %0d or more", empty_duration,
                         EMPTY_REPORT_LIMIT));
  end
  if (hh_steps::find_report_end(0, found) && found.above != NUM_BANKS * HH_CANDIDATES)
    tb_error($sformatf("report duration: report of pane 0 counts %0d keys above T, expected %0d", found.above,
                       NUM_BANKS * HH_CANDIDATES));
  expect_report(0, HH_TOPK_MAX, 0, 64, "128 candidates");
  expect_report(2, 0, 0, 64, "empty pane");
  expect_counter(HH_CNT_REFUSALS, 0);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  storm_steps::check_exact("report_duration", cfg);
  print_measured("report_duration");
  run_groupby();
endtask
