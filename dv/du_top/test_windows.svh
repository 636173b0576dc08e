// Watermark, force-close, drain and skip tests

localparam longint unsigned RACE_JUMP = 40;
localparam int unsigned RACE_BEFORE = 20;
localparam int unsigned RACE_AFTER = 12;
localparam int unsigned RACE_STEP = 1;

// Helpers, kept in a class so that each is compiled once
class window_steps;
  // One skip of RACE_JUMP windows from an empty, even window, with a straggler of that window accepted
  // offset cycles after the watermark (none when offset is negative). Returns the cycles from the
  // watermark to the change of the current window, and whether the straggler was counted.
  static task automatic race(du_config cfg, ref longint window, input int offset, output longint unsigned skip_delay,
                             output bit counted);
    du_lane_traffic lanes = new();
    longint unsigned send_cycle;
    longint unsigned wm_accept;
    longint unsigned counted_before;
    longint unsigned counted_after;
    bit [63:0] user = {$urandom, $urandom};
    wait_status(STATUS_IDLE | STATUS_DATA, STATUS_IDLE, 5_000, $sformatf("idle before the skip from window %0d", window));
    if (probe_has_data !== '0) tb_error($sformatf("banks show data %b before the skip from window %0d", probe_has_data, window));
    reg_read_wide(REG_COUNTER + 12'(8 * DU_CNT_EVENTS_COUNTED), counted_before);

    // The watermark on lane 0 and the straggler on lane 2 or 3, so that each port takes its record when due.
    // The watermark goes at the same phase of 64 cycles each time, because the tracker visits one source
    // per cycle and its phase moves the skip by up to 64 cycles.
    send_cycle = cycle + 4;
    send_cycle += (64 - send_cycle % 64) % 64;
    lanes.push(0, make_du_watermark(0, cfg.start_of(window + RACE_JUMP) + cfg.lateness), send_cycle);
    if (offset >= 0)
      lanes.push(2 + $urandom_range(1), make_du_event(TYPE_IMPRESSION, 7, 16'($urandom_range(DU_CAMPAIGNS - 1)), user,
                                                      cfg.start_of(window) + 500), send_cycle + offset);
    source_probability = '{1.0, 1.0};
    run_traffic(lanes, 2_000);
    wm_accept = model.ingest.wm_cycle[0];
    wait_window_end(window + RACE_JUMP - 1, 30_000);
    wait_output_quiet(64, 10_000);
    skip_delay = 0;
    if (model.close_edge.exists(window + RACE_JUMP - 1)) skip_delay = model.close_edge[window + RACE_JUMP - 1] - wm_accept;

    // A counted straggler has the flush of its own window
    reg_read_wide(REG_COUNTER + 12'(8 * DU_CNT_EVENTS_COUNTED), counted_after);
    counted = counted_after != counted_before;
    if (counted && !(model.events_of_window.exists(window) && model.events_of_window[window] == 1))
      tb_error($sformatf("the straggler of window %0d was counted, but window %0d has no window-end counting it",
                         window, window));
    if (!counted && model.events_of_window.exists(window))
      tb_error($sformatf("window %0d was flushed, but its straggler was not counted", window));
    window += RACE_JUMP;
  endtask
endclass

// Stragglers around a skip, then skewed and stalled watermarks, a force-close during a flush and a drain
task automatic test_watermarks();
  du_config cfg = du_steps::default_config();
  du_stream_traffic stream = new();
  gtw_script_traffic script = new();
  longint window = 0;
  longint unsigned skip_delay;
  longint unsigned calibrated;
  bit counted;
  int counted_total = 0;
  int late_total = 0;
  bit [31:0] status;
  deadline = cycle + 800_000;
  wait_init();
  status_poll_on = 1;

  // Stragglers in the cycles around the skip's watermark, one skip each
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.source_enable = 64'h1;
  cfg.export_on = 1;
  start_run(cfg);
  window_steps::race(cfg, window, -1, calibrated, counted);
  $display("MEASURED watermarks_race skip_after_watermark=%0d cycles", calibrated);
  if (calibrated == 0) tb_error("watermarks: the watermark without a straggler gave no skip");
  for (int offset = int'(calibrated) - RACE_BEFORE; offset <= int'(calibrated) + RACE_AFTER; offset += RACE_STEP) begin
    longint from = window;
    if (offset < 0) continue;
    window_steps::race(cfg, window, offset, skip_delay, counted);
    if (counted) counted_total++;
    else late_total++;
    $display("MEASURED watermarks_race window=%0d offset=%0d outcome=%s window_change=%0d", from, offset,
             counted ? "counted" : "late", skip_delay);
  end
  window_steps::race(cfg, window, 0, skip_delay, counted);
  if (counted) counted_total++;
  else late_total++;
  if (!counted) tb_error("watermarks: a straggler sent with the watermark was not counted in its window");
  if (counted_total == 0 || late_total == 0)
    tb_error($sformatf("watermarks: the stragglers gave %0d counted and %0d late, the sweep missed the skip",
                       counted_total, late_total));
  finish_run();
  print_measured("watermarks_race");
  $display("MEASURED watermarks_race counted=%0d late=%0d skip_aheads=%0d", counted_total, late_total,
           last_counters[DU_CNT_SKIP_AHEADS]);

  // Sixteen sources with skew, one of them stalls, idles out and rejoins
  cfg = du_steps::default_config();
  cfg.window_len = 12_000;
  cfg.lateness = 300;
  cfg.source_enable = 64'hFFFF;
  cfg.tick_period = 256;
  cfg.idle_timeout = 4;
  start_run(cfg);
  stream.events_left = 40_000;
  stream.time_base = cfg.origin + 50;
  stream.cycle_base = cycle + 1;
  stream.jitter = 50;
  stream.start_watermarks(16, 128, cycle + 1);
  foreach (stream.wm_skew[source]) stream.wm_skew[source] = 20 * source;
  stream.wm_stop[5] = cycle + 2_000;
  stream.wm_resume[5] = cycle + 6_000;
  stream.campaign_zipf = null;
  for (int unsigned campaign = 0; campaign < 300; campaign++) stream.campaigns.push_back(16'($urandom_range(1023)));
  $display("watermarks: 40,000 events with 16 skewed sources, source 5 stalls");
  run_traffic(stream, 100_000);

  // Close the window of the stream and, during its flush, fill the next two windows on port 0 and send an
  // event three windows ahead on port 1. The events two windows ahead wait for the release and hold port 0,
  // so the future event must use the other port to reach the end of its lane while the flush runs.
  begin
    longint current = model.cur;
    du_lane_traffic next_fill = new();
    du_lane_traffic wait_fill = new();
    du_handover walk = null;
    bit [63:0] users[$];
    bit [31:0] window_read;
    longint unsigned future_accepted = NEVER;
    longint unsigned start;
    int unsigned scanned;
    longint unsigned expected_events[3];
    int unsigned future_lane = 2 + $urandom_range(1);
    make_users(600, NUM_BANKS, users);
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
    push_watermarks(script, 0, 15, cfg.start_of(current + 1) + cfg.lateness);
    run_traffic(script, 5_000);
    wait_handover(current, 20_000);
    foreach (model.handovers[index])
      if (model.handovers[index].window == current && model.handovers[index].scan) walk = model.handovers[index];
    repeat (200) @(negedge clk);
    read_status(status);
    if (walk == null || !status[11])
      tb_error($sformatf("watermarks: no flush of window %0d under way after the close (STATUS %h)", current, status));

    // Events of window current + 1 count at once. The gap after them keeps them clear of the close latency.
    foreach (users[index])
      next_fill.push($urandom_range(1),
                     make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15), 16'd11, users[index],
                                   cfg.start_of(current + 1) + $urandom_range(32'(cfg.window_len - 1))));
    run_traffic(next_fill, 10_000);
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);

    // Events of window current + 2 wait on port 0, the future event follows them on port 1
    foreach (users[index])
      wait_fill.push($urandom_range(1),
                     make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15), 16'd12, users[index],
                                   cfg.start_of(current + 2) + $urandom_range(32'(cfg.window_len - 1))));
    wait_fill.push(future_lane, make_du_event(TYPE_CLICK, 3, 16'd13, users[0], cfg.start_of(current + 3) + 10),
                   cycle + 64);
    $display("watermarks: force-close of window %0d during the flush of window %0d, future event on lane %0d",
             current + 1, current, future_lane);
    traffic = wait_fill;
    source_run = 1;
    start = cycle;
    scanned = model.ingest.du_events.size();
    while (future_accepted == NEVER && cycle - start < 2_000) begin
      @(negedge clk);
      for (; scanned < model.ingest.du_events.size(); scanned++)
        if (model.ingest.du_events[scanned].window == current + 3)
          future_accepted = model.ingest.du_events[scanned].cycle;
    end

    // The close that the future event asks for is pending until the flush ends
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
    reg_read_ok(REG_CUR_WINDOW, window_read);
    if (future_accepted == NEVER || walk == null || walk.done_cycle != NEVER)
      tb_error("watermarks: the future event did not reach its lane's end while the flush ran");
    else if (window_read != current + 1)
      tb_error($sformatf("watermarks: CUR_WINDOW reads %0d during the flush of window %0d, the force-close must wait",
                         window_read, current));
    while (!wait_fill.finished() || source_pending[0] || source_pending[1]) begin
      @(negedge clk);
      if (cycle - start > 40_000) begin
        tb_error("watermarks: the events sent during the flush were not taken");
        break;
      end
    end
    source_run = 0;
    repeat (2) @(negedge clk);
    wait_window_end(current + 1, 40_000);
    finish_run();

    // One force-close, taken when the flush ended, and every event in its own window
    print_measured("watermarks_skew");
    expect_counter(DU_CNT_FORCE_CLOSES, 1);
    if (walk != null && model.close_edge.exists(current + 1)) begin
      if (model.close_edge[current + 1] > walk.done_cycle + 2)
        tb_error($sformatf("watermarks: window %0d closed at cycle %0d, the flush of window %0d ended at cycle %0d",
                           current + 1, model.close_edge[current + 1], current, walk.done_cycle));
      $display("MEASURED watermarks_force request_before_done=%0d close_after_done=%0d",
               longint'(walk.done_cycle) - longint'(future_accepted),
               longint'(model.close_edge[current + 1]) - longint'(walk.done_cycle));
    end else begin
      tb_error($sformatf("watermarks: window %0d was not closed", current + 1));
    end
    foreach (expected_events[offset]) expected_events[offset] = 0;
    foreach (model.ingest.du_events[index])
      if (model.ingest.du_events[index].window > current && model.ingest.du_events[index].window <= current + 3)
        expected_events[model.ingest.du_events[index].window - current - 1]++;
    foreach (expected_events[offset]) begin
      longint window = current + 1 + offset;
      if (!model.events_of_window.exists(window) || model.events_of_window[window] != expected_events[offset])
        tb_error($sformatf("watermarks: window %0d counts %0d events, %0d were sent for it", window,
                           model.events_of_window.exists(window) ? model.events_of_window[window] : 0,
                           expected_events[offset]));
    end
  end
  $display("MEASURED watermarks_skew windows_closed=%0d late=%0d wm_accepted=%0d regressed=%0d backpressure=%0d/%0d",
           last_counters[DU_CNT_WINDOWS_CLOSED], last_counters[DU_CNT_EVENTS_LATE], last_counters[DU_CNT_WM_ACCEPTED],
           last_counters[DU_CNT_WM_REGRESSED], last_counters[DU_CNT_BACKPRESSURE_PORT0],
           last_counters[DU_CNT_BACKPRESSURE_PORT1]);
  status_poll_on = 0;
  $display("MEASURED watermarks status_reads=%0d", status_polls);
  run_groupby();
endtask
