// Randomized soak test

localparam longint unsigned SOAK_CYCLES = 160_000;
localparam longint unsigned SOAK_STEP_LIMIT = 200_000;
localparam int unsigned SOAK_RATES[4] = '{1, 2, 5, 13};

// Stream whose events also fall into past and future panes, behind beats that the test injects
class soak_traffic extends gtw_stream_traffic;
  gtw_script_traffic injected = new();
  bit running = 1;
  longint unsigned pane_len = 1_000;
  int unsigned future_ppm = 0;
  int unsigned past_ppm = 0;

  virtual function longint unsigned event_time(longint unsigned cycle);
    longint unsigned time_ms = super.event_time(cycle);
    if (roll_ppm(future_ppm)) begin
      time_ms += pane_len + $urandom_range(32'(2 * pane_len));
    end else if (roll_ppm(past_ppm)) begin
      longint unsigned back = $urandom_range(32'(2 * pane_len));
      time_ms = (time_ms > back) ? time_ms - back : 0;
    end
    return time_ms;
  endfunction

  virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                 output bit [KEEP_W-1:0] keep);
    if (injected.beat_data[port].size() != 0) return injected.next_beat(port, cycle, data, keep);
    return super.next_beat(port, cycle, data, keep);
  endfunction

  virtual function bit finished();
    return !running && injected.finished();
  endfunction
endclass

// Soak state shared by the foreground steps and the background processes
bit soak_active = 0;
int unsigned soak_workers = 0;
int unsigned soak_jumps = 0;
int unsigned soak_pauses = 0;
int unsigned soak_held_reports = 0;
int unsigned soak_drain_resumes = 0;
int unsigned soak_register_actions = 0;
int unsigned soak_refused_writes = 0;
longint unsigned soak_threshold_base = 1;

// Steps of the soak, kept in a class so that each is compiled once
class soak_steps;
  static soak_traffic stream;
  static hh_config cfg;
  static int unsigned sent_sources;

  // Expected weighted count over one window of the key of a Zipf rank
  static function automatic longint unsigned rank_count(int unsigned rank, real exponent, int unsigned keys,
                                                        real events_per_pane, int unsigned panes, real weighted);
    real total = 0.0;
    for (int unsigned index = 1; index <= keys; index++) total += 1.0 / $pow(real'(index), exponent);
    return longint'(events_per_pane * panes * weighted / $pow(real'(rank), exponent) / total) + 1;
  endfunction

  // Draw the configuration and the stream of one seed
  static function automatic void draw(output hh_config drawn, output soak_traffic traffic_out);
    hh_config config_new = new();
    soak_traffic source = new();
    longint unsigned rate = SOAK_RATES[$urandom_range(3)];
    longint unsigned pane_cycles = $urandom_range(9_000, 1_500);
    int unsigned key_count = $urandom_range(16_000, 300);
    real exponent = 0.7 + 0.8 * uniform_real();
    real weighted;
    bit [63:0] mask = '0;
    config_new.panes = $urandom_range(HH_PANES_MAX, 1);
    config_new.window_len = pane_cycles * rate;
    config_new.lateness = $urandom_range(32'(config_new.window_len / 3));
    config_new.origin = {1'b0, 15'(($urandom_range(3) == 0) ? $urandom_range(32'h7FFF, 32'h7F00) :
                                         $urandom_range(4095)), 32'($urandom)};
    config_new.weight_sel = $urandom_range(3, 1);
    config_new.tick_period = $urandom_range(128, 32);
    config_new.idle_timeout = ($urandom_range(1) == 0) ? 0 : $urandom_range(24, 4);
    config_new.top_k = $urandom_range(HH_TOPK_MAX, 1);

    // Enable a subset of the sources that send, and with a timeout also some that never send
    sent_sources = $urandom_range(12, 1);
    while (mask == '0) for (int unsigned index = 0; index < sent_sources; index++) mask[index] = $urandom_range(3) != 0;
    if (config_new.idle_timeout != 0) for (int unsigned index = 0; index < 3; index++) mask[$urandom_range(63, 12)] = 1;
    config_new.source_enable = mask;

    // Stream in time order with skewed sources
    make_hh_keys(key_count, NUM_BANKS, source.keys);
    source.make_zipf(exponent);
    source.events_left = 64'hFFFF_FFFF;
    source.rate = rate;
    source.pane_len = config_new.window_len;
    source.time_base = config_new.origin + $urandom_range(32'(config_new.window_len / 2));
    source.cycle_base = 0;
    source.jitter = $urandom_range(32'(config_new.lateness + config_new.window_len / 16));
    source.wm_lag = $urandom_range(32'(config_new.lateness / 2));
    source.click_ppm = $urandom_range(600_000, 50_000);
    source.event_sources = 64;

    // Keep the watermarks of each lane well below the slowest rate at which the lane is offered beats
    source.start_watermarks(sent_sources, $urandom_range(512, 24 * ((sent_sources + 3) / 4)), 0);
    for (int unsigned index = 0; index < sent_sources; index++)
      source.wm_skew[index] = $urandom_range(32'(config_new.window_len / 8));

    // Put T near the count of a Zipf rank from 1 to 64 over the window
    weighted = ((config_new.weight_sel & 1) ? 1.0 - real'(source.click_ppm) / 1e6 : 0.0) +
               ((config_new.weight_sel & 2) ? real'(source.click_ppm) / 1e6 : 0.0);
    soak_threshold_base = rank_count($urandom_range(64, 1), exponent, key_count, 2.0 * real'(pane_cycles),
                                     config_new.panes, weighted);
    config_new.threshold = soak_threshold_base;
    $display("soak: P %0d, pane %0d ms at %0d ms per cycle, lateness %0d, origin %0d, weight select %0d",
             config_new.panes, config_new.window_len, rate, config_new.lateness, config_new.origin,
             config_new.weight_sel);
    $display("soak: T %0d, K %0d, %0d keys with Zipf exponent %.2f, %0d sources send, enable %h, timeout %0d x %0d",
             config_new.threshold, config_new.top_k, key_count, exponent, sent_sources, config_new.source_enable,
             config_new.idle_timeout, config_new.tick_period);
    drawn = config_new;
    traffic_out = source;
  endfunction

  static function automatic int unsigned pick_sent_source();
    return $urandom_range(sent_sources - 1);
  endfunction

  // New mix of keys, faults, lateness, future events and port load
  static function automatic void remix();
    stream.keys.shuffle();
    stream.key_mode = ($urandom_range(3) == 0) ? KEYS_UNIFORM : KEYS_ZIPF;
    stream.future_ppm = ($urandom_range(1) == 0) ? 0 : $urandom_range(150, 5);
    stream.past_ppm = ($urandom_range(2) == 0) ? 0 : $urandom_range(20_000, 100);
    stream.absent_ppm = $urandom_range(50_000);
    stream.keep_fault_ppm = ($urandom_range(1) == 0) ? 0 : $urandom_range(2_000);
    stream.version_fault_ppm = ($urandom_range(1) == 0) ? 0 : $urandom_range(1_000);
    stream.type_fault_ppm = ($urandom_range(1) == 0) ? 0 : $urandom_range(1_000);
    stream.reserved_fault_ppm = ($urandom_range(1) == 0) ? 0 : $urandom_range(1_000);
    if ($urandom_range(2) == 0) stream.jitter = $urandom_range(32'(cfg.lateness + cfg.window_len / 16));
    if ($urandom_range(2) == 0) stream.wm_skew[pick_sent_source()] = $urandom_range(32'(cfg.window_len / 8));
    foreach (source_probability[port])
      source_probability[port] = ($urandom_range(4) == 0) ? 1.0 : 0.15 + 0.6 * uniform_real();
  endfunction

  // Stop the watermarks of one source for a while
  static function automatic void stall_source();
    int unsigned source = pick_sent_source();
    stream.wm_stop[source] = cycle;
    stream.wm_resume[source] = cycle + $urandom_range(8_000, 500);
    $display("soak: cycle %0d: source %0d stalls until cycle %0d", cycle, source, stream.wm_resume[source]);
  endfunction

  // Watermarks of sources that are unknown, disabled or behind their own last value
  static function automatic void push_odd_watermarks();
    int unsigned source = pick_sent_source();
    stream.injected.push_lane($urandom_range(3), make_watermark($urandom_range(200, NUM_SOURCES),
                                                               stream.stream_time(cycle)));
    stream.injected.push_lane(source % NUM_LANES, make_watermark(source, cfg.origin / 2));
  endfunction

  // Events of the pane two ahead of the current one, and one past the open panes
  static function automatic void push_future_events(int unsigned count);
    longint pane = model.cur;
    for (int unsigned index = 0; index < count; index++) begin
      bit [31:0] key = stream.keys[$urandom_range(7)];
      longint unsigned time_ms = cfg.start_of(pane + 2) + $urandom_range(32'(cfg.window_len - 1));
      stream.injected.push_lane($urandom_range(3), make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION),
                                                              $urandom_range(63), key, time_ms, $urandom));
    end
    stream.injected.push_lane($urandom_range(3), make_event(TYPE_IMPRESSION, 1, stream.keys[0],
                                                            cfg.start_of(pane + 6), 1));
  endfunction

  static task automatic run_for(longint unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Run traffic until events of the open panes have been accepted, so that a disable keeps data. With P of 1
  // the events must be in the next pane, because a close during the disable clears the slot of the current one.
  static task automatic fill_open_panes(output bit filled);
    int unsigned found = 0;
    int unsigned next = model.ingest.events.size();
    longint unsigned start = cycle;
    run_for($urandom_range(2_000, 500));
    while (found < 16 && cycle - start < 20_000) begin
      @(negedge clk);
      for (; next < model.ingest.events.size(); next++)
        if (model.ingest.events[next].window inside {[model.cur + (cfg.panes == 1) : model.cur + 1]}) found++;
    end
    filled = found >= 16;
    if (!filled) $display("soak: cycle %0d: no events of the open panes, step left out", cycle);
  endtask

  // Ordinary traffic with a new mix
  static task automatic step_traffic();
    longint unsigned cycles = $urandom_range(20_000, 4_000);
    remix();
    if ($urandom_range(2) == 0) stall_source();
    if ($urandom_range(2) == 0) push_odd_watermarks();
    $display("soak: cycle %0d: traffic for %0d cycles, %s keys, future %0d ppm, past %0d ppm, load %.2f/%.2f",
             cycle, cycles, (stream.key_mode == KEYS_ZIPF) ? "Zipf" : "uniform", stream.future_ppm, stream.past_ppm,
             source_probability[0], source_probability[1]);
    run_for(cycles);
  endtask

  // Hold the output once a report is handed over, and force-close the next pane meanwhile
  static task automatic step_hold_report();
    int unsigned seen = model.handovers.size();
    longint unsigned start = cycle;
    longint unsigned hold = $urandom_range(6_000, 300);
    while (model.handovers.size() == seen && cycle - start < SOAK_STEP_LIMIT) @(negedge clk);
    if (model.handovers.size() == seen) begin
      tb_error($sformatf("no hand-over within %0d cycles", SOAK_STEP_LIMIT));
      return;
    end
    sink_hold = 1;
    $display("soak: cycle %0d: report of pane %0d held for %0d cycles, events of pane %0d sent", cycle,
             model.handovers[$].pane, hold, model.cur + 2);
    repeat ($urandom_range(100)) @(negedge clk);
    push_future_events($urandom_range(8, 1));
    run_for(hold);
    sink_hold = 0;
    soak_held_reports++;
  endtask

  // Stop events, jump the watermarks over many panes so that the empty ones are skipped, and resume
  static task automatic step_jump();
    longint unsigned saved = stream.events_left;
    int unsigned future_saved = stream.future_ppm;
    longint from = model.cur;
    longint target;
    longint unsigned panes = cfg.panes + 8 + $urandom_range(12);
    longint unsigned start;
    int unsigned seen;
    bit skipped = 0;
    bit hold = $urandom_range(1);
    bit busy = $urandom_range(2) == 0;
    if (busy) hold = 0;
    else stream.events_left = 0;
    stream.future_ppm = 0;
    foreach (stream.wm_resume[source]) stream.wm_resume[source] = 0;
    run_for(400);
    from = model.cur;
    seen = model.handovers.size();
    target = from + longint'(panes) - 2;
    stream.time_base += panes * cfg.window_len;
    $display("soak: cycle %0d: watermarks jump %0d panes from pane %0d%s", cycle, panes, from,
             busy ? " with events going on" : hold ? ", output held after the skip" : "");
    start = cycle;
    while ((model.cur < target || (hold && !skipped)) && cycle - start < SOAK_STEP_LIMIT) begin
      @(negedge clk);
      for (int index = seen; index < model.handovers.size(); index++) if (!model.handovers[index].scan) skipped = 1;
    end
    if (model.cur < target)
      tb_error($sformatf("pane %0d is current %0d cycles after the watermarks jumped past pane %0d", model.cur,
                         SOAK_STEP_LIMIT, target));

    // Hold the skip record for longer than a pane, so that the watermarks complete the next close meanwhile
    if (hold && skipped) begin
      sink_hold = 1;
      run_for(2 * cfg.window_len / stream.rate + 500);
      sink_hold = 0;
    end
    run_for(200);
    for (int index = seen; index < model.handovers.size(); index++) if (!model.handovers[index].scan) skipped = 1;
    if (!skipped && !busy)
      tb_error($sformatf("no skip-ahead while the watermarks jumped %0d panes without events", panes));
    stream.events_left = saved;
    stream.future_ppm = future_saved;
    if (!busy) soak_jumps++;
  endtask

  // Check the state bits of a disabled engine that keeps its panes
  static task automatic expect_paused(string what);
    bit [31:0] status;
    read_status(status);
    if ((status & (STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE | STATUS_DATA)) !=
        (STATUS_INIT_DONE | STATUS_DATA))
      tb_error($sformatf("STATUS reads %h %s", status, what));
  endtask

  // Resume after a disable, with the ports ready again
  static task automatic resume();
    bit [1:0] response;
    reg_write(REG_CTRL, CTRL_ENABLE, response);
    expect_response(response, RESP_OKAY, "enable that resumes");
    model.note_resume();
  endtask

  // Disable for a while with beats waiting, try writes that must be refused, and resume
  static task automatic step_pause();
    bit [1:0] response;
    bit [31:0] value;
    longint unsigned cycles = $urandom_range(4_000, 100);
    bit filled;

    // Let events reach the open panes first, so that the engine is not idle and the enable resumes
    fill_open_panes(filled);
    if (!filled) return;
    $display("soak: cycle %0d: disabled for %0d cycles", cycle, cycles);
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
    expect_response(response, RESP_SLVERR, "drain with the enable set");

    // Keep ingest_on set, so that the model counts the disabled ports as stalled for the close rules
    reg_write_ok(REG_CTRL, 0);
    repeat (2) @(negedge clk);
    #(SAMPLE_DELAY);
    if (s_tready !== '0) tb_error("TREADY still high two cycles after the disable");
    run_for(cycles);
    expect_paused("while disabled with data");
    reg_write(REG_PANES, cfg.panes % HH_PANES_MAX + 1, response);
    expect_response(response, RESP_SLVERR, "PANES write while disabled and not idle");
    expect_read(REG_PANES, cfg.panes, "PANES after a refused write");
    resume();
    read_status(value);
    if ((value & STATUS_ENABLED) == 0) tb_error($sformatf("STATUS reads %h after the resume", value));
    soak_pauses++;
  endtask

  // Drain with the output held, enable during the first drain report, and move the stream past the panes
  // that the drain closed
  static task automatic step_drain_resume();
    bit [1:0] response;
    bit [31:0] value;
    longint unsigned start;
    longint pane;
    int unsigned seen;
    bit filled;
    fill_open_panes(filled);
    if (!filled) return;
    $display("soak: cycle %0d: drain from pane %0d, ended by an enable", cycle, model.cur);
    reg_write_ok(REG_CTRL, 0);
    repeat (SETTLE_CYCLES) @(negedge clk);
    expect_paused("before the drain");
    sink_hold = 1;
    seen = model.handovers.size();
    model.note_drain(cycle);
    reg_write(REG_CTRL, CTRL_DRAIN, response);
    expect_response(response, RESP_OKAY, "drain while disabled");
    start = cycle;
    while (model.handovers.size() == seen && cycle - start < SOAK_STEP_LIMIT) @(negedge clk);
    if (model.handovers.size() == seen) tb_error("the drain handed over no report");
    repeat ($urandom_range(200, 10)) @(negedge clk);
    resume();
    model.check_latency = 0;
    repeat ($urandom_range(300, 20)) @(negedge clk);
    sink_hold = 0;
    start = cycle;
    while (model.dones_matched < model.handovers.size() && cycle - start < SOAK_STEP_LIMIT) @(negedge clk);
    run_for(2_000);
    read_status(value);
    if ((value & (STATUS_ENABLED | STATUS_DRAIN_DONE)) != STATUS_ENABLED)
      tb_error($sformatf("STATUS reads %h after an enable ended the drain", value));

    // Events go on in the pane after the last one the drain closed
    read_cur_pane(pane);
    if (stream.stream_time(cycle) < cfg.start_of(pane)) stream.time_base += cfg.start_of(pane) -
                                                                             stream.stream_time(cycle);
    soak_drain_resumes++;
  endtask

  // Register traffic while the engine runs: T lowered and raised, K changed, refused writes and reads
  static task automatic registers();
    bit [1:0] response;
    bit [31:0] value;
    longint pane;
    longint unsigned wide;
    soak_workers++;
    while (soak_active) begin
      longint unsigned threshold = model.threshold_log.current();
      repeat ($urandom_range(4_000, 200)) @(negedge clk);
      if (!soak_active) break;
      soak_register_actions++;
      case ($urandom_range(13))
        0: begin
          threshold = threshold * $urandom_range(95, 30) / 100;
          reg_write_ok(REG_THRESHOLD, 32'((threshold == 0) ? 1 : threshold));
        end
        2, 3: begin
          threshold = threshold * $urandom_range(250, 105) / 100 + 1;
          if (threshold <= 4 * soak_threshold_base + 8) reg_write_ok(REG_THRESHOLD, 32'(threshold));
        end
        4, 5, 12: reg_write_ok(REG_TOP_K, $urandom_range(HH_TOPK_MAX, 1));
        6: begin
          reg_write_strobe(REG_THRESHOLD, 32'(threshold) | $urandom_range(255), 4'b0001, response);
          expect_response(response, RESP_OKAY, "THRESHOLD write of its low byte");
        end
        7: begin
          reg_write(REG_THRESHOLD, 0, response);
          reg_write(REG_TOP_K, ($urandom_range(1) == 0) ? 0 : $urandom_range(255, HH_TOPK_MAX + 1), response);
          soak_refused_writes += 2;
        end
        8: begin
          reg_write(REG_WEIGHT_SEL, 3 - cfg.weight_sel % 3, response);
          expect_response(response, RESP_SLVERR, "WEIGHT_SEL write during a run");
          reg_write(REG_PANE_LEN_LO, 32'(cfg.window_len + 1), response);
          expect_response(response, RESP_SLVERR, "PANE_LEN_LO write during a run");
          expect_read(REG_WEIGHT_SEL, cfg.weight_sel, "WEIGHT_SEL after a refused write");
          soak_refused_writes += 2;
        end
        9: begin
          read_status(value);
          if ((value & STATUS_INIT_DONE) == 0 || value[10:8] != 0 ||
              ((value & STATUS_IDLE) != 0 && (value & (STATUS_DATA | STATUS_REPORTING)) != 0))
            tb_error($sformatf("STATUS reads %h during a run", value));
        end
        1, 10: read_cur_pane(pane);
        default: begin
          reg_read_wide(REG_EFF_WM_LO, wide);
          model.ingest.note_eff_wm(cycle, wide);
        end
      endcase
    end
    soak_workers--;
  endtask

  // Move the stream on when closes have left it behind the current pane, because a force-close and a
  // drain advance the panes without the watermarks, and every later event would be late
  static task automatic follow();
    soak_workers++;
    while (soak_active) begin
      longint unsigned floor_time = cfg.start_of(model.cur) + cfg.lateness + stream.jitter + stream.wm_lag;
      repeat (256) @(negedge clk);
      if (stream.events_left != 0 && stream.stream_time(cycle) < floor_time)
        stream.time_base += floor_time - stream.stream_time(cycle);
    end
    soak_workers--;
  endtask

  // Output back-pressure in random bursts
  static task automatic sink();
    soak_workers++;
    while (soak_active) begin
      sink_probability = 1.0;
      sink_stall_ppm = 0;
      case ($urandom_range(4))
        1: sink_probability = 0.3 + 0.6 * uniform_real();
        2: sink_probability = 0.05 + 0.15 * uniform_real();
        3: begin
          sink_stall_ppm = $urandom_range(3_000, 100);
          sink_stall_cycles = $urandom_range(2_500, 20);
        end
        default: ;
      endcase
      repeat ($urandom_range(10_000, 500)) @(negedge clk);
    end
    sink_probability = 1.0;
    sink_stall_ppm = 0;
    soak_workers--;
  endtask

  static task automatic check_end(longint unsigned jumps);
    bit [31:0] status;
    bit [1:0] response;
    int unsigned peak_max;
    read_status(status);
    if ((status & (STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE | STATUS_DRAIN_DONE | STATUS_DATA |
                   STATUS_REPORTING)) != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE) || status[7:4] != 0)
      tb_error($sformatf("STATUS reads %h after the drain", status));
    expect_cur_pane(model.cur, "after the drain");
    if (last_counters[HH_CNT_SKIP_AHEADS] < jumps)
      tb_error($sformatf("SKIP_AHEADS reads %0d after %0d jumps without events", last_counters[HH_CNT_SKIP_AHEADS],
                         jumps));
    rate_steps::check_queue_peak("random_soak", peak_max);

    // An enable with P outside 1 to 6 is refused and leaves the engine idle
    reg_write_ok(REG_PANES, 0);
    reg_write(REG_CTRL, CTRL_ENABLE, response);
    expect_response(response, RESP_SLVERR, "enable with P of 0");
    read_status(status);
    if (status[10:8] != REFUSE_PANES || (status & STATUS_ENABLED) != 0)
      tb_error($sformatf("STATUS reads %h after an enable with P of 0", status));
    reg_write_ok(REG_PANES, cfg.panes);
  endtask
endclass

// One run of random traffic with the special steps in random order
task automatic soak_run(longint unsigned cycles, string steps[$]);
  longint unsigned start;
  int unsigned index = 0;
  int unsigned jumps = soak_jumps;
  soak_steps::draw(soak_steps::cfg, soak_steps::stream);
  start_run(soak_steps::cfg);
  model.check_latency = soak_steps::cfg.idle_timeout == 0;
  model.check_drain_count = 1;
  fairness_on = 1;
  head_checked = 1;
  soak_steps::stream.cycle_base = cycle;
  foreach (soak_steps::stream.wm_next[source]) soak_steps::stream.wm_next[source] = cycle;
  soak_steps::remix();
  traffic = soak_steps::stream;
  source_run = 1;
  soak_active = 1;
  fork
    soak_steps::registers();
    soak_steps::sink();
    soak_steps::follow();
  join_none

  // Take the special steps between stretches of ordinary traffic
  steps.shuffle();
  start = cycle;
  soak_steps::step_traffic();
  while (steps.size() != 0 || cycle - start < cycles) begin
    string step = "traffic";
    if (steps.size() != 0 && ($urandom_range(1) == 0 || cycle - start >= cycles)) step = steps.pop_front();
    case (step)
      "hold_report": soak_steps::step_hold_report();
      "jump": soak_steps::step_jump();
      "pause": soak_steps::step_pause();
      "drain_resume": soak_steps::step_drain_resume();
      default: soak_steps::step_traffic();
    endcase
    index++;
  end

  // Stop the sources and the background, then drain and check the run
  $display("soak: cycle %0d: %0d steps done, stopping", cycle, index);
  soak_active = 0;
  soak_steps::stream.running = 0;
  while (!soak_steps::stream.finished() || source_pending[0] || source_pending[1] || soak_workers != 0)
    @(negedge clk);
  source_run = 0;
  sink_hold = 0;
  repeat (2) @(negedge clk);
  finish_run(SOAK_STEP_LIMIT);
  fairness_on = 0;
  soak_steps::check_end(soak_jumps - jumps);
  $display("MEASURED random_soak run=%0d cycles=%0d events=%0d late=%0d early=%0d %s", model.run_index,
           cycle - start, last_counters[HH_CNT_EVENTS_IN], last_counters[HH_CNT_EVENTS_LATE],
           last_counters[HH_CNT_EVENTS_EARLY], $sformatf("force_closes=%0d skips=%0d refusals=%0d",
                                                         last_counters[HH_CNT_FORCE_CLOSES],
                                                         last_counters[HH_CNT_SKIP_AHEADS],
                                                         last_counters[HH_CNT_REFUSALS]));
  $display("MEASURED random_soak run=%0d rejects=%0d/%0d/%0d/%0d wm_ignored=%0d wm_regressed=%0d", model.run_index,
           last_counters[HH_CNT_REJECT_VERSION], last_counters[HH_CNT_REJECT_TYPE],
           last_counters[HH_CNT_REJECT_RESERVED], last_counters[HH_CNT_REJECT_KEEP], last_counters[HH_CNT_WM_IGNORED],
           last_counters[HH_CNT_WM_REGRESSED]);
  print_measured($sformatf("random_soak_run%0d", model.run_index));
endtask

// A long run with every special step, then a short run from idle with a new configuration
task automatic test_random_soak();
  deadline = cycle + 4 * SOAK_CYCLES;
  wait_init();
  soak_run(SOAK_CYCLES * 3 / 4, '{"hold_report", "hold_report", "jump", "pause", "pause", "drain_resume"});

  // Lower T on the idle engine, which marks no report of the next run
  reg_write_ok(REG_THRESHOLD, 32'((model.threshold_log.current() + 1) / 2));
  soak_run(SOAK_CYCLES / 4, '{"hold_report", ($urandom_range(1) == 0) ? "jump" : "pause"});
  $display("soak: %0d jumps without events, %0d pauses, %0d held reports, %0d drains ended by an enable", soak_jumps,
           soak_pauses, soak_held_reports, soak_drain_resumes);
  $display("soak: %0d register actions, %0d writes refused as expected", soak_register_actions, soak_refused_writes);
  $display("MEASURED random_soak fairness_spread=%0d head_wait=%0d/%0d", fair_spread_max, head_wait_max,
           head_total_max);
  run_groupby();
endtask
