// Drain tests

localparam int unsigned PENDING_BEATS = 10;
localparam longint unsigned PENDING_BEAT_DELAY = 100;
localparam longint unsigned PENDING_DRAIN_DELAYS[3] = '{20, 4_000, 8_000};
localparam longint unsigned TIME_TOP = 64'd1 << 48;
localparam int unsigned TOP_EVENTS = 6;

// Helpers, kept in a class so that each is compiled once
class drain_steps;
  // One event of a window at a random time in it, in the given campaign
  static function automatic bit [RECORD_W-1:0] window_event(du_config cfg, longint window, int unsigned campaign);
    return make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), 0, 16'(campaign), {$urandom, $urandom},
                         cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1)));
  endfunction

  // Offer lane traffic at full rate and wait until it is taken
  static task automatic offer_lanes(du_lane_traffic lanes, longint unsigned limit, string what);
    longint unsigned start = cycle;
    source_probability = '{1.0, 1.0};
    traffic = lanes;
    source_run = 1;
    while (!lanes.finished() || source_pending[0] || source_pending[1]) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: the beats were not taken within %0d cycles", what, limit));
        break;
      end
    end
    source_run = 0;
    source_probability = '{0.5, 0.5};
    repeat (2) @(negedge clk);
  endtask

  // Clear ENABLE and check that the ports stop
  static task automatic disable_ingest(string what);
    reg_write_ok(REG_CTRL, 0);
    ingest_on = 0;
    repeat (2) @(negedge clk);
    #(SAMPLE_DELAY);
    if (s_tready !== '0) tb_error($sformatf("%s: TREADY still high two cycles after the disable", what));
    @(negedge clk);
  endtask

  // Idle counter after a drain, with the current window where the drain left it
  static task automatic expect_drained(longint window, du_config cfg, string what);
    longint unsigned start;
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE, {what, ": STATUS after the drain"});
    expect_read(REG_CUR_WINDOW, 32'(window), {what, ": CUR_WINDOW after the drain"});
    reg_read_wide(REG_CUR_START_LO, start);
    if (start != (cfg.start_of(window) & MAX48))
      tb_error($sformatf("%s: CUR_START reads %0d after the drain, expected %0d", what, start,
                         cfg.start_of(window) & MAX48));
  endtask
endclass

// Events of window 3 force-close window 1 behind the flush of window 0 and wait in their lanes. The drain
// comes at several points of that flush and must take windows 0 to 3 out before DRAIN_DONE.
task automatic test_drain_pending_close();
  deadline = cycle + 400_000;
  wait_init();
  status_poll_on = 1;
  foreach (PENDING_DRAIN_DELAYS[step]) begin
    du_config cfg = du_steps::default_config();
    gtw_script_traffic script = new();
    du_lane_traffic lanes = new();
    int unsigned campaigns[$];
    bit seen_0[int unsigned];
    bit seen_1[int unsigned];
    bit seen_3[int unsigned];
    du_handover walk;
    du_handover next;
    longint unsigned beat_cycle;
    longint unsigned drain_cycle;
    int errors_before = error_count;
    bit [31:0] status;
    bit [31:0] current;
    cfg.window_len = 1_000;
    cfg.lateness = 0;
    cfg.source_enable = 64'h1;
    repeat (4) campaigns.push_back($urandom_range(DU_CAMPAIGNS - 1));
    $display("drain_pending_close: drain %0d cycles after the events of window 3", PENDING_DRAIN_DELAYS[step]);
    start_run(cfg);

    // Ten beats, each with one event of window 0 and one of window 1
    for (int unsigned beat = 0; beat < PENDING_BEATS; beat++) begin
      int unsigned campaign_0 = campaigns[$urandom_range(campaigns.size() - 1)];
      int unsigned campaign_1 = campaigns[$urandom_range(campaigns.size() - 1)];
      bit [RECORD_W-1:0] first = drain_steps::window_event(cfg, 0, campaign_0);
      bit [RECORD_W-1:0] second = drain_steps::window_event(cfg, 1, campaign_1);
      seen_0[campaign_0] = 1;
      seen_1[campaign_1] = 1;
      if ($urandom_range(1)) script.push_pair($urandom_range(1), first, second);
      else script.push_pair($urandom_range(1), second, first);
    end
    run_traffic(script, 5_000);

    // Close window 0 by the watermark and wait for its walk
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
    push_watermarks(script, 0, 0, cfg.start_of(1) + cfg.lateness);
    run_traffic(script, 5_000);
    wait_handover(0, 5_000);
    walk = review_steps::handover_of(0, 1);
    if (walk == null) begin
      tb_error("drain_pending_close: no walk of window 0");
      break;
    end

    // One beat on each port with four events of window 3, which force-close window 1 while the walk runs
    while (cycle + 1 < walk.cycle + PENDING_BEAT_DELAY) @(negedge clk);
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      int unsigned campaign = campaigns[$urandom_range(campaigns.size() - 1)];
      seen_3[campaign] = 1;
      lanes.push(lane, drain_steps::window_event(cfg, 3, campaign), cycle + 1);
    end
    drain_steps::offer_lanes(lanes, 1_000, "drain_pending_close");
    beat_cycle = model.ingest.du_events[$].cycle;
    if (model.ingest.events_in != 2 * PENDING_BEATS + NUM_LANES)
      tb_error($sformatf("drain_pending_close: %0d events taken, expected %0d", model.ingest.events_in,
                         2 * PENDING_BEATS + NUM_LANES));

    // Window 1 stays current while the walk owns parity 0
    read_status(status);
    reg_read_ok(REG_CUR_WINDOW, current);
    if (walk.done_cycle == NEVER &&
        (current != 1 || review_steps::parity_state(status, 0) != TABLE_STATE_FLUSHING || !status[12]))
      tb_error($sformatf("drain_pending_close: CUR_WINDOW reads %0d and STATUS %h during the walk of window 0",
                         current, status));

    // Disable and drain while the walk still runs
    while (cycle < beat_cycle + PENDING_DRAIN_DELAYS[step]) @(negedge clk);
    drain_steps::disable_ingest("drain_pending_close");
    drain_run();
    drain_cycle = model.ctrl_writes[$].first;
    if (walk.done_cycle <= drain_cycle)
      tb_error($sformatf("drain_pending_close: the walk of window 0 ended at cycle %0d, before the drain at %0d",
                         walk.done_cycle, drain_cycle));
    check_run(40_000);
    drain_steps::expect_drained(4, cfg, "drain_pending_close");

    // Window 0 and 1 with their events, window 2 empty, then window 3
    if (model.ends.size() != 4)
      tb_error($sformatf("drain_pending_close: %0d window-end records, expected 4", model.ends.size()));
    review_steps::expect_end("drain_pending_close", 0, 0, 0, 1, seen_0.size(), PENDING_BEATS);
    review_steps::expect_end("drain_pending_close", 1, 1, 0, 1, seen_1.size(), PENDING_BEATS);
    review_steps::expect_end("drain_pending_close", 2, 2, 0, 1, 0, 0);
    review_steps::expect_end("drain_pending_close", 3, 3, 0, 1, seen_3.size(), NUM_LANES);
    for (longint window = 1; window <= 3; window++) begin
      du_handover previous = review_steps::handover_of(window - 1, 1);
      next = review_steps::handover_of(window, 1);
      if (previous == null || next == null || next.cycle <= previous.end_cycle)
        tb_error($sformatf("drain_pending_close: window %0d was not handed over after the window-end record of %0d",
                           window, window - 1));
    end
    expect_counter(DU_CNT_FORCE_CLOSES, 1);
    expect_counter(DU_CNT_WINDOWS_CLOSED, 4);
    expect_counter(DU_CNT_EVENTS_COUNTED, 2 * PENDING_BEATS + NUM_LANES);
    expect_exact("drain_pending_close", seen_0.size() + seen_1.size() + seen_3.size());
    $display("MEASURED drain_pending_close step=%0d drain_into_walk=%0d walk_done_after_drain=%0d %s", step,
             drain_cycle - walk.cycle, longint'(walk.done_cycle) - longint'(drain_cycle),
             $sformatf("last_window_end_after_drain=%0d",
                       model.ends.size() != 0 ? longint'(model.ends[$].cycle) - longint'(drain_cycle) : -1));
    if (error_count != errors_before) break;
  end
  status_poll_on = 0;
  print_measured("drain_pending_close");
  run_groupby();
endtask

// A skip and a drain near the top of the 48-bit time range, then a run with a normal origin
task automatic test_drain_top_of_range();
  du_config cfg = du_steps::default_config();
  du_config normal = du_steps::default_config();
  gtw_script_traffic script = new();
  int unsigned campaigns[$];
  int unsigned normal_campaigns[$] = '{2, 400};
  bit seen_4[int unsigned];
  bit seen_5[int unsigned];
  int unsigned normal_events;
  deadline = cycle + 200_000;
  wait_init();
  status_poll_on = 1;
  cfg.window_len = 1_000;
  cfg.lateness = 300;
  cfg.origin = TIME_TOP - 9_007;
  cfg.source_enable = 64'h1;
  repeat (3) campaigns.push_back($urandom_range(DU_CAMPAIGNS - 1));
  $display("drain_top_of_range: origin %0d, skip to window 4", cfg.origin);
  start_run(cfg);

  // A watermark that skips the empty windows 0 to 3
  push_watermarks(script, 0, 0, TIME_TOP - 4_001);
  run_traffic(script, 5_000);
  wait_window_end(3, 5_000);
  if (model.cur != 4) tb_error($sformatf("drain_top_of_range: the skip reached window %0d, expected 4", model.cur));

  // Events of windows 4 and 5 at the last legal times
  for (int unsigned index = 0; index < TOP_EVENTS; index++) begin
    int unsigned campaign = campaigns[$urandom_range(campaigns.size() - 1)];
    seen_4[campaign] = 1;
    script.push_lane($urandom_range(NUM_LANES - 1),
                     make_du_event(TYPE_IMPRESSION, 0, 16'(campaign), {$urandom, $urandom}, TIME_TOP - 4_100));
    campaign = campaigns[$urandom_range(campaigns.size() - 1)];
    seen_5[campaign] = 1;
    script.push_lane($urandom_range(NUM_LANES - 1),
                     make_du_event(TYPE_CLICK, 0, 16'(campaign), {$urandom, $urandom}, TIME_TOP - 4_003));
  end
  if (cfg.window_of(TIME_TOP - 4_100) != 4 || cfg.window_of(TIME_TOP - 4_003) != 5)
    tb_error("drain_top_of_range: the event times are not in windows 4 and 5");
  run_traffic(script, 5_000);
  $display("drain_top_of_range: disable and drain from window 4");
  finish_run(40_000);
  drain_steps::expect_drained(6, cfg, "drain_top_of_range");
  if (model.ends.size() != 3)
    tb_error($sformatf("drain_top_of_range: %0d window-end records, expected 3", model.ends.size()));
  review_steps::expect_end("drain_top_of_range", 0, 0, 1, 4, 0, 0);
  review_steps::expect_end("drain_top_of_range", 1, 4, 0, 1, seen_4.size(), TOP_EVENTS);
  review_steps::expect_end("drain_top_of_range", 2, 5, 0, 1, seen_5.size(), TOP_EVENTS);
  expect_counter(DU_CNT_SKIP_AHEADS, 1);
  expect_exact("drain_top_of_range", seen_4.size() + seen_5.size());
  print_measured("drain_top_of_range");

  // An enable from idle with a normal origin and a short run
  $display("drain_top_of_range: run from origin 0");
  start_run(normal);
  normal_events = review_steps::push_window(script, normal, 0, normal_campaigns, 50);
  run_traffic(script, 5_000);
  finish_run(20_000);
  status_poll_on = 0;
  drain_steps::expect_drained(1, normal, "drain_top_of_range");
  if (model.ends.size() != 1)
    tb_error($sformatf("drain_top_of_range: %0d window-end records in the normal run, expected 1", model.ends.size()));
  review_steps::expect_end("drain_top_of_range", 0, 0, 0, 1, normal_campaigns.size(), normal_events);
  expect_exact("drain_top_of_range", normal_campaigns.size());
  print_measured("drain_top_of_range_normal");
  run_groupby();
endtask

// Drain written while a watermark that closes the empty current window is still being taken
localparam int unsigned WM_FLIGHT_DELAYS[8] = '{0, 2, 8, 20, 40, 70, 100, 200};
localparam longint unsigned WM_FLIGHT_QUIET = 2_000;

task automatic test_drain_watermark_in_flight();
  du_config cfg = du_steps::default_config();
  gtw_script_traffic script = new();
  bit [31:0] done_status;
  bit [31:0] status;
  bit [31:0] window;
  bit [31:0] later_window;
  longint unsigned done_records;
  longint unsigned done_cycle;
  int unsigned failed_delays = 0;
  deadline = cycle + 1_000_000;
  cfg.origin = 20_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  wait_init();

  foreach (WM_FLIGHT_DELAYS[index]) begin
    int unsigned delay = WM_FLIGHT_DELAYS[index];
    int unsigned errors_before = error_count;
    start_run(cfg);

    // Close the empty window 0 by watermarks from every source, then disable and drain
    push_watermarks(script, 0, 3, cfg.start_of(1) + 10);
    run_traffic(script, 1_000);
    repeat (delay) @(negedge clk);
    reg_write_ok(REG_CTRL, 0);
    ingest_on = 0;
    drain_run();
    wait_status(STATUS_DRAIN_DONE, STATUS_DRAIN_DONE, 20_000, "drain");
    done_status = model.status_reads[$].value;
    done_records = output_records;
    done_cycle = cycle;
    reg_read_ok(REG_CUR_WINDOW, window);

    // Let the counter settle, then read it again
    repeat (WM_FLIGHT_QUIET) @(negedge clk);
    read_status(status);
    reg_read_ok(REG_CUR_WINDOW, later_window);
    $display("drain_watermark_in_flight: disable %0d cycles after the watermarks, CUR_WINDOW %0d at DRAIN_DONE and %0d later, %0d records after it, %0d window-ends, STATUS %h at DRAIN_DONE and %h later",
             delay, window, later_window, output_records - done_records, model.ends.size(), done_status, status);

    // Check that the watermark close came before DRAIN_DONE and nothing moved after it. A flush ends only
    // once its window-end record has left the port, and the drain waits for every flush, so no record
    // may leave after DRAIN_DONE.
    if (window != 1)
      tb_error($sformatf("delay %0d: CUR_WINDOW reads %0d at DRAIN_DONE, the watermark closes window 0", delay,
                         window));
    if (later_window != window)
      tb_error($sformatf("delay %0d: CUR_WINDOW moved from %0d to %0d after DRAIN_DONE", delay, window,
                         later_window));
    if (done_status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
      tb_error($sformatf("delay %0d: STATUS reads %h at DRAIN_DONE, expected the drained idle value", delay,
                         done_status));
    if (output_records != done_records)
      tb_error($sformatf("delay %0d: %0d records, the last at cycle %0d, left after DRAIN_DONE was read at cycle %0d",
                         delay, output_records - done_records, last_output_cycle, done_cycle));

    // Window 0 is flushed like any other and writes only its window-end record. The drain then finds
    // no data and closes nothing.
    if (model.ends.size() != 1)
      tb_error($sformatf("delay %0d: %0d window-end records, expected the one of window 0", delay,
                         model.ends.size()));
    review_steps::expect_end($sformatf("delay %0d", delay), 0, 0, 0, 1, 0, 0);
    if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
      tb_error($sformatf("delay %0d: STATUS reads %h after the drain", delay, status));
    check_run();
    if (error_count != errors_before) failed_delays++;
  end
  $display("MEASURED drain_watermark_in_flight delays=%0d failed=%0d", $size(WM_FLIGHT_DELAYS), failed_delays);
  run_groupby();
endtask
