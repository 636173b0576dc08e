// Watermark, skip-ahead and long-flush tests

localparam longint unsigned WIN_IDLE_SLACK = 16;
localparam longint unsigned WIN_POLL_SLACK = 96;
localparam longint unsigned WIN_NOT_SEEN = 64'hFFFF_FFFF_FFFF_FFFF;

// Lane traffic with release cycles and watermark rounds
class gtw_lane_traffic extends gtw_traffic;
  bit [RECORD_W-1:0] lane_record[NUM_LANES][$];
  longint unsigned lane_release[NUM_LANES][$];
  longint unsigned wm_value[NUM_SOURCES];
  bit wm_alive[NUM_SOURCES];
  longint unsigned round_interval = 0;
  longint unsigned next_round = 0;
  longint unsigned rounds_sent = 0;
  longint unsigned last_round_cycle = 0;

  function void push(int unsigned lane, bit [RECORD_W-1:0] record, longint unsigned not_before = 0);
    lane_record[lane].push_back(record);
    lane_release[lane].push_back(not_before);
  endfunction

  function void set_all(longint unsigned value, bit alive);
    foreach (wm_value[source]) begin
      wm_value[source] = value;
      wm_alive[source] = alive;
    end
  endfunction

  function void push_round(longint unsigned cycle);
    for (int unsigned source = 0; source < NUM_SOURCES; source++)
      if (wm_alive[source]) push(source % NUM_LANES, make_watermark(source, wm_value[source]));
    rounds_sent++;
    last_round_cycle = cycle;
  endfunction

  function int unsigned queued();
    int unsigned total = 0;
    foreach (lane_record[lane]) total += lane_record[lane].size();
    return total;
  endfunction

  virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                 output bit [KEEP_W-1:0] keep);
    bit any = 0;
    data = '0;
    keep = '0;
    if (round_interval != 0 && cycle >= next_round) begin
      push_round(cycle);
      next_round = cycle + round_interval;
    end
    for (int unsigned half = 0; half < 2; half++) begin
      int unsigned lane = 2 * port + half;
      if (lane_record[lane].size() != 0 && lane_release[lane][0] <= cycle) begin
        data[RECORD_W*half +: RECORD_W] = lane_record[lane].pop_front();
        void'(lane_release[lane].pop_front());
        keep[RECORD_KEEP_W*half +: RECORD_KEEP_W] = '1;
        any = 1;
      end else begin
        data[RECORD_W*half +: RECORD_W] = {8{$urandom}};
      end
    end
    return any;
  endfunction

  virtual function bit finished();
    return queued() == 0;
  endfunction
endclass

// Stream with skewed watermark rounds, regressions and stray sources
class gtw_round_traffic extends gtw_stream_traffic;
  longint unsigned skew[NUM_SOURCES];
  longint unsigned sent[NUM_SOURCES];
  longint unsigned due[NUM_SOURCES];
  longint unsigned round_interval = 512;
  int unsigned regress_ppm = 0;
  int unsigned stray_ppm = 0;
  longint unsigned regressions = 0;
  longint unsigned strays = 0;

  function void start_rounds(longint unsigned first_cycle);
    foreach (due[source]) begin
      due[source] = first_cycle;
      sent[source] = 0;
    end
  endfunction

  virtual function void make_half(int unsigned lane, longint unsigned cycle, output bit [RECORD_W-1:0] record,
                                  output bit [RECORD_KEEP_W-1:0] keep);
    for (int unsigned source = lane; source < NUM_SOURCES; source += NUM_LANES) begin
      longint unsigned value;
      if (due[source] > cycle) continue;
      due[source] += round_interval;
      value = watermark_value(cycle);
      value = (value > skew[source]) ? value - skew[source] : 0;
      if (sent[source] > 2_000 && roll_ppm(regress_ppm)) begin
        value = sent[source] - $urandom_range(2_000, 1);
        regressions++;
      end else if (value < sent[source]) begin
        value = sent[source];
      end else begin
        sent[source] = value;
      end
      record = make_watermark(source, value);
      keep = '1;
      return;
    end
    if (roll_ppm(stray_ppm)) begin
      record = make_watermark(NUM_SOURCES + $urandom_range(1_000), watermark_value(cycle));
      keep = '1;
      strays++;
      return;
    end
    super.make_half(lane, cycle, record, keep);
  endfunction
endclass

// Capture window-end and spill records
typedef struct {
  longint first;
  longint unsigned count;
  bit skip;
  longint unsigned results;
  longint unsigned start_time;
  longint unsigned cycle;
} win_end_t;

win_end_t win_ends[$];
longint unsigned win_spills[longint];
longint unsigned win_spills_early[longint];

function automatic void capture_clear();
  win_ends.delete();
  win_spills.delete();
  win_spills_early.delete();
endfunction

function automatic longint unsigned window_end_time(longint window);
  for (int index = win_ends.size() - 1; index >= 0; index--)
    if (window >= win_ends[index].first && window < win_ends[index].first + longint'(win_ends[index].count))
      return win_ends[index].cycle;
  return WIN_NOT_SEEN;
endfunction

always @(posedge clk) begin : capture_output
  out_record_t record;
  longint window;
  if (rst_n && m_tvalid === 1'b1 && m_tready === 1'b1) begin
    record = decode_output(m_tdata);
    window = longint'(signed'(record.window));
    if (record.kind == KIND_WINDOW_END) begin
      win_end_t item;
      item.first = window;
      item.count = record.clicks;
      item.skip = (record.flags & FLAG_SKIP) != 0;
      item.results = record.ad;
      item.start_time = record.time_field;
      item.cycle = cycle + 1;
      win_ends.push_back(item);
    end else if (record.kind == KIND_SPILL) begin
      if (!win_spills.exists(window)) begin
        win_spills[window] = 0;
        win_spills_early[window] = 0;
      end
      win_spills[window]++;
      if (window_end_time(window - 1) == WIN_NOT_SEEN) win_spills_early[window]++;
    end
  end
end

// Track the lowest stored watermark
bit floor_on = 0;
longint unsigned floor_cycle[$];
longint unsigned floor_value[$];

always @(negedge clk) begin : track_floor
  longint unsigned lowest;
  if (floor_on && model != null && model.active) begin
    lowest = '1;
    for (int unsigned source = 0; source < NUM_SOURCES; source++)
      if (model.cfg.source_enabled(source) && model.stored[source] < lowest) lowest = model.stored[source];
    if (floor_value.size() == 0 || floor_value[$] != lowest) begin
      floor_cycle.push_back(cycle);
      floor_value.push_back(lowest);
    end
  end
end

function automatic longint unsigned floor_at(longint unsigned at);
  int low = 0;
  int high = floor_cycle.size() - 1;
  if (floor_cycle.size() == 0 || floor_cycle[0] > at) return 0;
  while (low < high) begin
    int middle = (low + high + 1) / 2;
    if (floor_cycle[middle] <= at) low = middle;
    else high = middle - 1;
  end
  return floor_value[low];
endfunction

function automatic bit ports_stalled(longint unsigned first, longint unsigned last);
  return model.stalled_between(0, first, last) || model.stalled_between(1, first, last);
endfunction

// Check EFF_WM against the sources' reports one close latency earlier. The bound holds only
// without idle timeouts, so runs with a timeout skip it.
function automatic void check_eff_floor(longint unsigned value, longint unsigned read_start);
  longint unsigned floor;
  if (model.cfg.idle_timeout != 0 && model.cfg.tick_period != 0) return;
  if (read_start < model.run_cycle + CLOSE_LATENCY) return;
  if (ports_stalled(read_start - CLOSE_LATENCY, read_start)) return;
  floor = floor_at(read_start - CLOSE_LATENCY);
  if (value < floor)
    tb_error($sformatf("cycle %0d: EFF_WM reads %0d, but every source had reported %0d by cycle %0d", read_start,
                       value, floor, read_start - CLOSE_LATENCY));
endfunction

// Poll CUR_WINDOW and EFF_WM
bit poll_run = 0;
bit poll_busy = 0;
int unsigned poll_reads = 0;

task automatic poll_windows(int unsigned interval);
  poll_busy = 1;
  while (poll_run) begin
    longint window;
    longint unsigned value;
    longint unsigned read_start;
    read_cur_window(window);
    model.check_close_due(cycle, window, 1, 0, WIN_POLL_SLACK);
    read_start = cycle;
    read_eff_wm(value);
    check_eff_floor(value, read_start);
    poll_reads++;
    repeat (interval) @(negedge clk);
  end
  poll_busy = 0;
endtask

task automatic poll_stop();
  poll_run = 0;
  while (poll_busy) @(negedge clk);
endtask

// Send lane traffic to the end
task automatic send_lanes(gtw_lane_traffic lanes, longint unsigned limit = 50_000);
  run_traffic(lanes, limit);
endtask

// Start and stop background lane traffic
task automatic lanes_start(gtw_lane_traffic lanes);
  traffic = lanes;
  source_run = 1;
endtask

task automatic lanes_stop();
  source_run = 0;
  while (source_pending[0] || source_pending[1]) @(negedge clk);
  repeat (2) @(negedge clk);
endtask

task automatic lanes_flush(gtw_lane_traffic lanes, longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  while (lanes.lane_record[0].size() + lanes.lane_record[1].size() + lanes.lane_record[2].size() +
         lanes.lane_record[3].size() != 0 || source_pending[0] || source_pending[1]) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("lane records not accepted within %0d cycles", limit));
      return;
    end
  end
endtask

task automatic wait_cycles_until(longint unsigned target);
  while (cycle < target) @(negedge clk);
endtask

task automatic read_active(output bit [63:0] active);
  bit [31:0] low;
  bit [31:0] high;
  reg_read_ok(REG_SOURCE_ACTIVE_0, low);
  reg_read_ok(REG_SOURCE_ACTIVE_1, high);
  active = {high, low};
endtask

task automatic expect_active(bit [63:0] expected, string when);
  bit [63:0] active;
  read_active(active);
  if (active != expected) tb_error($sformatf("SOURCE_ACTIVE reads %h %s, expected %h", active, when, expected));
endtask

function automatic longint unsigned lowest_stored();
  longint unsigned lowest = '1;
  for (int unsigned source = 0; source < NUM_SOURCES; source++)
    if (model.cfg.source_enabled(source) && model.stored[source] < lowest) lowest = model.stored[source];
  return lowest;
endfunction

function automatic longint unsigned latest_wm_cycle();
  longint unsigned latest = 0;
  foreach (model.wm_cycle[source]) if (model.wm_cycle[source] > latest) latest = model.wm_cycle[source];
  return latest;
endfunction

task automatic test_wm_rounds();
  gtw_config cfg = new();
  gtw_round_traffic stream = new();
  longint unsigned start;
  deadline = cycle + 400_000;
  cfg.origin = 3_000;
  cfg.window_len = 8_000;
  cfg.lateness = 400;
  cfg.idle_timeout = 0;
  cfg.source_enable = '1;
  make_keys(3_000, stream.keys);
  wait_init();
  start_run(cfg);
  capture_clear();
  floor_cycle.delete();
  floor_value.delete();
  floor_on = 1;

  // Set up rounds of 64 skewed watermarks
  stream.events_left = 80_000;
  stream.time_base = cfg.origin;
  stream.cycle_base = cycle + 1;
  stream.jitter = 100;
  stream.late_ppm = 4_000;
  stream.late_offset = 9_000;
  stream.regress_ppm = 30_000;
  stream.stray_ppm = 300;
  stream.round_interval = 512;
  stream.start_rounds(cycle + 1);
  foreach (stream.skew[source]) stream.skew[source] = $urandom_range(600);
  source_probability = '{0.5, 0.5};
  $display("wm_rounds: 80000 events, rounds of 64 watermarks every %0d cycles at the mean rate",
           stream.round_interval);

  // Run the stream under polling
  start = cycle;
  poll_run = 1;
  fork
    poll_windows(150);
  join_none
  run_traffic(stream, 300_000);
  repeat (600) @(negedge clk);
  poll_stop();
  floor_on = 0;
  $display("wm_rounds: stream done after %0d cycles, %0d register polls", cycle - start, poll_reads);

  finish_run(100_000);
  $display("MEASURED wm_rounds events=%0d windows_closed=%0d late=%0d dropped_late=%0d regressed=%0d ignored=%0d",
           last_counters[CNT_EVENTS_IN], last_counters[CNT_WINDOWS_CLOSED], last_counters[CNT_EVENTS_LATE],
           last_counters[CNT_DROPPED_LATE], last_counters[CNT_WM_REGRESSED], last_counters[CNT_WM_IGNORED]);
  $display("MEASURED wm_rounds backpressure=%0d/%0d polls=%0d", backpressure_cycles[0], backpressure_cycles[1],
           poll_reads);
  if (backpressure_cycles[0] + backpressure_cycles[1] != 0)
    tb_error($sformatf("%0d back-pressure cycles with watermark rounds of 64 at the mean rate",
                       backpressure_cycles[0] + backpressure_cycles[1]));
  if (stream.regressions == 0 || last_counters[CNT_WM_REGRESSED] != stream.regressions)
    tb_error($sformatf("WM_REGRESSED reads %0d for %0d regressions sent", last_counters[CNT_WM_REGRESSED],
                       stream.regressions));
  if (last_counters[CNT_WM_IGNORED] != stream.strays)
    tb_error($sformatf("WM_IGNORED reads %0d for %0d watermarks from sources out of range",
                       last_counters[CNT_WM_IGNORED], stream.strays));
  if (last_counters[CNT_WINDOWS_CLOSED] < 5) tb_error("fewer than five windows closed");
  if (last_counters[CNT_EVENTS_LATE] == 0) tb_error("the stream made no late event");
  if (last_counters[CNT_FORCE_CLOSES] != 0)
    tb_error($sformatf("%0d force-closes from a stream that never runs two windows ahead",
                       last_counters[CNT_FORCE_CLOSES]));
  run_groupby();
endtask

task automatic test_wm_timeout();
  localparam int unsigned QUIET = 37;
  localparam longint unsigned IDLE_MIN = 7 * 64;
  localparam longint unsigned IDLE_MAX = 8 * 64;
  gtw_config cfg = new();
  gtw_lane_traffic lanes = new();
  bit [31:0] keys[$];
  bit [63:0] active;
  bit [63:0] all_but_quiet;
  longint unsigned enable_cycle;
  longint unsigned read_start;
  longint unsigned idle_seen;
  longint unsigned accepted;
  longint unsigned value;
  longint unsigned previous_start;
  bit [31:0] late_key;
  deadline = cycle + 200_000;
  cfg.origin = 0;
  cfg.window_len = 10_000;
  cfg.lateness = 1_000;
  cfg.tick_period = 64;
  cfg.idle_timeout = 8;
  cfg.source_enable = '1;
  all_but_quiet = '1;
  all_but_quiet[QUIET] = 0;
  make_keys(40, keys);
  late_key = $urandom;
  wait_init();
  start_run(cfg);
  capture_clear();
  enable_cycle = model.run_cycle;

  // Keep every source but one reporting
  $display("wm_timeout: source %0d silent", QUIET);
  lanes.set_all(cfg.start_of(1) + cfg.lateness + 500, 1);
  lanes.wm_alive[QUIET] = 0;
  lanes.round_interval = 128;
  lanes.next_round = cycle;
  source_probability = '{0.5, 0.5};
  lanes_start(lanes);
  wait_cycles_until(enable_cycle + 300);
  expect_active('1, "before the timeout");
  expect_eff_wm(0, "while the silent source holds it");
  expect_cur_window(0, "while the silent source holds it");

  // Wait for the silent source to idle out
  idle_seen = 0;
  previous_start = cycle;
  while (idle_seen == 0) begin
    read_start = cycle;
    read_active(active);
    if (!active[QUIET]) begin
      idle_seen = cycle;
      if (idle_seen < enable_cycle + IDLE_MIN)
        tb_error($sformatf("source %0d idle %0d cycles after the enable, before %0d ticks of %0d cycles", QUIET,
                           idle_seen - enable_cycle, cfg.idle_timeout - 1, cfg.tick_period));
      if (active != all_but_quiet) tb_error($sformatf("SOURCE_ACTIVE reads %h after the timeout", active));
    end else begin
      if (read_start > enable_cycle + IDLE_MAX + WIN_IDLE_SLACK)
        tb_error($sformatf("source %0d still active %0d cycles after the enable", QUIET, read_start - enable_cycle));
      if (read_start > enable_cycle + 4 * IDLE_MAX) break;
      previous_start = read_start;
    end
  end
  $display("MEASURED wm_timeout idle_between=%0d and %0d cycles after the enable (bounds %0d to %0d)",
           previous_start - enable_cycle, idle_seen - enable_cycle, IDLE_MIN, IDLE_MAX);

  // Check the close on the others
  wait_cycles_until(idle_seen + CLOSE_LATENCY);
  expect_eff_wm(cfg.start_of(1) + cfg.lateness + 500, "after the silent source idled");
  expect_cur_window(1, "after the silent source idled");

  // Rejoin above the others
  $display("wm_timeout: source %0d rejoins", QUIET);
  lanes.push(QUIET % NUM_LANES, make_watermark(QUIET, cfg.start_of(1) + 2_000));
  lanes_flush(lanes);
  accepted = model.wm_cycle[QUIET];
  wait_cycles_until(accepted + 64);
  expect_active('1, "after the silent source rejoined");
  expect_eff_wm(cfg.start_of(1) + cfg.lateness + 500, "after the rejoin above the others");
  lanes.wm_value[QUIET] = cfg.start_of(1) + 2_000;
  lanes.wm_alive[QUIET] = 1;

  // Move the others past window 1
  for (int unsigned source = 0; source < NUM_SOURCES; source++)
    if (source != QUIET) lanes.wm_value[source] = cfg.start_of(2) + cfg.lateness + 4_000;
  value = lanes.rounds_sent;
  while (lanes.rounds_sent < value + 2) @(negedge clk);
  lanes_flush(lanes);
  wait_cycles_until(latest_wm_cycle() + CLOSE_LATENCY);
  expect_eff_wm(cfg.start_of(1) + 2_000, "with the rejoined source lowest");
  expect_cur_window(1, "with the rejoined source below the threshold");

  // Regress the lowest source
  lanes.push(QUIET % NUM_LANES, make_watermark(QUIET, cfg.start_of(1) + 1_000));
  lanes_flush(lanes);
  wait_cycles_until(cycle + CLOSE_LATENCY);
  expect_eff_wm(cfg.start_of(1) + 2_000, "after a regressing watermark");
  if (model.wm_regressed != 1) tb_error("the regressing watermark was not seen by the model");

  // Catch up and close window 1
  lanes.wm_value[QUIET] = cfg.start_of(2) + cfg.lateness + 500;
  value = lanes.rounds_sent;
  while (lanes.rounds_sent < value + 1) @(negedge clk);
  lanes_flush(lanes);
  wait_cycles_until(model.wm_cycle[QUIET] + CLOSE_LATENCY);
  expect_eff_wm(cfg.start_of(2) + cfg.lateness + 500, "after the rejoined source caught up");
  expect_cur_window(2, "after the rejoined source caught up");

  // Align every source, then let all idle out
  $display("wm_timeout: all sources idle");
  lanes.set_all(cfg.start_of(2) + cfg.lateness + 5_000, 1);
  value = lanes.rounds_sent;
  while (lanes.rounds_sent < value + 1) @(negedge clk);
  lanes.round_interval = 0;
  lanes_flush(lanes);
  accepted = latest_wm_cycle();
  wait_cycles_until(accepted + CLOSE_LATENCY);
  expect_eff_wm(cfg.start_of(2) + cfg.lateness + 5_000, "after the last round");
  wait_cycles_until(accepted + IDLE_MAX + 64 + WIN_IDLE_SLACK);
  expect_active('0, "after every source went quiet");
  expect_eff_wm(cfg.start_of(2) + cfg.lateness + 5_000, "with no active source");
  expect_cur_window(2, "with no active source");
  repeat (2_000) @(negedge clk);
  expect_eff_wm(cfg.start_of(2) + cfg.lateness + 5_000, "2000 cycles later with no active source");
  expect_cur_window(2, "2000 cycles later with no active source");

  // Send events with no active source
  for (int unsigned index = 0; index < 40; index++)
    lanes.push(index % NUM_LANES, make_event(TYPE_IMPRESSION, 2, keys[index], cfg.start_of(2) + 100 * index, index));
  lanes.push(1, make_event(TYPE_CLICK, 3, late_key, cfg.start_of(2) - 10, 99));
  lanes_flush(lanes);

  // Rejoin one source alone
  lanes.push(5 % NUM_LANES, make_watermark(5, cfg.start_of(3) + cfg.lateness + 500));
  lanes_flush(lanes);
  wait_cycles_until(model.wm_cycle[5] + CLOSE_LATENCY);
  expect_active(64'h20, "after source 5 rejoined alone");
  expect_eff_wm(cfg.start_of(3) + cfg.lateness + 500, "after source 5 rejoined alone");
  expect_cur_window(3, "after source 5 rejoined alone");

  lanes.round_interval = 0;
  lanes_flush(lanes);
  lanes_stop();
  finish_run();
  expect_counter(CNT_WM_REGRESSED, 1);
  expect_counter(CNT_EVENTS_LATE, 1);
  expect_outcome(late_key, STATUS_LATE, "event behind the current window while every source was idle");
  for (int unsigned index = 0; index < 40; index++)
    expect_outcome(keys[index], STATUS_PENDING, "event of the current window while every source was idle");
  run_groupby();
endtask

// Check empty single closes and one skip up to last_window
task automatic expect_skip(int first, longint from_window, longint last_window, string what);
  int skips = 0;
  int singles = 0;
  longint next = from_window;
  for (int index = first; index < win_ends.size(); index++) begin
    win_end_t item = win_ends[index];
    if (item.first != next)
      tb_error($sformatf("%s: window-end for window %0d, expected %0d", what, item.first, next));
    if (item.results != 0) tb_error($sformatf("%s: window-end of window %0d counts results", what, item.first));
    if (item.skip) begin
      skips++;
      if (item.start_time != model.cfg.start_of(item.first))
        tb_error($sformatf("%s: skip record starts at %0d, expected %0d", what, item.start_time,
                           model.cfg.start_of(item.first)));
    end else begin
      singles++;
      if (item.count != 1) tb_error($sformatf("%s: record without the skip flag covers %0d windows", what,
                                              item.count));
    end
    next = item.first + longint'(item.count);
  end
  if (next != last_window)
    tb_error($sformatf("%s: window-end records cover up to window %0d, expected %0d", what, next, last_window));
  if (skips != 1) tb_error($sformatf("%s: %0d skip records, expected one", what, skips));
  $display("MEASURED skip %s: covered=%0d skip_records=%0d single_closes=%0d", what, last_window - from_window, skips,
           singles);
endtask

task automatic expect_cur_start(longint unsigned expected, string when);
  longint unsigned value;
  reg_read_wide(REG_CUR_START_LO, value);
  if (value != expected) tb_error($sformatf("CUR_START reads %0d %s, expected %0d", value, when, expected));
endtask

task automatic test_skip_gap();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] early_key;
  longint target;
  longint unsigned gap_watermark;
  int first;
  deadline = cycle + 300_000;
  cfg.origin = 1_000;
  cfg.window_len = 1_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  make_keys(200, keys);
  early_key = $urandom;
  wait_init();
  start_run(cfg);
  capture_clear();

  // Fill windows 0 and 1, close window 0
  $display("skip_gap: windows 0 and 1");
  push_events(script, 300, cfg.start_of(0), cfg.window_len, keys);
  push_events(script, 100, cfg.start_of(1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  script.push_lane(0, make_watermark(0, cfg.start_of(1) + cfg.lateness));
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);
  expect_cur_window(1, "after the first close");

  // Jump the watermark 1,000 windows ahead
  $display("skip_gap: watermark jumps 1000 windows");
  target = 1_001;
  gap_watermark = cfg.start_of(target) + cfg.lateness + 500;
  first = win_ends.size();
  script.push_lane(1, make_watermark(0, gap_watermark));
  run_traffic(script, 1_000);
  wait_window_end(target - 1, 30_000);
  wait_output_quiet(200, 10_000);
  if (win_ends[first].first != 1 || win_ends[first].skip || win_ends[first].count != 1 || win_ends[first].results == 0)
    tb_error("window 1 with data did not close alone before the skip");
  expect_skip(first + 1, 2, target, "quiet gap");
  expect_cur_window(target, "after the gap");
  expect_cur_start(cfg.start_of(target), "after the gap");
  expect_eff_wm(gap_watermark, "after the gap");

  // Count events after the skip
  push_events(script, 200, cfg.start_of(target), cfg.window_len, keys);
  push_events(script, 200, cfg.start_of(target + 1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  script.push_lane(2, make_watermark(0, cfg.start_of(target + 1) + cfg.lateness));
  run_traffic(script, 1_000);
  wait_window_end(target, 20_000);
  finish_run();
  expect_counter(CNT_SKIP_AHEADS, 1);
  expect_counter(CNT_EVENTS_LATE, 0);
  expect_counter(CNT_EVENTS_COUNTED, 800);

  // Start with the origin far behind the stream
  $display("skip_gap: origin far behind the stream");
  cfg = new();
  cfg.origin = 7;
  cfg.window_len = 997;
  cfg.lateness = 13;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  gap_watermark = 200_000_000 + 321;
  target = cfg.window_of(gap_watermark - cfg.lateness);
  start_run(cfg);
  capture_clear();
  script.push_lane(3, make_event(TYPE_CLICK, 1, early_key, gap_watermark - 50, 11));
  run_traffic(script, 1_000);
  script.push_lane(0, make_watermark(0, gap_watermark));
  run_traffic(script, 1_000);
  wait_window_end(target - 1, 30_000);
  wait_output_quiet(200, 10_000);
  expect_skip(0, 0, target, "origin behind");
  expect_cur_window(target, "after the skip from the origin");
  expect_cur_start(cfg.start_of(target), "after the skip from the origin");
  push_events(script, 200, cfg.start_of(target), cfg.window_len, keys);
  push_events(script, 200, cfg.start_of(target + 1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  script.push_lane(1, make_watermark(0, cfg.start_of(target + 1) + cfg.lateness));
  run_traffic(script, 1_000);
  wait_window_end(target, 20_000);
  finish_run();
  expect_counter(CNT_SKIP_AHEADS, 1);
  expect_counter(CNT_WINDOWS_CLOSED, 3);
  expect_counter(CNT_EVENTS_EARLY, 1);
  expect_counter(CNT_EVENTS_LATE, 0);
  expect_counter(CNT_EVENTS_COUNTED, 400);
  expect_outcome(early_key, STATUS_EARLY, "event sent before the first watermark");
  run_groupby();
endtask

task automatic test_skip_race();
  localparam int unsigned JUMP = 20;
  localparam int unsigned OFFSETS = 22;
  int unsigned offsets[OFFSETS] = '{0, 2, 5, 10, 15, 20, 25, 30, 35, 40, 45, 50, 55, 60, 65, 70, 75, 80, 100, 130,
                                    160, 200};
  gtw_config cfg = new();
  gtw_lane_traffic lanes = new();
  bit [31:0] race_key[OFFSETS];
  longint race_window[OFFSETS];
  longint window;
  longint unsigned send_cycle;
  longint unsigned wm_accept[OFFSETS];
  int index;
  int counted = 0;
  int late = 0;
  bit [31:0] status;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);
  capture_clear();
  source_probability = '{1.0, 1.0};
  window = 0;

  for (int unsigned step = 0; step < OFFSETS; step++) begin
    int unsigned offset = offsets[step];
    longint unsigned watermark;

    // Check an idle block
    wait_status(STATUS_IDLE, STATUS_IDLE, 20_000, "idle before the skip");
    expect_cur_window(window, "before the skip");
    read_status(status);
    if (status[7:4] != 0) tb_error($sformatf("tables not open before the skip (STATUS %h)", status));

    // Send the skip watermark and the racing event
    watermark = cfg.start_of(window + JUMP) + cfg.lateness + 50;
    race_key[step] = $urandom;
    race_window[step] = window;
    send_cycle = cycle + 4;
    lanes.push(0, make_watermark(0, watermark), send_cycle);
    lanes.push(2 + step % 2, make_event(TYPE_IMPRESSION, 6, race_key[step], cfg.start_of(window) + 500, step),
               send_cycle + offset);
    send_lanes(lanes);
    wm_accept[step] = model.wm_cycle[0];
    wait_window_end(window + JUMP - 1, 30_000);
    wait_output_quiet(100, 10_000);
    window += JUMP;
    expect_cur_window(window, $sformatf("after the skip with the event %0d cycles behind", offset));
  end
  source_probability = '{0.5, 0.5};
  finish_run();

  // Classify each race outcome
  for (int unsigned step = 0; step < OFFSETS; step++) begin
    string outcome;
    longint unsigned offset;
    index = find_model_event(race_key[step]);
    if (index < 0) begin
      tb_error($sformatf("race event %0d not accepted", step));
      continue;
    end
    offset = model.events[index].cycle - wm_accept[step];
    if (model.events[index].status == STATUS_LATE) begin
      outcome = "late";
      late++;
    end else if (model.events[index].status == STATUS_PENDING &&
                 model.tally[tally_key(race_window[step], race_key[step])].results == 1) begin
      outcome = "counted";
      counted++;
    end else begin
      outcome = "wrong";
      tb_error($sformatf("event %0d cycles after the skip watermark ended neither counted in window %0d nor late",
                         offset, race_window[step]));
    end
    $display("MEASURED skip_race offset=%0d outcome=%s", offset, outcome);
  end
  $display("MEASURED skip_race counted=%0d late=%0d skip_aheads=%0d", counted, late, last_counters[CNT_SKIP_AHEADS]);
  run_groupby();
endtask

task automatic test_spill_flush();
  localparam int unsigned FIRST_KEYS = 17_000;
  localparam int unsigned SECOND_KEYS = 18_000;
  localparam int unsigned PRELOAD = 9_000;
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] first_keys[$];
  bit [31:0] second_keys[$];
  bit [31:0] status;
  bit [RECORD_W-1:0] mixed[$];
  int unsigned first_sent = 0;
  int unsigned second_sent = 0;
  longint unsigned dropped;
  deadline = cycle + 600_000;
  cfg.origin = 0;
  cfg.window_len = 1_000_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  make_keys(FIRST_KEYS, first_keys);
  make_keys(SECOND_KEYS, second_keys);
  wait_init();
  start_run(cfg);
  capture_clear();

  // Fill window 0 and preload window 1. The keys of window 0 past 12,000 go in at a fifth of the
  // rate, so that its own spills never outrun the output.
  $display("spill_flush: %0d keys in window 0, %0d in window 1", FIRST_KEYS, PRELOAD);
  while (first_sent < 12_000 || second_sent < PRELOAD) begin
    if (second_sent >= PRELOAD || (first_sent < 12_000 && $urandom_range(12_000 + PRELOAD - 1) < 12_000)) begin
      mixed.push_back(make_event(TYPE_IMPRESSION, 0, first_keys[first_sent], cfg.start_of(0) + 1 + first_sent,
                                 $urandom_range(1000)));
      first_sent++;
    end else begin
      mixed.push_back(make_event(TYPE_CLICK, 0, second_keys[second_sent], cfg.start_of(1) + 1 + second_sent,
                                 $urandom_range(1000)));
      second_sent++;
    end
  end
  for (int unsigned index = 0; index + 1 < mixed.size(); index += 2)
    script.push_pair(index / 2 % 2, mixed[index], mixed[index + 1]);
  source_probability = '{1.0, 1.0};
  run_traffic(script, 100_000);
  for (int unsigned index = 12_000; index < FIRST_KEYS; index += 2)
    script.push_pair(index / 2 % 2,
                     make_event(TYPE_IMPRESSION, 0, first_keys[index], cfg.start_of(0) + 20_000 + index, 5),
                     make_event(TYPE_IMPRESSION, 0, first_keys[index + 1], cfg.start_of(0) + 20_000 + index, 6));
  source_probability = '{0.2, 0.2};
  run_traffic(script, 100_000);

  // Grow window 1 past 16K keys during the flush
  $display("spill_flush: window 0 closes, window 1 grows to %0d keys", SECOND_KEYS);
  script.push_lane(0, make_watermark(0, cfg.start_of(1)));
  run_traffic(script, 1_000);
  repeat (300) @(negedge clk);
  read_status(status);
  if (status[5:4] != 2) tb_error($sformatf("table 0 is not flushing after the close (STATUS %h)", status));
  for (int unsigned index = PRELOAD; index < SECOND_KEYS; index += 2)
    script.push_pair(index / 2 % 2,
                     make_event(TYPE_CLICK, 0, second_keys[index], cfg.start_of(1) + 50_000 + index, 3),
                     make_event(TYPE_IMPRESSION, 0, second_keys[index + 1], cfg.start_of(1) + 50_000 + index, 4));
  run_traffic(script, 200_000);
  source_probability = '{0.5, 0.5};
  wait_window_end(0, 100_000);
  reg_read_wide(REG_COUNTER + 12'(8 * CNT_DROPPED_SPILL), dropped);
  if (dropped != 0) tb_error($sformatf("DROPPED_SPILL reads %0d after the long flush", dropped));

  finish_run(300_000);
  $display("MEASURED spill_flush window1_spills=%0d during_window0_flush=%0d dropped_spill=%0d dropped_late=%0d",
           win_spills.exists(1) ? win_spills[1] : 0, win_spills_early.exists(1) ? win_spills_early[1] : 0,
           last_counters[CNT_DROPPED_SPILL], last_counters[CNT_DROPPED_LATE]);
  if (!win_spills_early.exists(1) || win_spills_early[1] == 0)
    tb_error("no spill of window 1 left while window 0 was flushing, so the case was not exercised");
  expect_counter(CNT_DROPPED_SPILL, 0);
  expect_counter(CNT_DROPPED_LATE, 0);
  run_groupby();
endtask
