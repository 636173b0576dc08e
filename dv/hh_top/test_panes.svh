// Pane boundary, watermark, force-close, skip-ahead and drain tests

// Events at pane boundaries and at the watermark, with one late, one early and one future event
task automatic test_window_rules();
  longint unsigned lateness_values[2] = '{50, 0};
  deadline = cycle + 300_000;
  wait_init();
  foreach (lateness_values[round]) begin
    hh_config cfg = new();
    gtw_script_traffic script = new();
    bit [31:0] keys[$];
    longint unsigned close_point;
    cfg.origin = (round == 0) ? 5_000 : 0;
    cfg.window_len = 1_000;
    cfg.lateness = lateness_values[round];
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'hF;
    cfg.panes = 1;
    cfg.threshold = 3;
    cfg.top_k = 32;
    make_hh_keys(7, NUM_BANKS, keys);
    close_point = cfg.start_of(1) + cfg.lateness;
    $display("window rules: lateness %0d", cfg.lateness);
    start_run(cfg);

    // The last and the first millisecond of pane 0, and the first of pane 1
    push_key(script, keys[0], 5, cfg.start_of(1) - 1, 1);
    push_key(script, keys[1], 5, cfg.start_of(0), 1);
    push_key(script, keys[2], 5, cfg.start_of(1), 1);
    send_script(script);

    // One millisecond short of the close point keeps pane 0 open
    push_watermarks(script, 0, 3, close_point - 1);
    send_script(script);
    repeat (400) @(negedge clk);
    expect_cur_pane(0, "one millisecond before the close point");
    expect_eff_wm(close_point - 1, "one millisecond before the close point");
    close_pane(cfg, 0, 0, 3);
    expect_cur_pane(1, "at the close point");
    expect_eff_wm(close_point, "at the close point");

    // An event at the watermark counts in pane 1, and the last millisecond of pane 0 is now late
    push_key(script, keys[3], 5, close_point, 1);
    script.push_lane(1, make_event(TYPE_IMPRESSION, 2, keys[0], cfg.start_of(1) - 1, 9));
    script.push_lane(2, make_event(TYPE_CLICK, 2, keys[4], cfg.start_of(4), 9));
    script.push_lane(3, make_event(TYPE_CLICK, 2, keys[4], cfg.start_of(4) - 1 - cfg.window_len, 9));
    send_script(script);
    repeat (SETTLE_CYCLES) @(negedge clk);

    // The first millisecond of pane 3 is two panes ahead and force-closes pane 1
    push_key(script, keys[5], 5, cfg.start_of(3), 1);
    send_script(script);
    wait_report(1, 20_000);
    expect_cur_pane(2, "after the force-close");
    finish_run();

    expect_listed(0, keys[0], 1, "last millisecond of pane 0");
    expect_listed(0, keys[1], 1, "first millisecond of pane 0");
    expect_listed(0, keys[2], 0, "first millisecond of pane 1");
    expect_listed(1, keys[2], 1, "first millisecond of pane 1");
    expect_listed(1, keys[3], 1, "event at the watermark");
    expect_listed(3, keys[5], 1, "first millisecond of pane 3");
    expect_counter(HH_CNT_EVENTS_LATE, 1);
    expect_counter(HH_CNT_EVENTS_EARLY, 1);
    expect_counter(HH_CNT_FORCE_CLOSES, 1);
    expect_counter(HH_CNT_PANES_CLOSED, 4);
  end
  run_groupby();
endtask

// Skewed sources, a source that stalls, idles out and rejoins low, and ignored watermarks
task automatic test_watermarks();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  int unsigned counts[$];
  longint unsigned value[NUM_SOURCES];
  longint unsigned eff_before;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 2_000;
  cfg.lateness = 200;
  cfg.tick_period = 64;
  cfg.idle_timeout = 16;
  cfg.source_enable = 64'hFF;
  cfg.panes = 2;
  cfg.threshold = 5;
  cfg.top_k = 32;
  make_hh_keys(10, NUM_BANKS, keys);
  foreach (keys[index]) counts.push_back(6);
  wait_init();
  start_run(cfg);
  expect_read(REG_SOURCE_ACTIVE_0, 32'hFF, "SOURCE_ACTIVE_0 after enable");
  expect_read(REG_SOURCE_ACTIVE_1, 0, "SOURCE_ACTIVE_1 after enable");

  // The slowest of the skewed sources decides, to the millisecond
  for (longint pane = 0; pane < 3; pane++) begin
    longint unsigned point = cfg.start_of(pane + 1) + cfg.lateness;
    $display("watermarks: skewed close of pane %0d", pane);
    push_events(script, keys, counts, cfg.start_of(pane), cfg.window_len);
    for (int unsigned source = 0; source < 8; source++) value[source] = point + 37 * source;
    value[3] = point - 1;
    for (int unsigned source = 0; source < 8; source++)
      script.push_lane(source % NUM_LANES, make_watermark(source, value[source]));
    send_script(script);
    repeat (400) @(negedge clk);
    expect_cur_pane(pane, "with one source a millisecond short");
    script.push_lane(3, make_watermark(3, point));
    send_script(script);
    wait_report(pane, 5_000);
    expect_eff_wm(point, "after the slowest source reached the close point");
  end

  // Source 5 repeats its last watermark and stalls, and pane 3 waits for it until it idles out
  $display("watermarks: source 5 stalls");
  push_events(script, keys, counts, cfg.start_of(3), cfg.window_len);
  script.push_lane(1, make_watermark(5, value[5]));
  send_script(script);
  for (int unsigned step = 0; step < 14; step++) begin
    for (int unsigned source = 0; source < 8; source++)
      if (source != 5)
        script.push_lane(source % NUM_LANES, make_watermark(source, cfg.start_of(4) + cfg.lateness + source));
    send_script(script);
    repeat (200) @(negedge clk);
    if (step == 1) begin
      expect_cur_pane(3, "while source 5 is stalled but active");
      expect_read(REG_SOURCE_ACTIVE_0, 32'hFF, "SOURCE_ACTIVE_0 while source 5 is stalled");
    end
  end
  wait_report(3, 2_000);
  expect_read(REG_SOURCE_ACTIVE_0, 32'hDF, "SOURCE_ACTIVE_0 after source 5 idled out");
  reg_read_wide(REG_EFF_WM_LO, eff_before);
  model.ingest.note_eff_wm(cycle, eff_before);

  // Source 5 rejoins far below the effective watermark, which does not fall, and holds pane 4
  $display("watermarks: source 5 rejoins low");
  push_events(script, keys, counts, cfg.start_of(4), cfg.window_len);
  send_script(script);
  for (int unsigned step = 0; step < 4; step++) begin
    script.push_lane(1, make_watermark(5, value[5] + 10));
    for (int unsigned source = 0; source < 8; source++)
      if (source != 5)
        script.push_lane(source % NUM_LANES, make_watermark(source, cfg.start_of(5) + cfg.lateness + source));
    send_script(script);
    repeat (200) @(negedge clk);
  end
  expect_read(REG_SOURCE_ACTIVE_0, 32'hFF, "SOURCE_ACTIVE_0 after source 5 rejoined");
  expect_eff_wm(eff_before, "after source 5 rejoined below it");
  expect_cur_pane(4, "while source 5 is behind");
  script.push_lane(1, make_watermark(5, cfg.start_of(5) + cfg.lateness));
  send_script(script);
  wait_report(4, 2_000);

  // Regressed, disabled and out-of-range watermarks change nothing
  $display("watermarks: ignored watermarks");
  push_events(script, keys, counts, cfg.start_of(5), cfg.window_len);
  script.push_lane(2, make_watermark(2, cfg.start_of(5)));
  script.push_lane(0, make_watermark(20, cfg.start_of(9)));
  script.push_lane(1, make_watermark(100, cfg.start_of(9)));
  send_script(script);
  repeat (300) @(negedge clk);
  expect_cur_pane(5, "after the ignored watermarks");
  close_pane(cfg, 5, 0, 7);
  finish_run();

  expect_counter(HH_CNT_WM_REGRESSED, 1);
  expect_counter(HH_CNT_WM_IGNORED, 2);
  expect_counter(HH_CNT_FORCE_CLOSES, 0);
  expect_counter(HH_CNT_SKIP_AHEADS, 0);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  print_measured("watermarks");
  run_groupby();
endtask

// A force-close that arrives while the report before it waits for the output
task automatic test_force_close_report();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] later[$];
  int unsigned counts[$];
  int unsigned later_counts[$];
  bit [31:0] future_key;
  bit [31:0] value;
  longint unsigned start;
  longint unsigned held;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 1;
  cfg.threshold = 5;
  cfg.top_k = 32;
  make_hh_keys(40, NUM_BANKS, keys);
  foreach (keys[index]) counts.push_back(6);
  make_hh_keys(45, NUM_BANKS, later);
  later = later[40:44];
  foreach (later[index]) later_counts.push_back(7);
  future_key = later[0];
  later.delete(0);
  later_counts.delete(0);
  wait_init();
  start_run(cfg);

  // Report 0 is handed over and held by the output
  $display("force-close: report 0 held by the output");
  push_events(script, keys, counts, cfg.start_of(0), cfg.window_len);
  send_script(script);
  sink_hold = 1;
  push_watermarks(script, 0, 3, cfg.start_of(1));
  send_script(script);
  wait_handover(0, 5_000);
  push_events(script, later, later_counts, cfg.start_of(1), cfg.window_len);
  send_script(script);

  // An event of pane 3 force-closes pane 1, which waits for report 0, and the event waits in lane 0
  $display("force-close: event of pane 3 during report 0");
  for (int unsigned index = 0; index < 6; index++)
    script.push_lane(0, make_event(TYPE_IMPRESSION, 1, future_key, cfg.start_of(3) + index, index));
  traffic = script;
  source_run = 1;
  start = cycle;
  held = backpressure_cycles[0];
  repeat (600) @(negedge clk);
  if (model.cur != 1) tb_error($sformatf("pane %0d is current while report 0 is held, expected 1", model.cur));
  read_status(value);
  if ((value & STATUS_REPORTING) == 0) tb_error($sformatf("STATUS reads %h while report 0 is held", value));
  if (backpressure_cycles[0] == held) tb_error("port 0 was never held while the event of pane 3 waited");
  sink_hold = 0;
  while (!script.finished() || source_pending[0] || source_pending[1]) begin
    @(negedge clk);
    if (cycle - start > 20_000) begin
      tb_error("the event of pane 3 was not taken after report 0 finished");
      break;
    end
  end
  source_run = 0;
  wait_report(1, 20_000);
  if (model.handovers.size() > 0 && model.close_edge.exists(1) &&
      model.close_edge[1] + 1 < model.handovers[0].done_cycle)
    tb_error($sformatf("pane 1 closed at cycle %0d, before report 0 finished at cycle %0d", model.close_edge[1],
                       model.handovers[0].done_cycle));
  finish_run();

  expect_listed(1, later[0], 1, "event of pane 1 during report 0");
  expect_listed(3, future_key, 1, "events of pane 3 that waited");
  expect_counter(HH_CNT_FORCE_CLOSES, 1);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_EVENTS_EARLY, 0);
  print_measured("force_close_report");
  run_groupby();
endtask

// Skip-ahead over empty panes, and a skip that must wait until an old slot is cleared
task automatic test_skip();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  int unsigned counts[$];
  bit [31:0] resumed;
  hh_report_end_t record;
  deadline = cycle + 300_000;
  cfg.origin = 100;
  cfg.window_len = 1_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 4;
  cfg.top_k = 32;
  make_hh_keys(9, NUM_BANKS, keys);
  resumed = keys.pop_back();
  foreach (keys[index]) counts.push_back(6);
  wait_init();

  // With P of 2, report 1 clears the slot of pane 0, then the watermark jumps to pane 12
  $display("skip: jump over ten empty panes");
  start_run(cfg);
  push_events(script, keys, counts, cfg.start_of(0), cfg.window_len);
  send_script(script);
  close_pane(cfg, 0, 0, 3);
  close_pane(cfg, 1, 0, 3);
  repeat (200) @(negedge clk);
  push_watermarks(script, 0, 3, cfg.start_of(12) + cfg.lateness);
  send_script(script);
  wait_report(11, 5_000);
  expect_cur_pane(12, "after the skip");
  if (!hh_steps::find_report_end(2, record) || (record.flags & FLAG_REPORT_SKIP) == 0 || record.covered != 10)
    tb_error($sformatf("no skip report-end for panes 2 to 11 (flags %0h, covered %0d)", record.flags, record.covered));

  // Events resume in pane 12
  push_key(script, resumed, 6, cfg.start_of(12), cfg.window_len);
  send_script(script);
  close_pane(cfg, 12, 0, 3);
  finish_run();
  expect_listed(12, resumed, 1, "event after the skip");
  expect_listed(1, keys[0], 1, "pane 0 key in the window of pane 1");
  expect_counter(HH_CNT_SKIP_AHEADS, 1);
  expect_counter(HH_CNT_PANES_CLOSED, 5);

  // With P of 3, the jump closes panes 1 and 2 one at a time until slot 0 is clear, then skips
  $display("skip: jump with an old slot holding data");
  cfg.panes = 3;
  start_run(cfg);
  push_events(script, keys, counts, cfg.start_of(0), cfg.window_len);
  send_script(script);
  repeat (CLOSE_LATENCY + 16) @(negedge clk);
  push_watermarks(script, 0, 3, cfg.start_of(10) + cfg.lateness);
  send_script(script);
  wait_report(9, 20_000);
  expect_cur_pane(10, "after the jump");
  for (longint pane = 0; pane < 3; pane++) begin
    if (!hh_steps::find_report_end(pane, record) || (record.flags & FLAG_REPORT_SKIP) != 0)
      tb_error($sformatf("pane %0d was not closed with its own report", pane));
  end
  if (!hh_steps::find_report_end(3, record) || (record.flags & FLAG_REPORT_SKIP) == 0 || record.covered != 7)
    tb_error($sformatf("no skip report-end for panes 3 to 9 (flags %0h, covered %0d)", record.flags, record.covered));
  expect_listed(2, keys[0], 1, "pane 0 key in the window of pane 2");
  finish_run();
  expect_counter(HH_CNT_SKIP_AHEADS, 1);
  expect_counter(HH_CNT_PANES_CLOSED, 4);

  // A lower T marks panes 0 to 3, and the skip over panes 0 and 1 removes the marks of 2 and 3
  $display("skip: marks removed by a skip");
  cfg.threshold = 10;
  start_run(cfg);
  reg_write_ok(REG_THRESHOLD, 4);
  push_watermarks(script, 0, 3, cfg.start_of(2) + cfg.lateness);
  send_script(script);
  wait_report(1, 5_000);
  expect_cur_pane(2, "after a skip over two panes");
  for (longint pane = 2; pane < 4; pane++) begin
    push_events(script, keys, counts, cfg.start_of(pane), cfg.window_len);
    send_script(script);
    close_pane(cfg, pane, 0, 3);
  end
  finish_run();
  if (!hh_steps::find_report_end(0, record) || (record.flags & FLAG_REPORT_SKIP) == 0 || record.covered != 2)
    tb_error($sformatf("no skip report-end for panes 0 and 1 (flags %0h, covered %0d)", record.flags, record.covered));
  expect_report(2, -1, 0, 4, "marked before the skip");
  expect_report(3, -1, 0, 4, "marked before the skip");
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);

  // A skip over 5000 panes with starts above 2^40, and events in the pane it opens
  $display("skip: jump over 5000 panes");
  cfg.panes = 6;
  cfg.threshold = 4;
  cfg.origin = 48'h0123_4567_89AB;
  start_run(cfg);
  push_key(script, resumed, 6, cfg.start_of(0), cfg.window_len);
  send_script(script);
  for (longint pane = 0; pane < 6; pane++) close_pane(cfg, pane, 0, 3);
  push_watermarks(script, 0, 3, cfg.start_of(5_006) + cfg.lateness + 7);
  send_script(script);
  wait_report(5_005, 20_000);
  expect_cur_pane(5_006, "after the long skip");
  if (!hh_steps::find_report_end(6, record) || (record.flags & FLAG_REPORT_SKIP) == 0 || record.covered != 5_000)
    tb_error($sformatf("no skip report-end for 5000 panes from pane 6 (flags %0h, covered %0d)", record.flags,
                       record.covered));
  push_key(script, resumed, 6, cfg.start_of(5_006), cfg.window_len);
  send_script(script);
  close_pane(cfg, 5_006, 0, 3);
  finish_run();
  expect_listed(5_006, resumed, 1, "event after the long skip");
  expect_listed(5, resumed, 1, "pane 0 key in the window of pane 5");
  run_groupby();
endtask

// Panes shorter than a report, so closes wait for reports and events two panes ahead wait in lanes
task automatic test_short_panes();
  hh_config cfg = new();
  gtw_stream_traffic stream;
  deadline = cycle + 1_500_000;
  cfg.origin = 0;
  cfg.window_len = 400;
  cfg.lateness = 20;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 6;
  cfg.top_k = 8;
  wait_init();
  start_run(cfg);
  stream = make_stream(300, 1.1, 20_000, 4, cfg.origin);
  stream.jitter = 10;
  $display("short panes: 20000 events over panes of 400 ms");
  run_traffic(stream, 1_000_000);
  finish_run();
  if (last_counters[HH_CNT_FORCE_CLOSES] == 0 && last_counters[HH_CNT_EVENTS_EARLY] == 0 &&
      last_counters[HH_CNT_BACKPRESSURE_PORT0] + last_counters[HH_CNT_BACKPRESSURE_PORT1] == 0)
    tb_error("reports never held the ingest back");
  $display("MEASURED short_panes early=%0d late=%0d force_closes=%0d backpressure=%0d/%0d",
           last_counters[HH_CNT_EVENTS_EARLY], last_counters[HH_CNT_EVENTS_LATE], last_counters[HH_CNT_FORCE_CLOSES],
           last_counters[HH_CNT_BACKPRESSURE_PORT0], last_counters[HH_CNT_BACKPRESSURE_PORT1]);
  print_measured("short_panes");
  run_groupby();
endtask

// Drains that close panes with data and then empty panes until every slot is clear
task automatic test_drain();
  int unsigned panes[3] = '{3, 2, 1};
  longint unsigned expected[3] = '{4, 1, 2};
  bit [31:0] value;
  deadline = cycle + 300_000;
  wait_init();
  foreach (panes[round]) begin
    hh_config cfg = new();
    gtw_script_traffic script = new();
    bit [31:0] first[$];
    bit [31:0] second[$];
    int unsigned counts[$] = '{6, 6, 6, 6, 6};
    cfg.origin = 0;
    cfg.window_len = 1_000;
    cfg.lateness = 0;
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'hF;
    cfg.panes = panes[round];
    cfg.threshold = 4;
    cfg.top_k = 32;
    make_hh_keys(5, NUM_BANKS, first);
    make_hh_keys(10, NUM_BANKS, second);
    second = second[5:9];
    $display("drain: P %0d", cfg.panes);
    start_run(cfg);
    model.check_drain_count = 1;
    case (round)
      0: begin
        // Data in both open panes
        push_events(script, first, counts, cfg.start_of(0), cfg.window_len);
        push_events(script, second, counts, cfg.start_of(1), cfg.window_len);
        send_script(script);
      end
      1: begin
        // Data in pane 0 only, which closes before the drain
        push_events(script, first, counts, cfg.start_of(0), cfg.window_len);
        send_script(script);
        close_pane(cfg, 0, 0, 3);
      end
      default: begin
        // Data in the next pane only
        push_events(script, second, counts, cfg.start_of(1), cfg.window_len);
        send_script(script);
      end
    endcase
    repeat (SETTLE_CYCLES) @(negedge clk);
    read_status(value);
    if ((value & (STATUS_DATA | STATUS_IDLE)) != STATUS_DATA)
      tb_error($sformatf("STATUS reads %h before the drain", value));
    finish_run();
    if (model.out_drain_reports != expected[round])
      tb_error($sformatf("drain with P %0d wrote %0d reports, expected %0d", cfg.panes, model.out_drain_reports,
                         expected[round]));
    $display("MEASURED drain_p%0d drain_reports=%0d report_cycles_max=%0d", cfg.panes, model.out_drain_reports,
             model.report_cycles_max);
    case (round)
      0: begin
        expect_listed(2, first[0], 1, "pane 0 key in the window of drained pane 2");
        expect_listed(3, second[0], 1, "pane 1 key in the window of drained pane 3");
        expect_listed(3, first[0], 0, "pane 0 key outside the window of pane 3");
      end
      1: expect_listed(1, first[0], 1, "pane 0 key in the window of drained pane 1");
      default: begin
        expect_report(0, 0, 0, 4, "empty pane 0");
        expect_listed(1, second[0], 1, "pane 1 key");
      end
    endcase
  end

  // A drain requested while a close waits for the report before it
  begin
    hh_config cfg = new();
    gtw_script_traffic script = new();
    bit [31:0] keys[$];
    int unsigned counts[$] = '{6, 6, 6, 6, 6};
    cfg.origin = 0;
    cfg.window_len = 1_000;
    cfg.lateness = 0;
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'hF;
    cfg.panes = 1;
    cfg.threshold = 4;
    cfg.top_k = 32;
    make_hh_keys(5, NUM_BANKS, keys);
    $display("drain: requested while a close is pending");
    start_run(cfg);
    model.check_drain_count = 1;
    push_events(script, keys, counts, cfg.start_of(0), cfg.window_len);
    push_events(script, keys, counts, cfg.start_of(1), cfg.window_len);
    send_script(script);
    sink_hold = 1;
    push_watermarks(script, 0, 3, cfg.start_of(1));
    send_script(script);
    wait_handover(0, 5_000);
    push_watermarks(script, 0, 3, cfg.start_of(2));
    send_script(script);
    stop_run();
    if (model.cur != 1) tb_error($sformatf("pane %0d is current while report 0 is held, expected 1", model.cur));
    drain_run();
    repeat (SETTLE_CYCLES) @(negedge clk);
    if (model.cur != 1) tb_error($sformatf("pane %0d is current while report 0 is held, expected 1", model.cur));
    sink_hold = 0;
    check_run();
    if (model.out_drain_reports != 1)
      tb_error($sformatf("the drain behind a pending close wrote %0d reports, expected 1", model.out_drain_reports));
    expect_listed(1, keys[0], 1, "pane 1 closed by the pending close");
    expect_counter(HH_CNT_PANES_CLOSED, 2);
  end

  // An enable while the drain runs resumes the run after the report in progress
  begin
    hh_config cfg = new();
    gtw_script_traffic script = new();
    bit [31:0] keys[$];
    int unsigned counts[$] = '{6, 6, 6, 6, 6};
    cfg.origin = 0;
    cfg.window_len = 1_000;
    cfg.lateness = 0;
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'hF;
    cfg.panes = 3;
    cfg.threshold = 4;
    cfg.top_k = 32;
    make_hh_keys(5, NUM_BANKS, keys);
    $display("drain: ended by an enable");
    start_run(cfg);
    model.check_drain_count = 1;
    push_events(script, keys, counts, cfg.start_of(0), cfg.window_len);
    push_events(script, keys, counts, cfg.start_of(1), cfg.window_len);
    send_script(script);
    sink_hold = 1;
    stop_run();
    drain_run();
    wait_handover(0, 5_000);
    repeat (20) @(negedge clk);
    reg_write_ok(REG_CTRL, CTRL_ENABLE);
    model.note_resume();
    ingest_on = 1;
    repeat (100) @(negedge clk);
    sink_hold = 0;
    wait_report(0, 5_000);
    repeat (2_000) @(negedge clk);
    if (model.next_pane != 1)
      tb_error($sformatf("the drain went on to pane %0d after the enable", model.next_pane - 1));
    read_status(value);
    if ((value & (STATUS_ENABLED | STATUS_DRAIN_DONE)) != STATUS_ENABLED)
      tb_error($sformatf("STATUS reads %h after an enable ended the drain", value));

    // The resumed run goes on with its panes and watermarks
    push_events(script, keys, counts, cfg.start_of(1), cfg.window_len);
    send_script(script);
    close_pane(cfg, 1, 0, 3);
    finish_run();
    if (model.out_drain_reports != 2)
      tb_error($sformatf("the drain after the resume wrote %0d reports, expected 2", model.out_drain_reports));
    expect_listed(1, keys[0], 1, "pane 1 after the resume");
  end

  // A drain with no data writes no report and ends at once
  $display("drain: nothing to drain");
  reg_write_ok(REG_CTRL, CTRL_DRAIN);
  wait_status(STATUS_DRAIN_DONE | STATUS_IDLE, STATUS_DRAIN_DONE | STATUS_IDLE, 2_000, "drain of an empty engine");
  wait_output_quiet(500, 5_000);
  run_groupby();
endtask
