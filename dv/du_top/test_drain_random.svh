// Randomized drain test

localparam int unsigned DRAIN_RANDOM_ROUNDS = 100;
localparam longint unsigned DRAIN_RANDOM_SEND_LIMIT = 60_000;
localparam longint unsigned DRAIN_RANDOM_DONE_LIMIT = 200_000;
localparam longint unsigned DRAIN_RANDOM_BACKPRESSURE_GAP = 8;
localparam longint unsigned DRAIN_RANDOM_CALM = 400;

class drain_random_steps;
  static du_config cfg;
  static int unsigned campaigns[$];
  static bit [63:0] users[$];
  static int unsigned sources;
  static longint unsigned time_max;
  static int unsigned scenarios[string];
  static int unsigned drains_in_flush;
  static int unsigned drains_with_force;
  static int unsigned pending_watermark;
  static int unsigned drains_in_skip;
  static int unsigned drains_with_held_beats;
  static int unsigned drains_held_output;
  static int unsigned drain_closes_total;

  static function automatic void note_time(longint unsigned time_ms);
    if (time_ms > time_max) time_max = time_ms;
  endfunction

  // Draw the configuration of a run, with every time above origin_floor
  static function automatic du_config draw_config(longint unsigned origin_floor);
    du_config drawn = new();
    drawn.window_len = $urandom_range(3_000, 100);
    drawn.lateness = $urandom_range(32'(drawn.window_len / 3));
    drawn.origin = origin_floor + 8 * drawn.window_len + $urandom_range(50_000);
    drawn.idle_timeout = 0;
    sources = $urandom_range(4, 1);
    drawn.source_enable = (64'd1 << sources) - 1;
    drawn.type_sel = 3;
    drawn.export_on = $urandom_range(4) == 0;
    return drawn;
  endfunction

  // Window offset from the current window: late, current, next, two ahead (force-close) and early
  static function automatic int pick_offset(int lowest, int highest);
    int offset;
    do begin
      int unsigned roll = $urandom_range(99);
      if (roll < 5) offset = -1;
      else if (roll < 45) offset = 0;
      else if (roll < 80) offset = 1;
      else if (roll < 92) offset = 2;
      else offset = 3;
    end while (offset < lowest || offset > highest);
    return offset;
  endfunction

  // A user of the round's pool, or now and then a new one
  static function automatic bit [63:0] pick_user();
    if (users.size() == 0 || $urandom_range(3) == 0) begin
      users.push_back({$urandom, $urandom});
      return users[$];
    end
    return users[$urandom_range(users.size() - 1)];
  endfunction

  // Events two or more windows ahead go last, alone in their beats and in the order of their windows. A record
  // queued behind one that waits for a later release is passed by the close of its own window and dropped as late.
  static function automatic void push_round_events(gtw_script_traffic script, int unsigned count, int lowest,
                                                   int highest);
    bit [RECORD_W-1:0] records[$];
    bit [RECORD_W-1:0] ahead[$];
    bit [RECORD_W-1:0] early[$];
    for (int unsigned index = 0; index < count; index++) begin
      int offset = pick_offset(lowest, highest);
      longint unsigned time_ms = cfg.start_of(model.cur + offset) + $urandom_range(32'(cfg.window_len - 1));
      bit [RECORD_W-1:0] record = make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                                                16'(campaigns[$urandom_range(campaigns.size() - 1)]), pick_user(),
                                                time_ms);
      note_time(time_ms);
      if (offset == 2) ahead.push_back(record);
      else if (offset > 2) early.push_back(record);
      else records.push_back(record);
    end
    while (records.size() >= 2) begin
      bit [RECORD_W-1:0] first = records.pop_front();
      script.push_pair($urandom_range(1), first, records.pop_front());
    end
    if (records.size() == 1) script.push_lane($urandom_range(3), records.pop_front());
    foreach (ahead[index]) script.push_lane($urandom_range(3), ahead[index]);
    foreach (early[index]) script.push_lane($urandom_range(3), early[index]);
  endfunction

  // Watermarks that let the current window move ahead windows on, from all sources or from one
  static function automatic void push_round_watermarks(gtw_script_traffic script, int unsigned ahead,
                                                       bit all_sources);
    longint unsigned watermark = cfg.start_of(model.cur + ahead) + cfg.lateness +
                                 $urandom_range(32'(cfg.window_len - 1));
    note_time(watermark);
    if (all_sources) begin
      push_watermarks(script, 0, sources - 1, watermark);
    end else begin
      int unsigned source = $urandom_range(sources - 1);
      script.push_lane(source % NUM_LANES, make_du_watermark(source, watermark));
    end
  endfunction

  static function automatic int unsigned pick_ahead();
    int unsigned roll = $urandom_range(99);
    if (roll < 10) return 0;
    if (roll < 80) return 1;
    if (roll < 92) return 2;
    return $urandom_range(5, 3);
  endfunction

  // Wait until no flush has run for a while. The model takes an event as surely counted unless its port
  // stalled, so events are sent only while no close can pass them as they wait in a lane.
  static task automatic wait_quiet();
    longint unsigned start = cycle;
    longint unsigned calm = cycle;
    int unsigned seen = model.handovers.size();
    longint last_cur = model.cur;
    forever begin
      @(negedge clk);
      if (model.handovers.size() != model.dones_matched || model.handovers.size() != seen || model.cur != last_cur)
      begin
        calm = cycle;
        seen = model.handovers.size();
        last_cur = model.cur;
      end
      if (cycle - calm >= DRAIN_RANDOM_CALM) return;
      if (cycle - start > DRAIN_RANDOM_DONE_LIMIT) begin
        tb_error($sformatf("flushes still running %0d cycles on", DRAIN_RANDOM_DONE_LIMIT));
        return;
      end
    end
  endtask

  // Random traffic of a run before the drain
  static task automatic run_steps(int unsigned steps);
    for (int unsigned step = 0; step < steps; step++) begin
      gtw_script_traffic script = new();
      case ($urandom_range(9))
        0, 1, 2, 3: begin
          wait_quiet();
          push_round_events(script, $urandom_range(40, 1), -1, 3);
          run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
        end
        4, 5, 6: begin
          push_round_watermarks(script, pick_ahead(), $urandom_range(4) != 0);
          run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
        end
        7: begin
          wait_quiet();
          push_round_events(script, $urandom_range(20, 1), 0, 2);
          push_round_watermarks(script, pick_ahead(), 1);
          run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
        end
        default: repeat ($urandom_range(3_000)) @(negedge clk);
      endcase
    end
  endtask

  // Disable with ENABLE cleared and the sources stopped, where a beat already offered stays held at its port
  static task automatic disable_ports();
    reg_write_ok(REG_CTRL, 0);
    ingest_on = 0;
    source_run = 0;
    repeat (2) @(negedge clk);
    #(SAMPLE_DELAY);
    if (s_tready !== '0) tb_error("TREADY still high two cycles after the disable");
    @(negedge clk);
  endtask

  // Lowest and highest window the drain may leave current: the drain closes the current window while it or
  // the next one holds data, and the watermark closes windows up to the one holding its value less the lateness
  static function automatic void drain_bounds(longint requested, output longint lowest, output longint highest);
    longint watermark_window = 0;
    longint sure_last = -1000;
    longint maybe_last = -1000;
    if (model.ingest.eff_hi >= cfg.origin + cfg.lateness)
      watermark_window = cfg.window_of(model.ingest.eff_hi - cfg.lateness);
    foreach (model.counted_low[window]) if (model.counted_low[window] != 0 && window > sure_last) sure_last = window;
    foreach (model.counted_high[window])
      if (model.counted_high[window] != 0 && window > maybe_last) maybe_last = window;
    lowest = requested;
    if (watermark_window > lowest) lowest = watermark_window;
    highest = lowest;
    if (sure_last + 1 > lowest) lowest = sure_last + 1;
    if (maybe_last + 1 > highest) highest = maybe_last + 1;
  endfunction

  // Poll STATUS until DRAIN_DONE, checking every read with it, and note the records and window at that point
  static task automatic wait_drain_done(string what, output longint unsigned records_at_done,
                                        output longint window_at_done);
    longint unsigned start = cycle;
    bit [31:0] value;
    records_at_done = output_records;
    window_at_done = model.cur;
    forever begin
      read_status(value);
      if ((value & STATUS_ENABLED) != 0) tb_error($sformatf("%s: STATUS reads %h during the drain", what, value));
      if ((value & STATUS_DRAIN_DONE) != 0) begin
        records_at_done = output_records;
        window_at_done = model.cur;
        if (value != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
          tb_error($sformatf("%s: STATUS reads %h with DRAIN_DONE, expected %h", what, value,
                             STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE));
        return;
      end
      if (cycle - start > DRAIN_RANDOM_DONE_LIMIT) begin
        tb_error($sformatf("%s: no DRAIN_DONE within %0d cycles (STATUS %h)", what, DRAIN_RANDOM_DONE_LIMIT, value));
        return;
      end
      repeat ($urandom_range(24, 1)) @(negedge clk);
    end
  endtask

  // Take the back-pressure counts of an enable with beats held at the ports, which the counter clear and the
  // monitor clear split a few cycles apart
  static task automatic take_held_backpressure(string what);
    longint unsigned value;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      reg_read_wide(REG_COUNTER + 12'(8 * (DU_CNT_BACKPRESSURE_PORT0 + port)), value);
      if (value > backpressure_cycles[port] + DRAIN_RANDOM_BACKPRESSURE_GAP || value + DRAIN_RANDOM_BACKPRESSURE_GAP <
          backpressure_cycles[port])
        tb_error($sformatf("%s: BACKPRESSURE_PORT%0d reads %0d after the enable, the monitor saw %0d", what, port,
                           value, backpressure_cycles[port]));
      backpressure_cycles[port] = value;
    end
  endtask

  // The checks of check_run, with the back-pressure counters judged against the monitor before and after the
  // counter reads, because beats held at the disabled ports go on counting meanwhile
  static task automatic check_drained_run(string what);
    du_counters_t counter;
    longint unsigned monitor_start[NUM_PORTS];
    wait_status(STATUS_DRAIN_DONE | STATUS_IDLE | STATUS_DATA | STATUS_FLUSHING, STATUS_DRAIN_DONE | STATUS_IDLE,
                DRAIN_RANDOM_DONE_LIMIT, "drain");
    wait_output_quiet(SETTLE_CYCLES, DRAIN_RANDOM_DONE_LIMIT);
    monitor_start = backpressure_cycles;
    read_counters(counter);
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      if (counter[DU_CNT_BACKPRESSURE_PORT0 + port] < monitor_start[port] ||
          counter[DU_CNT_BACKPRESSURE_PORT0 + port] > backpressure_cycles[port])
        tb_error($sformatf("%s: BACKPRESSURE_PORT%0d reads %0d, the monitor saw %0d to %0d during the read", what,
                           port, counter[DU_CNT_BACKPRESSURE_PORT0 + port], monitor_start[port],
                           backpressure_cycles[port]));
    if (probe_has_data !== '0) tb_error($sformatf("%s: banks show data %b on an idle counter", what, probe_has_data));
    model.final_check(counter);
    last_counters = counter;
    $display("run %0d checked at cycle %0d: %0d events in, %0d counted, %0d late, %0d early, %0d window-ends",
             model.run_index, cycle, counter[DU_CNT_EVENTS_IN], counter[DU_CNT_EVENTS_COUNTED],
             counter[DU_CNT_EVENTS_LATE], counter[DU_CNT_EVENTS_EARLY], counter[DU_CNT_WINDOW_END_RECORDS]);
  endtask

  // Disable and drain at a random point, then check the drain against the specification
  static task automatic drain_at_random(int unsigned round, output bit held_beats);
    string scenario;
    string what;
    gtw_script_traffic script = new();
    longint requested;
    longint lowest;
    longint highest;
    longint window_at_done;
    longint unsigned records_at_done;
    longint unsigned release_delay = 0;
    int unsigned ends_before;
    bit hold = 0;
    bit in_skip = 0;
    bit in_flush = 0;
    case ($urandom_range(10))
      0, 1: scenario = "quiet";
      2, 3: scenario = "flush";
      4, 5: scenario = "force";
      6, 7: scenario = "beats";
      8: scenario = ($urandom_range(1) == 0) ? "empty" : "skip";
      9: scenario = "watermark";
      default: scenario = "flush_held";
    endcase
    what = $sformatf("round %0d (%s)", round, scenario);
    scenarios[scenario]++;

    case (scenario)
      "quiet": begin
        repeat (SETTLE_CYCLES + $urandom_range(500)) @(negedge clk);
        disable_ports();
        repeat ($urandom_range(SETTLE_CYCLES)) @(negedge clk);
      end
      "empty", "skip", "watermark": begin
        longint target = model.cur + 2 + $urandom_range(3);
        longint unsigned start;
        push_round_watermarks(script, int'(target - model.cur), 1);
        run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
        start = cycle;
        while (model.cur < target && cycle - start < DRAIN_RANDOM_DONE_LIMIT) @(negedge clk);
        if (model.cur < target) tb_error($sformatf("%s: window %0d is current, the watermark allows %0d", what,
                                                   model.cur, target));
        wait_quiet();

        // Skip the empty windows with the skip record held at the output, and perhaps send events after it
        if (scenario == "skip") begin
          longint from = model.cur;
          gtw_script_traffic after = new();
          sink_hold = 1;
          hold = 1;
          release_delay = $urandom_range(2_000);
          push_round_watermarks(script, $urandom_range(5, 2), 1);
          run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
          start = cycle;
          while (model.cur == from && cycle - start < 2_000) @(negedge clk);
          if (model.cur - from < 2)
            $display("drain_random: %s: window %0d closed on its own before the skip", what, from);
          // Send current-window events ahead of next-window ones. The next window's table is still held by the
          // stalled flush, so a next-window event waits in its lane and the pending close passes whatever is behind it.
          if ($urandom_range(1)) begin
            push_round_events(after, $urandom_range(8, 1), 0, 0);
            push_round_events(after, $urandom_range(8), 1, 1);
            traffic = after;
            source_run = 1;
          end
          repeat ($urandom_range(300)) @(negedge clk);
          in_skip = model.handovers.size() > model.dones_matched;
        end

        // Disable just after a watermark that closes the empty current window has been accepted
        if (scenario == "watermark") begin
          longint unsigned accepted = model.ingest.wm_accepted + sources;
          longint unsigned start_wait = cycle;
          longint unsigned delay = $urandom_range(160);
          push_round_watermarks(script, 1, 1);
          traffic = script;
          source_run = 1;
          while (model.ingest.wm_accepted < accepted && cycle - start_wait < 1_000) @(negedge clk);
          repeat (delay) @(negedge clk);
          $display("drain_random: %s: last watermark accepted, disable %0d cycles later at cycle %0d", what, delay,
                   cycle);
        end
        disable_ports();
      end
      "beats": begin
        wait_quiet();
        source_probability = '{1.0, 1.0};
        push_round_events(script, $urandom_range(120, 8), 0, 2);
        if ($urandom_range(1)) push_round_watermarks(script, $urandom_range(1), 1);
        traffic = script;
        source_run = 1;
        repeat ($urandom_range(20)) @(negedge clk);
        disable_ports();
      end
      default: begin
        // Close the current window and take the drain inside its flush, perhaps with a close behind it
        longint closing;
        int unsigned seen;
        longint unsigned start;
        wait_quiet();
        closing = model.cur;
        seen = model.handovers.size();
        push_round_watermarks(script, 1, 1);
        run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
        start = cycle;
        while (model.handovers.size() == seen && cycle - start < DRAIN_RANDOM_SEND_LIMIT) @(negedge clk);
        if (model.handovers.size() == seen)
          tb_error($sformatf("%s: no hand-over after the watermark that closes window %0d", what, closing));
        if (scenario == "flush_held" || $urandom_range(3) == 0) begin
          repeat ($urandom_range(2_000)) @(negedge clk);
          sink_hold = 1;
          hold = 1;
          release_delay = $urandom_range(3_000);
        end
        if (scenario == "force") begin
          gtw_script_traffic ahead = new();
          push_round_events(ahead, $urandom_range(24, 1), 2, 2);
          traffic = ahead;
          source_run = 1;
        end else if ($urandom_range(1)) begin
          gtw_script_traffic closing_next = new();
          push_round_watermarks(closing_next, 1, 1);
          traffic = closing_next;
          source_run = 1;
          pending_watermark++;
        end
        repeat ($urandom_range(9_000)) @(negedge clk);
        in_flush = model.handovers.size() > model.dones_matched;
        disable_ports();
      end
    endcase

    held_beats = source_pending[0] || source_pending[1];
    if (in_flush) drains_in_flush++;
    if (scenario == "force") drains_with_force++;
    if (held_beats) drains_with_held_beats++;
    if (hold) drains_held_output++;
    if (in_skip) drains_in_skip++;
    requested = model.cur;
    ends_before = model.ends.size();
    $display("drain_random: %s: drain from window %0d at cycle %0d, %s, beats %sheld at the ports", what, requested,
             cycle, in_flush ? "inside a flush" : "no flush running", held_beats ? "" : "not ");
    drain_run();
    if (hold) begin
      bit [31:0] value;
      repeat (release_delay) @(negedge clk);
      read_status(value);
      if ((value & STATUS_DRAIN_DONE) != 0 && model.handovers.size() > model.dones_matched)
        tb_error($sformatf("%s: STATUS reads %h while the flush of window %0d is held at the output", what, value,
                           model.handovers[model.dones_matched].window));
      sink_hold = 0;
    end

    // DRAIN_DONE, then nothing more out and the window where the specification leaves it
    wait_drain_done(what, records_at_done, window_at_done);
    check_drained_run(what);
    drain_bounds(requested, lowest, highest);
    drain_closes_total += model.ends.size() - ends_before;
    $display("drain_random: %s: DRAIN_DONE with window %0d current, %0d window-ends after the request, %s", what,
             model.cur, model.ends.size() - ends_before, $sformatf("bounds %0d to %0d", lowest, highest));
    if (output_records != records_at_done)
      tb_error($sformatf("%s: %0d records left the port after STATUS read DRAIN_DONE", what,
                         output_records - records_at_done));
    if (model.cur != window_at_done)
      tb_error($sformatf("%s: window %0d was current when DRAIN_DONE was read, %0d later", what, window_at_done,
                         model.cur));
    if (model.cur < lowest || model.cur > highest)
      tb_error($sformatf("%s: the drain from window %0d left window %0d current, the specification allows %0d to %0d",
                         what, requested, model.cur, lowest, highest));
    drain_steps::expect_drained(model.cur, cfg, what);
  endtask

  // One short window from idle, with any beats held at the ports taken first as late events
  static task automatic short_run(int unsigned round, bit held_beats);
    string what = $sformatf("round %0d short run", round);
    gtw_script_traffic script = new();
    int unsigned chosen[$];
    int unsigned events;
    int index;
    cfg = draw_config(time_max + 1);
    note_time(cfg.start_of(2) + cfg.lateness);
    repeat ($urandom_range(3, 1)) chosen.push_back($urandom_range(DU_CAMPAIGNS - 1));
    chosen = chosen.unique();
    $display("drain_random: %s: window %0d ms, origin %0d, %0d sources, export %0d%s", what, cfg.window_len,
             cfg.origin, sources, cfg.export_on, held_beats ? ", beats held at the enable" : "");
    source_probability = '{0.5, 0.5};
    sink_probability = 1.0;
    start_run(cfg);
    if (held_beats) take_held_backpressure(what);
    events = review_steps::push_window(script, cfg, 0, chosen, $urandom_range(300, 1));
    run_traffic(script, DRAIN_RANDOM_SEND_LIMIT);
    close_window(cfg, 0, 0, sources - 1, DRAIN_RANDOM_SEND_LIMIT);
    stop_run();
    drain_run();
    check_drained_run(what);
    index = review_steps::find_end(0);
    if (model.ends.size() != 1)
      tb_error($sformatf("%s: %0d window-end records, expected 1", what, model.ends.size()));
    review_steps::expect_end(what, index, 0, 0, 1, chosen.size(), events);
    expect_exact(what, chosen.size());
    drain_steps::expect_drained(1, cfg, what);
    expect_counter(DU_CNT_WINDOWS_CLOSED, 1);
    expect_counter(DU_CNT_FORCE_CLOSES, 0);
  endtask

  static task automatic run_round(int unsigned index);
    bit held_beats;
    int errors_before = error_count;
    cfg = draw_config(time_max + 1);
    campaigns.delete();
    users.delete();
    repeat ($urandom_range(8, 2)) campaigns.push_back($urandom_range(DU_CAMPAIGNS - 1));
    source_probability = '{0.2 + 0.8 * uniform_real(), 0.2 + 0.8 * uniform_real()};
    sink_probability = ($urandom_range(2) == 0) ? 1.0 : 0.3 + 0.7 * uniform_real();
    $display("drain_random: round %0d: window %0d ms, lateness %0d, origin %0d, %0d sources, export %0d, %s", index,
             cfg.window_len, cfg.lateness, cfg.origin, sources, cfg.export_on,
             $sformatf("%0d campaigns, output ready %.2f", campaigns.size(), sink_probability));
    start_run(cfg);
    run_steps($urandom_range(9, 2));
    drain_at_random(index, held_beats);
    short_run(index, held_beats);
    if (error_count != errors_before) $display("drain_random: round %0d failed", index);
  endtask
endclass

task automatic test_drain_random();
  int unsigned rounds = DRAIN_RANDOM_ROUNDS;
  string names[$] = '{"watermark", "skip", "quiet", "flush", "flush_held", "force", "beats", "empty"};
  void'($value$plusargs("ROUNDS=%d", rounds));
  deadline = cycle + longint'(rounds) * 1_000_000;
  drain_random_steps::time_max = 1_000_000;
  foreach (names[index]) drain_random_steps::scenarios[names[index]] = 0;
  wait_init();
  status_poll_on = 1;
  for (int unsigned index = 0; index < rounds; index++) drain_random_steps::run_round(index);
  status_poll_on = 0;
  $display("MEASURED drain_random skip=%0d in_skip=%0d watermark=%0d", drain_random_steps::scenarios["skip"],
           drain_random_steps::drains_in_skip, drain_random_steps::scenarios["watermark"]);
  $display("MEASURED drain_random rounds=%0d quiet=%0d flush=%0d flush_held=%0d force=%0d beats=%0d empty=%0d",
           rounds, drain_random_steps::scenarios["quiet"], drain_random_steps::scenarios["flush"],
           drain_random_steps::scenarios["flush_held"], drain_random_steps::scenarios["force"],
           drain_random_steps::scenarios["beats"], drain_random_steps::scenarios["empty"]);
  $display("MEASURED drain_random in_flush=%0d with_force=%0d pending_watermark=%0d held_beats=%0d held_output=%0d %s",
           drain_random_steps::drains_in_flush, drain_random_steps::drains_with_force,
           drain_random_steps::pending_watermark, drain_random_steps::drains_with_held_beats,
           drain_random_steps::drains_held_output,
           $sformatf("drain_window_ends=%0d", drain_random_steps::drain_closes_total));
  run_groupby();
endtask
