// Corner cases

// Helpers, kept in a class so that each is compiled once
class corner_steps;
  static task automatic send_script(gtw_script_traffic script);
    run_traffic(script, 100_000);
  endtask

  static task automatic expect_cur_window(longint expected, string when);
    longint window;
    read_cur_window(window);
    if (window != expected) tb_error($sformatf("CUR_WINDOW reads %0d %s, expected %0d", window, when, expected));
  endtask

  static task automatic expect_eff_wm(longint unsigned expected, string when);
    longint unsigned value;
    read_eff_wm(value);
    if (value != expected) tb_error($sformatf("EFF_WM reads %0d %s, expected %0d", value, when, expected));
  endtask

  static function automatic int find_model_event(bit [31:0] ad);
    foreach (model.events[index])
      if (model.events[index].ad == ad) return index;
    return -1;
  endfunction

  static function automatic void expect_outcome(bit [31:0] ad, byte status, string what);
    int index = find_model_event(ad);
    longint unsigned key;
    if (index < 0) begin
      tb_error($sformatf("%s: event not accepted", what));
      return;
    end
    if (model.events[index].status != status)
      tb_error($sformatf("%s: event ended with status %0d, expected %0d", what, model.events[index].status, status));
    key = tally_key(model.events[index].window, ad);
    if (status == STATUS_PENDING && model.tally[key].results != 1)
      tb_error($sformatf("%s: no result in window %0d", what, model.events[index].window));
  endfunction
endclass

// Key whose hash has the given bank and buckets
function automatic bit [31:0] key_with(int unsigned bank, int unsigned bucket0, int unsigned bucket1,
                                       bit [13:0] rest);
  return key_from_hash({rest, 8'(bucket1), 8'(bucket0), 2'(bank)});
endfunction

// Send one script and wait until it is accepted
task automatic send_script(gtw_script_traffic script);
  corner_steps::send_script(script);
endtask

task automatic expect_cur_window(longint expected, string when);
  corner_steps::expect_cur_window(expected, when);
endtask

task automatic expect_eff_wm(longint unsigned expected, string when);
  corner_steps::expect_eff_wm(expected, when);
endtask

function automatic int find_model_event(bit [31:0] ad);
  return corner_steps::find_model_event(ad);
endfunction

// Check how the model saw an event end: counted (with a result), late or early
function automatic void expect_outcome(bit [31:0] ad, byte status, string what);
  corner_steps::expect_outcome(ad, status, what);
endfunction

task automatic test_cost_saturation();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  gtw_script_traffic script = new();
  bit [31:0] hot_key = $urandom;
  bit [31:0] cool_key = hot_key ^ 32'h5555_0000;
  longint unsigned key;
  deadline = cycle + 500_000;
  cfg.origin = 0;
  cfg.window_len = 1_000_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // 66,000 impressions of the largest cost pass 2^48 - 1
  $display("cost saturation: 66000 events of cost %h on one key", 32'hFFFF_FFFF);
  stream.keys.push_back(hot_key);
  stream.events_left = 66_000;
  stream.click_ppm = 0;
  stream.cost_max = 1;
  stream.rate = 0;
  stream.time_base = 100;
  stream.time_spread = 1_000;
  source_probability = '{1.0, 1.0};
  run_traffic(stream, 200_000);
  source_probability = '{0.5, 0.5};
  for (int unsigned index = 0; index < 10; index++)
    script.push_lane(index % NUM_LANES, make_event(TYPE_CLICK, 0, cool_key, 200, 32'hFFFF_FFFF));
  send_script(script);
  finish_run();

  key = tally_key(0, hot_key);
  if (!model.tally.exists(key) || model.tally[key].results != 1) begin
    tb_error("no result for the saturated key");
  end else begin
    if (model.tally[key].result_cost != MAX48 || (model.tally[key].result_flags & FLAG_COST_SAT) == 0)
      tb_error($sformatf("saturated key: cost %h flags %h", model.tally[key].result_cost,
                         model.tally[key].result_flags));
    if (model.tally[key].result_impressions != 66_000)
      tb_error($sformatf("saturated key counts %0d impressions", model.tally[key].result_impressions));
    $display("MEASURED cost_saturation cost=%h flags=%h impressions=%0d", model.tally[key].result_cost,
             model.tally[key].result_flags, model.tally[key].result_impressions);
  end
  key = tally_key(0, cool_key);
  if (!model.tally.exists(key) || model.tally[key].result_flags != 0 ||
      model.tally[key].result_cost != 10 * 64'hFFFF_FFFF)
    tb_error("the unsaturated key is wrong");
  run_groupby();
endtask

task automatic test_same_bucket();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] shared_keys[$];
  bit [31:0] pair_keys[$];
  bit [31:0] merge_key;
  bit [RECORD_W-1:0] record[NUM_LANES];
  int unsigned pair_results = 0;
  int unsigned pair_spills = 0;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 1_000_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;

  // 24 keys share bank 1 and bucket 0; 20 keys share bank 2 and both buckets
  for (int unsigned index = 0; index < 24; index++) shared_keys.push_back(key_with(1, 77, index, 14'(index)));
  for (int unsigned index = 0; index < 20; index++) pair_keys.push_back(key_with(2, 10, 200, 14'(index)));
  merge_key = key_with(3, 5, 6, 14'h1234);
  foreach (shared_keys[index])
    if (bank_of(shared_keys[index]) != 1 || bucket0_of(shared_keys[index]) != 77) tb_error("key construction failed");
  wait_init();
  start_run(cfg);
  source_probability = '{1.0, 1.0};

  // Four lanes hit one bucket back to back
  $display("same bucket: four lanes on one bucket");
  for (int unsigned beat = 0; beat < 600; beat++) begin
    foreach (record[lane])
      record[lane] = make_event(TYPE_IMPRESSION, 0, shared_keys[(4 * beat + lane) % shared_keys.size()],
                                1_000 + beat, $urandom_range(1000));
    script.push_pair(0, record[0], record[1]);
    script.push_pair(1, record[2], record[3]);
  end

  // Twenty keys for sixteen ways, ten rounds
  for (int unsigned beat = 0; beat < 50; beat++) begin
    foreach (record[lane])
      record[lane] = make_event(TYPE_CLICK, 0, pair_keys[(4 * beat + lane) % pair_keys.size()], 2_000 + beat,
                                $urandom_range(1000));
    script.push_pair(0, record[0], record[1]);
    script.push_pair(1, record[2], record[3]);
  end

  // One key on all four lanes in every cycle
  for (int unsigned beat = 0; beat < 200; beat++) begin
    foreach (record[lane])
      record[lane] = make_event((beat % 3 == 0) ? TYPE_CLICK : TYPE_IMPRESSION, 0, merge_key, 3_000 + beat,
                                $urandom);
    script.push_pair(0, record[0], record[1]);
    script.push_pair(1, record[2], record[3]);
  end
  send_script(script);
  source_probability = '{0.5, 0.5};
  finish_run();

  foreach (pair_keys[index]) begin
    longint unsigned key = tally_key(0, pair_keys[index]);
    if (model.tally[key].results != 0) pair_results++;
    if (model.tally[key].spill_events != 0) pair_spills++;
  end
  $display("MEASURED same_bucket pair_results=%0d pair_spilled_keys=%0d", pair_results, pair_spills);
  if (pair_results != 2 * WAYS || pair_spills != pair_keys.size() - 2 * WAYS)
    tb_error($sformatf("twenty keys on one bucket pair: %0d results and %0d spilled keys, expected 16 and 4",
                       pair_results, pair_spills));
  if (model.spilled_keys.size() != pair_keys.size() - 2 * WAYS)
    tb_error($sformatf("%0d keys spilled in all, expected 4", model.spilled_keys.size()));
  run_groupby();
endtask

task automatic test_window_boundary();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  longint unsigned accepted;
  deadline = cycle + 200_000;
  cfg.origin = 100_000;
  cfg.window_len = 1_000;
  cfg.lateness = 50;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  make_keys(10, keys);
  wait_init();
  start_run(cfg);

  // Events on both sides of the first boundaries
  $display("window boundary: events at the boundaries of window 0");
  script.push_lane(0, make_event(TYPE_IMPRESSION, 0, keys[0], cfg.start_of(0), 1));
  script.push_lane(0, make_event(TYPE_IMPRESSION, 0, keys[1], cfg.start_of(1) - 1, 2));
  script.push_lane(1, make_event(TYPE_CLICK, 0, keys[2], cfg.start_of(1), 3));
  script.push_lane(1, make_event(TYPE_CLICK, 0, keys[3], cfg.start_of(2) - 1, 4));
  send_script(script);

  // One below the close threshold keeps window 0 open
  script.push_lane(0, make_watermark(0, cfg.start_of(1) + cfg.lateness - 1));
  send_script(script);
  repeat (400) @(negedge clk);
  expect_cur_window(0, "with the watermark one below the threshold");
  expect_eff_wm(cfg.start_of(1) + cfg.lateness - 1, "after one watermark");

  // An event exactly at the watermark, then the watermark that closes window 0
  script.push_lane(2, make_event(TYPE_IMPRESSION, 0, keys[4], cfg.start_of(1) + cfg.lateness - 1, 5));
  send_script(script);
  $display("window boundary: watermark at the threshold");
  script.push_lane(0, make_watermark(0, cfg.start_of(1) + cfg.lateness));
  send_script(script);
  accepted = cycle;
  while (cycle < accepted + CLOSE_LATENCY) @(negedge clk);
  expect_cur_window(1, "one close latency after the watermark at the threshold");

  // Late, current, next and early events against window 1
  script.push_lane(3, make_event(TYPE_IMPRESSION, 0, keys[5], cfg.start_of(1) - 1, 6));
  script.push_lane(3, make_event(TYPE_IMPRESSION, 0, keys[6], cfg.start_of(1), 7));
  script.push_lane(2, make_event(TYPE_CLICK, 0, keys[7], cfg.start_of(3) - 1, 8));
  script.push_lane(2, make_event(TYPE_CLICK, 0, keys[8], cfg.start_of(4), 9));
  send_script(script);
  wait_window_end(0, 20_000);

  // A future event force-closes window 1
  $display("window boundary: future event");
  script.push_lane(1, make_event(TYPE_IMPRESSION, 0, keys[9], cfg.start_of(3), 10));
  send_script(script);
  wait_window_end(1, 20_000);
  expect_cur_window(2, "after the force-close");
  finish_run();

  expect_counter(CNT_FORCE_CLOSES, 1);
  expect_counter(CNT_EVENTS_LATE, 1);
  expect_counter(CNT_EVENTS_EARLY, 1);
  expect_outcome(keys[0], STATUS_PENDING, "event at the start of window 0");
  expect_outcome(keys[1], STATUS_PENDING, "event at the last ms of window 0");
  expect_outcome(keys[2], STATUS_PENDING, "event at the start of window 1");
  expect_outcome(keys[3], STATUS_PENDING, "event at the last ms of window 1");
  expect_outcome(keys[4], STATUS_PENDING, "event at the watermark");
  expect_outcome(keys[5], STATUS_LATE, "event for window 0 after its close");
  expect_outcome(keys[6], STATUS_PENDING, "event at the start of window 1 after the close");
  expect_outcome(keys[7], STATUS_PENDING, "event at the last ms of the next window");
  expect_outcome(keys[8], STATUS_EARLY, "event at the start of window w+3");
  expect_outcome(keys[9], STATUS_PENDING, "future event");
  run_groupby();
endtask

task automatic test_force_close_flush();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  gtw_script_traffic script = new();
  bit [31:0] future_key = $urandom;
  bit [31:0] filler_key = $urandom;
  bit [31:0] status;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 100_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // A large window 0 and a little of window 1
  $display("force-close during flush: 8000 keys in window 0");
  make_keys(8_000, stream.keys);
  stream.key_mode = KEYS_SEQUENCE;
  stream.events_left = 8_000;
  stream.rate = 0;
  stream.time_base = 10;
  stream.time_spread = 90_000;
  source_probability = '{1.0, 1.0};
  run_traffic(stream, 100_000);
  source_probability = '{0.5, 0.5};
  push_events(script, 100, cfg.start_of(1), 1_000, stream.keys);
  send_script(script);

  // Close window 0 and wait until its flush runs
  script.push_lane(0, make_watermark(0, cfg.start_of(1)));
  send_script(script);
  repeat (500) @(negedge clk);
  read_status(status);
  if (status[5:4] != 2) tb_error($sformatf("table 0 state is %0d while its flush should run", status[5:4]));
  expect_cur_window(1, "after the watermark close");

  // A future event asks for the close of window 1 while the flush of window 0 runs
  $display("force-close during flush: future event");
  script.push_lane(0, make_event(TYPE_IMPRESSION, 0, future_key, cfg.start_of(3) + 5, 77));
  traffic = script;
  source_run = 1;
  repeat (300) @(negedge clk);
  if (model.covered_upto == 0) expect_cur_window(1, "while the flush of window 0 runs");
  wait_window_end(0, 50_000);
  wait_window_end(1, 50_000);
  expect_cur_window(2, "after the force-close");
  while (!script.finished() || source_pending[0] || source_pending[1]) @(negedge clk);
  source_run = 0;
  script.push_lane(1, make_event(TYPE_CLICK, 0, filler_key, cfg.start_of(2) + 5, 78));
  send_script(script);
  finish_run();

  expect_counter(CNT_FORCE_CLOSES, 1);
  expect_outcome(future_key, STATUS_PENDING, "future event");
  run_groupby();
endtask
