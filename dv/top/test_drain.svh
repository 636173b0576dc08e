// Drain with records inside the block

localparam int unsigned DRAIN_DISABLE_DELAYS = 3;
localparam int unsigned DRAIN_REQUEST_DELAYS = 16;
localparam int unsigned DRAIN_HELD_ROUNDS = 16;
localparam int unsigned DRAIN_FLUSH_EVENTS = 100;
localparam longint unsigned DRAIN_WRITE_LIMIT = 200;
localparam longint unsigned DRAIN_DONE_LIMIT = 20_000;

// Cycles of one round, taken at the rising edge of each handshake
typedef struct {
  longint unsigned beat;
  longint unsigned disable_write;
  longint unsigned drain_write;
  bit [1:0] disable_response;
  bit [1:0] drain_response;
} drain_timing_t;

// Helpers, kept in a class so that each is compiled once
class drain_steps;
  static function automatic bit [RECORD_W-1:0] window_event(gtw_config cfg, longint window);
    return make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15), $urandom,
                      cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1)), $urandom);
  endfunction

  // One beat on each chosen port, all of it in the current window unless next_record puts record 1 in the next
  static function automatic int unsigned push_beats(gtw_script_traffic script, gtw_config cfg, longint current,
                                                    bit [1:0] ports, bit next_record);
    int unsigned events = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!ports[port]) continue;
      script.push_pair(port, window_event(cfg, current), window_event(cfg, next_record ? current + 1 : current));
      events += 2;
    end
    return events;
  endfunction

  // A beat of the next window on each chosen port, which waits in its lanes for the running flush, and behind
  // it a beat of the current window
  static function automatic int unsigned push_held_beats(gtw_script_traffic script, gtw_config cfg, longint current,
                                                         bit [1:0] ports);
    int unsigned events = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!ports[port]) continue;
      script.push_pair(port, window_event(cfg, current + 1), window_event(cfg, current + 1));
      script.push_pair(port, window_event(cfg, current), window_event(cfg, current));
      events += 4;
    end
    return events;
  endfunction

  // Fill window 0 and close it by the watermark rule, so that its flush runs when the next beats arrive
  static task automatic start_flush(gtw_config cfg, output int unsigned events);
    gtw_script_traffic script = new();
    bit [31:0] keys[$];
    longint window = 0;
    make_keys(DRAIN_FLUSH_EVENTS, keys);
    push_events(script, DRAIN_FLUSH_EVENTS, cfg.start_of(0), cfg.window_len, keys);
    run_traffic(script, 10_000);
    push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
    run_traffic(script, 1_000);
    for (int unsigned tries = 0; tries < 200 && window == 0; tries++) read_cur_window(window);
    if (window != 1) tb_error($sformatf("CUR_WINDOW reads %0d after the watermark close, expected 1", window));
    events = DRAIN_FLUSH_EVENTS;
  endtask

  // Offer the beats, write CTRL = 0 disable_delay cycles and CTRL.DRAIN drain_delay cycles after them. The
  // write channel is driven here instead of through the write master, so that the drain follows the disable
  // in the first cycle the register port allows. A write is held until the one before it is taken.
  static task automatic beat_then_drain(gtw_script_traffic script, bit [1:0] ports, int unsigned disable_delay,
                                        int unsigned drain_delay, output drain_timing_t timing,
                                        input longint unsigned limit = DRAIN_WRITE_LIMIT);
    bit [31:0] data[2] = '{32'h0, CTRL_DRAIN};
    int unsigned offset[2];
    longint unsigned taken[2] = '{0, 0};
    int current = -1;
    int unsigned next = 0;
    bit address_done = 0;
    bit data_done = 0;
    bit [1:0] responses[$];
    offset[0] = disable_delay;
    offset[1] = drain_delay;
    timing = '{default: 0};

    // Start from an idle write master
    while (write_served != write_issued || write_requests.size() != 0) @(negedge clk);
    @(negedge clk);
    #(2 * SAMPLE_DELAY);
    source_probability = '{1.0, 1.0};
    traffic = script;
    source_run = 1;

    for (int unsigned step = 0; responses.size() < 2; step++) begin
      @(negedge clk);

      // Drop the valids of a finished handshake, then present the next write once it is due
      if (current >= 0) begin
        if (address_done) axil_awvalid = 1'b0;
        if (data_done) axil_wvalid = 1'b0;
        if (address_done && data_done) current = -1;
      end
      if (current < 0 && next < 2 && step >= offset[next]) begin
        if (next == 1) model.note_drain(cycle);
        axil_awaddr = REG_CTRL;
        axil_awvalid = 1'b1;
        axil_wdata = data[next];
        axil_wstrb = 4'hF;
        axil_wvalid = 1'b1;
        address_done = 0;
        data_done = 0;
        current = next;
        next++;
      end

      // Sample the handshakes of the coming edge
      #(SAMPLE_DELAY);
      if (step == 0) begin
        for (int unsigned port = 0; port < NUM_PORTS; port++)
          if (ports[port] && !(s_tvalid[port] && s_tready[port]))
            tb_error($sformatf("cycle %0d: the beat on port %0d was not taken when offered", cycle + 1, port));
        timing.beat = cycle + 1;
      end
      if (current >= 0 && !(address_done && data_done)) begin
        if (axil_awvalid && axil_awready) address_done = 1;
        if (axil_wvalid && axil_wready) data_done = 1;
        if (address_done && data_done) taken[current] = cycle + 1;
      end
      if (axil_bvalid && axil_bready) responses.push_back(axil_bresp);
      if (step > limit) begin
        tb_error("the disable and drain writes did not complete");
        break;
      end
    end

    @(negedge clk);
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    source_run = 0;
    for (int unsigned wait_cycles = 0; source_pending[0] || source_pending[1]; wait_cycles++) begin
      if (wait_cycles > DRAIN_WRITE_LIMIT) begin
        tb_error("a beat was still offered after the drain");
        break;
      end
      @(negedge clk);
    end
    timing.disable_write = taken[0];
    timing.drain_write = taken[1];
    if (responses.size() == 2) begin
      timing.disable_response = responses[0];
      timing.drain_response = responses[1];
    end
  endtask

  // Poll STATUS from the drain on and return the cycle and the output count of the first read with DRAIN_DONE set
  static task automatic wait_drain_done(string label, output longint unsigned done_cycle,
                                        output longint unsigned done_beats);
    bit [31:0] status;
    longint unsigned start = cycle;
    done_cycle = 0;
    done_beats = 0;
    forever begin
      read_status(status);
      if ((status & STATUS_DRAIN_DONE) != 0) begin
        done_cycle = read_done_cycle;
        done_beats = model.out_beats;
        return;
      end
      if (cycle - start > DRAIN_DONE_LIMIT) begin
        tb_error($sformatf("%s: DRAIN_DONE not set within %0d cycles (STATUS %h)", label, DRAIN_DONE_LIMIT,
                           status));
        return;
      end
    end
  endtask

  // The window-end record of the last drained window has left the port by the read that shows DRAIN_DONE.
  // Returns how many cycles it left before that read.
  static function automatic longint window_end_lead(longint window, longint unsigned done_cycle,
                                                    longint unsigned done_beats, string label);
    if (!model.window_end_beat.exists(window)) begin
      tb_error($sformatf("%s: DRAIN_DONE read set at cycle %0d, and window %0d has no window-end record", label,
                         done_cycle, window));
      return 0;
    end
    if (model.window_end_beat[window] > done_beats)
      tb_error($sformatf("%s: window-end of window %0d is record %0d, DRAIN_DONE read set after record %0d", label,
                         window, model.window_end_beat[window], done_beats));
    return longint'(done_cycle) - longint'(model.window_end_cycle[window]);
  endfunction

  // Idle, quiet output, every counter against the model and every event in a result of its window
  static task automatic check_round(int unsigned events, longint unsigned closes, string label);
    counters_t counter;
    bit [31:0] value;
    wait_status(STATUS_DRAIN_DONE | STATUS_IDLE, STATUS_DRAIN_DONE | STATUS_IDLE, DRAIN_DONE_LIMIT, label);
    wait_output_quiet(300, DRAIN_DONE_LIMIT);
    reg_read_ok(REG_CUR_WINDOW, value);
    model.check_drained(longint'(value), label);
    read_counters(counter);
    if (counter[CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
        counter[CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
      tb_error($sformatf("%s: BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d", label,
                         counter[CNT_BACKPRESSURE_PORT0], counter[CNT_BACKPRESSURE_PORT1], backpressure_cycles[0],
                         backpressure_cycles[1]));
    model.final_check(counter);
    last_counters = counter;
    expect_counter(CNT_EVENTS_IN, events);
    expect_counter(CNT_EVENTS_COUNTED, events);
    expect_counter(CNT_EVENTS_LATE, 0);
    expect_counter(CNT_EVENTS_EARLY, 0);
    expect_counter(CNT_CORRECTION_RECORDS, 0);
    expect_counter(CNT_WINDOWS_CLOSED, closes);
    expect_counter(CNT_FORCE_CLOSES, 0);
    expect_counter(CNT_SKIP_AHEADS, 0);
    if (model.covered_upto != longint'(closes))
      tb_error($sformatf("%s: window-end records cover up to %0d, expected %0d", label, model.covered_upto, closes));
    expect_cur_window(longint'(closes), label);
  endtask
endclass

// Beats of the empty current window, a disable in the same cycle or up to two later, and a drain up to 15
// cycles after the beats, so that the drain arrives while the records are still in the ports, lanes, queues or
// banks. In the held rounds window 0 is flushing and a beat of window 2 waits in its lanes with a beat of
// window 1 behind it. Each round re-enables from idle, and a failed round is ended by a reset so that the
// sweep goes on.
task automatic test_drain_in_flight();
  gtw_config cfg = new();
  int unsigned rounds = DRAIN_DISABLE_DELAYS * DRAIN_REQUEST_DELAYS + DRAIN_HELD_ROUNDS;
  int unsigned failed_rounds = 0;
  int unsigned failed_held = 0;
  longint unsigned nearest_drain = '1;
  longint lead_min = 64'h7FFF_FFFF_FFFF_FFFF;
  deadline = cycle + 3_000_000;
  cfg.origin = 2_000_000;
  cfg.window_len = 10_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  wait_init();

  for (int unsigned round = 0; round < rounds; round++) begin
    gtw_script_traffic script = new();
    drain_timing_t timing;
    bit held = round >= DRAIN_DISABLE_DELAYS * DRAIN_REQUEST_DELAYS;
    int unsigned disable_delay = held ? round % DRAIN_DISABLE_DELAYS : round / DRAIN_REQUEST_DELAYS;
    int unsigned drain_delay = round % DRAIN_REQUEST_DELAYS;
    bit [1:0] ports = 2'(round % 3 + 1);
    bit next_record = !held && (round % 7 == 3);
    longint current = 0;
    longint unsigned closes;
    int unsigned errors_before = error_count;
    int unsigned events = 0;
    int unsigned beat_events;
    longint unsigned done_cycle;
    longint unsigned done_beats;
    longint lead;
    string label;
    label = $sformatf("round %0d", round);

    // Enable from idle, then the beats, the disable and the drain
    start_run(cfg);
    if (held) begin
      drain_steps::start_flush(cfg, events);
      current = 1;
      beat_events = drain_steps::push_held_beats(script, cfg, current, ports);
      closes = 3;
    end else begin
      beat_events = drain_steps::push_beats(script, cfg, current, ports, next_record);
      closes = next_record ? 2 : 1;
    end
    events += beat_events;
    drain_steps::beat_then_drain(script, ports, disable_delay, drain_delay, timing);
    expect_response(timing.disable_response, RESP_OKAY, $sformatf("%s: disable", label));
    expect_response(timing.drain_response, RESP_OKAY, $sformatf("%s: drain", label));
    if (timing.disable_write < timing.beat)
      tb_error($sformatf("%s: disable taken at cycle %0d, before the beat at %0d", label, timing.disable_write,
                         timing.beat));
    if (model.events_in != events)
      tb_error($sformatf("%s: %0d events taken by the ports, %0d sent", label, model.events_in, events));
    drain_steps::wait_drain_done(label, done_cycle, done_beats);
    drain_steps::check_round(events, closes, label);
    lead = drain_steps::window_end_lead(longint'(closes) - 1, done_cycle, done_beats, label);

    $display("drain_in_flight: %s, %0d events on ports %b%s, disable +%0d, drain +%0d cycles after the beat, done +%0d, window-end %0d cycles before the read: %s",
             label, beat_events, ports, held ? " held behind a flush" : next_record ? " with the next window" : "",
             timing.disable_write - timing.beat, timing.drain_write - timing.beat, done_cycle - timing.beat, lead,
             error_count == errors_before ? "passed" : "FAILED");
    if (timing.drain_write - timing.beat < nearest_drain) nearest_drain = timing.drain_write - timing.beat;
    if (lead < lead_min) lead_min = lead;

    // End a failed round by a reset
    if (error_count != errors_before) begin
      failed_rounds++;
      if (held) failed_held++;
      model.abort_run();
      reset_dut();
      wait_init();
    end
  end

  $display("MEASURED drain_in_flight rounds=%0d failed=%0d held_failed=%0d nearest_drain=%0d cycles window_end_lead_min=%0d cycles",
           rounds, failed_rounds, failed_held, nearest_drain, lead_min);
  run_groupby();
endtask

// Drain behind a pending close, at the top of the time range and with the output held

localparam int unsigned PENDING_BEATS = 10;
localparam longint unsigned PENDING_GAP = 100;
localparam int unsigned HELD_KEYS = 20;
localparam longint unsigned HELD_CYCLES = 4_000;
localparam longint unsigned TIME_TOP = 64'h1_0000_0000_0000;

class drain_end_steps;
  static function automatic bit [RECORD_W-1:0] keyed_event(bit [31:0] key, longint unsigned time_ms);
    return make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15), key, time_ms, $urandom);
  endfunction

  // Idle after the drain, with the output quiet, STATUS and CUR_WINDOW as the drain rule gives them
  static task automatic expect_drained(longint window, string label);
    bit [31:0] value;
    wait_status(STATUS_DRAIN_DONE | STATUS_IDLE, STATUS_DRAIN_DONE | STATUS_IDLE, DRAIN_DONE_LIMIT,
                $sformatf("%s: idle after the drain", label));
    wait_output_quiet(300, DRAIN_DONE_LIMIT);
    reg_read_ok(REG_STATUS, value);
    if (value != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
      tb_error($sformatf("%s: STATUS reads %h after the drain, expected %h", label, value,
                         STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE));
    reg_read_ok(REG_CUR_WINDOW, value);
    model.check_drained(longint'(value), label);
    if (longint'(value) != window)
      tb_error($sformatf("%s: CUR_WINDOW reads %0d after the drain, expected %0d", label, value, window));
  endtask

  // Counters against the model, with the closes, results and window-end records of the run
  static task automatic check_windows(longint unsigned events, longint unsigned closes, longint unsigned force_closes,
                                      longint unsigned skips, longint unsigned results[longint], string label);
    counters_t counter;
    read_counters(counter);
    if (counter[CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
        counter[CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
      tb_error($sformatf("%s: BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d", label,
                         counter[CNT_BACKPRESSURE_PORT0], counter[CNT_BACKPRESSURE_PORT1], backpressure_cycles[0],
                         backpressure_cycles[1]));
    model.final_check(counter);
    last_counters = counter;
    expect_counter(CNT_EVENTS_IN, events);
    expect_counter(CNT_EVENTS_COUNTED, events);
    expect_counter(CNT_RESULT_RECORDS, events);
    expect_counter(CNT_CORRECTION_RECORDS, 0);
    expect_counter(CNT_WINDOWS_CLOSED, closes);
    expect_counter(CNT_FORCE_CLOSES, force_closes);
    expect_counter(CNT_SKIP_AHEADS, skips);
    if (model.out_skips != skips)
      tb_error($sformatf("%s: %0d window-end records with the skip flag, expected %0d", label, model.out_skips, skips));
    foreach (model.window_results[window])
      if (!results.exists(window))
        tb_error($sformatf("%s: window %0d has %0d results, expected none", label, window,
                           model.window_results[window]));
    foreach (results[window]) begin
      longint unsigned seen = model.window_results.exists(window) ? model.window_results[window] : 0;
      if (seen != results[window])
        tb_error($sformatf("%s: window %0d has %0d results, expected %0d", label, window, seen, results[window]));
    end
  endtask
endclass

// Ten beats of windows 0 and 1, a watermark close of window 0, and 100 cycles later four events of window 3
// that force-close window 1 while the flush of window 0 runs. The disable and the drain follow at a sweep of
// delays, so the drain always finds that close pending and the four events waiting in their lanes for table 1.
// Each round starts from idle and a failed round ends with a reset.
task automatic test_drain_pending_close();
  gtw_config cfg = new();
  int unsigned delays[$] = '{0, 1, 2, 3, 4, 6, 8, 12, 16, 32, 64, 100, 150, 200, 300, 400, 600, 800, 1000, 1100, 1200};
  int unsigned failed_rounds = 0;
  deadline = cycle + 3_000_000;
  cfg.origin = 0;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();

  foreach (delays[round]) begin
    gtw_script_traffic script = new();
    bit [31:0] keys[$];
    longint unsigned results[longint];
    drain_timing_t timing;
    longint window = 0;
    longint unsigned done_cycle;
    longint unsigned done_beats;
    int unsigned errors_before = error_count;
    string label = $sformatf("delay %0d", delays[round]);

    // Fill windows 0 and 1 and close window 0 by the watermark
    start_run(cfg);
    make_keys(2 * PENDING_BEATS + 4, keys);
    for (int unsigned beat = 0; beat < PENDING_BEATS; beat++)
      script.push_pair($urandom_range(1),
                       drain_end_steps::keyed_event(keys[beat], cfg.start_of(0) + $urandom_range(999)),
                       drain_end_steps::keyed_event(keys[PENDING_BEATS + beat], cfg.start_of(1) + $urandom_range(999)));
    run_traffic(script, 2_000);
    script.push_lane(0, make_watermark(0, cfg.start_of(1)));
    run_traffic(script, 1_000);
    for (int unsigned tries = 0; tries < 200 && window == 0; tries++) read_cur_window(window);
    if (window != 1) tb_error($sformatf("%s: CUR_WINDOW reads %0d after the watermark, expected 1", label, window));
    repeat (PENDING_GAP) @(negedge clk);

    // Four events of window 3, then the disable and the drain
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      int unsigned first = 2 * port;
      script.push_pair(port,
                       drain_end_steps::keyed_event(keys[2 * PENDING_BEATS + first], cfg.start_of(3) + 1 + first),
                       drain_end_steps::keyed_event(keys[2 * PENDING_BEATS + first + 1], cfg.start_of(3) + 2 + first));
    end
    drain_steps::beat_then_drain(script, 2'b11, delays[round], delays[round], timing,
                                 delays[round] + DRAIN_WRITE_LIMIT);
    expect_response(timing.disable_response, RESP_OKAY, $sformatf("%s: disable", label));
    expect_response(timing.drain_response, RESP_OKAY, $sformatf("%s: drain", label));
    if (model.window_end_cycle.exists(0) && model.window_end_cycle[0] <= timing.drain_write)
      tb_error($sformatf("%s: the flush of window 0 ended at cycle %0d, before the drain at %0d", label,
                         model.window_end_cycle[0], timing.drain_write));

    // Windows 0 and 1 with their results, window 2 empty, window 3 with the four events
    drain_steps::wait_drain_done(label, done_cycle, done_beats);
    drain_end_steps::expect_drained(4, label);
    results[0] = PENDING_BEATS;
    results[1] = PENDING_BEATS;
    results[3] = 4;
    drain_end_steps::check_windows(2 * PENDING_BEATS + 4, 4, 1, 0, results, label);
    void'(drain_steps::window_end_lead(3, done_cycle, done_beats, label));

    $display("drain_pending_close: %s, disable +%0d and drain +%0d cycles after the future beats, DRAIN_DONE +%0d: %s",
             label, timing.disable_write - timing.beat, timing.drain_write - timing.beat,
             done_cycle > timing.beat ? done_cycle - timing.beat : 0,
             error_count == errors_before ? "passed" : "FAILED");

    // End a failed round by a reset
    if (error_count != errors_before) begin
      failed_rounds++;
      model.abort_run();
      reset_dut();
      wait_init();
    end
  end

  $display("MEASURED drain_pending_close rounds=%0d failed=%0d", delays.size(), failed_rounds);
  source_probability = '{0.5, 0.5};
  run_groupby();
endtask

// Skip to window 4 near the top of the time range, events of windows 4 and 5, and a drain that moves the
// current window to 6, whose boundaries four windows ahead would pass 2^48. Then a short run from idle with a
// low origin.
task automatic test_drain_top_of_range();
  gtw_config cfg = new();
  gtw_config low = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  longint unsigned results[longint];
  deadline = cycle + 500_000;
  cfg.window_len = 1_000;
  cfg.lateness = 300;
  cfg.origin = TIME_TOP - 9_007;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // Skip to window 4
  $display("drain_top_of_range: origin %0d, watermark %0d", cfg.origin, TIME_TOP - 4_001);
  script.push_lane(0, make_watermark(0, TIME_TOP - 4_001));
  run_traffic(script, 1_000);
  wait_window_end(3, 20_000);
  expect_cur_window(4, "after the skip");
  expect_cur_start(cfg.start_of(4), "after the skip");

  // Events of windows 4 and 5, then the drain
  make_keys(16, keys);
  for (int unsigned index = 0; index < 16; index += 2)
    script.push_pair($urandom_range(1), drain_end_steps::keyed_event(keys[index], TIME_TOP - 4_100),
                     drain_end_steps::keyed_event(keys[index + 1], TIME_TOP - 4_003));
  run_traffic(script, 2_000);
  $display("drain_top_of_range: drain of windows 4 and 5");
  reg_write_ok(REG_CTRL, 0);
  model.note_drain(cycle);
  reg_write_ok(REG_CTRL, CTRL_DRAIN);
  drain_end_steps::expect_drained(6, "top of range");
  expect_cur_start(cfg.start_of(6), "after the drain");
  results[4] = 8;
  results[5] = 8;
  drain_end_steps::check_windows(16, 3, 0, 1, results, "top of range");
  if (model.covered_upto != 6)
    tb_error($sformatf("window-end records cover up to %0d, expected 6", model.covered_upto));

  // A short run from idle with a low origin
  $display("drain_top_of_range: new run at origin 60000");
  low.window_len = 1_000;
  low.origin = 60_000;
  low.lateness = 0;
  low.idle_timeout = 0;
  low.source_enable = 64'h1;
  start_run(low);
  expect_cur_window(0, "after the enable from idle");
  expect_cur_start(low.start_of(0), "after the enable from idle");
  push_events(script, 40, low.start_of(0), low.window_len, keys);
  push_events(script, 40, low.start_of(1), low.window_len, keys);
  run_traffic(script, 5_000);
  script.push_lane(0, make_watermark(0, low.start_of(1)));
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);
  finish_run();
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  expect_counter(CNT_SKIP_AHEADS, 0);
  expect_counter(CNT_EVENTS_IN, 80);
  expect_counter(CNT_EVENTS_COUNTED, 80);
  expect_cur_window(2, "after the drain of the low run");
  run_groupby();
endtask

// An empty current window and a next window with data, drained with the output held. The drain closes both,
// and DRAIN_DONE stays low while the flush of the next window waits for the output.
task automatic test_drain_output_held();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] status;
  longint unsigned results[longint];
  longint unsigned value;
  longint unsigned start;
  longint unsigned done_cycle;
  longint unsigned done_beats;
  longint window;
  int unsigned reads = 0;
  deadline = cycle + 300_000;
  cfg.origin = 7_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // Events of the next window only, then hold the output and drain
  $display("drain_output_held: %0d events of window 1", HELD_KEYS);
  make_keys(HELD_KEYS, keys);
  for (int unsigned index = 0; index < HELD_KEYS; index += 2)
    script.push_pair($urandom_range(1),
                     drain_end_steps::keyed_event(keys[index], cfg.start_of(1) + $urandom_range(999)),
                     drain_end_steps::keyed_event(keys[index + 1], cfg.start_of(1) + $urandom_range(999)));
  run_traffic(script, 2_000);
  sink_probability = 0.0;
  reg_write_ok(REG_CTRL, 0);
  model.note_drain(cycle);
  reg_write_ok(REG_CTRL, CTRL_DRAIN);

  // Poll STATUS while the output is held
  start = cycle;
  while (cycle - start < HELD_CYCLES) begin
    read_status(status);
    reads++;
    if ((status & (STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE | STATUS_DRAIN_DONE)) != STATUS_INIT_DONE) begin
      tb_error($sformatf("cycle %0d: STATUS reads %h while the drained flush waits for the output", cycle, status));
      break;
    end
  end
  read_cur_window(window);
  if (window != 2) tb_error($sformatf("CUR_WINDOW reads %0d with the output held, expected 2", window));
  read_status(status);
  if (status[5:4] != TABLE_STATE_OPEN || !(status[7:6] inside {TABLE_STATE_DRAINING, TABLE_STATE_FLUSHING}))
    tb_error($sformatf("STATUS reads %h with the output held, expected table 0 open and table 1 busy", status));
  reg_read_wide(REG_COUNTER + 12'(8 * CNT_WINDOWS_CLOSED), value);
  if (value != 2) tb_error($sformatf("WINDOWS_CLOSED reads %0d with the output held, expected 2", value));
  reg_read_wide(REG_COUNTER + 12'(8 * CNT_RESULT_RECORDS), value);
  if (value > OUTPUT_STAGE - 1)
    tb_error($sformatf("RESULT_RECORDS reads %0d with the output held and the window-end of window 0 ahead", value));
  if (model.out_beats != 0) tb_error($sformatf("%0d records left the held output", model.out_beats));
  $display("drain_output_held: %0d STATUS reads over %0d cycles, RESULT_RECORDS %0d, STATUS %h", reads,
           cycle - start, value, status);

  // Release the output
  sink_probability = 1.0;
  drain_steps::wait_drain_done("output held", done_cycle, done_beats);
  drain_end_steps::expect_drained(2, "output held");
  results[1] = HELD_KEYS;
  drain_end_steps::check_windows(HELD_KEYS, 2, 0, 0, results, "output held");
  if (model.window_end_beat.exists(0) && model.window_end_beat[0] != 1)
    tb_error($sformatf("window-end of window 0 is record %0d, expected the first", model.window_end_beat[0]));
  void'(drain_steps::window_end_lead(1, done_cycle, done_beats, "output held"));
  run_groupby();
endtask

// Late corrections held in the block by the output across a drain
localparam int unsigned HELD_LATE_EVENTS = 40;

task automatic test_drain_corrections_held();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] status;
  counters_t counter;
  longint unsigned start;
  longint window;
  int unsigned reads = 0;
  deadline = cycle + 300_000;
  cfg.origin = 50_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // Hold the output, send late events only, then disable and drain
  $display("drain_corrections_held: %0d late events with the output held", HELD_LATE_EVENTS);
  sink_probability = 0.0;
  make_keys(8, keys);
  push_events(script, HELD_LATE_EVENTS, cfg.origin - cfg.window_len, cfg.window_len, keys);
  run_traffic(script, 5_000);
  repeat (100) @(negedge clk);
  reg_write_ok(REG_CTRL, 0);
  model.note_drain(cycle);
  reg_write_ok(REG_CTRL, CTRL_DRAIN);

  // Poll STATUS while the corrections wait for the output
  start = cycle;
  while (cycle - start < HELD_CYCLES) begin
    read_status(status);
    reads++;
    if ((status & (STATUS_IDLE | STATUS_DRAIN_DONE)) != 0) begin
      tb_error($sformatf("cycle %0d: STATUS reads %h while %0d late corrections wait for the output", cycle, status,
                         HELD_LATE_EVENTS - model.out_beats));
      break;
    end
  end
  if (model.out_beats != 0) tb_error($sformatf("%0d records left the held output", model.out_beats));
  $display("drain_corrections_held: %0d STATUS reads over %0d cycles, STATUS %h", reads, cycle - start, status);

  // Release the output and check the drain and the balance of corrections
  sink_probability = 1.0;
  wait_status(STATUS_DRAIN_DONE | STATUS_IDLE, STATUS_DRAIN_DONE | STATUS_IDLE, 20_000, "drain");
  read_counters(counter);
  if (counter[CNT_EVENTS_LATE] != HELD_LATE_EVENTS ||
      counter[CNT_EVENTS_CORRECTED] + counter[CNT_DROPPED_LATE] != counter[CNT_EVENTS_LATE])
    tb_error($sformatf("at the first idle read EVENTS_LATE %0d, EVENTS_CORRECTED %0d, DROPPED_LATE %0d",
                       counter[CNT_EVENTS_LATE], counter[CNT_EVENTS_CORRECTED], counter[CNT_DROPPED_LATE]));
  wait_output_quiet(300, 20_000);
  read_cur_window(window);
  if (window != 0) tb_error($sformatf("CUR_WINDOW reads %0d after a drain with no window data, expected 0", window));
  model.check_drained(window, "corrections held");
  read_counters(counter);
  model.final_check(counter);
  last_counters = counter;
  run_groupby();
endtask

// Drain written while a watermark that closes the empty current window is still being taken
localparam int unsigned WM_FLIGHT_DELAYS[8] = '{0, 2, 8, 20, 40, 70, 100, 200};
localparam longint unsigned WM_FLIGHT_QUIET = 2_000;

task automatic test_drain_watermark_in_flight();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] status;
  longint unsigned done_beats;
  longint unsigned done_ends;
  longint window;
  longint later_window;
  int unsigned failed_delays = 0;
  deadline = cycle + 1_000_000;
  cfg.origin = 20_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  wait_init();

  foreach (WM_FLIGHT_DELAYS[index]) begin
    int unsigned errors_before = error_count;
    start_run(cfg);

    // Close the empty window 0 by watermarks from every source, then disable and drain
    push_watermarks(script, 0, 3, cfg.start_of(1) + 10);
    run_traffic(script, 1_000);
    repeat (WM_FLIGHT_DELAYS[index]) @(negedge clk);
    reg_write_ok(REG_CTRL, 0);
    model.note_drain(cycle);
    reg_write_ok(REG_CTRL, CTRL_DRAIN);
    wait_status(STATUS_DRAIN_DONE, STATUS_DRAIN_DONE, 20_000, "drain");
    done_beats = model.out_beats;
    done_ends = model.out_window_ends;
    read_cur_window(window);

    // The close that the watermark asked for belongs before DRAIN_DONE, and nothing follows it
    repeat (WM_FLIGHT_QUIET) @(negedge clk);
    read_status(status);
    read_cur_window(later_window);
    $display("drain_watermark_in_flight: disable %0d cycles after the watermarks, CUR_WINDOW %0d at DRAIN_DONE and %0d later, %0d records after it, STATUS %h",
             WM_FLIGHT_DELAYS[index], window, later_window, model.out_beats - done_beats, status);
    if (window != 1)
      tb_error($sformatf("delay %0d: CUR_WINDOW reads %0d at DRAIN_DONE, the watermark closes window 0",
                         WM_FLIGHT_DELAYS[index], window));
    if (later_window != window)
      tb_error($sformatf("delay %0d: CUR_WINDOW moved from %0d to %0d after DRAIN_DONE", WM_FLIGHT_DELAYS[index],
                         window, later_window));
    if (model.out_beats > done_beats)
      tb_error($sformatf("delay %0d: %0d records, %0d of them window-end records, left after DRAIN_DONE",
                         WM_FLIGHT_DELAYS[index], model.out_beats - done_beats, model.out_window_ends - done_ends));
    if (model.out_window_ends != 1)
      tb_error($sformatf("delay %0d: %0d window-end records, expected the one of window 0", WM_FLIGHT_DELAYS[index],
                         model.out_window_ends));
    if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
      tb_error($sformatf("delay %0d: STATUS reads %h after the drain", WM_FLIGHT_DELAYS[index], status));
    model.check_drained(later_window, "watermark in flight");
    read_counters(last_counters);
    model.final_check(last_counters);
    if (error_count != errors_before) failed_delays++;
  end
  $display("MEASURED drain_watermark_in_flight delays=%0d failed=%0d", $size(WM_FLIGHT_DELAYS), failed_delays);
  run_groupby();
endtask
