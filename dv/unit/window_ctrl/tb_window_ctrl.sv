// Window control unit test

module tb_window_ctrl;
  import gtw_pkg::*;

  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned SEED = 32'h5EED_0002;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned HISTORY = 96;
  localparam int unsigned CAUSE_WINDOW = 4;
  // Longest wait from a close cause to the index moving: the skip search and its freeze
  localparam int unsigned CLOSE_BOUND = 64;
  localparam int unsigned FLUSH_BOUND = 4;
  localparam int unsigned INIT_CYCLES = 60;
  localparam longint unsigned RANGE_END = 64'd1 << TIME_W;
  // A drain step and IDLE are held while only the output is busy, so both follow its fall at once
  localparam int unsigned OUTPUT_RELEASE_BOUND = 2;
  localparam int unsigned OUTPUT_HOLD_CYCLES = 300;

  logic                                  clk;
  logic                                  rst_n;

  // Unit ports
  config_t                               cfg;
  logic                                  enable;
  logic                                  enable_set;
  logic                                  drain_req;
  logic    [   TIME_W-1:0]               eff_wm;
  logic    [NUM_LANES-1:0]               force_req;
  logic    [NUM_LANES-1:0][WINDOW_W-1:0] force_window;
  logic                                  init_done;
  logic                                  flush_done;
  logic    [          1:0]               table_live;
  logic    [          1:0]               parity_busy;
  logic                                  pipeline_busy;
  logic                                  output_busy;
  bounds_t                               bounds;
  logic    [          1:0]               table_open;
  logic    [          1:0][         1:0] table_state;
  logic    [          1:0]               flush_owns;
  logic    [          1:0]               release_pulse;
  logic    [          1:0][WINDOW_W-1:0] parity_window;
  logic                                  freeze;
  logic                                  ingest_open;
  logic                                  tracker_restart;
  logic                                  status_init_done;
  logic                                  idle;
  logic                                  drain_done;
  logic                                  flush_start;
  logic                                  flush_parity;
  logic    [ WINDOW_W-1:0]               flush_window;
  logic    [   TIME_W-1:0]               flush_window_start;
  logic    [         31:0]               flush_windows_covered;
  logic                                  flush_scan;
  logic                                  cnt_closed;
  logic                                  cnt_force;
  logic                                  cnt_skip;

  gtw_window_ctrl #(
      .NUM_LANES(NUM_LANES)
  ) dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_cfg                  (cfg),
      .i_enable               (enable),
      .i_enable_set           (enable_set),
      .i_drain_req            (drain_req),
      .i_eff_wm               (eff_wm),
      .i_force_req            (force_req),
      .i_force_window         (force_window),
      .i_init_done            (init_done),
      .i_flush_done           (flush_done),
      .i_table_live           (table_live),
      .i_parity_busy          (parity_busy),
      .i_pipeline_busy        (pipeline_busy),
      .i_output_busy          (output_busy),
      .o_bounds               (bounds),
      .o_table_open           (table_open),
      .o_table_state          (table_state),
      .o_flush_owns           (flush_owns),
      .o_release              (release_pulse),
      .o_parity_window        (parity_window),
      .o_freeze               (freeze),
      .o_ingest_open          (ingest_open),
      .o_tracker_restart      (tracker_restart),
      .o_init_done            (status_init_done),
      .o_idle                 (idle),
      .o_drain_done           (drain_done),
      .o_flush_start          (flush_start),
      .o_flush_parity         (flush_parity),
      .o_flush_window         (flush_window),
      .o_flush_window_start   (flush_window_start),
      .o_flush_windows_covered(flush_windows_covered),
      .o_flush_scan           (flush_scan),
      .o_cnt_closed           (cnt_closed),
      .o_cnt_force            (cnt_force),
      .o_cnt_skip             (cnt_skip)
  );

  // Modes of the output-busy model
  typedef enum int unsigned {
    OUTPUT_QUIET,
    OUTPUT_RANDOM,
    OUTPUT_HELD
  } output_mode_e;

  // Records between a lane and a table, tagged with their window
  typedef struct {
    bit              parity;
    longint unsigned window;
    int unsigned     remaining;
    int unsigned     hole;
  } flight_t;

  // Window counts of the reference
  longint unsigned                               cycle;
  int unsigned                                   errors;
  bit                                            loaded;
  longint unsigned                               abs_index;
  longint unsigned                               ref_origin;
  longint unsigned                               ref_len;
  longint unsigned                               ref_lateness;

  // Lane, queue and bank model
  flight_t                                       flights          [      $];
  flight_t                                       pending          [      $];
  int unsigned                                   enq_requests     [      $];
  bit                                            live             [      2];
  longint unsigned                               content          [      2] [$];
  bit                                            restart_pending;
  int unsigned                                   enqueued;

  // Flush scanner model
  bit                                            scan_busy;
  bit                                            scan_kind;
  bit                                            scan_parity;
  int unsigned                                   scan_countdown;
  int unsigned                                   scan_delay_min;
  int unsigned                                   scan_delay_max;
  int unsigned                                   end_delay_min;
  int unsigned                                   end_delay_max;
  int unsigned                                   flushes_scan;
  int unsigned                                   flushes_end;

  // Observations of the previous cycle
  logic            [ WINDOW_W-1:0]               prev_index;
  table_state_e                                  prev_state       [      2];
  logic                                          prev_freeze      [      2];
  bit                                            prev_idle_ok;
  bit                                            prev_flush_done;

  // Input history, entry 0 sampled at the last edge
  logic            [   TIME_W-1:0]               eff_hist         [HISTORY];
  logic            [NUM_LANES-1:0]               force_hist       [HISTORY];
  logic            [NUM_LANES-1:0][WINDOW_W-1:0] force_win_hist   [HISTORY];
  bit                                            drain_hist       [HISTORY];

  // Liveness and statistics
  longint unsigned                               cause_since;
  bit                                            cause_seen;
  longint unsigned                               quiet_since      [      2];
  int unsigned                                   closes;
  int unsigned                                   closes_force;
  int unsigned                                   skips;
  int unsigned                                   restarts;
  int unsigned                                   enables_from_idle;
  int unsigned                                   enables_after_drain;
  int unsigned                                   enables_with_data;
  int unsigned                                   dut_closed;
  int unsigned                                   dut_force;
  int unsigned                                   dut_skip;
  bit                                            drain_open;
  bit                                            extra_busy;
  int unsigned                                   forced_remaining;
  int unsigned                                   forced_hole;
  bit                                            episode_done;
  int unsigned                                   skip_abandons;
  int unsigned                                   pending_waits;
  bit                                            prev_drain_done;
  int unsigned                                   busy_drains;
  int unsigned                                   busy_drain_latency_max;

  // Output busy model and its checks
  output_mode_e                                  output_mode;
  int unsigned                                   output_stretch;
  int unsigned                                   output_stretches;
  int unsigned                                   output_long_stretches;
  bit                                            output_next;
  bit                                            drain_end_ok;
  bit                                            prev_output_busy;
  output_mode_e                                  output_busy_mode;
  output_mode_e                                  prev_output_mode;
  bit                                            prev_idle;
  int unsigned                                   drain_ends_checked;
  int unsigned                                   drain_ends_behind_output        [3];
  int unsigned                                   drain_held_by_output            [3];
  int unsigned                                   drain_closes_behind_output;
  int unsigned                                   idle_checked;
  int unsigned                                   idle_behind_output              [3];
  int unsigned                                   idle_held_by_output             [3];
  int unsigned                                   output_held_drains;
  int unsigned                                   output_random_drains;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic longint unsigned start_of(input longint unsigned window);
    return ref_origin + window * ref_len;
  endfunction

  // A boundary past the time range reads all ones
  function automatic longint unsigned bound_of(input longint unsigned window);
    return (start_of(window) >= RANGE_END) ? RANGE_END - 1 : start_of(window);
  endfunction

  function automatic longint unsigned threshold_of(input longint unsigned window);
    return start_of(window + 1) + ref_lateness;
  endfunction

  function automatic bit in_flush(input table_state_e state);
    return (state == TABLE_DRAINING) || (state == TABLE_FLUSHING);
  endfunction

  function automatic bit holds_data(input bit parity);
    if (live[parity]) begin
      return 1'b1;
    end
    foreach (flights[i]) begin
      if (flights[i].parity == parity) begin
        return 1'b1;
      end
    end
    foreach (pending[i]) begin
      if (pending[i].parity == parity) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Did any cause for closing the given window hold in the last few sampled cycles
  function automatic bit wm_cause(input longint unsigned window, input int unsigned depth);
    for (int unsigned h = 0; h < depth; h++) begin
      if (longint'(eff_hist[h]) >= threshold_of(window)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit wm_cause_all(input longint unsigned window, input int unsigned depth);
    for (int unsigned h = 0; h < depth; h++) begin
      if (longint'(eff_hist[h]) < threshold_of(window)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit force_cause(input longint unsigned window, input int unsigned depth);
    for (int unsigned h = 0; h < depth; h++) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (force_hist[h][l] && (force_win_hist[h][l] == WINDOW_W'(window))) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit drain_cause(input int unsigned depth);
    for (int unsigned h = 0; h < depth; h++) begin
      if (drain_hist[h]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check a close of the current window
  function automatic void check_close();
    longint unsigned window;
    bit by_wm;
    bit by_force;
    window = abs_index;
    by_wm = wm_cause(window, CAUSE_WINDOW);
    by_force = force_cause(window, CAUSE_WINDOW);
    if (!by_wm && !by_force && !drain_cause(CAUSE_WINDOW)) begin
      fail($sformatf("window %0d closed without a cause", window));
    end
    // A drain closes only behind an empty pipeline
    if (!by_wm && !by_force && pipeline_busy) begin
      fail($sformatf("drain closed window %0d while the pipeline was busy", window));
    end
    if (prev_state[!window[0]] != TABLE_OPEN || prev_state[window[0]] != TABLE_OPEN) begin
      fail($sformatf("window %0d closed while table %0d was not open", window, !window[0]));
    end
    if (table_state[window[0]] != TABLE_DRAINING) begin
      fail($sformatf("closed table %0d is not draining", window[0]));
    end
    if (!cnt_closed || cnt_skip) begin
      fail("close not counted");
    end
    if (by_force && !wm_cause(
            window, CAUSE_WINDOW
        ) && !drain_cause(
            CAUSE_WINDOW
        ) && !cnt_force) begin
      fail("force close not counted");
    end
    if (cnt_force && (!by_force || wm_cause_all(window, CAUSE_WINDOW))) begin
      fail("close counted as forced");
    end
    closes++;
    if (cnt_force) begin
      closes_force++;
    end
    abs_index = window + 1;
  endfunction

  // Check a skip to a later window
  function automatic void check_skip(input longint unsigned step);
    longint unsigned eff_value;
    longint unsigned n;
    bit matched;
    if (!cnt_skip || cnt_closed) begin
      fail("skip not counted");
    end
    if (!prev_freeze[0] || !prev_freeze[1]) begin
      fail("skip committed without two cycles of freeze");
    end
    if (live[0] || live[1] || flights.size() != 0 || pending.size() != 0) begin
      fail($sformatf(
           "skip committed with data in a table (live %0d %0d, in flight %0d)",
           live[0],
           live[1],
           flights.size() + pending.size()
           ));
    end
    if (prev_state[0] != TABLE_OPEN || prev_state[1] != TABLE_OPEN) begin
      fail("skip committed while a table was not open");
    end

    // The search may have sampled any watermark seen since it started
    matched = 1'b0;
    for (int unsigned h = 0; h < HISTORY; h++) begin
      eff_value = longint'(eff_hist[h]);
      if (eff_value >= start_of(abs_index) + ref_lateness) begin
        n = (eff_value - ref_lateness - start_of(abs_index)) / ref_len;
        if (n == step) begin
          matched = 1'b1;
        end
      end
    end
    if (!matched) begin
      fail($sformatf("skip of %0d windows matches no watermark of the search", step));
    end
    if (step < 2) begin
      fail($sformatf("skip of %0d windows", step));
    end
    if (!flush_start || flush_scan) begin
      fail("skip did not send a window-end command");
    end else begin
      if (flush_window != WINDOW_W'(abs_index) || flush_window_start != TIME_W'(start_of(
              abs_index
          ))) begin
        fail($sformatf("skip window-end names window %0d at %0d", flush_window, flush_window_start
             ));
      end
      if (flush_windows_covered != ((step >> 32) != 0 ? 32'hFFFF_FFFF : 32'(step))) begin
        fail($sformatf("skip window-end covers %0d, expected %0d", flush_windows_covered, step));
      end
    end
    skips++;
    abs_index += step;
  endfunction

  // Compare the unit with the reference after every edge
  task automatic observe();
    logic [WINDOW_W-1:0] index_step;
    longint unsigned step;
    table_state_e state[2];
    bit cause_now;

    for (int unsigned p = 0; p < 2; p++) begin
      state[p] = table_state_e'(table_state[p]);
      if (table_open[p] != (state[p] == TABLE_OPEN)) begin
        fail("table open does not match the table state");
      end
      if (flush_owns[p] != (state[p] == TABLE_FLUSHING || state[p] == TABLE_CLEARING)) begin
        fail("flush ownership does not match the table state");
      end
    end
    dut_closed += 32'(cnt_closed);
    dut_force += 32'(cnt_force);
    dut_skip += 32'(cnt_skip);

    // Clearing after reset
    if (!init_done && (state[0] != TABLE_CLEARING || state[1] != TABLE_CLEARING)) begin
      fail("a table left clearing before the clear was done");
    end
    if (status_init_done != (state[0] != TABLE_CLEARING && state[1] != TABLE_CLEARING)) begin
      fail($sformatf("init done %b with table states %0d %0d", status_init_done, state[0], state[1]));
    end
    if ((state[0] == TABLE_CLEARING || state[1] == TABLE_CLEARING) && ingest_open) begin
      fail("ingest open while clearing");
    end
    if (in_flush(state[0]) && in_flush(state[1])) begin
      fail("both tables are draining or flushing");
    end
    if (ingest_open && (!enable || !loaded)) begin
      fail("ingest open while disabled or before a load");
    end

    // Ingest stays closed in the cycle of an enable
    if (enable_set) begin
      if (ingest_open) begin
        fail($sformatf("ingest open in the cycle of an enable (idle %b, drain done %b)", idle, drain_done));
      end
      if (idle && drain_done) enables_after_drain++;
      else if (idle) enables_from_idle++;
      else if (loaded) enables_with_data++;
    end

    // Index movement
    if (bounds.cur_index != prev_index) begin
      index_step = bounds.cur_index - prev_index;
      step = longint'(index_step);
      if (step == 1 && !cnt_skip) begin
        check_close();
      end else if (cnt_skip) begin
        // A saturated count hides the step, which the new start still gives
        if (flush_windows_covered == 32'hFFFF_FFFF) begin
          check_skip((longint'(bounds.cur_start) - start_of(abs_index)) / ref_len);
        end else begin
          check_skip(longint'(flush_windows_covered));
        end
      end else if (!(bounds.cur_index == '0 && tracker_restart)) begin
        fail($sformatf("index moved from %0d to %0d", prev_index, bounds.cur_index));
      end
    end else if (cnt_closed || cnt_skip) begin
      fail("close or skip counted without an index change");
    end

    // A drain finishes only once the pipeline is empty
    if (drain_done && !prev_drain_done && pipeline_busy) begin
      fail("drain done while the pipeline was busy");
    end

    // A drain ends only after a cycle with the output, the pipeline and both tables quiet
    if (drain_done && !prev_drain_done) begin
      drain_ends_checked++;
      if (!drain_end_ok) begin
        fail($sformatf("drain done after a cycle with output busy %b, pipeline busy %b, tables live %b",
                       output_busy, pipeline_busy, table_live));
      end
      if (prev_output_busy) begin
        drain_ends_behind_output[prev_output_mode]++;
      end
    end
    prev_drain_done = drain_done;

    // Idle only after a cycle with the output quiet
    if (idle) begin
      idle_checked++;
      if (output_busy) begin
        fail("idle after a cycle with the output busy");
      end
    end
    if (idle && !prev_idle && prev_output_busy) begin
      idle_behind_output[prev_output_mode]++;
    end
    prev_idle = idle;
    prev_output_busy = output_busy;
    prev_output_mode = output_busy_mode;

    // A close while the output is busy shows that the drain steps went on
    if (cnt_closed && output_busy && drain_open) begin
      drain_closes_behind_output++;
    end

    // Boundaries against the configuration, always complete while ingest is open
    if (loaded && (!freeze || ingest_open)) begin
      if (bounds.cur_index != WINDOW_W'(abs_index)) begin
        fail($sformatf("index %0d, reference %0d", bounds.cur_index, abs_index));
      end
      if (bounds.cur_start != TIME_W'(bound_of(
              abs_index
          )) || bounds.next_start != TIME_W'(bound_of(
              abs_index + 1
          )) || bounds.next_end != TIME_W'(bound_of(
              abs_index + 2
          )) || bounds.far_end != TIME_W'(bound_of(
              abs_index + 3
          ))) begin
        fail($sformatf(
             "bounds %0d %0d %0d %0d for window %0d",
             bounds.cur_start,
             bounds.next_start,
             bounds.next_end,
             bounds.far_end,
             abs_index
             ));
      end
    end

    // Owner of each parity
    if (loaded && !freeze) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (1'(p) == abs_index[0]) begin
          step = abs_index;
        end else if (in_flush(state[p])) begin
          step = abs_index - 1;
        end else begin
          step = abs_index + 1;
        end
        if (parity_window[p] != WINDOW_W'(step)) begin
          fail($sformatf("parity %0d window %0d, expected %0d", p, parity_window[p], step));
        end
      end
    end

    // Table transitions
    for (int unsigned p = 0; p < 2; p++) begin
      if (state[p] != prev_state[p]) begin
        unique case (state[p])
          TABLE_DRAINING: begin
            if (prev_state[p] != TABLE_OPEN) begin
              fail("draining entered from a state other than open");
            end
          end
          TABLE_FLUSHING: begin
            if (prev_state[p] != TABLE_DRAINING || !flush_start || !flush_scan || flush_parity != 1'(p)) begin
              fail("flushing entered without a flush command");
            end
          end
          TABLE_OPEN: begin
            if (prev_state[p] == TABLE_FLUSHING) begin
              if (!prev_flush_done || !release_pulse[p] || scan_kind != 1'b1) begin
                fail("table reopened without its flush done");
              end
            end else if (prev_state[p] != TABLE_CLEARING) begin
              fail("table opened from draining");
            end
          end
          TABLE_CLEARING: fail("table went back to clearing");
        endcase
      end else if (release_pulse[p]) begin
        fail("release without a table reopening");
      end
    end

    // Flush commands
    if (flush_start) begin
      if (scan_busy) begin
        fail("flush command while the previous one is outstanding");
      end
      if (flush_scan) begin
        if (flush_window != WINDOW_W'(abs_index - 1) || flush_window_start != TIME_W'(bound_of(
                abs_index - 1
            )) || flush_windows_covered != 32'd1 || flush_parity != abs_index[0] ^ 1'b1) begin
          fail($sformatf("flush command for window %0d at %0d", flush_window, flush_window_start));
        end
        if (holds_in_flight(flush_parity)) begin
          fail("flush started with records of its parity still in flight");
        end
        for (int i = 0; i < content[flush_parity].size(); i++) begin
          if (content[flush_parity][i] != abs_index - 1) begin
            fail($sformatf(
                 "table %0d holds a record of window %0d at the flush of %0d",
                 flush_parity,
                 content[flush_parity][i],
                 abs_index - 1
                 ));
          end
        end
        flushes_scan++;
      end else begin
        flushes_end++;
      end
      scan_busy = 1'b1;
      scan_kind = flush_scan;
      scan_parity = flush_parity;
      scan_countdown = flush_scan ? $urandom_range(scan_delay_max, scan_delay_min) :
          $urandom_range(end_delay_max, end_delay_min);
    end

    // Progress of a close whose cause holds
    cause_now = loaded && !freeze && (state[0] == TABLE_OPEN) && (state[1] == TABLE_OPEN) && !tracker_restart
        && (wm_cause_all(abs_index, 3) || force_cause(abs_index, 1));
    if (!cause_now || bounds.cur_index != prev_index) begin
      cause_seen = 1'b0;
    end else if (!cause_seen) begin
      cause_seen  = 1'b1;
      cause_since = cycle;
    end else if (cycle - cause_since > 64'(CLOSE_BOUND)) begin
      fail($sformatf("close of window %0d pending for %0d cycles", abs_index, cycle - cause_since));
      cause_seen = 1'b0;
    end

    // Progress of a draining table
    for (int unsigned p = 0; p < 2; p++) begin
      if (state[p] != TABLE_DRAINING || holds_in_flight(1'(p)) || scan_busy) begin
        quiet_since[p] = cycle;
      end else if (cycle - quiet_since[p] > 64'(FLUSH_BOUND)) begin
        fail($sformatf("table %0d drained but no flush started", p));
        quiet_since[p] = cycle;
      end
    end

    // Idle must only be reported when everything is empty, and may rise as the tables open
    if (idle && !(prev_idle_ok && table_open == 2'b11)) begin
      fail("idle reported with work outstanding");
    end

    // Freeze episodes that end without a commit or a load are abandoned searches
    if (freeze && (cnt_skip || tracker_restart)) begin
      episode_done = 1'b1;
    end
    if (!freeze && prev_freeze[0]) begin
      if (!episode_done) begin
        skip_abandons++;
      end
      episode_done = 1'b0;
    end

    prev_index = bounds.cur_index;
    prev_state = state;
    prev_freeze[1] = prev_freeze[0];
    prev_freeze[0] = freeze;
  endtask

  function automatic bit holds_in_flight(input bit parity);
    foreach (flights[i]) begin
      if (flights[i].parity == parity) begin
        return 1'b1;
      end
    end
    foreach (pending[i]) begin
      if (pending[i].parity == parity) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Move records, run the scanner and record inputs for the next edge
  task automatic model_step();
    flight_t record;
    int unsigned selector;
    bit parity;
    bit active;
    bit pipeline_drive;

    // Scanner done
    prev_flush_done = 1'b0;
    if (scan_busy) begin
      if (scan_countdown <= 1) begin
        prev_flush_done = 1'b1;
        scan_busy = 1'b0;
      end else begin
        scan_countdown--;
      end
    end
    flush_done <= prev_flush_done;

    // Released tables are empty
    for (int unsigned p = 0; p < 2; p++) begin
      if (release_pulse[p]) begin
        live[p] = 1'b0;
        content[p].delete();
      end
    end

    // Records land in their table
    for (int i = flights.size() - 1; i >= 0; i--) begin
      if (flights[i].remaining <= 1) begin
        live[flights[i].parity] = 1'b1;
        content[flights[i].parity].push_back(flights[i].window);
        flights.delete(i);
      end else begin
        flights[i].remaining--;
      end
    end

    // Last cycle's enqueues show as busy from now
    while (pending.size() != 0) begin
      flights.push_back(pending.pop_front());
    end

    // Enqueue against the boundaries seen in this cycle, as a lane's last stage does
    for (int i = 0; i < enq_requests.size(); i++) begin
      selector = enq_requests[i];
      parity   = abs_index[0] ^ selector[0];
      // Requests stand for records already inside a lane, which move on after a disable
      if (!freeze && table_open[parity] && loaded) begin
        record.parity = parity;
        record.window = abs_index + longint'(selector);
        record.remaining = $urandom_range(6, 1);
        // A record may pass between two busy flags with one cycle shown by neither
        record.hole = (record.remaining >= 3 && $urandom_range(99) < 30) ?
            $urandom_range(record.remaining - 1, 2) : 0;
        if (forced_remaining != 0) begin
          record.remaining = forced_remaining;
          record.hole = forced_hole;
        end
        pending.push_back(record);
        enqueued++;
        enq_requests.delete(i);
        break;
      end
    end

    // Tracker restart clears the watermark one cycle later
    if (restart_pending) begin
      eff_wm = '0;
      restart_pending = 1'b0;
    end
    if (tracker_restart) begin
      restart_pending = 1'b1;
      restarts++;
    end

    // Start output stretches while records or flushes are about, most often as a flush ends
    active = extra_busy || live[0] || live[1] || (flights.size() != 0) || (pending.size() != 0)
        || (enq_requests.size() != 0) || scan_busy || prev_flush_done;
    if (output_stretch != 0) begin
      output_stretch--;
    end
    if (output_mode == OUTPUT_RANDOM && output_stretch == 0 && active
        && $urandom_range(99) < (prev_flush_done ? 60 : 2)) begin
      output_stretch = ($urandom_range(99) < 40) ? $urandom_range(600, 20) : $urandom_range(8, 1);
      output_stretches++;
      if (output_stretch >= 20) begin
        output_long_stretches++;
      end
    end
    if (output_mode == OUTPUT_QUIET) begin
      output_stretch = 0;
    end
    output_next = (output_mode == OUTPUT_HELD) || (output_stretch != 0);
    pipeline_drive = extra_busy || (flights.size() != 0) || (pending.size() != 0) || (enq_requests.size() != 0);

    // Judge a drain end at the next edge by the bench's own rule
    drain_end_ok = !output_next && !pipeline_drive && !live[0] && !live[1];
    if (drain_open && !drain_done && output_next && !pipeline_drive && !live[0] && !live[1] && !scan_busy
        && table_open == 2'b11) begin
      drain_held_by_output[output_mode]++;
    end

    parity_busy <= {flights_of(1'b1), flights_of(1'b0)};
    table_live <= {live[1], live[0]};
    pipeline_busy <= pipeline_drive;
    output_busy <= output_next;
    output_busy_mode = output_mode;
  endtask

  function automatic bit flights_of(input bit parity);
    foreach (flights[i]) begin
      if (flights[i].parity == parity && flights[i].remaining != flights[i].hole) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Per-cycle process at the falling edge
  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      observe();
      model_step();
    end else begin
      prev_state[0] = TABLE_CLEARING;
      prev_state[1] = TABLE_CLEARING;
    end

    // What the unit samples at the next edge
    for (int unsigned h = HISTORY - 1; h > 0; h--) begin
      eff_hist[h] = eff_hist[h-1];
      force_hist[h] = force_hist[h-1];
      force_win_hist[h] = force_win_hist[h-1];
      drain_hist[h] = drain_hist[h-1];
    end
    eff_hist[0] = eff_wm;
    force_hist[0] = force_req;
    force_win_hist[0] = force_window;
    drain_hist[0] = drain_open;

    // Idle needs both tables empty, no flush and nothing in the pipeline; a boundary load may run
    prev_idle_ok = !live[0] && !live[1] && !extra_busy && (flights.size() == 0)
        && (pending.size() == 0) && (enq_requests.size() == 0) && !scan_busy;
    if (rst_n && prev_idle_ok && output_next && table_open == 2'b11 && !freeze) begin
      idle_held_by_output[output_mode]++;
    end

    // Decide a load on enable the way the registers see it
    if (rst_n && enable_set) begin
      if (idle || !loaded) begin
        loaded = 1'b1;
        abs_index = 0;
        ref_origin = longint'(cfg.origin);
        ref_len = longint'(cfg.window_len);
        ref_lateness = longint'(cfg.lateness);
      end
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  // Stimulus changes just after the rising edge
  task automatic step_cycles(input int unsigned count);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic pulse_enable();
    enable = 1'b1;
    enable_set = 1'b1;
    step_cycles(1);
    enable_set = 1'b0;
  endtask

  task automatic wait_until_open();
    for (int unsigned count = 0; !(ingest_open && !freeze); count++) begin
      if (count > 100) begin
        fail("ingest did not open after enable");
        break;
      end
      step_cycles(1);
    end
  endtask

  task automatic wait_tables_open();
    for (
        int unsigned count = 0;
        !(table_open == 2'b11 && !scan_busy && flights.size() == 0 && pending.size() == 0
                                  && enq_requests.size() == 0 && !freeze);
        count++
    ) begin
      if (count > 5000) begin
        fail("tables did not return to open");
        break;
      end
      step_cycles(1);
    end
    step_cycles(2);
  endtask

  task automatic set_eff(input longint unsigned value);
    if (value > longint'(eff_wm)) begin
      eff_wm = TIME_W'(value);
    end
  endtask

  task automatic enqueue(input int unsigned selector, input int unsigned count = 1);
    repeat (count) enq_requests.push_back(selector);
    for (int unsigned wait_count = 0; enq_requests.size() != 0; wait_count++) begin
      if (wait_count > 5000) begin
        fail("records could not be enqueued");
        enq_requests.delete();
        break;
      end
      step_cycles(1);
    end
  endtask

  task automatic expect_index(input longint unsigned window, input string what);
    if (abs_index != window) begin
      fail($sformatf("%s: window %0d, expected %0d", what, abs_index, window));
    end
  endtask

  task automatic hold_index(input int unsigned count, input string what);
    longint unsigned window;
    window = abs_index;
    step_cycles(count);
    expect_index(window, what);
  endtask

  task automatic wait_index(input longint unsigned window, input string what);
    for (int unsigned count = 0; abs_index < window; count++) begin
      if (count > 5000) begin
        fail($sformatf("%s: window %0d not reached", what, window));
        break;
      end
      step_cycles(1);
    end
    expect_index(window, what);
  endtask

  task automatic configure(input logic [TIME_W-1:0] origin, input logic [TIME_W-1:0] len,
                           input logic [TIME_W-1:0] lateness);
    cfg.origin = origin;
    cfg.window_len = len;
    cfg.lateness = lateness;
  endtask

  // After reset the clear shows as done, the tables open and idle rises in one cycle
  task automatic test_status_after_reset();
    int unsigned count;
    $display("[%0d] status after reset", cycle);
    rst_n = 1'b0;
    step_cycles(4);
    rst_n = 1'b1;
    step_cycles(INIT_CYCLES);
    init_done = 1'b1;
    for (count = 0; table_state[0] == TABLE_CLEARING || table_state[1] == TABLE_CLEARING; count++) begin
      if (status_init_done || idle) begin
        fail($sformatf("init done %b, idle %b while the tables clear", status_init_done, idle));
      end
      if (count > 4) begin
        fail("tables did not open after the clear");
        break;
      end
      step_cycles(1);
    end
    $display("  tables open %0d cycles after the clear, init done %b, idle %b", count, status_init_done, idle);
    for (count = 0; count < 20; count++) begin
      if (!status_init_done || !idle || table_open != 2'b11) begin
        fail($sformatf("idle block after the clear shows init done %b, idle %b, tables open %b", status_init_done,
                       idle, table_open));
        break;
      end
      step_cycles(1);
    end
  endtask

  // Reset, a clear with an early enable, and the first load
  task automatic test_reset_and_load();
    $display("[%0d] reset, clear and load", cycle);
    rst_n = 1'b0;
    init_done = 1'b0;
    step_cycles(4);
    rst_n = 1'b1;
    step_cycles(1);
    if (table_state[0] != TABLE_CLEARING || table_state[1] != TABLE_CLEARING || flush_owns != 2'b11) begin
      fail("tables not clearing after reset");
    end
    configure(48'd5_000_000, 48'd1000, 48'd250);
    step_cycles(10);
    pulse_enable();
    step_cycles(20);
    if (ingest_open) begin
      fail("ingest opened before the clear finished");
    end
    step_cycles(INIT_CYCLES);
    init_done = 1'b1;
    wait_until_open();
    if (table_open != 2'b11 || restarts != 1) begin
      fail($sformatf("load during clear: tables %b, %0d tracker restarts", table_open, restarts));
    end
    expect_index(0, "first load");
  endtask

  // Watermark rule, force requests and their stale forms
  task automatic test_close_causes();
    longint unsigned window;
    $display("[%0d] close causes", cycle);
    scan_delay_min = 5;
    scan_delay_max = 40;

    // Watermark one below the threshold, then at it
    window = abs_index;
    enqueue(0, 3);
    set_eff(threshold_of(window) - 1);
    hold_index(50, "one below the threshold");
    set_eff(threshold_of(window));
    wait_index(window + 1, "watermark close");
    wait_tables_open();

    // Force request for the current window
    window = abs_index;
    enqueue(0, 2);
    force_window[2] = WINDOW_W'(window);
    force_req[2] = 1'b1;
    wait_index(window + 1, "force close");
    // The request is still up for a few cycles after the shift, as a lane may be slow to drop it
    step_cycles(3);
    force_req[2] = 1'b0;
    hold_index(60, "level force request after the shift");
    if (closes_force != 1) begin
      fail($sformatf("%0d forced closes counted", closes_force));
    end
    wait_tables_open();

    // Stale requests naming an earlier window
    window = abs_index;
    force_window[0] = WINDOW_W'(window - 1);
    force_window[3] = WINDOW_W'(window - 2);
    force_req = 4'b1001;
    hold_index(80, "stale force request");
    force_req = '0;

    // Force and watermark together count as a watermark close
    force_window[1] = WINDOW_W'(window);
    force_req[1] = 1'b1;
    set_eff(threshold_of(window));
    wait_index(window + 1, "force with watermark");
    force_req = '0;
    if (closes_force != 1) begin
      fail("a close with the watermark rule was counted as forced");
    end
    wait_tables_open();
  endtask

  // A close that waits for the previous flush
  task automatic test_pending_close();
    longint unsigned window;
    $display("[%0d] pending close behind a flush", cycle);
    for (int unsigned trial = 0; trial < 8; trial++) begin
      scan_delay_min = 20 + 40 * trial;
      scan_delay_max = 60 + 40 * trial;
      window = abs_index;
      enqueue(0, 4);
      enqueue(1, 2);
      set_eff(threshold_of(window) - 1);
      hold_index(8, "one below a later threshold");
      set_eff(threshold_of(window));
      wait_index(window + 1, "first close");
      set_eff(threshold_of(window + 1) + longint'(trial));
      // The second close must wait until the first table is released
      while (!table_open[window[0]]) begin
        if (abs_index != window + 1) begin
          fail("second close before the first table was released");
        end
        step_cycles(1);
      end
      pending_waits++;
      wait_index(window + 2, "pending close");
      wait_tables_open();
    end
  endtask

  // Skip ahead over empty windows
  task automatic test_skip();
    longint unsigned window;
    longint unsigned target;
    $display("[%0d] skip-ahead", cycle);
    scan_delay_min = 5;
    scan_delay_max = 30;

    // Clean skip over many windows
    wait_tables_open();
    window = abs_index;
    target = start_of(window + 1234) + 777 + ref_lateness;
    set_eff(target);
    wait_index(window + 1234, "clean skip");
    if (skips != 1) begin
      fail("clean skip not counted");
    end
    wait_tables_open();

    // A second jump while the window-end command of the first is outstanding
    end_delay_min = 150;
    end_delay_max = 150;
    window = abs_index;
    set_eff(start_of(window + 10) + ref_lateness);
    wait_index(window + 10, "first of two skips");
    set_eff(start_of(window + 30) + ref_lateness);
    wait_index(window + 30, "second of two skips");
    end_delay_min = 1;
    end_delay_max = 12;
    wait_tables_open();

    // A watermark exactly at next end plus lateness
    window = abs_index;
    set_eff(threshold_of(window + 1));
    wait_index(window + 2, "skip of exactly two windows");
    wait_tables_open();

    // A record arrives at each point of the search, with a gap in its busy flag at the commit check
    forced_remaining = 6;
    forced_hole = 5;
    for (int unsigned delay = 0; delay < 64; delay++) begin
      window = abs_index;
      set_eff(start_of(window + 50) + ref_lateness + 5);
      step_cycles(delay);
      enqueue(0);
      wait_tables_open();
      if (abs_index != window + 50) begin
        wait_index(window + 50, "skip after an abandoned search");
      end
      wait_tables_open();
    end
    forced_remaining = 0;
    $display("  skips %0d, abandoned searches %0d", skips, skip_abandons);
    if (skip_abandons == 0) begin
      fail("no search was abandoned");
    end
  endtask

  // Wait for the drain to end, at most limit cycles, and close its window of the model, counting the
  // cycles it took
  task automatic wait_drain_done(input string what, output int unsigned count, input int unsigned limit = 5000);
    for (count = 0; !drain_done; count++) begin
      if (count > limit) begin
        fail($sformatf("%s: drain not finished after %0d cycles", what, count));
        break;
      end
      step_cycles(1);
    end
    drain_open = 1'b0;
  endtask

  // Check a finished drain: its closes, and its flushes unless scans_before is negative, released
  // tables, the window reached and idle two cycles later
  task automatic check_drain_end(input string what, input int unsigned closes_before, input int scans_before,
                                 input int unsigned expected_closes, input longint unsigned window);
    if (closes - closes_before != expected_closes
        || (scans_before >= 0 && flushes_scan - scans_before != expected_closes)) begin
      fail($sformatf("%s: %0d closes and %0d flushes before done, expected %0d", what, closes - closes_before,
                     (scans_before >= 0) ? flushes_scan - scans_before : 0, expected_closes));
    end
    if (live[0] || live[1] || scan_busy || table_open != 2'b11) begin
      fail($sformatf("%s: done with a table live or not released", what));
    end
    expect_index(window + expected_closes, what);
    step_cycles(2);
    if (!idle) begin
      fail($sformatf("%s: not idle after the drain", what));
    end
  endtask

  // Drain while disabled with none, one or two windows holding data
  task automatic run_drain(input int unsigned cur_records, input int unsigned next_records,
                           input int expected_closes, input string what);
    int unsigned closes_before;
    int unsigned count;
    closes_before = closes;
    enqueue(0, cur_records);
    enqueue(1, next_records);
    enable = 1'b0;
    step_cycles(2);
    drain_req  = 1'b1;
    drain_open = 1'b1;
    step_cycles(1);
    drain_req = 1'b0;
    wait_drain_done(what, count);
    if (expected_closes >= 0 && closes - closes_before != expected_closes) begin
      fail($sformatf(
           "%s: drain made %0d closes, expected %0d", what, closes - closes_before, expected_closes
           ));
    end
    if (live[0] || live[1] || scan_busy || table_open != 2'b11 || flights.size() != 0 || pending.size() != 0
        || enq_requests.size() != 0) begin
      fail($sformatf("%s: drain done with data left", what));
    end
    if (expected_closes == 0 && count > 6) begin
      fail($sformatf("empty drain took %0d cycles", count));
    end
    step_cycles(2);
    if (!idle) begin
      fail($sformatf("%s: not idle after the drain", what));
    end
    $display("  %s: %0d closes, done after %0d cycles", what, closes - closes_before, count);
  endtask

  task automatic test_drain();
    $display("[%0d] drain", cycle);
    scan_delay_min = 10;
    scan_delay_max = 80;
    wait_tables_open();
    run_drain(0, 0, -1, "leftovers of the skip test");
    pulse_enable();
    wait_until_open();

    // Done clears on the next enable
    run_drain(0, 0, 0, "nothing to drain");
    pulse_enable();
    if (drain_done) begin
      fail("drain done not cleared by enable");
    end
    wait_until_open();
    run_drain(3, 0, 1, "current window only");
    pulse_enable();
    wait_until_open();
    run_drain(0, 2, 2, "next window only");
    pulse_enable();
    wait_until_open();
    run_drain(2, 3, 2, "both windows");
    pulse_enable();
    wait_until_open();

    // A record for the next window waits in its lane until the previous flush releases the table
    scan_delay_min = 150;
    scan_delay_max = 150;
    enqueue(0, 2);
    set_eff(threshold_of(abs_index));
    wait_index(1, "close before the held record");
    while (!in_flush(
        table_state_e'(table_state[0])
    )) begin
      step_cycles(1);
    end
    // Its busy flag drops for one cycle just when the drain looks at the tables
    forced_remaining = 4;
    forced_hole = 3;
    enq_requests.push_back(1);
    enable = 1'b0;
    step_cycles(4);
    if (enq_requests.size() != 1) begin
      fail("next-window record was not held");
    end
    drain_req  = 1'b1;
    drain_open = 1'b1;
    step_cycles(1);
    drain_req = 1'b0;
    while (!drain_done) begin
      step_cycles(1);
    end
    drain_open = 1'b0;
    forced_remaining = 0;
    if (live[0] || live[1] || flights.size() != 0 || pending.size() != 0 || enq_requests.size() != 0) begin
      fail("drain finished before the held record was flushed");
    end
    expect_index(3, "drain with a held record");
    $display("  held next-window record: drained through window %0d", abs_index - 1);
    pulse_enable();
    wait_until_open();

    // Records still in the pipeline when the drain is requested land in an empty current window
    scan_delay_min = 10;
    scan_delay_max = 60;
    for (int unsigned hold = 1; hold <= 20; hold++) begin
      run_drain_in_flight(hold, 0, 1'b1, 1);
    end
    run_drain_in_flight(3, 1, 1'b1, 2);
    run_drain_in_flight(12, 1, 1'b1, 2);
    run_drain_in_flight(8, 0, 1'b0, 0);
    $display("  drains behind a busy pipeline %0d, longest finish after the pipeline went quiet %0d cycles",
             busy_drains, busy_drain_latency_max);
  endtask

  // Hold the pipeline busy over the drain request for a number of cycles with both tables empty, then
  // lower it with a table live, as if the records had just landed
  task automatic run_drain_in_flight(input int unsigned hold, input int unsigned selector, input bit land,
                                     input int unsigned expected_closes);
    longint unsigned window;
    int unsigned closes_before;
    int unsigned scans_before;
    int unsigned count;
    bit parity;
    string what;
    what = $sformatf("drain behind %0d busy cycles, %s", hold,
                     !land ? "nothing landed" : selector == 0 ? "current window landed" : "next window landed");
    if (live[0] || live[1] || table_open != 2'b11 || scan_busy) begin
      fail($sformatf("%s: tables not empty and open at the start", what));
    end
    window = abs_index;
    closes_before = closes;
    scans_before = flushes_scan;

    // Raise busy, disable and request the drain
    extra_busy = 1'b1;
    step_cycles(1);
    enable = 1'b0;
    step_cycles(2);
    drain_req  = 1'b1;
    drain_open = 1'b1;
    step_cycles(1);
    drain_req = 1'b0;

    // Nothing may move while busy is held
    for (int unsigned busy_cycle = 1; busy_cycle <= hold; busy_cycle++) begin
      if (drain_done || abs_index != window || scan_busy) begin
        fail($sformatf("%s: drain moved in busy cycle %0d (done %b, window %0d)", what, busy_cycle, drain_done,
                       abs_index));
        break;
      end
      if (busy_cycle < hold) begin
        step_cycles(1);
      end
    end

    // Land the records as busy falls
    parity = window[0] ^ selector[0];
    if (land) begin
      live[parity] = 1'b1;
      content[parity].push_back(window + longint'(selector));
    end
    extra_busy = 1'b0;

    // Every close and flush completes before done
    wait_drain_done(what, count);
    check_drain_end(what, closes_before, int'(scans_before), expected_closes, window);
    busy_drains++;
    if (count > busy_drain_latency_max) begin
      busy_drain_latency_max = count;
    end
    pulse_enable();
    wait_until_open();
  endtask

  // Hold the output busy for a while with every table empty, then check that idle follows its fall
  task automatic hold_idle_behind_output(input string what);
    int unsigned count;
    if (live[0] || live[1] || scan_busy || table_open != 2'b11 || flights.size() != 0 || pending.size() != 0) begin
      fail($sformatf("%s: tables not empty and open before the hold", what));
    end
    for (count = 0; count < OUTPUT_HOLD_CYCLES; count++) begin
      if (idle && count > OUTPUT_RELEASE_BOUND) begin
        fail($sformatf("%s: idle %0d cycles into the output hold", what, count));
        break;
      end
      step_cycles(1);
    end
    output_mode = OUTPUT_QUIET;
    for (count = 0; !idle; count++) begin
      if (count > OUTPUT_RELEASE_BOUND) begin
        fail($sformatf("%s: idle not back %0d cycles after the output went quiet", what, count));
        break;
      end
      step_cycles(1);
    end
  endtask

  // Drain with the output busy from before the request. With a release of -1 the output stays busy
  // until every close and flush is done and long after, otherwise it falls that many cycles after
  // the request.
  task automatic run_drain_output_held(input int unsigned cur_records, input int unsigned next_records,
                                       input int release_after);
    int unsigned closes_before;
    int unsigned scans_before;
    int unsigned expected_closes;
    int unsigned count;
    longint unsigned window;
    string what;
    what = $sformatf("drain of %0d and %0d records, %s", cur_records, next_records,
                     (release_after < 0) ? "output held past the last flush" :
                     $sformatf("output released %0d cycles after the request", release_after));
    // The step closes the current window while either holds data, so data in the next one costs two
    expected_closes = (next_records != 0) ? 2 : (cur_records != 0) ? 1 : 0;
    closes_before = closes;
    scans_before = flushes_scan;
    window = abs_index;

    // Raise the output busy, disable and request the drain
    output_mode = OUTPUT_HELD;
    enqueue(0, cur_records);
    enqueue(1, next_records);
    enable = 1'b0;
    step_cycles(2);
    drain_req  = 1'b1;
    drain_open = 1'b1;
    step_cycles(1);
    drain_req = 1'b0;

    if (release_after < 0) begin
      // Steps go on behind the busy output until no table holds data
      for (count = 0;
           closes - closes_before < expected_closes || scan_busy || table_open != 2'b11 || live[0] || live[1]
           || flights.size() != 0 || pending.size() != 0 || enq_requests.size() != 0;
           count++) begin
        if (drain_done || count > 5000) begin
          fail($sformatf("%s: %0d closes behind the busy output, done %b", what, closes - closes_before,
                         drain_done));
          break;
        end
        step_cycles(1);
      end

      // Then the drain neither ends nor closes an empty window while the output stays busy
      for (count = 0; count < OUTPUT_HOLD_CYCLES; count++) begin
        if (drain_done || idle || abs_index != window + expected_closes) begin
          fail($sformatf("%s: done %b, idle %b, window %0d with the output busy and the tables empty", what,
                         drain_done, idle, abs_index));
          break;
        end
        step_cycles(1);
      end
    end else begin
      for (count = 0; count < release_after; count++) begin
        if (drain_done) begin
          fail($sformatf("%s: done with the output busy", what));
          break;
        end
        step_cycles(1);
      end
    end

    // The drain ends once the output falls
    output_mode = OUTPUT_QUIET;
    wait_drain_done($sformatf("%s, output quiet", what), count, (release_after < 0) ? OUTPUT_RELEASE_BOUND : 5000);
    check_drain_end(what, closes_before, int'(scans_before), expected_closes, window);
    output_held_drains++;
    pulse_enable();
    wait_until_open();
  endtask

  // Drain with random output stretches, one of them starting with the request as if the last records
  // of a flush were still on their way out
  task automatic run_drain_output_random(input int unsigned cur_records, input int unsigned next_records,
                                         input int unsigned stretch);
    int unsigned closes_before;
    int unsigned expected_closes;
    int unsigned count;
    longint unsigned window;
    string what;
    what = $sformatf("drain of %0d and %0d records behind an output stretch of %0d", cur_records, next_records,
                     stretch);
    expected_closes = (next_records != 0) ? 2 : (cur_records != 0) ? 1 : 0;
    closes_before = closes;
    window = abs_index;

    output_mode = OUTPUT_RANDOM;
    enqueue(0, cur_records);
    enqueue(1, next_records);
    enable = 1'b0;
    step_cycles(2);
    drain_req  = 1'b1;
    drain_open = 1'b1;
    output_stretch = stretch;
    step_cycles(1);
    drain_req = 1'b0;
    wait_drain_done(what, count);
    check_drain_end(what, closes_before, -1, expected_closes, window);
    output_random_drains++;
    output_mode = OUTPUT_QUIET;
    pulse_enable();
    wait_until_open();
  endtask

  // Drains and idle behind a busy output
  task automatic test_output_busy();
    longint unsigned window;
    int unsigned cur_records;
    int unsigned next_records;
    $display("[%0d] drain and idle behind a busy output", cycle);
    scan_delay_min = 10;
    scan_delay_max = 60;
    wait_tables_open();

    // Idle falls and waits while the output is busy, enabled and disabled
    output_mode = OUTPUT_HELD;
    hold_idle_behind_output("enabled with empty tables");
    window = abs_index;
    output_mode = OUTPUT_HELD;
    enqueue(0, 2);
    set_eff(threshold_of(window));
    wait_index(window + 1, "close behind a busy output");
    wait_tables_open();
    hold_idle_behind_output("after a flush");
    enable = 1'b0;
    step_cycles(2);
    output_mode = OUTPUT_HELD;
    hold_idle_behind_output("disabled with empty tables");
    pulse_enable();
    wait_until_open();

    // Output held past the last flush
    run_drain_output_held(0, 0, -1);
    run_drain_output_held(3, 0, -1);
    run_drain_output_held(0, 2, -1);
    run_drain_output_held(2, 3, -1);

    // Output released at any point of the drain
    for (int unsigned trial = 0; trial < 16; trial++) begin
      cur_records  = $urandom_range(99) < 60 ? $urandom_range(3, 1) : 0;
      next_records = $urandom_range(99) < 50 ? $urandom_range(3, 1) : 0;
      run_drain_output_held(cur_records, next_records, int'($urandom_range(400)));
    end

    // Random output stretches over the drain
    for (int unsigned trial = 0; trial < 40; trial++) begin
      cur_records  = $urandom_range(99) < 60 ? $urandom_range(3, 1) : 0;
      next_records = $urandom_range(99) < 50 ? $urandom_range(3, 1) : 0;
      run_drain_output_random(cur_records, next_records,
                              $urandom_range(99) < 50 ? $urandom_range(600, 20) : $urandom_range(8));
    end
    $display("  drains with the output held %0d, with random stretches %0d", output_held_drains,
             output_random_drains);
  endtask

  // Enable from idle reloads, enable with data resumes
  task automatic test_enable();
    longint unsigned window;
    int unsigned restarts_before;
    $display("[%0d] enable from idle and resume", cycle);
    wait_tables_open();

    // Disable with empty tables and enable again without a drain
    enable = 1'b0;
    step_cycles(5);
    if (!idle) begin
      fail("not idle while disabled with empty tables");
    end
    restarts_before = restarts;
    pulse_enable();
    wait_until_open();
    if (restarts != restarts_before + 1) begin
      fail("enable from idle without a drain did not restart the tracker");
    end
    expect_index(0, "enable from idle without a drain");

    // Resume while a table holds data
    set_eff(threshold_of(abs_index) - 10);
    enqueue(0, 2);
    window = abs_index;
    enable = 1'b0;
    step_cycles(5);
    restarts_before = restarts;
    pulse_enable();
    #1;
    if (!ingest_open) begin
      fail("ingest not open in the cycle after a resume");
    end
    step_cycles(10);
    if (restarts != restarts_before) begin
      fail("resume restarted the tracker");
    end
    expect_index(window, "resume");
    if (!ingest_open) begin
      fail("ingest closed after resume");
    end

    // Drain, change the configuration and enable from idle
    run_drain(0, 0, 1, "drain before reload");
    configure(48'd77_000_000, 48'd333, 48'd100);
    restarts_before = restarts;
    pulse_enable();
    wait_until_open();
    if (restarts != restarts_before + 1) begin
      fail("enable from idle did not restart the tracker");
    end
    expect_index(0, "reload");
    if (bounds.cur_start != 48'd77_000_000) begin
      fail("reload did not take the new origin");
    end

    // A skip past the range of the window index wraps it and saturates the covered count
    window = abs_index;
    set_eff(start_of(window + (64'd1 << 32) + 5) + ref_lateness + 7);
    wait_index(window + (64'd1 << 32) + 5, "skip past the index range");
    if (bounds.cur_index != WINDOW_W'(window + 5)) begin
      fail("index did not wrap");
    end
    wait_tables_open();

    // Register contents that change after the load must not reach the open windows
    configure(48'd1, 48'd7, 48'd3);
  endtask

  // A drain request while a force-close waits for a flush. The records behind the force-close reach
  // their table only after the request, and the drain must still count them.
  task automatic test_drain_behind_force();
    longint unsigned window;
    int unsigned closes_before;
    int unsigned scans_before;
    int unsigned count;
    bit released;
    $display("[%0d] drain behind a pending force-close", cycle);
    scan_delay_min = 300;
    scan_delay_max = 300;
    wait_tables_open();
    window = abs_index;
    closes_before = closes;
    scans_before = flushes_scan;

    // Close a window with data in both open windows
    enqueue(0, 2);
    enqueue(1, 2);
    set_eff(threshold_of(window));
    wait_index(window + 1, "close ahead of the force-close");
    step_cycles(20);

    // Records of window + 3 wait in a lane and ask for the close of window + 1
    extra_busy = 1'b1;
    force_window[0] = WINDOW_W'(window + 1);
    force_req[0] = 1'b1;
    step_cycles(5);
    enable = 1'b0;
    step_cycles(4);
    drain_req  = 1'b1;
    drain_open = 1'b1;
    step_cycles(1);
    drain_req = 1'b0;

    // Once window + 1 closes, the records are next and wait for their table
    released = 1'b0;
    for (count = 0; !drain_done; count++) begin
      if (count > 5000) begin
        fail("drain behind a force-close never finished");
        break;
      end
      if (!released && abs_index == window + 2) begin
        force_req[0] = 1'b0;
        repeat (4) enq_requests.push_back(1);
        extra_busy = 1'b0;
        released = 1'b1;
      end
      step_cycles(1);
    end
    drain_open = 1'b0;
    if (!released) begin
      fail("the force-close did not happen");
    end

    // Window + 2 closes for the data of its next window, then window + 3 for its own
    if (closes - closes_before != 4 || flushes_scan - scans_before != 4) begin
      fail($sformatf("drain behind a force-close: %0d closes and %0d flushes, expected 4", closes - closes_before,
                     flushes_scan - scans_before));
    end
    expect_index(window + 4, "drain behind a force-close");
    if (live[0] || live[1] || scan_busy || table_open != 2'b11 || flights.size() != 0 || pending.size() != 0
        || enq_requests.size() != 0) begin
      fail("drain behind a force-close done with data left");
    end
    step_cycles(2);
    if (!idle) begin
      fail("not idle after the drain behind a force-close");
    end
    $display("  drained through window %0d", abs_index - 1);
    scan_delay_min = 10;
    scan_delay_max = 60;
    pulse_enable();
    wait_until_open();
  endtask

  // Windows at the top of the time range. The boundaries kept ahead pass 2^48 and must read all ones,
  // so that classification and the close rule stay exact.
  task automatic test_top_of_range();
    longint unsigned window;
    int unsigned count;
    $display("[%0d] top of the time range", cycle);
    scan_delay_min = 10;
    scan_delay_max = 40;
    wait_tables_open();
    run_drain(0, 0, -1, "drain before the top of the range");
    configure(TIME_W'(RANGE_END - 9_007), 48'd1000, 48'd300);
    pulse_enable();
    wait_until_open();
    expect_index(0, "load near the top of the range");

    // Skip to window 4, then drain one record in window 4 and one in window 5
    set_eff(RANGE_END - 4_001);
    wait_index(4, "skip near the top of the range");
    wait_tables_open();
    run_drain(1, 1, 2, "drain near the top of the range");
    expect_index(6, "drain near the top of the range");

    // Land a record in each new current window, as the engine's slots keep data for later panes, so
    // that the drain moves the current window past 2^48
    live[abs_index[0]] = 1'b1;
    content[abs_index[0]].push_back(abs_index);
    window = abs_index;
    drain_req  = 1'b1;
    drain_open = 1'b1;
    step_cycles(1);
    drain_req = 1'b0;
    for (count = 0; abs_index < 11; count++) begin
      if (count > 5000 || drain_done) begin
        fail($sformatf("drain past the top of the range stopped at window %0d", abs_index));
        break;
      end
      step_cycles(1);
      if (abs_index != window && abs_index < 11) begin
        window = abs_index;
        live[abs_index[0]] = 1'b1;
        content[abs_index[0]].push_back(abs_index);
      end
    end

    // Resume while the last flush runs, with the watermark still at the top of the legal range
    pulse_enable();
    drain_open = 1'b0;
    expect_index(11, "resume past the top of the range");
    if (bounds.cur_start != '1 || bounds.far_end != '1) begin
      fail($sformatf("boundaries past the range read %0h and %0h", bounds.cur_start, bounds.far_end));
    end
    hold_index(200, "resume past the top of the range");
    $display("  current window %0d starts at %0h", abs_index, bounds.cur_start);

    // Leave the range through a drain and a reload
    wait_tables_open();
    run_drain(0, 0, 0, "drain past the top of the range");
    configure(48'd3_000_000, 48'd500, 48'd100);
    pulse_enable();
    wait_until_open();
    expect_index(0, "reload after the top of the range");
  endtask

  // Random traffic, watermarks, force requests, flush delays and drains
  task automatic test_random();
    longint unsigned jump;
    int unsigned record_rate;
    int unsigned drain_ends_before;
    int unsigned idle_rises_before;
    int unsigned stretches_before;
    int unsigned long_stretches_before;
    $display("[%0d] random traffic", cycle);
    output_mode = OUTPUT_RANDOM;
    drain_ends_before = drain_ends_behind_output[OUTPUT_RANDOM];
    idle_rises_before = idle_behind_output[OUTPUT_RANDOM];
    stretches_before = output_stretches;
    long_stretches_before = output_long_stretches;
    for (int unsigned epoch = 0; epoch < 10; epoch++) begin
      scan_delay_min = $urandom_range(20, 1);
      scan_delay_max = scan_delay_min + $urandom_range(200);
      record_rate = (epoch % 3 == 0) ? 30 : (epoch % 3 == 1) ? 3 : 0;
      for (int unsigned step = 0; step < 4000; step++) begin
        // Records for the current and next windows
        if (ingest_open && $urandom_range(99) < record_rate && enq_requests.size() < 4) begin
          enq_requests.push_back($urandom_range(99) < 70 ? 0 : 1);
        end

        // Watermark creeps forward, sometimes jumps
        if ($urandom_range(99) < 20) begin
          set_eff(longint'(eff_wm) + 64'($urandom_range(32'(ref_len) / 8)));
        end
        if ($urandom_range(9999) < 5) begin
          jump = ref_len * 64'($urandom_range(40, 2));
          set_eff(longint'(eff_wm) + jump);
        end
        if (longint'(eff_wm) < start_of(abs_index)) begin
          set_eff(start_of(abs_index));
        end

        // Force requests, current or stale, held for a while
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (force_req[l] && $urandom_range(99) < 20) begin
            force_req[l] = 1'b0;
          end else if (!force_req[l] && $urandom_range(999) < 3) begin
            force_req[l] = 1'b1;
            force_window[l] = WINDOW_W'(abs_index - 64'($urandom_range(1) & $urandom_range(1)));
          end
        end
        extra_busy = ($urandom_range(99) < 10);
        step_cycles(1);
      end

      // Quiet down, then drain and resume or reload
      force_req  = '0;
      extra_busy = 1'b0;
      enq_requests.delete();
      step_cycles(20);
      if (epoch % 2 == 1) begin
        run_drain(0, 0, -1, "random epoch drain");
        jump = 64'($urandom_range(5000, 3));
        configure(TIME_W'(64'($urandom_range(32'h7FFF_FFFF)) * 1000), TIME_W'(jump),
                  TIME_W'($urandom_range(32'(jump) - 1)));
        pulse_enable();
        wait_until_open();
      end else begin
        wait_tables_open();
      end
    end
    output_mode = OUTPUT_QUIET;
    $display("  output stretches %0d, of 20 cycles or more %0d, drain ends behind one %0d, idle rises behind one %0d",
             output_stretches - stretches_before, output_long_stretches - long_stretches_before,
             drain_ends_behind_output[OUTPUT_RANDOM] - drain_ends_before,
             idle_behind_output[OUTPUT_RANDOM] - idle_rises_before);
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    loaded = 1'b0;
    abs_index = 0;
    ref_origin = 0;
    ref_len = 1;
    ref_lateness = 0;
    scan_busy = 1'b0;
    scan_kind = 1'b0;
    scan_parity = 1'b0;
    scan_countdown = 0;
    scan_delay_min = 1;
    scan_delay_max = 10;
    end_delay_min = 1;
    end_delay_max = 12;
    restart_pending = 1'b0;
    live[0] = 1'b0;
    live[1] = 1'b0;
    prev_index = '0;
    prev_state[0] = TABLE_CLEARING;
    prev_state[1] = TABLE_CLEARING;
    prev_freeze[0] = 1'b0;
    prev_freeze[1] = 1'b0;
    prev_idle_ok = 1'b0;
    prev_flush_done = 1'b0;
    cause_seen = 1'b0;
    cause_since = 0;
    quiet_since[0] = 0;
    quiet_since[1] = 0;
    for (int unsigned h = 0; h < HISTORY; h++) begin
      eff_hist[h] = '0;
      force_hist[h] = '0;
      force_win_hist[h] = '0;
      drain_hist[h] = 1'b0;
    end
    cfg = '0;
    enable = 1'b0;
    enable_set = 1'b0;
    drain_req = 1'b0;
    drain_open = 1'b0;
    eff_wm = '0;
    force_req = '0;
    force_window = '0;
    init_done = 1'b0;
    flush_done = 1'b0;
    table_live = '0;
    parity_busy = '0;
    pipeline_busy = 1'b0;
    output_busy = 1'b0;
    output_next = 1'b0;
    output_mode = OUTPUT_QUIET;
    output_stretch = 0;
    output_stretches = 0;
    output_long_stretches = 0;
    drain_end_ok = 1'b0;
    prev_output_busy = 1'b0;
    output_busy_mode = OUTPUT_QUIET;
    prev_output_mode = OUTPUT_QUIET;
    prev_idle = 1'b0;
    drain_ends_checked = 0;
    drain_closes_behind_output = 0;
    idle_checked = 0;
    output_held_drains = 0;
    output_random_drains = 0;
    for (int unsigned m = 0; m < 3; m++) begin
      drain_ends_behind_output[m] = 0;
      drain_held_by_output[m] = 0;
      idle_behind_output[m] = 0;
      idle_held_by_output[m] = 0;
    end
    extra_busy = 1'b0;
    forced_remaining = 0;
    forced_hole = 0;
    episode_done = 1'b0;
    skip_abandons = 0;
    pending_waits = 0;
    prev_drain_done = 1'b0;
    busy_drains = 0;
    busy_drain_latency_max = 0;
    enqueued = 0;
    closes = 0;
    closes_force = 0;
    skips = 0;
    restarts = 0;
    enables_from_idle = 0;
    enables_after_drain = 0;
    enables_with_data = 0;
    dut_closed = 0;
    dut_force = 0;
    dut_skip = 0;
    flushes_scan = 0;
    flushes_end = 0;

    test_status_after_reset();
    test_reset_and_load();
    test_close_causes();
    test_pending_close();
    test_skip();
    test_drain();
    test_output_busy();
    test_enable();
    test_random();
    test_drain_behind_force();
    test_top_of_range();

    $display(
        "MEASURED window_closes %0d forced %0d skips %0d scan_flushes %0d end_only_flushes %0d",
        closes, closes_force, skips, flushes_scan, flushes_end);
    $display("enables from idle %0d, after a drain %0d, with data %0d", enables_from_idle,
             enables_after_drain, enables_with_data);
    if (enables_from_idle == 0 || enables_after_drain == 0 || enables_with_data == 0) begin
      fail("an enable case was never reached");
    end

    // Every output-busy check must have met its case, under the held output and the random one
    $display("MEASURED drain_ends %0d behind_output held %0d random %0d, cycles_held held %0d random %0d",
             drain_ends_checked, drain_ends_behind_output[OUTPUT_HELD], drain_ends_behind_output[OUTPUT_RANDOM],
             drain_held_by_output[OUTPUT_HELD], drain_held_by_output[OUTPUT_RANDOM]);
    $display("MEASURED idle_cycles %0d rises_behind_output held %0d random %0d, cycles_held held %0d random %0d",
             idle_checked, idle_behind_output[OUTPUT_HELD], idle_behind_output[OUTPUT_RANDOM],
             idle_held_by_output[OUTPUT_HELD], idle_held_by_output[OUTPUT_RANDOM]);
    $display("MEASURED drain_closes_behind_output %0d", drain_closes_behind_output);
    if (drain_ends_checked == 0 || idle_checked == 0) begin
      fail("no drain end or idle cycle was checked");
    end
    for (int m = OUTPUT_RANDOM; m <= OUTPUT_HELD; m++) begin
      output_mode_e mode;
      mode = output_mode_e'(m);
      if (drain_ends_behind_output[m] == 0 || drain_held_by_output[m] == 0) begin
        fail($sformatf("no drain end was held by the output in mode %s", mode.name()));
      end
      if (idle_behind_output[m] == 0 || idle_held_by_output[m] == 0) begin
        fail($sformatf("idle was never held by the output in mode %s", mode.name()));
      end
    end
    if (drain_closes_behind_output == 0) begin
      fail("no drain step closed a window behind a busy output");
    end
    if (output_held_drains != 20 || output_random_drains != 40) begin
      fail($sformatf("%0d drains with the output held and %0d with random stretches ran", output_held_drains,
                     output_random_drains));
    end

    if (dut_closed != closes || dut_force != closes_force || dut_skip != skips) begin
      fail($sformatf("counter pulses closed %0d force %0d skip %0d", dut_closed, dut_force, dut_skip
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
