// Window control corner cases

localparam longint unsigned TIME_TOP = 64'h1_0000_0000_0000;

// Expect every listing of a set of keys, one pane and count each, in the reports of panes first..last
function automatic void corner_expect_reports(hh_config cfg, bit [31:0] keys[$], longint key_panes[$],
                                              int unsigned counts[$], longint first, longint last, string what);
  for (longint pane = first; pane <= last; pane++) begin
    foreach (keys[index]) begin
      longint home = key_panes[index];
      if (home <= pane && home > pane - longint'(cfg.panes))
        review_expect_estimate(pane, keys[index], counts[index], what);
      else
        expect_listed(pane, keys[index], 0, what);
    end
  end
endfunction

// One drain behind a force-close that waits for the report of pane 1
task automatic corner_drain_round(int unsigned panes, longint unsigned delay, bit hold,
                                  longint unsigned release_after, ref int unsigned during,
                                  output longint unsigned duration, output longint unsigned lag);
  localparam longint CLOSED = 1;
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] keys[$];
  longint key_panes[$] = '{0, CLOSED, CLOSED, CLOSED + 1, CLOSED + 3};
  int unsigned counts[$] = '{5, 6, 4, 5, 4};
  longint unsigned handover_cycle = 0;
  longint unsigned response_cycle;
  longint unsigned done_cycle = NEVER;
  longint last_pane = CLOSED + 2 + longint'(panes);
  bit done_before = 0;
  cfg.origin = 40_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h3;
  cfg.panes = panes;
  cfg.threshold = 4;
  cfg.top_k = 32;
  review_keys(5, NUM_BANKS, taken, keys);
  $display("drain_pending_close: P %0d, drain %0d cycles after hand-over %0d, output %s", panes, delay, CLOSED,
           hold ? $sformatf("held until %0d cycles after the drain", release_after) : "ready");
  start_run(cfg);
  model.check_drain_count = 1;

  // Fill panes 0 and 1, close pane 0, then fill pane 2. Pane 2's events come after the close, because an
  // event of pane 2 would force-close pane 0 and make its events on other lanes late.
  for (int unsigned index = 0; index < 3; index++)
    push_key(script, keys[index], counts[index], cfg.start_of(key_panes[index]), cfg.window_len);
  send_script(script);
  close_pane(cfg, 0, 0, 1);
  push_key(script, keys[3], counts[3], cfg.start_of(key_panes[3]), cfg.window_len);
  send_script(script);

  // Close pane 1 by watermark
  repeat (CLOSE_LATENCY + 16) @(negedge clk);
  sink_hold = hold;
  push_watermarks(script, 0, 1, cfg.start_of(CLOSED + 1));
  send_script(script);
  wait_handover(CLOSED, 5_000);
  foreach (model.handovers[index])
    if (model.handovers[index].pane == CLOSED) handover_cycle = model.handovers[index].cycle;

  // Put one event of pane 4 on each lane, so that pane 2 is force-closed behind report 1
  for (int unsigned port = 0; port < NUM_PORTS; port++)
    script.push_pair(port, make_event(TYPE_IMPRESSION, 2, keys[4], cfg.start_of(CLOSED + 3) + 2 * port, 1),
                     make_event(TYPE_CLICK, 3, keys[4], cfg.start_of(CLOSED + 3) + 2 * port + 1, 1));
  send_script(script, 200);

  // Disable and drain at the swept delay
  while (cycle < handover_cycle + delay) @(negedge clk);
  reg_write_ok(REG_CTRL, 0);
  ingest_on = 0;
  drain_run();
  response_cycle = cycle;
  lag = response_cycle - handover_cycle - delay;
  foreach (model.handovers[index])
    if (model.handovers[index].pane == CLOSED && model.handovers[index].done_cycle != NEVER) done_before = 1;
  if (done_before) $display("drain_pending_close: report %0d had finished before the drain response", CLOSED);
  else during++;
  if (model.cur != CLOSED + 1)
    tb_error($sformatf("pane %0d is current at the drain, expected %0d", model.cur, CLOSED + 1));
  if (hold) begin
    repeat (release_after) @(negedge clk);
    sink_hold = 0;
  end

  // Check the drain and every report of the run
  check_run();
  foreach (model.handovers[index])
    if (model.handovers[index].pane == CLOSED) done_cycle = model.handovers[index].done_cycle;
  duration = done_cycle - handover_cycle;
  if (!done_before)
    $display("drain_pending_close: drain response %0d cycles before report %0d finished", done_cycle - response_cycle,
             CLOSED);
  expect_cur_pane(last_pane + 1, "after the drain");
  if (model.out_drain_reports != panes + 2)
    tb_error($sformatf("the drain from pane %0d wrote %0d reports, expected %0d", CLOSED + 1,
                       model.out_drain_reports, panes + 2));
  corner_expect_reports(cfg, keys, key_panes, counts, 0, last_pane, $sformatf("P %0d, delay %0d", panes, delay));
  for (longint pane = 0; pane <= last_pane; pane++) expect_report(pane, -1, 0, 4, "drain behind a force-close");
  expect_counter(HH_CNT_PANES_CLOSED, last_pane + 1);
  expect_counter(HH_CNT_FORCE_CLOSES, 1);
  expect_counter(HH_CNT_SKIP_AHEADS, 0);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_EVENTS_EARLY, 0);
  expect_counter(HH_CNT_EVENTS_COUNTED, 24);
endtask

// Drains requested while a report runs and the close after it waits with events of its pane + 2 in the lanes
task automatic test_drain_pending_close();
  int unsigned during = 0;
  int unsigned rounds = 0;
  longint unsigned duration;
  longint unsigned lag;
  longint unsigned shortest[2] = '{NEVER, NEVER};
  longint unsigned lag_max = 0;
  int unsigned margins[4] = '{16, 8, 4, 2};
  deadline = cycle + 500_000;
  wait_init();

  // Sweep the drain over the report with the output ready
  for (longint unsigned delay = 0; delay <= 450; delay += 50) begin
    int unsigned panes = 1 + rounds % 2;
    corner_drain_round(panes, delay, 0, 0, during, duration, lag);
    if (duration < shortest[panes - 1]) shortest[panes - 1] = duration;
    if (lag > lag_max) lag_max = lag;
    rounds++;
  end

  // Put the drain response just before the end of the report, from the durations seen
  foreach (margins[index]) begin
    int unsigned panes = 1 + rounds % 2;
    longint unsigned end_delay = shortest[panes - 1] - lag_max - margins[index];
    corner_drain_round(panes, end_delay, 0, 0, during, duration, lag);
    rounds++;
  end

  // Hold the report at the output and release it after the drain
  for (int unsigned index = 0; index < 4; index++) begin
    corner_drain_round(1 + rounds % 2, 10 + 400 * index, 1, (index % 2 == 0) ? 20 : 600, during, duration, lag);
    rounds++;
  end

  $display("MEASURED drain_pending_close rounds=%0d drains_during_report=%0d", rounds, during);
  if (during != rounds)
    tb_error($sformatf("only %0d of %0d drains came while the report of pane 1 ran", during, rounds));
  run_groupby();
endtask

// STATUS read back to back around the end of the sketch clear, at every phase
task automatic test_status_after_clear();
  localparam bit [31:0] CLEARING = 32'h0000_00F0;
  localparam bit [31:0] READY = STATUS_INIT_DONE | STATUS_IDLE;
  localparam int unsigned READS = 400;
  localparam int unsigned MARGIN = 8;
  bit [31:0] values[$];
  longint unsigned accepted[$];
  bit read_at[longint];
  longint done_first = -1;
  longint done_last = -1;
  longint unsigned period = 0;
  int unsigned rounds = 3;
  int unsigned bad = 0;
  deadline = cycle + 200_000;
  wait_init();

  for (int unsigned round = 0; round < rounds; round++) begin
    longint unsigned released;
    longint done_at = -1;

    // Reset with nothing offered and start reading at this round's phase
    reset_dut();
    released = cycle;
    repeat (round) @(negedge clk);
    reg_read_burst(REG_STATUS, READS, values, accepted);

    // Check every read against the reset value and the idle value
    foreach (values[index]) begin
      bit [31:0] value = values[index];
      longint offset = longint'(accepted[index] - released);
      string problem = "";
      read_at[offset] = 1;
      if (done_at < 0 && (value & STATUS_INIT_DONE) != 0) done_at = offset;
      if (done_at < 0) begin
        if (value != CLEARING) problem = $sformatf("before INIT_DONE, expected %h", CLEARING);
      end else if ((value & STATUS_INIT_DONE) == 0) begin
        problem = "with INIT_DONE low after it was high";
      end else if (value[5:4] == 2'd3 || value[7:6] == 2'd3) begin
        problem = "with INIT_DONE high and a parity clearing";
      end else if ((value & STATUS_IDLE) == 0) begin
        problem = "with INIT_DONE high and IDLE low";
      end else if (value != READY) begin
        problem = $sformatf("after INIT_DONE, expected %h", READY);
      end
      if (problem != "") begin
        bad++;
        if (bad <= 8)
          tb_error($sformatf("reset %0d: STATUS read %0d cycles after reset reads %h %s", round, offset, value,
                             problem));
      end
    end
    if (done_at < 0) begin
      tb_error($sformatf("reset %0d: INIT_DONE not seen in %0d reads", round, READS));
      break;
    end
    if (done_at > longint'(HH_INIT_LIMIT))
      tb_error($sformatf("reset %0d: INIT_DONE first read %0d cycles after reset", round, done_at));
    if (done_first < 0 || done_at < done_first) done_first = done_at;
    if (done_at > done_last) done_last = done_at;

    // Take one reset per read phase
    if (round == 0) begin
      period = (accepted[$] - accepted[0] + READS - 2) / (READS - 1);
      rounds = int'(period) + 2;
      if (rounds < 4) rounds = 4;
    end
    $display("status_after_clear: reset %0d, phase %0d, INIT_DONE first read %0d cycles after reset", round, round,
             done_at);
  end

  // Reads must have landed in every cycle around the end of the clear
  if (done_first >= 0) begin
    for (longint offset = done_first - MARGIN; offset <= done_last + MARGIN; offset++)
      if (!read_at.exists(offset)) tb_error($sformatf("no STATUS read landed %0d cycles after reset", offset));
  end
  $display("MEASURED status_after_clear resets=%0d read_period=%0d init_done_read=%0d..%0d bad_reads=%0d", rounds,
           period, done_first, done_last, bad);
endtask

// A skip and a drain that move the current pane close to the top of the time range
task automatic test_drain_top_of_range();
  hh_config cfg = new();
  hh_config normal = new();
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] keys[$];
  longint key_panes[$] = '{4, 4, 5, 5};
  int unsigned counts[$] = '{5, 4, 6, 3};
  bit [31:0] value;
  hh_report_end_t skip;
  bit [1:0] response;
  deadline = cycle + 200_000;
  cfg.origin = TIME_TOP - 9_007;
  cfg.window_len = 1_000;
  cfg.lateness = 300;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  cfg.panes = 2;
  cfg.threshold = 3;
  cfg.top_k = 32;
  review_keys(4, NUM_BANKS, taken, keys);
  wait_init();
  $display("drain_top_of_range: origin %0d, pane length %0d, P %0d", cfg.origin, cfg.window_len, cfg.panes);
  start_run(cfg);
  model.check_drain_count = 1;

  // Skip from pane 0 to pane 4 with one watermark
  $display("drain_top_of_range: watermark %0d", TIME_TOP - 4_001);
  push_watermarks(script, 0, 0, TIME_TOP - 4_001);
  send_script(script);
  wait_report(3, 5_000);
  if (!hh_steps::find_report_end(0, skip)) begin
    tb_error("no skip record from pane 0");
  end else if ((skip.flags & FLAG_REPORT_SKIP) == 0 || skip.covered != 4 || skip.start_time != cfg.origin) begin
    tb_error($sformatf("skip record has flags %0h, %0d panes and start %0d, expected the skip flag, 4 and %0d",
                       skip.flags, skip.covered, skip.start_time, cfg.origin));
  end
  expect_cur_pane(4, "after the skip");

  // Events of the two open panes, just below the legal limit
  $display("drain_top_of_range: events of panes 4 and 5");
  push_key(script, keys[0], counts[0], TIME_TOP - 4_100, 50);
  push_key(script, keys[1], counts[1], TIME_TOP - 4_100, 50);
  push_key(script, keys[2], counts[2], TIME_TOP - 4_003, 3);
  push_key(script, keys[3], counts[3], TIME_TOP - 4_003, 3);
  send_script(script);
  repeat (CLOSE_LATENCY + 16) @(negedge clk);
  read_status(value);
  if ((value & (STATUS_DATA | STATUS_IDLE)) != STATUS_DATA)
    tb_error($sformatf("STATUS reads %h with data in panes 4 and 5", value));

  // Drain through panes 4, 5 and 6
  $display("drain_top_of_range: disable and drain");
  stop_run();
  drain_run();
  check_run();
  expect_cur_pane(7, "after the drain");
  if (model.out_drain_reports != 3)
    tb_error($sformatf("the drain from pane 4 wrote %0d reports, expected 3", model.out_drain_reports));
  corner_expect_reports(cfg, keys, key_panes, counts, 4, 6, "drain near the top");
  for (longint pane = 4; pane <= 6; pane++) expect_report(pane, -1, 0, 3, "drain near the top");
  expect_counter(HH_CNT_PANES_CLOSED, 4);
  expect_counter(HH_CNT_SKIP_AHEADS, 1);
  expect_counter(HH_CNT_FORCE_CLOSES, 0);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_EVENTS_EARLY, 0);
  expect_counter(HH_CNT_EVENTS_COUNTED, 18);

  // Start again from idle at an ordinary origin
  normal.origin = 3_000_000;
  normal.window_len = 1_000;
  normal.lateness = 0;
  normal.idle_timeout = 0;
  normal.source_enable = 64'h1;
  normal.panes = 1;
  normal.threshold = 3;
  normal.top_k = 32;
  key_panes = '{0, 0, 1, 1};
  $display("drain_top_of_range: new run at origin %0d", normal.origin);
  start_run(normal);
  expect_cur_pane(0, "after the enable from idle");
  foreach (keys[index])
    push_key(script, keys[index], counts[index], normal.start_of(key_panes[index]), normal.window_len);
  send_script(script);
  close_pane(normal, 0, 0, 0);
  finish_run();
  expect_cur_pane(2, "after the second drain");
  corner_expect_reports(normal, keys, key_panes, counts, 0, 1, "run after the top");
  expect_counter(HH_CNT_PANES_CLOSED, 2);
  expect_counter(HH_CNT_SKIP_AHEADS, 0);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_EVENTS_COUNTED, 18);

  // The top must still refuse an enable whose boundaries do not fit
  normal.origin = TIME_TOP - 4_000;
  write_config(normal);
  reg_write_strobe(REG_CTRL, CTRL_ENABLE, 4'hF, response);
  expect_response(response, RESP_SLVERR, "enable with ORIGIN + 4 x length at 2^48");
  read_status(value);
  if ((value & (STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE | (7 << STATUS_REFUSE_LSB))) !=
      (STATUS_INIT_DONE | STATUS_IDLE | (4 << STATUS_REFUSE_LSB)))
    tb_error($sformatf("STATUS reads %h after the refused enable, expected REFUSE 4 on an idle engine", value));
  print_measured("drain_top_of_range");
  run_groupby();
endtask

// Drain written while a watermark that closes the empty current pane is still being taken
localparam int unsigned WM_FLIGHT_DELAYS[8] = '{0, 2, 8, 20, 40, 70, 100, 200};
localparam longint unsigned WM_FLIGHT_QUIET = 2_000;

task automatic test_drain_watermark_in_flight();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] status;
  longint unsigned done_records;
  longint unsigned done_cycle;
  longint pane;
  longint later_pane;
  int unsigned failed_delays = 0;
  deadline = cycle + 1_000_000;
  cfg.origin = 20_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 1;
  wait_init();

  foreach (WM_FLIGHT_DELAYS[index]) begin
    int unsigned delay = WM_FLIGHT_DELAYS[index];
    int unsigned errors_before = error_count;
    longint unsigned report_done = NEVER;
    start_run(cfg);

    // Close the empty pane 0 by watermarks from every source, then disable and drain
    push_watermarks(script, 0, 3, cfg.start_of(1) + 10);
    send_script(script, 1_000);
    repeat (delay) @(negedge clk);
    reg_write_ok(REG_CTRL, 0);
    ingest_on = 0;
    drain_run();
    wait_status(STATUS_DRAIN_DONE, STATUS_DRAIN_DONE, 20_000, "drain");
    done_records = output_records;
    done_cycle = cycle;
    read_cur_pane(pane);

    // Let the engine settle, then read it again
    repeat (WM_FLIGHT_QUIET) @(negedge clk);
    read_status(status);
    read_cur_pane(later_pane);
    foreach (model.handovers[position])
      if (model.handovers[position].pane == 0 && model.handovers[position].scan)
        report_done = model.handovers[position].done_cycle;
    $display("drain_watermark_in_flight: disable %0d cycles after the watermarks, CUR_PANE %0d at DRAIN_DONE and %0d later, %0d records after it, %0d report-ends, STATUS %h",
             delay, pane, later_pane, output_records - done_records, model.out_reports, status);

    // Check that the watermark close came before DRAIN_DONE and nothing moved after it. DRAIN_DONE comes
    // with IDLE, which needs the output stage empty, so no record may leave after it.
    if (pane != 1)
      tb_error($sformatf("delay %0d: CUR_PANE reads %0d at DRAIN_DONE, the watermark closes pane 0", delay, pane));
    if (later_pane != pane)
      tb_error($sformatf("delay %0d: CUR_PANE moved from %0d to %0d after DRAIN_DONE", delay, pane, later_pane));
    if (report_done == NEVER || report_done > done_cycle)
      tb_error($sformatf("delay %0d: the report of pane 0 %s, after DRAIN_DONE was read at cycle %0d", delay,
                         (report_done == NEVER) ? "never finished" : $sformatf("finished at cycle %0d", report_done),
                         done_cycle));
    if (output_records != done_records)
      tb_error($sformatf("delay %0d: %0d records, the last at cycle %0d, left after DRAIN_DONE was read at cycle %0d",
                         delay, output_records - done_records, last_output_cycle, done_cycle));

    // The watermark close of an empty pane still writes a report-end with no results, and the drain
    // then finds no slot with data and writes no report of its own. So pane 0 has the only report.
    if (model.out_reports != 1)
      tb_error($sformatf("delay %0d: %0d report-end records, expected the one of pane 0", delay, model.out_reports));
    expect_report(0, 0, 0, -1, $sformatf("delay %0d", delay));
    if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
      tb_error($sformatf("delay %0d: STATUS reads %h after the drain", delay, status));
    check_run();
    if (error_count != errors_before) failed_delays++;
  end
  $display("MEASURED drain_watermark_in_flight delays=%0d failed=%0d", $size(WM_FLIGHT_DELAYS), failed_delays);
  run_groupby();
endtask
