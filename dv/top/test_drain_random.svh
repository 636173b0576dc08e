// Randomized drain

localparam int unsigned RANDOM_DRAIN_ROUNDS = 60;
localparam int unsigned RANDOM_MOMENTS = 32'h7F;
localparam int unsigned RANDOM_STEPS_MAX = 6;
localparam int unsigned RANDOM_KEYS_MAX = 64;
localparam longint unsigned RANDOM_SEND_LIMIT = 200_000;
localparam longint unsigned RANDOM_DONE_LIMIT = 100_000;
localparam longint unsigned RANDOM_SETTLE = 600;
localparam longint unsigned RANDOM_AFTER_CYCLES = 400;

// Counters of the correction balance, read as soon as STATUS shows the block idle
localparam int unsigned CONSERVED_COUNTERS[6] = '{CNT_EVENTS_LATE, CNT_EVENTS_EARLY, CNT_EVENTS_SPILLED,
                                                 CNT_EVENTS_CORRECTED, CNT_DROPPED_LATE, CNT_DROPPED_SPILL};

// Moments of the disable and drain
localparam int unsigned MOMENT_QUIET = 0;
localparam int unsigned MOMENT_FLIGHT = 1;
localparam int unsigned MOMENT_FLUSH = 2;
localparam int unsigned MOMENT_FORCE = 3;
localparam int unsigned MOMENT_HELD = 4;
localparam int unsigned MOMENT_SKIP = 5;
localparam int unsigned MOMENT_CORRECTIONS = 6;
localparam int unsigned NUM_MOMENTS = 7;

// What a round knows when it drains
typedef struct {
  int unsigned moment;
  longint settled_window;
  longint low_window;
  longint rule_window;
  int unsigned disable_delay;
  int unsigned drain_delay;
  real sink;
  int unsigned stall_ppm;
  bit [31:0] status_before;
  longint window_before;
} random_drain_t;

class random_drain_steps;
  static longint unsigned wm_sent[NUM_SOURCES];
  static int unsigned sources = 1;
  static string trace = "";

  static function automatic string moment_name(int unsigned moment);
    case (moment)
      MOMENT_QUIET: return "quiet";
      MOMENT_FLIGHT: return "in flight";
      MOMENT_FLUSH: return "during a flush";
      MOMENT_FORCE: return "force-close pending";
      MOMENT_HELD: return "beats held in lanes";
      MOMENT_SKIP: return "during a skip";
      MOMENT_CORRECTIONS: return "corrections waiting";
      default: return "unknown";
    endcase
  endfunction

  static function automatic gtw_config random_config();
    gtw_config cfg = new();
    cfg.window_len = $urandom_range(2000, 64);
    case ($urandom_range(3))
      0: cfg.lateness = 0;
      1: cfg.lateness = $urandom_range(32'(cfg.window_len / 8));
      2: cfg.lateness = $urandom_range(32'(cfg.window_len - 1));
      default: cfg.lateness = cfg.window_len - 1;
    endcase
    cfg.origin = 4 * cfg.window_len + $urandom_range(10_000_000);
    if ($urandom_range(4) == 0) cfg.origin += {$urandom_range(255), 32'h0};
    cfg.idle_timeout = 0;
    sources = $urandom_range(4, 1);
    cfg.source_enable = (64'h1 << sources) - 1;
    foreach (wm_sent[source]) wm_sent[source] = 0;
    trace = "";
    return cfg;
  endfunction

  // Read the current window, which the events and watermarks of a step are placed around
  static task automatic read_base(output longint base);
    read_cur_window(base);
  endtask

  // Offsets from the current window. Early events go only into batches without future events, sent to a settled
  // block, because an early event that waits in its lane behind a future one is classified again after that close
  // and can force-close a window, which the model does not foresee.
  static function automatic longint pick_offset(bit early);
    int unsigned draw = $urandom_range(99);
    if (draw < 5) return -1;
    if (draw < 50) return 0;
    if (draw < 85) return 1;
    if (!early) return 2;
    return (draw < 93) ? 3 : 4;
  endfunction

  static function automatic bit [RECORD_W-1:0] window_event(gtw_config cfg, longint window, bit [31:0] keys[$]);
    return make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                      keys[$urandom_range(keys.size() - 1)],
                      cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1)), $urandom);
  endfunction

  // Events spread over the late, current, next, future and early windows
  static function automatic void push_mix(gtw_script_traffic script, gtw_config cfg, longint base, int unsigned count,
                                          bit early, bit [31:0] keys[$]);
    string windows = "";
    for (int unsigned index = 0; index < count; index += 2) begin
      longint first = base + pick_offset(early);
      longint second = base + pick_offset(early);
      script.push_pair($urandom_range(1), window_event(cfg, first, keys), window_event(cfg, second, keys));
      windows = {windows, $sformatf(" %0d %0d", first - base, second - base)};
    end
    trace = {trace, $sformatf(" ev[%0d@w%0d%s:%s]", count, base, early ? " settled" : "", windows)};
  endfunction

  // Events of the current and next windows, so that the next close has a flush with results
  static function automatic void push_events_in(gtw_script_traffic script, gtw_config cfg, longint base,
                                                bit [31:0] keys[$]);
    int unsigned count = 2 * $urandom_range(10, 1);
    for (int unsigned index = 0; index < count; index += 2)
      script.push_pair($urandom_range(1), window_event(cfg, base + $urandom_range(1), keys),
                       window_event(cfg, base + $urandom_range(1), keys));
    trace = {trace, $sformatf(" ev[%0d@w%0d: w+0 and w+1]", count, base)};
  endfunction

  // Watermarks that let window target be current. A partial round leaves some sources behind, and now and then one
  // source regresses.
  static function automatic void push_close(gtw_script_traffic script, gtw_config cfg, longint target,
                                            bit partial);
    longint unsigned value = cfg.start_of(target) + cfg.lateness + $urandom_range(32'(cfg.window_len / 2));
    int unsigned sent = 0;
    for (int unsigned source = 0; source < sources; source++) begin
      if (partial && $urandom_range(1) == 0) continue;
      if (value > wm_sent[source]) begin
        script.push_lane(source % NUM_LANES, make_watermark(source, value));
        wm_sent[source] = value;
        sent++;
      end else if ($urandom_range(3) == 0) begin
        script.push_lane(source % NUM_LANES, make_watermark(source, value));
      end
    end
    if ($urandom_range(19) == 0 && wm_sent[0] > cfg.window_len)
      script.push_lane(0, make_watermark(0, wm_sent[0] - $urandom_range(32'(cfg.window_len), 1)));
    trace = {trace, $sformatf(" wm[w%0d%s %0d src]", target, partial ? " partial" : "", sent)};
  endfunction

  static task automatic send(gtw_script_traffic script);
    run_traffic(script, RANDOM_SEND_LIMIT);
  endtask

  // Random output back-pressure, kept for the rest of the round
  static function automatic void random_sink();
    case ($urandom_range(4))
      0, 1: sink_probability = 1.0;
      2: sink_probability = 0.7;
      3: sink_probability = 0.25;
      default: sink_probability = 0.05;
    endcase
    sink_stall_ppm = ($urandom_range(2) == 0) ? 400 : 0;
    sink_stall_cycles = $urandom_range(1500, 100);
    sink_stall_left = 0;
    source_probability = '{0.2 + 0.8 * uniform_real(), 0.2 + 0.8 * uniform_real()};
  endfunction

  static function automatic void release_sink();
    sink_probability = 1.0;
    sink_stall_ppm = 0;
    sink_stall_left = 0;
  endfunction

  // Window that the effective watermark lets be current
  static function automatic longint watermark_window(gtw_config cfg);
    if (model.eff_hi < cfg.origin + cfg.lateness) return 0;
    return cfg.window_of(model.eff_hi - cfg.lateness);
  endfunction

  // Let every close, flush, skip and correction finish with the output ready, and return the current window. The
  // block is settled once both tables read open, the output is quiet and the current window has reached the one
  // that the effective watermark allows, twice 200 cycles apart.
  static task automatic settle(gtw_config cfg, output longint window);
    bit [31:0] status;
    longint previous = -1;
    bit steady = 0;
    longint unsigned start = cycle;
    release_sink();
    while (!steady) begin
      wait_output_quiet(300, RANDOM_DONE_LIMIT);
      wait_status(32'hF0, 32'h0, RANDOM_DONE_LIMIT, "both tables open before the drain");
      read_cur_window(window);
      if (window < watermark_window(cfg)) begin
        previous = -1;
        repeat (RANDOM_SETTLE) @(negedge clk);
      end else begin
        repeat (200) @(negedge clk);
        read_status(status);
        steady = (status & 32'hF0) == 0 && window == previous;
        previous = window;
      end
      if (cycle - start > RANDOM_DONE_LIMIT) begin
        tb_error($sformatf("the block did not settle in window %0d within %0d cycles (CUR_WINDOW %0d)",
                           watermark_window(cfg), RANDOM_DONE_LIMIT, window));
        break;
      end
    end
    $display("drain_random: settled in window %0d at cycle %0d", window, cycle);
  endtask

  // Wait until both ports are ready, so that a beat offered next is taken in its first cycle
  static task automatic wait_ready();
    longint unsigned start = cycle;
    forever begin
      @(negedge clk);
      #(SAMPLE_DELAY);
      if (s_tready === '1) break;
      if (cycle - start > RANDOM_SEND_LIMIT) begin
        tb_error("TREADY stayed low before the drain");
        break;
      end
    end
  endtask

  // Note the state, then offer the beats and write the disable and the drain at the round's delays
  static task automatic disable_and_drain(gtw_script_traffic script, bit [1:0] ports, ref random_drain_t drain);
    drain_timing_t timing;
    bit [31:0] value;
    reg_read_ok(REG_STATUS, drain.status_before);
    reg_read_ok(REG_CUR_WINDOW, value);
    drain.window_before = longint'(value);
    if (ports != 0) wait_ready();
    drain.low_window = model.cur_lo;
    drain.sink = sink_probability;
    drain.stall_ppm = sink_stall_ppm;
    drain_steps::beat_then_drain(script, ports, drain.disable_delay, drain.drain_delay, timing,
                                 drain.drain_delay + DRAIN_WRITE_LIMIT);
    expect_response(timing.disable_response, RESP_OKAY, "disable");
    expect_response(timing.drain_response, RESP_OKAY, "drain");
    drain.rule_window = model.rule_hi;
  endtask

  // Last window with an event that left no correction, or first - 1
  static function automatic longint last_counted(longint first);
    longint last = first - 1;
    foreach (model.events[index])
      if (model.events[index].status == STATUS_PENDING && model.events[index].window > last)
        last = model.events[index].window;
    return last;
  endfunction

  // Last window with a result or a spill
  static function automatic longint last_result();
    longint last = -(longint'(1) << 40);
    foreach (model.window_results[window])
      if (model.window_results[window] != 0 && window > last) last = window;
    foreach (model.window_spill_events[window])
      if (model.window_spill_events[window] != 0 && window > last) last = window;
    return last;
  endfunction
endclass

// Phases of one round: enable from idle, random events, watermarks and waits with back-pressure, then a disable and
// a drain at a random moment, checked against the model and the drain rule
task automatic random_drain_round(int unsigned moments, gtw_config cfg, output random_drain_t drain);
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] value;
  longint unsigned start_value;
  longint window;
  int unsigned steps = $urandom_range(RANDOM_STEPS_MAX);
  drain = '{default: 0};
  do drain.moment = $urandom_range(NUM_MOMENTS - 1); while (!moments[drain.moment]);
  drain.settled_window = -1;
  drain.disable_delay = $urandom_range(3);
  drain.drain_delay = ($urandom_range(3) == 0) ? $urandom_range(600) : $urandom_range(15);

  // Enable from idle and check the fresh run
  start_run(cfg);
  reg_read_ok(REG_STATUS, value);
  if ((value & ~STATUS_IDLE) != (STATUS_INIT_DONE | STATUS_ENABLED))
    tb_error($sformatf("STATUS reads %h after the enable from idle", value));
  read_cur_window(window);
  if (window != 0) tb_error($sformatf("CUR_WINDOW reads %0d after the enable from idle", window));
  reg_read_wide(REG_CUR_START_LO, start_value);
  if (start_value != cfg.origin)
    tb_error($sformatf("CUR_START reads %0d after the enable from idle, expected %0d", start_value, cfg.origin));

  // Random steps
  make_keys($urandom_range(RANDOM_KEYS_MAX, 4), keys);
  random_drain_steps::random_sink();
  for (int unsigned step = 0; step < steps; step++) begin
    int unsigned draw = $urandom_range(99);
    longint base;
    random_drain_steps::read_base(base);
    if (draw < 55) begin
      bit early = $urandom_range(3) == 0;
      if (early) begin
        random_drain_steps::settle(cfg, base);
        random_drain_steps::random_sink();
      end
      random_drain_steps::push_mix(script, cfg, base, 2 * $urandom_range(20, 1), early, keys);
      random_drain_steps::send(script);
    end else if (draw < 85) begin
      longint target = base + (($urandom_range(5) == 0) ? 2 : 1);
      if ($urandom_range(9) == 0) target += $urandom_range(8, 2);
      random_drain_steps::push_close(script, cfg, target, $urandom_range(4) == 0);
      random_drain_steps::send(script);
    end else begin
      int unsigned pause = $urandom_range(3000);
      random_drain_steps::trace = {random_drain_steps::trace, $sformatf(" wait[%0d]", pause)};
      repeat (pause) @(negedge clk);
    end
  end

  // Disable and drain at the chosen moment
  case (drain.moment)
    MOMENT_QUIET: begin
      random_drain_steps::settle(cfg, drain.settled_window);
      random_drain_steps::random_sink();
      random_drain_steps::disable_and_drain(script, 2'b00, drain);
    end
    MOMENT_FLIGHT: begin
      longint base;
      bit [1:0] ports = 2'($urandom_range(3, 1));
      random_drain_steps::read_base(base);
      for (int unsigned port = 0; port < NUM_PORTS; port++)
        if (ports[port])
          script.push_pair(port, random_drain_steps::window_event(cfg, base + $urandom_range(1), keys),
                           random_drain_steps::window_event(cfg, base + $urandom_range(1), keys));
      random_drain_steps::trace = {random_drain_steps::trace, $sformatf(" beats[%b@w%0d]", ports, base)};
      random_drain_steps::disable_and_drain(script, ports, drain);
    end
    MOMENT_FLUSH: begin
      int unsigned pause = ($urandom_range(1) == 0) ? $urandom_range(50) : $urandom_range(2500);
      longint base;
      random_drain_steps::read_base(base);
      random_drain_steps::push_close(script, cfg, base + $urandom_range(2, 1), 0);
      random_drain_steps::send(script);
      random_drain_steps::trace = {random_drain_steps::trace, $sformatf(" wait[%0d]", pause)};
      repeat (pause) @(negedge clk);
      random_drain_steps::disable_and_drain(script, 2'b00, drain);
    end
    MOMENT_FORCE, MOMENT_HELD: begin
      longint base;
      longint held;
      int unsigned pause = $urandom_range(300);
      bit [1:0] ports = 2'($urandom_range(3, 1));
      random_drain_steps::settle(cfg, base);
      random_drain_steps::random_sink();
      held = (drain.moment == MOMENT_FORCE) ? base + 3 : base + 2;
      random_drain_steps::push_events_in(script, cfg, base, keys);
      random_drain_steps::push_close(script, cfg, base + 1, 0);
      random_drain_steps::send(script);
      repeat (pause) @(negedge clk);
      for (int unsigned port = 0; port < NUM_PORTS; port++)
        if (ports[port])
          script.push_pair(port, random_drain_steps::window_event(cfg, held, keys),
                           random_drain_steps::window_event(cfg, base + 1 + $urandom_range(1), keys));
      random_drain_steps::trace = {random_drain_steps::trace, $sformatf(" wait[%0d] beats[%b@w%0d,w%0d]", pause,
                                                                        ports, held, base + 1)};
      random_drain_steps::disable_and_drain(script, ports, drain);
    end
    MOMENT_CORRECTIONS: begin
      longint base;
      int unsigned count = 2 * $urandom_range(30, 2);
      random_drain_steps::settle(cfg, base);
      random_drain_steps::random_sink();
      if (sink_probability > 0.3) sink_probability = 0.05;
      for (int unsigned index = 0; index < count; index += 2)
        script.push_pair($urandom_range(1), random_drain_steps::window_event(cfg, base - 1, keys),
                         random_drain_steps::window_event(cfg, base + (($urandom_range(3) == 0) ? 3 : -1), keys));
      random_drain_steps::trace = {random_drain_steps::trace, $sformatf(" late[%0d@w%0d]", count, base)};
      random_drain_steps::send(script);
      random_drain_steps::disable_and_drain(script, 2'b00, drain);
    end
    default: begin
      longint settled;
      int unsigned pause = $urandom_range(80);
      random_drain_steps::settle(cfg, settled);
      random_drain_steps::push_close(script, cfg, settled + $urandom_range(10, 3), 0);
      random_drain_steps::send(script);
      if ($urandom_range(2) == 0) begin
        script.push_pair($urandom_range(1), random_drain_steps::window_event(cfg, settled, keys),
                         random_drain_steps::window_event(cfg, settled + 1, keys));
        random_drain_steps::send(script);
        random_drain_steps::trace = {random_drain_steps::trace, " beat[w+0,w+1]"};
      end
      random_drain_steps::trace = {random_drain_steps::trace, $sformatf(" wait[%0d]", pause)};
      repeat (pause) @(negedge clk);
      random_drain_steps::disable_and_drain(script, 2'b00, drain);
    end
  endcase
endtask

// Judge the drain: DRAIN_DONE and IDLE, no record after DRAIN_DONE, STATUS 0x0D, the final window by the drain
// rule, every event once in its window, and the counters against the model
task automatic random_drain_check(gtw_config cfg, random_drain_t drain, string label, output longint final_window);
  bit [31:0] status;
  counters_t counter;
  longint unsigned start = cycle;
  longint unsigned done_records = 0;
  longint unsigned done_beats = 0;
  longint unsigned idle_beats = 0;
  longint unsigned idle_cycle = 0;
  int unsigned idle_counters[6];
  longint unsigned after_records;
  longint last_data;
  longint expected;
  bit done_seen = 0;

  // Poll STATUS until DRAIN_DONE and IDLE
  forever begin
    read_status(status);
    if (!done_seen && (status & STATUS_DRAIN_DONE) != 0) begin
      done_seen = 1;
      done_records = model.out_results + model.out_window_ends;
      done_beats = model.out_beats;
    end
    if ((status & (STATUS_DRAIN_DONE | STATUS_IDLE)) == (STATUS_DRAIN_DONE | STATUS_IDLE)) begin
      longint unsigned value[NUM_COUNTERS];
      idle_beats = model.out_beats;
      idle_cycle = read_done_cycle;
      foreach (idle_counters[index]) idle_counters[index] = CONSERVED_COUNTERS[index];
      foreach (idle_counters[index]) reg_read_wide(REG_COUNTER + 12'(8 * idle_counters[index]), value[index]);
      if (value[0] + value[1] + value[2] != value[3] + value[4] + value[5])
        tb_error($sformatf("%s: STATUS read idle at cycle %0d, and then EVENTS_LATE + EVENTS_EARLY + EVENTS_SPILLED = %0d, EVENTS_CORRECTED + DROPPED_LATE + DROPPED_SPILL = %0d",
                           label, idle_cycle, value[0] + value[1] + value[2], value[3] + value[4] + value[5]));
      break;
    end
    if (cycle - start > RANDOM_DONE_LIMIT) begin
      tb_error($sformatf("%s: DRAIN_DONE and IDLE not both set within %0d cycles (STATUS %h)", label,
                         RANDOM_DONE_LIMIT, status));
      break;
    end
  end

  // Release the output and let it go quiet
  random_drain_steps::release_sink();
  wait_output_quiet(300, RANDOM_DONE_LIMIT);
  after_records = model.out_beats - done_beats;
  if (done_seen && after_records != 0)
    tb_error($sformatf("%s: %0d records left after the read that showed DRAIN_DONE, %0d of them results and window-end records",
                       label, after_records, model.out_results + model.out_window_ends - done_records));
  if (done_seen && model.out_beats != idle_beats)
    tb_error($sformatf("%s: %0d records left after the read at cycle %0d that showed DRAIN_DONE and IDLE", label,
                       model.out_beats - idle_beats, idle_cycle));

  // STATUS and the window the drain left current
  reg_read_ok(REG_STATUS, status);
  if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
    tb_error($sformatf("%s: STATUS reads %h after the drain, expected %h", label, status,
                       STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE));
  read_cur_window(final_window);
  model.check_drained(final_window, label);
  last_data = random_drain_steps::last_result();
  if (final_window <= last_data)
    tb_error($sformatf("%s: CUR_WINDOW %0d after the drain, window %0d has results", label, final_window, last_data));
  if (final_window < drain.low_window)
    tb_error($sformatf("%s: CUR_WINDOW %0d after the drain, window %0d was already current", label, final_window,
                       drain.low_window));
  if (final_window > last_data + 1 && final_window > drain.rule_window)
    tb_error($sformatf("%s: CUR_WINDOW %0d after the drain, the last data is in window %0d and the close rule allowed %0d",
                       label, final_window, last_data, drain.rule_window));
  if (drain.settled_window >= 0) begin
    expected = random_drain_steps::last_counted(drain.settled_window) + 1;
    if (expected < drain.settled_window) expected = drain.settled_window;
    if (final_window != expected)
      tb_error($sformatf("%s: CUR_WINDOW %0d after a drain from settled window %0d, the drain rule gives %0d", label,
                         final_window, drain.settled_window, expected));
  end
  foreach (model.events[index])
    if (model.events[index].status == STATUS_LATE && model.events[index].window + 1 > drain.rule_window)
      tb_error($sformatf("%s: event of ad %0d window %0d accepted at cycle %0d left late, and only the drain could close its window (close rule up to %0d)",
                         label, model.events[index].ad, model.events[index].window, model.events[index].cycle,
                         drain.rule_window));
  if (model.covered_upto != final_window)
    tb_error($sformatf("%s: window-end records cover up to %0d, CUR_WINDOW reads %0d", label, model.covered_upto,
                       final_window));

  // Counters and sums
  read_counters(counter);
  if (counter[CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
      counter[CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
    tb_error($sformatf("%s: BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d", label,
                       counter[CNT_BACKPRESSURE_PORT0], counter[CNT_BACKPRESSURE_PORT1], backpressure_cycles[0],
                       backpressure_cycles[1]));
  if (counter[CNT_DROPPED_LATE] != 0 || counter[CNT_DROPPED_SPILL] != 0)
    tb_error($sformatf("%s: %0d late or early and %0d spilled events dropped", label, counter[CNT_DROPPED_LATE],
                       counter[CNT_DROPPED_SPILL]));
  model.final_check(counter);
  last_counters = counter;

  // Nothing may leave the idle block
  repeat (RANDOM_AFTER_CYCLES) @(negedge clk);
  if (last_output_cycle > cycle - RANDOM_AFTER_CYCLES)
    tb_error($sformatf("%s: a record left at cycle %0d, after the checks", label, last_output_cycle));
endtask

task automatic test_drain_random();
  int unsigned rounds = RANDOM_DRAIN_ROUNDS;
  bit [31:0] moments = RANDOM_MOMENTS;
  int unsigned failed_rounds = 0;
  int unsigned moment_rounds[NUM_MOMENTS];
  int unsigned moment_failed[NUM_MOMENTS];
  longint unsigned closes = 0;
  longint unsigned force_closes = 0;
  longint unsigned skips = 0;
  int unsigned busy_rounds = 0;
  int unsigned due_rounds = 0;
  gtw_config low = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  void'($value$plusargs("DRAIN_ROUNDS=%d", rounds));
  void'($value$plusargs("DRAIN_MOMENTS=%h", moments));
  model.lane_waits = 1;
  deadline = cycle + longint'(rounds) * 1_000_000 + 1_000_000;
  foreach (moment_rounds[moment]) begin
    moment_rounds[moment] = 0;
    moment_failed[moment] = 0;
  end
  wait_init();

  for (int unsigned round = 0; round < rounds; round++) begin
    gtw_config cfg = random_drain_steps::random_config();
    random_drain_t drain;
    int unsigned errors_before = error_count;
    longint final_window;
    longint unsigned round_start = cycle;
    string label = $sformatf("round %0d", round);

    // Run, drain and judge one round
    random_drain_round(moments, cfg, drain);
    random_drain_check(cfg, drain, label, final_window);
    moment_rounds[drain.moment]++;
    if ((drain.status_before & 32'hF0) != 0) busy_rounds++;
    if (drain.rule_window > drain.window_before) due_rounds++;
    closes += last_counters[CNT_WINDOWS_CLOSED];
    force_closes += last_counters[CNT_FORCE_CLOSES];
    skips += last_counters[CNT_SKIP_AHEADS];
    $display("drain_random: %s, length %0d lateness %0d origin %0d, %0d sources, sink %0.2f stall %0d ppm, drain %s (disable +%0d, drain +%0d, STATUS %h, CUR_WINDOW %0d before), settled %0d, low %0d, rule %0d, final %0d, %0d events, %0d closes, %0d forced, %0d skips, %0d cycles: %s",
             label, cfg.window_len, cfg.lateness, cfg.origin, random_drain_steps::sources, drain.sink,
             drain.stall_ppm, random_drain_steps::moment_name(drain.moment), drain.disable_delay, drain.drain_delay,
             drain.status_before, drain.window_before, drain.settled_window, drain.low_window, drain.rule_window, final_window,
             last_counters[CNT_EVENTS_IN], last_counters[CNT_WINDOWS_CLOSED], last_counters[CNT_FORCE_CLOSES],
             last_counters[CNT_SKIP_AHEADS], cycle - round_start, error_count == errors_before ? "passed" : "FAILED");

    // Keep the stimulus of a failed round and end it by a reset
    if (error_count != errors_before) begin
      $display("drain_random: %s stimulus:%s", label, random_drain_steps::trace);
      failed_rounds++;
      moment_failed[drain.moment]++;
      model.abort_run();
      reset_dut();
      wait_init();
    end
  end

  // A short run after the last drain
  $display("drain_random: a short run after the last drain");
  low.window_len = 500;
  low.origin = 12_000;
  low.lateness = 0;
  low.idle_timeout = 0;
  low.source_enable = 64'h1;
  random_drain_steps::release_sink();
  source_probability = '{0.5, 0.5};
  start_run(low);
  make_keys(16, keys);
  push_events(script, 32, low.start_of(0), low.window_len, keys);
  push_events(script, 32, low.start_of(1), low.window_len, keys);
  run_traffic(script, 5_000);
  script.push_lane(0, make_watermark(0, low.start_of(1)));
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);
  finish_run();
  expect_counter(CNT_EVENTS_IN, 64);
  expect_counter(CNT_EVENTS_COUNTED, 64);
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  expect_cur_window(2, "after the drain of the short run");

  foreach (moment_rounds[moment])
    $display("drain_random: %s: %0d rounds, %0d failed", random_drain_steps::moment_name(moment),
             moment_rounds[moment], moment_failed[moment]);
  model.lane_waits = 0;
  $display("MEASURED drain_random rounds=%0d failed=%0d table_busy=%0d close_due=%0d closes=%0d force_closes=%0d skips=%0d",
           rounds, failed_rounds, busy_rounds, due_rounds, closes, force_closes, skips);
  run_groupby();
endtask
