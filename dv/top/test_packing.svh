// Packed table and flush duration tests

localparam longint unsigned PACKING_WINDOW_LEN = 1_000_000;
localparam longint unsigned PACKING_SCAN_BUCKETS = 2_048;
localparam longint unsigned PACKING_FLUSH_SLACK = 64;
localparam int unsigned PACKING_PATTERN_ORDERS = 5;
localparam int unsigned PACKING_BACKGROUND_KEYS = 6_000;
localparam int unsigned PACKING_MIXED_EVENTS = 3_000;
localparam int unsigned PACKING_HOT_EVENTS = 120_000;

typedef struct {
  int unsigned bank;
  int unsigned bucket0;
  int unsigned bucket1;
} packing_place_t;

// Result and spill records per window, as they leave the output
longint unsigned packing_first_result[longint];
int unsigned packing_spill_records[longint];

always @(negedge clk) begin : packing_monitor
  out_record_t record;
  longint window;
  #(SAMPLE_DELAY);
  if (rst_n && m_tvalid === 1'b1 && m_tready === 1'b1) begin
    record = decode_output(m_tdata);
    window = longint'(signed'(record.window));
    if (record.kind == KIND_RESULT && !packing_first_result.exists(window))
      packing_first_result[window] = cycle + 1;
    if (record.kind == KIND_SPILL)
      packing_spill_records[window] = packing_spill_records.exists(window) ? packing_spill_records[window] + 1 : 1;
  end
end

// Events of all 18 keys from all four lanes with random gaps. The hot key carries the largest cost,
// and a phase where it dominates sits between two mixed phases, so that its cost saturates while
// the other keys keep arriving on both sides.
class packing_burst_traffic extends gtw_traffic;
  bit [31:0] keys[$];
  int unsigned hot_index = 0;
  longint unsigned window_start = 0;
  longint unsigned window_span = 1;
  int unsigned max_gap = 6;
  real hot_share = 0.9;
  int unsigned phase = 0;
  longint unsigned made = 0;
  longint unsigned phase_made = 0;
  longint unsigned hot_made = 0;
  longint unsigned hot_cost = 0;
  longint unsigned saturated_at = 0;
  longint unsigned due[NUM_LANES];

  function new();
    foreach (due[lane]) due[lane] = 0;
  endfunction

  function bit [31:0] pick_key();
    if (phase == 1 && uniform_real() < hot_share) return keys[hot_index];
    return keys[$urandom_range(keys.size() - 1)];
  endfunction

  function bit [RECORD_W-1:0] next_event();
    bit [31:0] key = pick_key();
    bit [31:0] cost = (roll_ppm(125_000) || key == keys[hot_index]) ? 32'hFFFF_FFFF : $urandom;
    int unsigned record_type = roll_ppm(200_000) ? TYPE_CLICK : TYPE_IMPRESSION;
    made++;
    phase_made++;
    if (key == keys[hot_index]) begin
      hot_made++;
      hot_cost += cost;
      if (saturated_at == 0 && hot_cost >= MAX48) saturated_at = made;
    end

    // Move to the next phase
    if ((phase == 0 && phase_made >= PACKING_MIXED_EVENTS) || (phase == 1 && hot_made >= PACKING_HOT_EVENTS) ||
        (phase == 2 && phase_made >= PACKING_MIXED_EVENTS)) begin
      phase++;
      phase_made = 0;
    end
    return make_event(record_type, $urandom_range(15), key, window_start + $urandom_range(32'(window_span - 1)), cost);
  endfunction

  virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                 output bit [KEEP_W-1:0] keep);
    bit any = 0;
    data = '0;
    keep = '0;
    for (int unsigned half = 0; half < 2; half++) begin
      int unsigned lane = 2 * port + half;
      if (!finished() && cycle >= due[lane]) begin
        data[RECORD_W*half +: RECORD_W] = next_event();
        keep[RECORD_KEEP_W*half +: RECORD_KEEP_W] = '1;
        due[lane] = cycle + 1 + $urandom_range(max_gap);
        any = 1;
      end else begin
        data[RECORD_W*half +: RECORD_W] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                           $urandom};
      end
    end
    return any;
  endfunction

  virtual function bit finished();
    return phase >= 3;
  endfunction
endclass

// Helpers, kept in a class so that each is compiled once
class packing_steps;

  // Key hash and bucket rule of "Key hash and banks"
  static function automatic bit [31:0] hash(bit [31:0] key);
    bit [31:0] value;
    value = key ^ (key >> 16);
    value = value * 32'h85EB_CA6B;
    value = value ^ (value >> 13);
    value = value * 32'hC2B2_AE35;
    value = value ^ (value >> 16);
    return value;
  endfunction

  static function automatic packing_place_t place(bit [31:0] key);
    bit [31:0] value = hash(key);
    packing_place_t where;
    where.bank = value[1:0];
    where.bucket0 = value[9:2];
    where.bucket1 = value[17:10];
    return where;
  endfunction

  // Build a key from a hash, then confirm its place with the hash above
  static function automatic bit [31:0] key_at(int unsigned bank, int unsigned bucket0, int unsigned bucket1,
                                              bit [13:0] rest);
    bit [31:0] key = key_from_hash({rest, 8'(bucket1), 8'(bucket0), 2'(bank)});
    packing_place_t where = place(key);
    if (where.bank != bank || where.bucket0 != bucket0 || where.bucket1 != bucket1)
      tb_error($sformatf("key %h lands in bank %0d buckets %0d/%0d, wanted %0d %0d/%0d", key, where.bank,
                         where.bucket0, where.bucket1, bank, bucket0, bucket1));
    return key;
  endfunction

  static function automatic longint unsigned flush_limit(longint unsigned keys);
    longint unsigned scaled = (8 * keys + 6) / 7;
    return ((scaled > PACKING_SCAN_BUCKETS) ? scaled : PACKING_SCAN_BUCKETS) + PACKING_FLUSH_SLACK;
  endfunction

  static function automatic string order_name(int unsigned order);
    case (order)
      0: return "bucket";
      1: return "bank.table.bucket";
      2: return "bank.bucket.table";
      3: return "table.bucket.bank";
      default: return "bucket.table.bank";
    endcase
  endfunction

  // Place of a bucket in one candidate scan order. The specification leaves the order in which the
  // flush visits the 2,048 buckets free, so the 2,0,0 pattern is laid out in several.
  static function automatic int unsigned scan_position(int unsigned order, int unsigned bank, int unsigned table_index,
                                                       int unsigned bucket);
    case (order)
      0: return bucket;
      1: return bank * 2 * BUCKETS + table_index * BUCKETS + bucket;
      2: return bank * 2 * BUCKETS + 2 * bucket + table_index;
      3: return (table_index * BUCKETS + bucket) * NUM_BANKS + bank;
      default: return (2 * bucket + table_index) * NUM_BANKS + bank;
    endcase
  endfunction

  // Keys that leave two entries in every third bucket of a scan order and none elsewhere. Four keys
  // share each pair of a sub-table 0 bucket and a sub-table 1 bucket. Whatever the order they arrive
  // in, the insert rule puts two in each bucket of the pair, and no other key touches either bucket.
  static function automatic void pattern_keys(int unsigned order, ref bit [31:0] keys[$]);
    int unsigned rest = 0;
    keys.delete();
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      int unsigned first[$];
      int unsigned second[$];
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        if (scan_position(order, bank, 0, bucket) % 3 == 0) first.push_back(bucket);
        if (scan_position(order, bank, 1, bucket) % 3 == 0) second.push_back(bucket);
      end
      for (int unsigned pair = 0; pair < first.size() && pair < second.size(); pair++) begin
        for (int unsigned copy = 0; copy < 4; copy++) keys.push_back(key_at(bank, first[pair], second[pair], 14'(rest++)));
      end
    end
  endfunction

  // Sixteen keys on each bucket index of each bank fill both sub-tables to the last way
  static function automatic void full_table_keys(ref bit [31:0] keys[$]);
    int unsigned rest = 0;
    keys.delete();
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++)
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++)
        for (int unsigned copy = 0; copy < 2 * WAYS; copy++) keys.push_back(key_at(bank, bucket, bucket, 14'(rest++)));
    keys.shuffle();
  endfunction

  static function automatic int unsigned table_state(bit [31:0] status, int unsigned parity);
    return status[4 + 2 * parity +: 2];
  endfunction

  // Close a window by watermark and measure its flush. The start is taken from STATUS, whose state
  // for the window's table turns to flushing when the table is handed to the flush. The end is the
  // window-end record, and the release is the table reading open again. STATUS is read back to back,
  // every 4 to 5 cycles, so each poll figure is an upper bound that is at most two reads above the
  // true duration. The figures are checked as upper bounds.
  static task automatic measure_flush(gtw_config cfg, longint window, int unsigned keys, string label,
                                      output longint unsigned duration);
    int unsigned parity = int'(window % 2);
    longint unsigned limit = flush_limit(keys);
    longint unsigned not_yet = cycle;
    longint unsigned seen_at = 0;
    longint unsigned open_at = 0;
    longint unsigned issue;
    longint unsigned start;
    longint unsigned end_at;
    longint unsigned open_after;
    longint unsigned first_result;
    bit [31:0] status;
    duration = 0;

    // Close the window and poll its table state
    fork
      close_by_watermark(cfg, window);
    join_none
    start = cycle;
    while (seen_at == 0) begin
      issue = cycle;
      read_status(status);
      if (table_state(status, parity) == 2) seen_at = cycle;
      else not_yet = issue;
      if (cycle - start > 20_000) begin
        tb_error($sformatf("table %0d of window %0d did not turn to flushing (STATUS %h)", parity, window, status));
        wait fork;
        return;
      end
    end
    wait fork;

    // Poll until the window-end record is out and the table is open again
    while (open_at == 0 || model.covered_upto <= window) begin
      read_status(status);
      if (open_at == 0 && table_state(status, parity) == 0) open_at = cycle;
      if (cycle - seen_at > 10 * limit) begin
        tb_error($sformatf("flush of window %0d not finished after %0d cycles (STATUS %h)", window, cycle - seen_at,
                           status));
        return;
      end
    end

    end_at = model.window_end_cycle[window];
    duration = end_at - not_yet;
    open_after = open_at - not_yet;
    first_result = packing_first_result.exists(window) ? end_at - packing_first_result[window] : 0;
    $display("MEASURED flush_duration K=%0d cycles=%0d limit=%0d released=%0d first_result_to_end=%0d pattern=%s",
             keys, duration, limit, open_after, first_result, label);

    // Check the flush against the limit
    if (model.window_results[window] != keys)
      tb_error($sformatf("window %0d wrote %0d results for %0d keys", window, model.window_results[window], keys));
    if (model.out_corrections != 0)
      tb_error($sformatf("%0d corrections during the flush measurement", model.out_corrections));
    if (end_at < seen_at) begin
      tb_error($sformatf("window-end of window %0d at cycle %0d, before the table was seen flushing at %0d", window,
                         end_at, seen_at));
    end else if (duration > limit) begin
      if (end_at - seen_at > limit)
        tb_error($sformatf("flush of %0d keys (%s) took %0d cycles to its window-end record, limit %0d", keys, label,
                           end_at - seen_at, limit));
      else
        tb_error($sformatf("flush of %0d keys (%s) took %0d to %0d cycles to its window-end record, limit %0d; the poll cannot decide",
                           keys, label, end_at - seen_at, duration, limit));
    end
    if (open_after > limit)
      tb_error($sformatf("table of window %0d released %0d cycles after it was seen flushing at most, limit %0d", window,
                         open_after, limit));
  endtask
endclass

task automatic test_flush_duration();
  gtw_config cfg = new();
  int unsigned random_sizes[4] = '{500, 1_000, 1_500, 2_048};
  longint window = 0;
  longint unsigned duration;
  longint unsigned worst_margin = '1;
  deadline = cycle + 600_000;
  cfg.origin = 0;
  cfg.window_len = PACKING_WINDOW_LEN;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);
  source_probability = '{1.0, 1.0};
  sink_probability = 1.0;
  sink_stall_ppm = 0;

  // Check the hash against the one the testbench uses
  for (int unsigned index = 0; index < 1000; index++) begin
    bit [31:0] key = $urandom;
    if (packing_steps::hash(key) != key_hash(key)) tb_error($sformatf("hash of %h differs from the testbench", key));
  end

  for (int unsigned run_case = 0; run_case < 5 + PACKING_PATTERN_ORDERS; run_case++) begin
    gtw_stream_traffic stream = new();
    string label;

    // Fill one window with distinct keys
    if (run_case < 4) begin
      make_keys(random_sizes[run_case], stream.keys);
      label = "random";
    end else if (run_case < 4 + PACKING_PATTERN_ORDERS) begin
      packing_steps::pattern_keys(run_case - 4, stream.keys);
      label = {"2,0,0 in ", packing_steps::order_name(run_case - 4)};
    end else begin
      packing_steps::full_table_keys(stream.keys);
      label = "full table";
    end
    stream.key_mode = KEYS_SEQUENCE;
    stream.events_left = stream.keys.size();
    stream.rate = 0;
    stream.time_base = cfg.start_of(window) + 10;
    stream.time_spread = cfg.window_len - 20;
    $display("flush duration: %0d keys (%s) in window %0d", stream.keys.size(), label, window);
    run_traffic(stream, 50_000);

    // Close it and time the flush
    packing_steps::measure_flush(cfg, window, stream.keys.size(), label, duration);
    if (duration <= packing_steps::flush_limit(stream.keys.size()) &&
        packing_steps::flush_limit(stream.keys.size()) - duration < worst_margin)
      worst_margin = packing_steps::flush_limit(stream.keys.size()) - duration;
    window++;
  end
  $display("flush duration: smallest margin to the limit %0d cycles", worst_margin);
  source_probability = '{0.5, 0.5};
  finish_run();
  run_groupby();
endtask

task automatic test_bucket_fill();
  gtw_config cfg = new();
  gtw_stream_traffic background = new();
  gtw_script_traffic script = new();
  packing_burst_traffic burst = new();
  bit [31:0] keys[$];
  bit [RECORD_W-1:0] record;
  int unsigned bank = $urandom_range(NUM_BANKS - 1);
  int unsigned bucket0 = $urandom_range(BUCKETS - 1);
  int unsigned bucket1 = $urandom_range(BUCKETS - 1);
  longint unsigned burst_start;
  longint unsigned spill_events = 0;
  longint unsigned key;
  bit [31:0] status;
  deadline = cycle + 1_500_000;
  cfg.origin = 0;
  cfg.window_len = PACKING_WINDOW_LEN;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;

  // Eighteen keys on one bank and bucket pair
  for (int unsigned index = 0; index < 2 * WAYS + 2; index++)
    keys.push_back(packing_steps::key_at(bank, bucket0, bucket1, 14'($urandom_range(63) * 256 + index)));
  foreach (keys[index])
    for (int unsigned other = 0; other < index; other++)
      if (keys[other] == keys[index]) tb_error("two of the eighteen keys are equal");
  wait_init();
  start_run(cfg);

  // Window 0 gets enough keys that its flush is still running when the burst starts
  $display("bucket fill: %0d keys in window 0", PACKING_BACKGROUND_KEYS);
  make_keys(PACKING_BACKGROUND_KEYS, background.keys);
  background.key_mode = KEYS_SEQUENCE;
  background.events_left = PACKING_BACKGROUND_KEYS;
  background.rate = 0;
  background.time_base = 10;
  background.time_spread = cfg.window_len - 20;
  source_probability = '{1.0, 1.0};
  run_traffic(background, 50_000);

  // Sixteen keys fill bucket 0 and bucket 1 of window 1, then two more arrive. One lane keeps them
  // in order, so the two last keys find both buckets full.
  $display("bucket fill: 18 keys on bank %0d buckets %0d/%0d in window 1", bank, bucket0, bucket1);
  foreach (keys[index]) begin
    record = make_event(TYPE_IMPRESSION, 0, keys[index], cfg.start_of(1) + 100 + index, $urandom);
    script.push_lane(0, record);
  end
  run_traffic(script, 10_000);

  // Close window 0, then send the burst while its flush runs
  $display("bucket fill: closing window 0 and starting the burst");
  close_by_watermark(cfg, 0);
  burst.keys = keys;
  burst.hot_index = $urandom_range(2 * WAYS - 1);
  burst.window_start = cfg.start_of(1) + 1_000;
  burst.window_span = cfg.window_len - 2_000;
  burst_start = cycle;
  traffic = burst;
  source_run = 1;
  repeat (300) @(negedge clk);
  read_status(status);
  $display("bucket fill: table 0 state %0d at cycle %0d of the burst", packing_steps::table_state(status, 0),
           cycle - burst_start);
  for (int unsigned report = 1; !burst.finished(); report++) begin
    repeat (10_000) @(negedge clk);
    $display("bucket fill: %0d events sent, %0d of the hot key, phase %0d", burst.made, burst.hot_made, burst.phase);
    if (report > 100) begin
      tb_error("burst did not finish");
      break;
    end
  end
  while (source_pending[0] || source_pending[1]) @(negedge clk);
  source_run = 0;
  repeat (2) @(negedge clk);
  source_probability = '{0.5, 0.5};
  finish_run(400_000);

  // The flush of window 0 overlapped the burst
  if (!model.window_end_cycle.exists(0) || model.window_end_cycle[0] <= burst_start)
    tb_error("the flush of window 0 ended before the burst started");

  // Sixteen results, two spilled keys
  foreach (keys[index]) begin
    key = tally_key(1, keys[index]);
    if (!model.tally.exists(key)) begin
      tb_error($sformatf("key %0d of the bucket pair got no event", index));
      continue;
    end
    if (index < 2 * WAYS) begin
      if (model.tally[key].results != 1 || model.tally[key].spill_events != 0)
        tb_error($sformatf("key %0d of the bucket pair: %0d results and %0d spilled events, expected a result only",
                           index, model.tally[key].results, model.tally[key].spill_events));
    end else begin
      spill_events += model.tally[key].impressions + model.tally[key].clicks;
      if (model.tally[key].results != 0 ||
          model.tally[key].spill_events != model.tally[key].impressions + model.tally[key].clicks)
        tb_error($sformatf("key %0d of the bucket pair: %0d results and %0d of %0d events spilled, expected all spilled",
                           index, model.tally[key].results, model.tally[key].spill_events,
                           model.tally[key].impressions + model.tally[key].clicks));
    end
  end
  if (model.spilled_keys.size() != 2)
    tb_error($sformatf("%0d keys spilled, expected the two last keys of the bucket pair", model.spilled_keys.size()));
  if (last_counters[CNT_DROPPED_SPILL] != 0)
    tb_error($sformatf("%0d spilled events dropped with the ring nearly empty", last_counters[CNT_DROPPED_SPILL]));
  if (last_counters[CNT_EVENTS_SPILLED] != spill_events)
    tb_error($sformatf("EVENTS_SPILLED reads %0d, the two spilled keys had %0d events",
                       last_counters[CNT_EVENTS_SPILLED], spill_events));
  if (!model.window_end_spilled.exists(1) || model.window_end_spilled[1] != spill_events)
    tb_error($sformatf("window-end of window 1 counts %0d spilled events, expected %0d",
                       model.window_end_spilled.exists(1) ? model.window_end_spilled[1] : 0, spill_events));

  // The hot key saturated its cost and kept its counts
  key = tally_key(1, keys[burst.hot_index]);
  if (burst.saturated_at == 0) tb_error("the hot key never reached the largest cost");
  if (model.tally[key].result_cost != MAX48 || (model.tally[key].result_flags & FLAG_COST_SAT) == 0)
    tb_error($sformatf("hot key: cost %h flags %h, expected a saturated cost", model.tally[key].result_cost,
                       model.tally[key].result_flags));
  if (model.tally[key].result_impressions != model.tally[key].impressions ||
      model.tally[key].result_clicks != model.tally[key].clicks)
    tb_error($sformatf("hot key: %0d/%0d impressions/clicks, %0d/%0d accepted", model.tally[key].result_impressions,
                       model.tally[key].result_clicks, model.tally[key].impressions, model.tally[key].clicks));
  $display("MEASURED bucket_fill events=%0d hot_events=%0d hot_saturated_at_event=%0d spilled_events=%0d spill_records=%0d flush_overlap_cycles=%0d",
           burst.made + 2 * WAYS + 2, burst.hot_made, burst.saturated_at, spill_events,
           packing_spill_records.exists(1) ? packing_spill_records[1] : 0,
           model.window_end_cycle.exists(0) && model.window_end_cycle[0] > burst_start ?
             model.window_end_cycle[0] - burst_start : 0);
  run_groupby();
endtask

task automatic test_zero_cost();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] solo_impression = $urandom;
  bit [31:0] solo_click = solo_impression ^ 32'h0F0F_0000;
  bit [31:0] zero_mix = solo_impression ^ 32'h00F0_F000;
  bit [31:0] later_cost = solo_impression ^ 32'h7000_0007;
  bit [31:0] spread_keys[$];
  bit [31:0] first_pair[$];
  bit [31:0] second_pair[$];
  int unsigned bank = $urandom_range(NUM_BANKS - 1);
  int unsigned bucket0 = $urandom_range(BUCKETS - 1);
  int unsigned bucket1 = $urandom_range(BUCKETS - 1);
  longint unsigned key;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = PACKING_WINDOW_LEN;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  for (int unsigned index = 0; index <= 2 * WAYS; index++) begin
    first_pair.push_back(packing_steps::key_at(bank, bucket0, bucket1, 14'(index)));
    second_pair.push_back(packing_steps::key_at(bank, bucket0, bucket1, 14'(1_000 + index)));
  end
  make_keys(200, spread_keys);
  wait_init();
  start_run(cfg);

  // Sixteen keys of cost zero fill a bucket pair, and a seventeenth spills
  $display("zero cost: 16 keys of cost 0 on bank %0d buckets %0d/%0d, then one more", bank, bucket0, bucket1);
  foreach (first_pair[index])
    script.push_lane(0, make_event(TYPE_IMPRESSION, 0, first_pair[index], 100 + index, 0));
  send_script(script);

  // Single events of cost 0, and a key whose cost comes only later
  $display("zero cost: single impressions and clicks of cost 0");
  script.push_lane(1, make_event(TYPE_IMPRESSION, 1, solo_impression, 200, 0));
  script.push_lane(2, make_event(TYPE_CLICK, 2, solo_click, 201, 0));
  for (int unsigned index = 0; index < 8; index++)
    script.push_lane(index % NUM_LANES, make_event((index < 5) ? TYPE_IMPRESSION : TYPE_CLICK, 3, zero_mix,
                                                   300 + index, 0));
  for (int unsigned index = 0; index < 3; index++)
    script.push_lane(3, make_event(TYPE_CLICK, 4, later_cost, 400 + index, 0));
  script.push_lane(0, make_event(TYPE_IMPRESSION, 4, later_cost, 410, 12_345));
  send_script(script);

  // More cost-0 events of the full pair from all lanes, which must find their ways
  $display("zero cost: 400 more events of cost 0 on the full bucket pair");
  for (int unsigned beat = 0; beat < 100; beat++) begin
    bit [RECORD_W-1:0] record[NUM_LANES];
    foreach (record[lane])
      record[lane] = make_event((beat % 4 == lane) ? TYPE_CLICK : TYPE_IMPRESSION, 5,
                                first_pair[$urandom_range(2 * WAYS)], 500 + beat, 0);
    script.push_pair(0, record[0], record[1]);
    script.push_pair(1, record[2], record[3]);
  end
  foreach (spread_keys[index])
    script.push_lane(index % NUM_LANES, make_event(TYPE_IMPRESSION, 6, spread_keys[index], 1_000 + index, 0));
  send_script(script);

  // Close window 0, then pass one window so that window 2 reuses the same table
  $display("zero cost: closing windows 0 and 1");
  close_by_watermark(cfg, 0);
  wait_window_end(0, 50_000);
  script.push_lane(1, make_event(TYPE_CLICK, 0, solo_click, cfg.start_of(1) + 5, 9));
  send_script(script);
  close_by_watermark(cfg, 1);
  wait_window_end(1, 50_000);

  // New keys on the same bucket pair of the same table, and an old key again, all of cost 0
  $display("zero cost: 16 new keys on the same bucket pair in window 2");
  foreach (second_pair[index])
    script.push_lane(0, make_event(TYPE_CLICK, 0, second_pair[index], cfg.start_of(2) + index, 0));
  script.push_lane(2, make_event(TYPE_IMPRESSION, 0, solo_impression, cfg.start_of(2) + 50, 0));
  send_script(script);
  finish_run();

  // Every cost-0 key has its result
  key = tally_key(0, solo_impression);
  if (model.tally[key].results != 1 || model.tally[key].result_impressions != 1 || model.tally[key].result_cost != 0)
    tb_error("the single impression of cost 0 has no exact result");
  key = tally_key(0, solo_click);
  if (model.tally[key].results != 1 || model.tally[key].result_clicks != 1 || model.tally[key].result_cost != 0)
    tb_error("the single click of cost 0 has no exact result");
  key = tally_key(0, zero_mix);
  if (model.tally[key].results != 1 || model.tally[key].result_impressions != 5 || model.tally[key].result_clicks != 3)
    tb_error("the key with eight events of cost 0 has no exact result");
  key = tally_key(0, later_cost);
  if (model.tally[key].results != 1 || model.tally[key].result_cost != 12_345)
    tb_error("the key whose cost came last has no exact result");
  foreach (spread_keys[index])
    if (model.tally[tally_key(0, spread_keys[index])].results != 1)
      tb_error($sformatf("spread key %h of cost 0 has no result", spread_keys[index]));
  key = tally_key(2, solo_impression);
  if (model.tally[key].results != 1 || model.tally[key].result_impressions != 1)
    tb_error("the cost-0 key sent again in window 2 has no exact result");

  // The pair holds sixteen keys in each window, and the seventeenth spills
  for (int unsigned index = 0; index <= 2 * WAYS; index++) begin
    longint unsigned first = tally_key(0, first_pair[index]);
    longint unsigned second = tally_key(2, second_pair[index]);
    bit expect_spill = index == 2 * WAYS;
    if ((model.tally[first].results == 0) != expect_spill || (model.tally[first].spill_events != 0) != expect_spill)
      tb_error($sformatf("window 0 pair key %0d: %0d results, %0d spilled events", index, model.tally[first].results,
                         model.tally[first].spill_events));
    if ((model.tally[second].results == 0) != expect_spill || (model.tally[second].spill_events != 0) != expect_spill)
      tb_error($sformatf("window 2 pair key %0d: %0d results, %0d spilled events", index, model.tally[second].results,
                         model.tally[second].spill_events));
  end
  $display("MEASURED zero_cost results=%0d spilled_keys=%0d spilled_events=%0d", last_counters[CNT_RESULT_RECORDS],
           model.spilled_keys.size(), last_counters[CNT_EVENTS_SPILLED]);
  run_groupby();
endtask
