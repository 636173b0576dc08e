// Tests of the cases found in the review of the detailed design

localparam longint unsigned WALK_OFFSET = 100;
localparam int unsigned DRAIN_SWEEP = 12;
localparam longint unsigned RELEASE_HOLD = 3_000;
localparam int unsigned WAITING_BEATS = 12;

// Helpers, kept in a class so that each is compiled once
class review_steps;
  // Skip an empty counter ahead to a window with the watermark of its start
  static task automatic skip_to(du_config cfg, longint window);
    gtw_script_traffic script = new();
    for (int unsigned source = 0; source < NUM_SOURCES; source++)
      if (cfg.source_enabled(source)) script.push_lane(source % NUM_LANES,
                                                       make_du_watermark(source, cfg.start_of(window) + cfg.lateness));
    run_traffic(script, 5_000);
    wait_window_end(window - 1, 5_000);
    if (model.cur != window) tb_error($sformatf("the skip reached window %0d, expected %0d", model.cur, window));
  endtask

  // Window-end record that starts at a window, or -1
  static function automatic int find_end(longint window);
    foreach (model.ends[index]) if (model.ends[index].window == window) return index;
    return -1;
  endfunction

  static function automatic void expect_end(string label, int index, longint window, bit skip, longint covered,
                                            longint results, longint events);
    du_end_t item;
    if (index < 0 || index >= model.ends.size()) begin
      tb_error($sformatf("%s: no window-end record for window %0d", label, window));
      return;
    end
    item = model.ends[index];
    if (item.window != window || item.skip != skip || item.covered != covered || item.results != results ||
        item.events != events)
      tb_error($sformatf("%s: window-end %0d is window %0d skip %0d covering %0d with %0d results and %0d events, %s",
                         label, index, item.window, item.skip, item.covered, item.results, item.events,
                         $sformatf("expected window %0d skip %0d covering %0d with %0d results and %0d events",
                                   window, skip, covered, results, events)));
  endfunction

  static function automatic du_handover handover_of(longint window, bit scan);
    foreach (model.handovers[index])
      if (model.handovers[index].window == window && model.handovers[index].scan == scan) return model.handovers[index];
    return null;
  endfunction

  // Users in random banks, and their events in one window spread over campaigns
  static function automatic int unsigned push_window(gtw_script_traffic script, du_config cfg, longint window,
                                                     int unsigned campaigns[$], int unsigned users_each);
    int unsigned total = 0;
    foreach (campaigns[index]) begin
      bit [63:0] users[$];
      make_users(users_each, NUM_BANKS, users);
      push_users(script, campaigns[index], users, cfg.start_of(window), cfg.window_len);
      total += users_each;
    end
    return total;
  endfunction

  // The same on chosen lanes, each lane in order
  static function automatic int unsigned lane_window(du_lane_traffic lanes, du_config cfg, longint window,
                                                     int unsigned campaigns[$], int unsigned users_each,
                                                     int unsigned lane_first, int unsigned lane_count);
    int unsigned total = 0;
    foreach (campaigns[index]) begin
      bit [63:0] users[$];
      make_users(users_each, NUM_BANKS, users);
      foreach (users[position])
        lanes.push(lane_first + $urandom_range(lane_count - 1),
                   make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                                 16'(campaigns[index]), users[position],
                                 cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1))));
      total += users_each;
    end
    return total;
  endfunction

  static function automatic int unsigned parity_state(bit [31:0] status, int unsigned parity);
    return status[STATUS_PARITY0_LSB + 2 * parity +: 2];
  endfunction
endclass

// A watermark past windows 11 to 15 arrives while the walk of window 10 owns parity 0. Round 0 sends
// nothing else and then fills windows 16 and 17; round 1 sends events of windows 11 and 12 during the walk.
task automatic test_review_skip_during_flush();
  deadline = cycle + 600_000;
  wait_init();
  status_poll_on = 1;
  for (int unsigned round = 0; round < 2; round++) begin
    du_config cfg = du_steps::default_config();
    gtw_script_traffic script = new();
    du_lane_traffic lanes = new();
    du_handover walk;
    du_handover next;
    int unsigned events_10;
    int unsigned events_11 = 0;
    int unsigned events_12 = 0;
    int unsigned events_16 = 0;
    int unsigned events_17 = 0;
    int unsigned campaigns_10[$] = '{3, 100, 517, 1023};
    int unsigned campaigns_11[$] = '{4, 200};
    int unsigned campaigns_12[$] = '{5, 300, 1000};
    int unsigned skips = 0;
    int unsigned closes = 0;
    int position;
    longint covered_to;
    longint unsigned wm_accepted;
    bit [31:0] status;
    bit [31:0] current;
    cfg.window_len = 1_000;
    cfg.lateness = 0;
    cfg.source_enable = 64'h1;
    cfg.export_on = 1;
    $display("review_skip_during_flush %0d: skip to window 10 and fill it", round);
    start_run(cfg);
    review_steps::skip_to(cfg, 10);
    events_10 = review_steps::push_window(script, cfg, 10, campaigns_10, 300);
    run_traffic(script, 20_000);

    // Close window 10 and wait until its walk has run for a while
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
    push_watermarks(script, 0, 0, cfg.start_of(11) + cfg.lateness);
    run_traffic(script, 5_000);
    wait_handover(10, 5_000);
    walk = review_steps::handover_of(10, 1);
    if (walk == null) begin
      tb_error("review_skip_during_flush: no walk of window 10");
      break;
    end
    while (cycle + 1 < walk.cycle + WALK_OFFSET) @(negedge clk);

    // The watermark passes windows 11 to 15. In round 1 events of window 11 follow it on port 0, and events of
    // window 12 on port 1 wait for the release of parity 0.
    lanes.push(0, make_du_watermark(0, cfg.start_of(16) + cfg.lateness));
    if (round == 1) begin
      events_11 = review_steps::lane_window(lanes, cfg, 11, campaigns_11, 150, 0, 2);
      events_12 = review_steps::lane_window(lanes, cfg, 12, campaigns_12, 100, 2, 2);
    end
    source_probability = '{1.0, 1.0};
    traffic = lanes;
    source_run = 1;
    wm_accepted = model.ingest.wm_cycle[0];
    while (model.ingest.wm_cycle[0] == wm_accepted && cycle < walk.cycle + 2_000) @(negedge clk);
    wm_accepted = model.ingest.wm_cycle[0];
    $display("MEASURED review_skip_during_flush_%0d watermark_into_walk=%0d cycles", round, wm_accepted - walk.cycle);
    if (wm_accepted <= walk.cycle || walk.ended)
      tb_error($sformatf("review_skip_during_flush: the watermark came at cycle %0d, outside the walk from cycle %0d",
                         wm_accepted, walk.cycle));

    // While the walk owns parity 0 the close of window 11 waits and nothing skips
    read_status(status);
    reg_read_ok(REG_CUR_WINDOW, current);
    if (!walk.ended) begin
      if (current != 11 || review_steps::parity_state(status, 0) != TABLE_STATE_FLUSHING ||
          review_steps::parity_state(status, 1) != TABLE_STATE_OPEN || !status[11] || !status[12] || status[2])
        tb_error($sformatf("review_skip_during_flush: during the walk of window 10 CUR_WINDOW reads %0d and STATUS %h",
                           current, status));
    end else begin
      tb_error("review_skip_during_flush: the walk of window 10 ended before its STATUS could be read");
    end
    begin
      longint unsigned start = cycle;
      while (!lanes.finished() || source_pending[0] || source_pending[1]) begin
        @(negedge clk);
        if (cycle - start > 40_000) begin
          tb_error("review_skip_during_flush: the events sent during the walk were not taken");
          break;
        end
      end
      source_run = 0;
      source_probability = '{0.5, 0.5};
      repeat (2) @(negedge clk);
    end

    // Let every window up to 15 end, then fill the windows after the skip
    wait_window_end(15, 60_000);
    if (round == 0) begin
      int unsigned campaigns_16[$] = '{7, 8};
      int unsigned campaigns_17[$] = '{9};
      events_16 = review_steps::push_window(script, cfg, 16, campaigns_16, 120);
      events_17 = review_steps::push_window(script, cfg, 17, campaigns_17, 80);
      run_traffic(script, 20_000);
    end
    finish_run();

    // Window-end records in order: the walk of 10, the pending close of 11, then the rest
    position = review_steps::find_end(10);
    review_steps::expect_end("review_skip_during_flush", position, 10, 0, 1, campaigns_10.size(), events_10);
    review_steps::expect_end("review_skip_during_flush", position + 1, 11, 0, 1,
                             (round == 1) ? campaigns_11.size() : 0, events_11);
    next = review_steps::handover_of(11, 1);
    if (next == null || next.cycle <= walk.end_cycle)
      tb_error("review_skip_during_flush: window 11 was not handed over after the window-end record of window 10");
    foreach (model.handovers[index])
      if (model.handovers[index].cycle > walk.cycle && model.handovers[index].cycle <= walk.end_cycle)
        tb_error($sformatf("review_skip_during_flush: hand-over of window %0d (scan %0d) during the walk of window 10",
                           model.handovers[index].window, model.handovers[index].scan));
    if (!model.close_edge.exists(11) || model.close_edge[11] + 2 < walk.done_cycle)
      tb_error("review_skip_during_flush: window 11 closed before the flush of window 10 had finished");
    position += 2;
    covered_to = 12;
    if (round == 1) begin
      review_steps::expect_end("review_skip_during_flush", position, 12, 0, 1, campaigns_12.size(), events_12);
      position++;
      covered_to = 13;
    end

    // Windows up to 15 go by one skip or as empty closes, as the rules allow, and each exactly once
    while (covered_to < 16 && position < model.ends.size()) begin
      du_end_t item = model.ends[position];
      if (item.window != covered_to || item.events != 0 || item.results != 0 || item.window + item.covered > 16)
        tb_error($sformatf("review_skip_during_flush: window-end of window %0d covering %0d with %0d events after %0d",
                           item.window, item.covered, item.events, covered_to));
      if (item.skip) skips++;
      else closes++;
      covered_to = item.window + longint'(item.covered);
      position++;
    end
    if (covered_to != 16)
      tb_error($sformatf("review_skip_during_flush: the window-end records stop at window %0d, expected 16", covered_to));
    $display("MEASURED review_skip_during_flush_%0d after_window_11: skips=%0d empty_closes=%0d close_11_after_done=%0d",
             round, skips, closes, model.close_edge.exists(11) ? longint'(model.close_edge[11]) - longint'(walk.done_cycle) : -1);

    // Events after the skip count in their own windows
    if (round == 0) begin
      review_steps::expect_end("review_skip_during_flush", review_steps::find_end(16), 16, 0, 1, 2, events_16);
      review_steps::expect_end("review_skip_during_flush", review_steps::find_end(17), 17, 0, 1, 1, events_17);
    end
    print_measured($sformatf("review_skip_during_flush_%0d", round));
    expect_exact("review_skip_during_flush", last_counters[DU_CNT_RESULT_RECORDS]);
  end
  status_poll_on = 0;
  $display("MEASURED review_skip_during_flush status_reads=%0d", status_polls);
  run_groupby();
endtask

// Two events of the empty current window still in the user hash when ENABLE is cleared and DRAIN written,
// with the drain written from 3 to 14 cycles after their beat
task automatic test_review_drain_in_flight();
  deadline = cycle + 400_000;
  wait_init();
  for (int unsigned step = 0; step < DRAIN_SWEEP; step++) begin
    du_config cfg = du_steps::default_config();
    du_lane_traffic lanes = new();
    reg_answer_t disable_answer;
    reg_answer_t drain_answer;
    longint unsigned target;
    longint unsigned beat_cycle;
    longint unsigned done_cycle = NEVER;
    bit [15:0] campaign = 16'($urandom_range(DU_CAMPAIGNS - 1));
    bit [31:0] status;
    int errors_before = error_count;
    int position;
    cfg.source_enable = 64'h1;
    $display("review_drain_in_flight: disable %0d cycles after the beat of two events, then drain", step);
    start_run(cfg);

    // One beat of two events on port 0, and the disable taken a chosen number of cycles after it
    target = cycle + 20;
    lanes.push(0, make_du_event(TYPE_IMPRESSION, 1, campaign, {$urandom, $urandom}, cfg.start_of(0) + 10),
               target - step);
    lanes.push(1, make_du_event(TYPE_CLICK, 2, campaign, {$urandom, $urandom}, cfg.start_of(0) + 20), target - step);
    source_probability = '{1.0, 1.0};
    traffic = lanes;
    source_run = 1;
    forever begin
      @(posedge clk);
      #(SAMPLE_DELAY / 5);
      if (cycle + 1 >= target) break;
    end
    reg_write_raw(REG_CTRL, 0, 4'hF, disable_answer, 1);
    ingest_on = 0;
    source_run = 0;
    foreach (source_pending[port]) source_pending[port] = 0;
    if (disable_answer.response != RESP_OKAY) tb_error("review_drain_in_flight: the disable was refused");
    if (model.ingest.events_in != 2) begin
      tb_error($sformatf("review_drain_in_flight: %0d of the two events were taken before the disable",
                         model.ingest.events_in));
      break;
    end
    beat_cycle = model.ingest.du_events[1].cycle;

    // Drain at once, then poll STATUS until DRAIN_DONE
    model.note_drain(cycle);
    reg_write_raw(REG_CTRL, CTRL_DRAIN, 4'hF, drain_answer);
    if (drain_answer.response != RESP_OKAY) tb_error("review_drain_in_flight: the drain was refused");
    while (cycle < drain_answer.accept_cycle + 30_000) begin
      du_status_read_t read;
      read_status(status);
      read = model.status_reads[$];
      if (status[3]) begin
        int found = review_steps::find_end(0);
        if (found < 0 || model.ends[found].cycle > read.last)
          tb_error($sformatf("review_drain_in_flight: DRAIN_DONE read set in cycles %0d to %0d, before the window-end %s",
                             read.first, read.last, "record of window 0 had left"));
        done_cycle = read.last;
        break;
      end
    end
    if (done_cycle == NEVER) tb_error("review_drain_in_flight: DRAIN_DONE never rose");
    check_run(30_000);
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE, "STATUS after the drain");

    // The drain closed window 0 with both events in it
    position = review_steps::find_end(0);
    review_steps::expect_end("review_drain_in_flight", position, 0, 0, 1, 1, 2);
    if (model.ends.size() != 1)
      tb_error($sformatf("review_drain_in_flight: %0d window-end records, expected one", model.ends.size()));
    expect_exact("review_drain_in_flight", 1);
    $display("MEASURED review_drain_in_flight step=%0d disable_after_beat=%0d drain_after_beat=%0d %s", step,
             longint'(disable_answer.accept_cycle) - longint'(beat_cycle),
             longint'(drain_answer.accept_cycle) - longint'(beat_cycle),
             $sformatf("window_end_after_drain=%0d drain_done_by=%0d",
                       position >= 0 ? longint'(model.ends[position].cycle) - longint'(drain_answer.accept_cycle) : -1,
                       done_cycle == NEVER ? -1 : longint'(done_cycle) - longint'(drain_answer.accept_cycle)));
    if (error_count != errors_before) break;
  end
  print_measured("review_drain_in_flight");
  run_groupby();
endtask

// Drain with the current window 7 empty and data in window 8, with export off and on
task automatic test_review_drain_next_only();
  deadline = cycle + 200_000;
  wait_init();
  for (int unsigned round = 0; round < 2; round++) begin
    du_config cfg = du_steps::default_config();
    gtw_script_traffic script = new();
    int unsigned campaigns[$] = '{5, 66, 900};
    int unsigned events_8;
    du_handover close_7;
    du_handover close_8;
    cfg.window_len = 1_000;
    cfg.lateness = 0;
    cfg.source_enable = 64'h1;
    cfg.export_on = round;
    $display("review_drain_next_only: export %0d, skip to window 7, data in window 8 only", round);
    start_run(cfg);
    review_steps::skip_to(cfg, 7);
    events_8 = review_steps::push_window(script, cfg, 8, campaigns, 200);
    run_traffic(script, 20_000);
    status_poll_on = 1;
    finish_run();
    status_poll_on = 0;

    // The skip to 7, the empty close of 7, then window 8 with its results
    if (model.ends.size() != 3)
      tb_error($sformatf("review_drain_next_only: %0d window-end records, expected 3", model.ends.size()));
    review_steps::expect_end("review_drain_next_only", 0, 0, 1, 7, 0, 0);
    review_steps::expect_end("review_drain_next_only", 1, 7, 0, 1, 0, 0);
    review_steps::expect_end("review_drain_next_only", 2, 8, 0, 1, campaigns.size(), events_8);
    close_7 = review_steps::handover_of(7, 1);
    close_8 = review_steps::handover_of(8, 1);
    if (close_7 == null || close_8 == null || close_8.cycle < close_7.end_cycle)
      tb_error("review_drain_next_only: windows 7 and 8 were not handed over one after the other");
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE, "STATUS after the drain");
    expect_counter(DU_CNT_EXPORT_BEATS, round * DU_CAMPAIGNS * DU_EXPORT_BEATS);
    expect_counter(DU_CNT_WINDOWS_CLOSED, 3);
    expect_exact("review_drain_next_only", campaigns.size());
    print_measured($sformatf("review_drain_next_only_export%0d", round));
  end
  run_groupby();
endtask

// TREADY held low with the window-end record of window 0 at the port, while events of window 2 arrive
task automatic test_review_release_stall();
  du_config cfg = du_steps::default_config();
  gtw_script_traffic script = new();
  du_lane_traffic lanes = new();
  int unsigned campaigns[$] = '{1, 2, 300, 800, 1000};
  int unsigned events_0;
  du_handover walk;
  bit [31:0] status;
  bit [31:0] current;
  longint unsigned counted;
  longint unsigned hold_start;
  longint unsigned held_backpressure;
  longint unsigned release_cycle;
  longint unsigned end_cycle;
  longint unsigned last_flushing = 0;
  longint unsigned first_open = NEVER;
  int position;
  bit [63:0] users[$];
  deadline = cycle + 200_000;
  wait_init();
  $display("review_release_stall: window 0 with five campaigns, its window-end record held at the port");
  start_run(cfg);
  events_0 = review_steps::push_window(script, cfg, 0, campaigns, 250);
  run_traffic(script, 20_000);

  // Close window 0 with the output taking its results only
  status_poll_on = 1;
  status_poll_gap = 1;
  sink_budget = campaigns.size();
  repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 5_000);
  wait_handover(0, 5_000);
  walk = review_steps::handover_of(0, 1);
  begin
    longint unsigned start = cycle;
    while (!(m_tvalid === 1'b1 && m_tdata[7:0] == 8'(KIND_DU_WINDOW_END) && sink_budget == 0)) begin
      @(negedge clk);
      if (cycle - start > 20_000) begin
        tb_error("review_release_stall: the window-end record of window 0 never waited at the port");
        break;
      end
    end
  end
  if (model.out_results != campaigns.size())
    tb_error($sformatf("review_release_stall: %0d results left before the window-end record, expected %0d",
                       model.out_results, campaigns.size()));

  // Events of window 2 on port 0 while the record waits
  hold_start = cycle;
  make_users(2 * WAITING_BEATS, NUM_BANKS, users);
  foreach (users[index])
    lanes.push(index % 2, make_du_event(TYPE_IMPRESSION, 5, 16'd77, users[index], cfg.start_of(2) + 10 * index));
  source_probability = '{1.0, 1.0};
  held_backpressure = backpressure_cycles[0];
  traffic = lanes;
  source_run = 1;
  repeat (RELEASE_HOLD) @(negedge clk);

  // Parity 0 still flushing, no event of window 2 counted and port 0 held
  read_status(status);
  reg_read_ok(REG_CUR_WINDOW, current);
  reg_read_wide(REG_COUNTER + 12'(8 * DU_CNT_EVENTS_COUNTED), counted);
  if (review_steps::parity_state(status, 0) != TABLE_STATE_FLUSHING || !status[11] || !status[12] || status[2] ||
      current != 1)
    tb_error($sformatf("review_release_stall: STATUS reads %h and CUR_WINDOW %0d while the window-end record waits",
                       status, current));
  if (counted != events_0)
    tb_error($sformatf("review_release_stall: EVENTS_COUNTED reads %0d while held, window 0 had %0d events", counted,
                       events_0));
  held_backpressure = backpressure_cycles[0] - held_backpressure;
  if (held_backpressure == 0 || !source_pending[0] || s_tready[0] !== 1'b0)
    tb_error($sformatf("review_release_stall: port 0 was held for %0d cycles and reads TREADY %b", held_backpressure,
                       s_tready[0]));
  if (walk == null || walk.done_cycle != NEVER || model.next_window != 0 || m_tvalid !== 1'b1)
    tb_error("review_release_stall: the flush of window 0 ended while TREADY was low");

  // Let the record go
  $display("review_release_stall: TREADY high again after %0d cycles", cycle - hold_start);
  release_cycle = cycle;
  sink_budget = -1;
  wait_window_end(0, 1_000);
  position = review_steps::find_end(0);
  end_cycle = (position >= 0) ? model.ends[position].cycle : NEVER;
  begin
    longint unsigned start = cycle;
    while (!lanes.finished() || source_pending[0] || source_pending[1]) begin
      @(negedge clk);
      if (cycle - start > 5_000) begin
        tb_error("review_release_stall: the events of window 2 were not taken after the release");
        break;
      end
    end
  end
  source_run = 0;
  repeat (400) @(negedge clk);
  read_status(status);
  if (review_steps::parity_state(status, 0) != TABLE_STATE_OPEN)
    tb_error($sformatf("review_release_stall: STATUS reads %h after the release", status));
  reg_read_wide(REG_COUNTER + 12'(8 * DU_CNT_EVENTS_COUNTED), counted);
  if (counted != events_0 + users.size())
    tb_error($sformatf("review_release_stall: EVENTS_COUNTED reads %0d after the release, expected %0d", counted,
                       events_0 + users.size()));
  if (walk != null && walk.done_cycle < end_cycle)
    tb_error($sformatf("review_release_stall: flush done at cycle %0d, before the window-end record left at %0d",
                       walk.done_cycle, end_cycle));

  // Last read showing parity 0 flushing and first showing it open, from the cycles the reads were taken
  foreach (model.status_reads[index]) begin
    du_status_read_t read = model.status_reads[index];
    int unsigned state = review_steps::parity_state(read.value, 0);
    if (read.first < hold_start) continue;
    if (state == TABLE_STATE_FLUSHING && read.first + STATUS_LEAD > last_flushing) last_flushing = read.first + STATUS_LEAD;
    if (state == TABLE_STATE_OPEN && read.first + STATUS_LEAD > end_cycle && read.first + STATUS_LEAD < first_open)
      first_open = read.first + STATUS_LEAD;
  end
  status_poll_on = 0;
  status_poll_gap = 4;
  finish_run();
  review_steps::expect_end("review_release_stall", position, 0, 0, 1, campaigns.size(), events_0);
  review_steps::expect_end("review_release_stall", review_steps::find_end(2), 2, 0, 1, 1, users.size());
  expect_exact("review_release_stall", campaigns.size() + 1);
  print_measured("review_release_stall");
  $display("MEASURED review_release_stall hold=%0d port0_backpressure=%0d record_left_after_release=%0d %s",
           release_cycle - hold_start, held_backpressure, end_cycle - release_cycle,
           $sformatf("last_flushing_read=%0d first_open_read=%0d (cycles from the record leaving)",
                     longint'(last_flushing) - longint'(end_cycle), longint'(first_open) - longint'(end_cycle)));
  run_groupby();
endtask

// CTRL.CLEAR_COUNT in the middle of window 0
task automatic test_review_clear_count();
  du_config cfg = du_steps::default_config();
  gtw_script_traffic script = new();
  du_counters_t counts_before;
  du_counters_t counts_after;
  int unsigned events_first;
  int unsigned events_second;
  int unsigned events_next;
  int unsigned campaigns_first[$] = '{10, 20, 30};
  int unsigned campaigns_second[$] = '{10, 40};
  int unsigned campaigns_next[$] = '{50};
  deadline = cycle + 200_000;
  wait_init();
  $display("review_clear_count: counter clear in the middle of window 0");
  start_run(cfg);
  status_poll_on = 1;

  // First part of window 0, settled before the clear
  events_first = review_steps::push_window(script, cfg, 0, campaigns_first, 400);
  run_traffic(script, 20_000);
  repeat (DU_CLOSE_LATENCY + HANDOVER_LATENCY + 50) @(negedge clk);
  status_poll_on = 0;
  repeat (20) @(negedge clk);
  read_counters(counts_before);
  if (counts_before[DU_CNT_EVENTS_IN] != events_first || counts_before[DU_CNT_EVENTS_COUNTED] != events_first)
    tb_error($sformatf("review_clear_count: EVENTS_IN %0d and EVENTS_COUNTED %0d before the clear, expected %0d",
                       counts_before[DU_CNT_EVENTS_IN], counts_before[DU_CNT_EVENTS_COUNTED], events_first));

  // The event file keeps the counts of the whole run
  model.counter_base = counts_before;
  reg_write_ok(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_COUNT);
  read_counters(counts_after);
  foreach (counts_after[index])
    if (counts_after[index] != 0) tb_error($sformatf("review_clear_count: %s reads %0d after the clear", du_counter_name(index),
                                              counts_after[index]));
  expect_read(REG_CTRL, CTRL_ENABLE, "CTRL after the clear");
  status_poll_on = 1;

  // Rest of window 0 and some of window 1
  events_second = review_steps::push_window(script, cfg, 0, campaigns_second, 300);
  events_next = review_steps::push_window(script, cfg, 1, campaigns_next, 200);
  run_traffic(script, 20_000);
  close_window(cfg, 0, 0, 3);
  finish_run();
  status_poll_on = 0;

  // The window-end record counts the whole window, the counters only what came after the clear
  review_steps::expect_end("review_clear_count", review_steps::find_end(0), 0, 0, 1, 4, events_first + events_second);
  review_steps::expect_end("review_clear_count", review_steps::find_end(1), 1, 0, 1, 1, events_next);
  expect_counter(DU_CNT_EVENTS_IN, events_second + events_next);
  expect_counter(DU_CNT_EVENTS_COUNTED, events_second + events_next);
  expect_counter(DU_CNT_WINDOW_END_RECORDS, 2);
  expect_counter(DU_CNT_RESULT_RECORDS, 5);
  expect_counter(DU_CNT_WM_ACCEPTED, 4);
  expect_exact("review_clear_count", 5);
  print_measured("review_clear_count");
  $display("MEASURED review_clear_count window_end_events=%0d events_counted=%0d before_clear=%0d",
           events_first + events_second + events_next, last_counters[DU_CNT_EVENTS_COUNTED], events_first);
  run_groupby();
endtask
