// Threshold, top-K, full candidate table and saturation tests

// Keys with counts spread around the thresholds used below
function automatic void spread_counts(int unsigned key_count, ref bit [31:0] keys[$], ref int unsigned counts[$]);
  keys.delete();
  counts.delete();
  make_hh_keys(key_count, NUM_BANKS, keys);
  foreach (keys[index]) counts.push_back(5 + (index * 31) % 32);
endfunction

// T lowered in a pane and during a report, and raised in between
task automatic test_threshold_change();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  int unsigned counts[$];
  longint unsigned thresholds[10] = '{20, 10, 40, 40, 40, 30, 30, 30, 30, 30};
  int incomplete[10] = '{0, 1, 1, 1, 0, 1, 1, 1, 0, 0};
  bit [1:0] response;
  int unsigned took_new = 0;
  int unsigned kept_old = 0;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 20;
  cfg.top_k = 32;
  spread_counts(16, keys, counts);
  wait_init();
  start_run(cfg);

  for (longint pane = 0; pane < 9; pane++) begin
    $display("threshold change: pane %0d", pane);
    if (pane == 1) reg_write_ok(REG_THRESHOLD, 10);
    if (pane == 2) reg_write_ok(REG_THRESHOLD, 40);
    counts.shuffle();
    push_events(script, keys, counts, cfg.start_of(pane), cfg.window_len);
    send_script(script);

    // T written after the hand-over of pane 4 while its report waits for the output
    if (pane == 4) begin
      sink_hold = 1;
      push_watermarks(script, 0, 3, cfg.start_of(5));
      send_script(script);
      wait_handover(4, 5_000);
      repeat (20) @(negedge clk);
      reg_write_ok(REG_THRESHOLD, 30);
      repeat (50) @(negedge clk);
      sink_hold = 0;
      wait_report(4, 5_000);
    end else begin
      close_pane(cfg, pane, 0, 3);
    end
  end
  finish_run();

  foreach (thresholds[pane]) expect_report(pane, -1, incomplete[pane], thresholds[pane], "threshold change");
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 6);
  expect_counter(HH_CNT_REFUSALS, 0);
  print_measured("threshold_change");

  // A lower T on the idle engine leaves no mark on the next run
  $display("threshold change: new run after a lower T");
  reg_write_ok(REG_THRESHOLD, 15);
  cfg.threshold = 15;
  start_run(cfg);
  for (longint pane = 0; pane < 2; pane++) begin
    push_events(script, keys, counts, cfg.start_of(pane), cfg.window_len);
    send_script(script);
    close_pane(cfg, pane, 0, 3);
  end
  finish_run();
  for (longint pane = 0; pane < 3; pane++) expect_report(pane, -1, 0, 15, "run after a lower T");

  // A lower T written a few cycles either side of a hand-over: a report that takes the new T is
  // marked, and one that keeps the old T is not
  $display("threshold change: lower T around the hand-over");
  cfg.panes = 1;
  cfg.threshold = 30;
  start_run(cfg);
  for (int unsigned delay = 0; delay < 8; delay++) begin
    longint pane = 3 * delay;
    hh_report_end_t found;
    reg_write_ok(REG_THRESHOLD, 30);
    for (longint step = pane; step < pane + 3; step++) begin
      push_events(script, keys, counts, cfg.start_of(step), cfg.window_len);
      send_script(script);
      if (step != pane) begin
        close_pane(cfg, step, 0, 3);
        continue;
      end
      repeat (CLOSE_LATENCY + 16) @(negedge clk);
      push_watermarks(script, 0, 3, cfg.start_of(step + 1));
      traffic = script;
      source_run = 1;
      wait (probe_cur_pane != step);
      repeat (delay) @(posedge clk);
      #(0.1ns);
      reg_write_strobe(REG_THRESHOLD, 20, 4'hF, response, 1);
      while (!script.finished() || source_pending[0] || source_pending[1]) @(negedge clk);
      source_run = 0;
      wait_report(step, 5_000);
    end
    if (!hh_steps::find_report_end(pane, found)) continue;
    if (found.threshold == 20) took_new++;
    if (found.threshold == 30) begin
      kept_old++;
      if ((found.flags & FLAG_INCOMPLETE) != 0)
        tb_error($sformatf("report of pane %0d kept the old T but is flagged incomplete", pane));
    end
  end
  finish_run();
  $display("MEASURED threshold_handover took_new=%0d kept_old=%0d", took_new, kept_old);
  run_groupby();
endtask

// K written during a report applies from the next hand-over, and values outside 1 to 32 are refused
task automatic test_topk_change();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  int unsigned counts[$];
  bit [1:0] response;
  int results[5] = '{8, 8, 3, 20, 1};
  longint unsigned last_estimate;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 1;
  cfg.threshold = 5;
  cfg.top_k = 8;
  make_hh_keys(20, NUM_BANKS, keys);
  foreach (keys[index]) counts.push_back(6 + 4 * (index % 5));
  wait_init();
  start_run(cfg);

  for (longint pane = 0; pane < 5; pane++) begin
    $display("top-K change: pane %0d", pane);
    counts.shuffle();
    push_events(script, keys, counts, cfg.start_of(pane), cfg.window_len);
    send_script(script);
    if (pane == 1) begin
      sink_hold = 1;
      push_watermarks(script, 0, 3, cfg.start_of(2));
      send_script(script);
      wait_handover(1, 5_000);
      repeat (20) @(negedge clk);
      reg_write_ok(REG_TOP_K, 3);
      repeat (50) @(negedge clk);
      sink_hold = 0;
      wait_report(1, 5_000);
    end else begin
      close_pane(cfg, pane, 0, 3);
    end
    if (pane == 2) begin
      reg_write(REG_TOP_K, 0, response);
      reg_write(REG_TOP_K, 33, response);
      reg_write(REG_TOP_K, 63, response);
      expect_read(REG_TOP_K, 3, "TOP_K after refused writes");
      reg_write_ok(REG_TOP_K, 32);
    end
    if (pane == 3) reg_write_ok(REG_TOP_K, 1);
  end
  finish_run();

  foreach (results[pane]) expect_report(pane, results[pane], 0, 5, "top-K change");

  // Four keys share each count, so K of 3 and 8 cut through a tie that the ad ID breaks
  for (longint pane = 0; pane < 3; pane++) begin
    hh_result_t listed[$];
    if (!model.results_of.exists(pane)) continue;
    listed = model.results_of[pane];
    if (listed.size() == 0) continue;
    last_estimate = listed[$].estimate;
    foreach (keys[index]) begin
      hh_result_t found;
      if (hh_steps::find_result(pane, keys[index], found)) continue;
      if (model.true_low(keys[index], pane, pane) > last_estimate ||
          (model.true_low(keys[index], pane, pane) == last_estimate && keys[index] < listed[$].ad))
        tb_error($sformatf("report of pane %0d leaves out ad %0d, which ties or beats its last result", pane,
                           keys[index]));
    end
  end
  print_measured("topk_change");
  run_groupby();
endtask

// More keys of one bank above T in one pane than the candidate table holds
task automatic test_full_table();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] others[$];
  bit [31:0] crowd[$];
  bit [31:0] recovery[$];
  bit [31:0] next_crowd[$];
  int unsigned counts[$];
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 4;
  cfg.top_k = 32;
  make_hh_keys(8, NUM_BANKS, others);
  make_hh_keys(40, 0, crowd);
  recovery = crowd;
  make_hh_keys(50, 0, recovery);
  recovery = recovery[30:49];
  wait_init();
  start_run(cfg);

  // Pane 0 is ordinary
  foreach (others[index]) counts.push_back(6);
  push_events(script, others, counts, cfg.start_of(0), cfg.window_len);
  send_script(script);
  close_pane(cfg, 0, 0, 3);

  // Pane 1 has forty keys of bank 0 above T, so at least eight are refused
  $display("full table: 40 keys of bank 0 in pane 1");
  counts.delete();
  foreach (crowd[index]) counts.push_back(6);
  push_events(script, crowd, counts, cfg.start_of(1), cfg.window_len);
  send_script(script);
  model.expect_marks(1, 1 + cfg.panes);
  for (longint pane = 1; pane < 9; pane++) close_pane(cfg, pane, 0, 3);

  // Pane 9: ten keys of pane 1, evicted since, and ten new keys of bank 0 fit again
  $display("full table: recovery in pane 9");
  counts.delete();
  foreach (recovery[index]) counts.push_back(6);
  push_events(script, recovery, counts, cfg.start_of(9), cfg.window_len);
  send_script(script);
  for (longint pane = 9; pane < 12; pane++) close_pane(cfg, pane, 0, 3);

  // Pane 13 crowds bank 1 while pane 12 is current, and its refusals mark 13 to 15
  $display("full table: 40 keys of bank 1 in the next pane");
  make_hh_keys(40, 1, next_crowd);
  counts.delete();
  foreach (next_crowd[index]) counts.push_back(6);
  push_events(script, next_crowd, counts, cfg.start_of(13), cfg.window_len);
  send_script(script);
  model.expect_marks(13, 13 + cfg.panes);
  for (longint pane = 12; pane < 16; pane++) close_pane(cfg, pane, 0, 3);
  finish_run();

  for (longint pane = 1; pane <= 3; pane++) expect_report(pane, -1, 1, 4, "refusals in pane 1");
  expect_report(9, 20, 0, 4, "recovery");
  expect_report(10, 20, 0, 4, "recovery");
  for (longint pane = 13; pane <= 15; pane++) expect_report(pane, -1, 1, 4, "refusals in the next pane 13");
  foreach (recovery[index]) expect_listed(9, recovery[index], 1, "recovery key");
  if (last_counters[HH_CNT_REFUSALS] < 8)
    tb_error($sformatf("REFUSALS reads %0d, at least 8 keys of bank 0 had no entry", last_counters[HH_CNT_REFUSALS]));
  $display("MEASURED full_table refusals=%0d admissions=%0d evictions=%0d", last_counters[HH_CNT_REFUSALS],
           last_counters[HH_CNT_ADMISSIONS], last_counters[HH_CNT_EVICTIONS]);
  print_measured("full_table");
  run_groupby();
endtask

// Slot counters preloaded near 2^32-1 through the RAM model
task automatic test_saturation();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit used[int unsigned];
  hh_result_t found;
  deadline = cycle + 200_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 5;
  cfg.top_k = 32;

  // Five keys that share no cell in any row
  while (keys.size() < 5) begin
    bit [31:0] key = $urandom;
    bit clash = 0;
    for (int unsigned row = 0; row < HH_ROWS; row++)
      if (used.exists(cell_id(bank_of(key), row, cell_of(row, key)))) clash = 1;
    if (clash) continue;
    for (int unsigned row = 0; row < HH_ROWS; row++) used[cell_id(bank_of(key), row, cell_of(row, key))] = 1;
    keys.push_back(key);
  end
  wait_init();
  start_run(cfg);

  // Preload while panes 0 and 1 are open and have no event yet
  $display("saturation: preload");
  preload_key(keys[0], 0, MAX32 - 3);
  preload_key(keys[1], 0, MAX32, 4'b0001);
  preload_key(keys[2], 0, MAX32 - 100);
  preload_key(keys[3], 1, MAX32 - 1);
  preload_key(keys[4], 0, MAX32);
  preload_key(keys[4], 1, MAX32);
  push_key(script, keys[0], 5, cfg.start_of(0), cfg.window_len);
  push_key(script, keys[1], 10, cfg.start_of(0), cfg.window_len);
  push_key(script, keys[2], 5, cfg.start_of(0), cfg.window_len);
  push_key(script, keys[3], 3, cfg.start_of(1), cfg.window_len);
  push_key(script, keys[4], 1, cfg.start_of(0), cfg.window_len);
  push_key(script, keys[4], 1, cfg.start_of(1), cfg.window_len);
  send_script(script);
  close_pane(cfg, 0, 0, 3);
  close_pane(cfg, 1, 0, 3);
  finish_run();

  // Pane 0
  if (!hh_steps::find_result(0, keys[0], found) || found.estimate != MAX32 || found.flags != FLAG_SATURATED)
    tb_error($sformatf("pane 0: saturated key has estimate %0d flags %0h", found.estimate, found.flags));
  if (!hh_steps::find_result(0, keys[1], found) || found.estimate != 10 || found.flags != FLAG_SATURATED)
    tb_error($sformatf("pane 0: key saturated in row 0 only has estimate %0d flags %0h", found.estimate, found.flags));
  if (!hh_steps::find_result(0, keys[2], found) || found.estimate != MAX32 - 95 || found.flags != 0)
    tb_error($sformatf("pane 0: key below the maximum has estimate %0d flags %0h", found.estimate, found.flags));
  expect_listed(0, keys[3], 0, "key with data only in pane 1");

  // Pane 1 sums two saturated slots into the 35-bit estimate
  if (!hh_steps::find_result(1, keys[3], found) || found.estimate != MAX32 || found.flags != FLAG_SATURATED)
    tb_error($sformatf("pane 1: key saturated in pane 1 has estimate %0d flags %0h", found.estimate, found.flags));
  if (!hh_steps::find_result(1, keys[4], found) || found.estimate != 2 * MAX32 || found.flags != FLAG_SATURATED)
    tb_error($sformatf("pane 1: key saturated in both panes has estimate %0d flags %0h", found.estimate, found.flags));
  if (!hh_steps::find_result(2, keys[4], found) || found.estimate != MAX32)
    tb_error($sformatf("pane 2: key saturated in pane 1 has estimate %0d", found.estimate));
  print_measured("saturation");
  run_groupby();
endtask
