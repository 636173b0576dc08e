// Randomized drain test

localparam int unsigned DRAIN_RANDOM_ROUNDS = 120;
localparam longint unsigned DRAIN_RANDOM_SEND_LIMIT = 60_000;
localparam longint unsigned DRAIN_RANDOM_DONE_LIMIT = 200_000;
localparam longint unsigned DRAIN_RANDOM_BACKPRESSURE_GAP = 8;

class drain_random_steps;
  static hh_config cfg;
  static bit [31:0] keys[$];
  static int unsigned sources;
  static longint unsigned time_max;
  static int unsigned scenarios[string];
  static int unsigned drains_in_report;
  static int unsigned drains_with_force;
  static int unsigned pending_watermark;
  static int unsigned drains_in_skip;
  static int unsigned drains_with_held_beats;
  static int unsigned drains_held_output;
  static int unsigned drain_reports_total;
  static int unsigned records_after_done_max;

  static function automatic void note_time(longint unsigned time_ms);
    if (time_ms > time_max) time_max = time_ms;
  endfunction

  // Draw the configuration of a run, with every time above origin_floor
  static function automatic hh_config draw_config(longint unsigned origin_floor);
    hh_config drawn = new();
    drawn.window_len = $urandom_range(3_000, 100);
    drawn.lateness = $urandom_range(32'(drawn.window_len / 3));
    drawn.origin = origin_floor + 8 * drawn.window_len + $urandom_range(50_000);
    drawn.idle_timeout = 0;
    sources = $urandom_range(4, 1);
    drawn.source_enable = (64'd1 << sources) - 1;
    drawn.panes = $urandom_range(HH_PANES_MAX, 1);
    drawn.weight_sel = 3;
    drawn.threshold = $urandom_range(3, 1);
    drawn.top_k = $urandom_range(HH_TOPK_MAX, 4);
    return drawn;
  endfunction

  // Pane offset from the current pane: late, current, next, two ahead (force-close) and early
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

  // Events two or more panes ahead go last, alone in their beats and in the order of their panes. A record
  // queued behind one that waits for a later release is passed by the close of its own pane and dropped as late.
  static function automatic void push_round_events(gtw_script_traffic script, int unsigned count, int lowest,
                                                   int highest);
    bit [RECORD_W-1:0] records[$];
    bit [RECORD_W-1:0] ahead[$];
    bit [RECORD_W-1:0] early[$];
    for (int unsigned index = 0; index < count; index++) begin
      int offset = pick_offset(lowest, highest);
      longint unsigned time_ms = cfg.start_of(model.cur + offset) + $urandom_range(32'(cfg.window_len - 1));
      bit [RECORD_W-1:0] record = make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                                             keys[$urandom_range(keys.size() - 1)], time_ms, $urandom);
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

  // Wait until no report has run for a while. The model takes an event as surely counted unless its port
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
      if (cycle - calm >= 400) return;
      if (cycle - start > DRAIN_RANDOM_DONE_LIMIT) begin
        tb_error($sformatf("reports still running %0d cycles on", DRAIN_RANDOM_DONE_LIMIT));
        return;
      end
    end
  endtask

  // Watermarks that let the current pane move ahead panes on, from all sources or from one
  static function automatic void push_round_watermarks(gtw_script_traffic script, int unsigned ahead,
                                                       bit all_sources);
    longint unsigned watermark = cfg.start_of(model.cur + ahead) + cfg.lateness +
                                 $urandom_range(32'(cfg.window_len - 1));
    note_time(watermark);
    if (all_sources) begin
      push_watermarks(script, 0, sources - 1, watermark);
    end else begin
      int unsigned source = $urandom_range(sources - 1);
      script.push_lane(source % NUM_LANES, make_watermark(source, watermark));
    end
  endfunction

  static function automatic int unsigned pick_ahead();
    int unsigned roll = $urandom_range(99);
    if (roll < 10) return 0;
    if (roll < 80) return 1;
    if (roll < 92) return 2;
    return $urandom_range(5, 3);
  endfunction

  // Random traffic of a run before the drain
  static task automatic run_steps(int unsigned steps);
    for (int unsigned step = 0; step < steps; step++) begin
      gtw_script_traffic script = new();
      case ($urandom_range(9))
        0, 1, 2, 3: begin
          wait_quiet();
          push_round_events(script, $urandom_range(24, 1), -1, 3);
          send_script(script, DRAIN_RANDOM_SEND_LIMIT);
        end
        4, 5, 6: begin
          push_round_watermarks(script, pick_ahead(), $urandom_range(4) != 0);
          send_script(script, DRAIN_RANDOM_SEND_LIMIT);
        end
        7: begin
          wait_quiet();
          push_round_events(script, $urandom_range(12, 1), 0, 2);
          push_round_watermarks(script, pick_ahead(), 1);
          send_script(script, DRAIN_RANDOM_SEND_LIMIT);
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

  // Lowest and highest pane the drain may leave current: the drain closes panes while a slot holds data, and
  // the watermark closes panes up to the one holding its value less the lateness
  static function automatic void drain_bounds(longint requested, output longint lowest, output longint highest);
    longint watermark_pane = 0;
    longint sure_last = -1000;
    longint maybe_last = -1000;
    if (model.ingest.eff_hi >= cfg.origin + cfg.lateness) watermark_pane = cfg.window_of(model.ingest.eff_hi -
                                                                                         cfg.lateness);
    foreach (model.data_sure[pane]) if (pane > sure_last) sure_last = pane;
    foreach (model.data_maybe[pane]) if (pane > maybe_last) maybe_last = pane;
    lowest = requested;
    if (watermark_pane > lowest) lowest = watermark_pane;
    highest = lowest;
    if (sure_last + longint'(cfg.panes) > lowest) lowest = sure_last + longint'(cfg.panes);
    if (maybe_last + longint'(cfg.panes) > highest) highest = maybe_last + longint'(cfg.panes);
  endfunction

  // Poll STATUS until DRAIN_DONE, checking every read with it, and note the records and pane at that point
  static task automatic wait_drain_done(string what, output longint unsigned records_at_done,
                                        output longint pane_at_done);
    longint unsigned start = cycle;
    bit [31:0] value;
    records_at_done = output_records;
    pane_at_done = model.cur;
    forever begin
      read_status(value);
      if ((value & STATUS_ENABLED) != 0) tb_error($sformatf("%s: STATUS reads %h during the drain", what, value));
      if ((value & STATUS_DRAIN_DONE) != 0) begin
        records_at_done = output_records;
        pane_at_done = model.cur;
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
      reg_read_wide(REG_COUNTER + 12'(8 * (HH_CNT_BACKPRESSURE_PORT0 + port)), value);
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
    counters_t counter;
    longint unsigned monitor_start[NUM_PORTS];
    wait_status(STATUS_DRAIN_DONE | STATUS_IDLE | STATUS_DATA | STATUS_REPORTING, STATUS_DRAIN_DONE | STATUS_IDLE,
                DRAIN_RANDOM_DONE_LIMIT, "drain");
    wait_output_quiet(SETTLE_CYCLES, DRAIN_RANDOM_DONE_LIMIT);
    monitor_start = backpressure_cycles;
    read_counters(counter);
    for (int unsigned port = 0; port < NUM_PORTS; port++)
      if (counter[HH_CNT_BACKPRESSURE_PORT0 + port] < monitor_start[port] ||
          counter[HH_CNT_BACKPRESSURE_PORT0 + port] > backpressure_cycles[port])
        tb_error($sformatf("%s: BACKPRESSURE_PORT%0d reads %0d, the monitor saw %0d to %0d during the read", what,
                           port, counter[HH_CNT_BACKPRESSURE_PORT0 + port], monitor_start[port], backpressure_cycles[port]));
    if (count_valid(probe_cand_valid) != 0)
      tb_error($sformatf("%s: %0d candidate entries are valid on an idle engine", what, count_valid(probe_cand_valid)));
    model.final_check(counter);
    last_counters = counter;
    $display("run %0d checked at cycle %0d: %0d events in, %0d counted, %0d late, %0d early, %0d reports", model.run_index,
             cycle, counter[HH_CNT_EVENTS_IN], counter[HH_CNT_EVENTS_COUNTED], counter[HH_CNT_EVENTS_LATE],
             counter[HH_CNT_EVENTS_EARLY], counter[HH_CNT_REPORTS]);
  endtask

  // Disable and drain at a random point, then check the drain against the specification
  static task automatic drain_at_random(int unsigned round, output bit held_beats);
    string scenario;
    string what;
    gtw_script_traffic script = new();
    longint requested;
    longint lowest;
    longint highest;
    longint pane_at_done;
    longint unsigned records_at_done;
    longint unsigned release_delay = 0;
    int unsigned reports_before;
    bit hold = 0;
    bit in_skip = 0;
    bit in_report = 0;
    case ($urandom_range(10))
      0, 1: scenario = "quiet";
      2, 3: scenario = "report";
      4, 5: scenario = "force";
      6, 7: scenario = "beats";
      8: scenario = ($urandom_range(1) == 0) ? "empty" : "skip";
      9: scenario = "watermark";
      default: scenario = "report_held";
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
        longint target = model.cur + longint'(cfg.panes) + 2 + $urandom_range(3);
        longint unsigned start;
        push_round_watermarks(script, int'(target - model.cur), 1);
        send_script(script, DRAIN_RANDOM_SEND_LIMIT);
        start = cycle;
        while (model.cur < target && cycle - start < DRAIN_RANDOM_DONE_LIMIT) @(negedge clk);
        if (model.cur < target) tb_error($sformatf("%s: pane %0d is current, the watermark allows %0d", what,
                                                   model.cur, target));
        wait_quiet();

        // Skip the empty panes with the skip record held at the output, and perhaps send events after it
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
            $display("drain_random: %s: pane %0d closed on its own before the skip", what, from);
          if ($urandom_range(1)) begin
            push_round_events(after, $urandom_range(16, 1), 0, 1);
            traffic = after;
            source_run = 1;
          end
          repeat ($urandom_range(300)) @(negedge clk);
          in_skip = model.handovers.size() > model.dones_matched;
        end

        // Disable just after a watermark that closes the empty current pane has been accepted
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
        review_offer(script);
        repeat ($urandom_range(20)) @(negedge clk);
        disable_ports();
      end
      default: begin
        // Close the current pane and take the drain inside its report, perhaps with a force-close behind it
        longint closing = model.cur;
        int unsigned seen = model.handovers.size();
        longint unsigned start;
        wait_quiet();
        closing = model.cur;
        seen = model.handovers.size();
        push_round_watermarks(script, 1, 1);
        send_script(script, DRAIN_RANDOM_SEND_LIMIT);
        start = cycle;
        while (model.handovers.size() == seen && cycle - start < DRAIN_RANDOM_SEND_LIMIT) @(negedge clk);
        if (model.handovers.size() == seen)
          tb_error($sformatf("%s: no hand-over after the watermark that closes pane %0d", what, closing));
        if (scenario == "report_held" || $urandom_range(3) == 0) begin
          repeat ($urandom_range(100)) @(negedge clk);
          sink_hold = 1;
          hold = 1;
          release_delay = $urandom_range(3_000);
        end
        // Put a close behind the report, by events two panes ahead or by the watermark
        if (scenario == "force") begin
          gtw_script_traffic ahead = new();
          push_round_events(ahead, $urandom_range(24, 1), 2, 2);
          review_offer(ahead);
        end else if ($urandom_range(1)) begin
          gtw_script_traffic closing_next = new();
          push_round_watermarks(closing_next, 1, 1);
          review_offer(closing_next);
          pending_watermark++;
        end
        repeat ($urandom_range((scenario == "force") ? 300 : 700)) @(negedge clk);
        in_report = model.handovers.size() > model.dones_matched;
        disable_ports();
      end
    endcase

    held_beats = source_pending[0] || source_pending[1];
    if (in_report) drains_in_report++;
    if (scenario == "force") drains_with_force++;
    if (held_beats) drains_with_held_beats++;
    if (hold) drains_held_output++;
    if (in_skip) drains_in_skip++;
    requested = model.cur;
    reports_before = model.out_reports;
    $display("drain_random: %s: drain from pane %0d at cycle %0d, %s, beats %sheld at the ports", what, requested,
             cycle, in_report ? "inside a report" : "no report running", held_beats ? "" : "not ");
    drain_run();
    if (hold) begin
      bit [31:0] value;
      repeat (release_delay) @(negedge clk);
      read_status(value);
      if ((value & STATUS_DRAIN_DONE) != 0 && model.handovers.size() > model.dones_matched)
        tb_error($sformatf("%s: STATUS reads %h while the report of pane %0d is held at the output", what, value,
                           model.handovers[model.dones_matched].pane));
      sink_hold = 0;
    end

    // DRAIN_DONE, then nothing more out and the pane where the specification leaves it
    wait_drain_done(what, records_at_done, pane_at_done);
    check_drained_run(what);
    drain_bounds(requested, lowest, highest);
    drain_reports_total += model.out_reports - reports_before;
    $display("drain_random: %s: DRAIN_DONE with pane %0d current, %0d reports after the request, bounds %0d to %0d",
             what, model.cur, model.out_reports - reports_before, lowest, highest);
    if (output_records - records_at_done > records_after_done_max)
      records_after_done_max = output_records - records_at_done;
    if (output_records != records_at_done)
      tb_error($sformatf("%s: %0d records left the port after STATUS read DRAIN_DONE", what,
                         output_records - records_at_done));
    if (model.cur != pane_at_done)
      tb_error($sformatf("%s: pane %0d was current when DRAIN_DONE was read, %0d later", what, pane_at_done,
                         model.cur));
    if (model.cur < lowest || model.cur > highest)
      tb_error($sformatf("%s: the drain from pane %0d left pane %0d current, the specification allows %0d to %0d",
                         what, requested, model.cur, lowest, highest));
    expect_cur_pane(model.cur, "after the drain");
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE, {what, ": STATUS after the drain"});
  endtask

  // One short pane from idle, with any beats held at the ports taken first as late events
  static task automatic short_run(int unsigned round, bit held_beats);
    string what = $sformatf("round %0d short run", round);
    gtw_script_traffic script = new();
    bit taken[int unsigned];
    bit [31:0] fresh[$];
    int unsigned counts[$];
    cfg = draw_config(time_max + 1);
    cfg.panes = $urandom_range(3, 1);
    cfg.top_k = HH_TOPK_MAX;
    review_keys($urandom_range(6, 2), NUM_BANKS, taken, fresh);
    note_time(cfg.start_of(2) + cfg.lateness);
    $display("drain_random: %s: P %0d, pane %0d ms, origin %0d, %0d sources%s", what, cfg.panes, cfg.window_len,
             cfg.origin, sources, held_beats ? ", beats held at the enable" : "");
    source_probability = '{0.5, 0.5};
    sink_probability = 1.0;
    start_run(cfg);
    if (held_beats) take_held_backpressure(what);
    foreach (fresh[index]) begin
      counts.push_back(cfg.threshold + $urandom_range(4));
      push_key(script, fresh[index], counts[index], cfg.start_of(0), cfg.window_len);
    end
    send_script(script, DRAIN_RANDOM_SEND_LIMIT);
    close_pane(cfg, 0, 0, sources - 1, DRAIN_RANDOM_SEND_LIMIT);
    finish_run(DRAIN_RANDOM_DONE_LIMIT);
    foreach (fresh[index]) review_expect_estimate(0, fresh[index], counts[index], what);
    expect_cur_pane((cfg.panes > 1) ? longint'(cfg.panes) : 1, "after the short run");
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE, {what, ": STATUS after the drain"});
    expect_counter(HH_CNT_PANES_CLOSED, (cfg.panes > 1) ? cfg.panes : 1);
    expect_counter(HH_CNT_SKIP_AHEADS, 0);
    expect_counter(HH_CNT_FORCE_CLOSES, 0);
  endtask

  static task automatic run_round(int unsigned index);
    bit taken[int unsigned];
    bit held_beats;
    int errors_before = error_count;
    cfg = draw_config(time_max + 1);
    keys.delete();
    review_keys($urandom_range(16, 4), NUM_BANKS, taken, keys);
    source_probability = '{0.2 + 0.8 * uniform_real(), 0.2 + 0.8 * uniform_real()};
    sink_probability = ($urandom_range(2) == 0) ? 1.0 : 0.3 + 0.7 * uniform_real();
    $display("drain_random: round %0d: P %0d, pane %0d ms, lateness %0d, origin %0d, %0d sources, T %0d, K %0d, %s",
             index, cfg.panes, cfg.window_len, cfg.lateness, cfg.origin, sources, cfg.threshold, cfg.top_k,
             $sformatf("%0d keys, output ready %.2f", keys.size(), sink_probability));
    start_run(cfg);
    model.check_drain_count = 0;
    run_steps($urandom_range(9, 2));
    drain_at_random(index, held_beats);
    short_run(index, held_beats);
    if (error_count != errors_before) $display("drain_random: round %0d failed", index);
  endtask
endclass

task automatic test_drain_random();
  int unsigned rounds = DRAIN_RANDOM_ROUNDS;
  string names[$] = '{"watermark", "skip", "quiet", "report", "report_held", "force", "beats", "empty"};
  void'($value$plusargs("ROUNDS=%d", rounds));
  deadline = cycle + longint'(rounds) * 600_000;
  drain_random_steps::time_max = 1_000_000;
  foreach (names[index]) drain_random_steps::scenarios[names[index]] = 0;
  wait_init();
  for (int unsigned index = 0; index < rounds; index++) drain_random_steps::run_round(index);
  $display("MEASURED drain_random skip=%0d in_skip=%0d watermark=%0d", drain_random_steps::scenarios["skip"],
           drain_random_steps::drains_in_skip, drain_random_steps::scenarios["watermark"]);
  $display("MEASURED drain_random rounds=%0d quiet=%0d report=%0d report_held=%0d force=%0d beats=%0d empty=%0d",
           rounds, drain_random_steps::scenarios["quiet"], drain_random_steps::scenarios["report"],
           drain_random_steps::scenarios["report_held"], drain_random_steps::scenarios["force"],
           drain_random_steps::scenarios["beats"], drain_random_steps::scenarios["empty"]);
  $display("MEASURED drain_random pending_watermark=%0d", drain_random_steps::pending_watermark);
  $display("MEASURED drain_random in_report=%0d with_force=%0d held_beats=%0d held_output=%0d drain_reports=%0d %s",
           drain_random_steps::drains_in_report, drain_random_steps::drains_with_force,
           drain_random_steps::drains_with_held_beats, drain_random_steps::drains_held_output,
           drain_random_steps::drain_reports_total,
           $sformatf("records_after_done_max=%0d", drain_random_steps::records_after_done_max));
  run_groupby();
endtask
