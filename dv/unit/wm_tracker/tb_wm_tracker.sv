// Watermark tracker unit test

module tb_wm_tracker;
  import gtw_pkg::*;

  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_SOURCES = NUM_SOURCES_DEF;
  localparam int unsigned FIFO_DEPTH = WM_FIFO_DEPTH_DEF;
  localparam int unsigned ENTRY_W = SOURCE_W + TIME_W;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned AGE_LIMIT = 4095;
  localparam int unsigned SEED = 32'h5EED_0001;
  localparam longint unsigned WATCHDOG_CYCLES = 600_000;
  // Pop to effective watermark: one pass to reach the next pass start, one full pass, and the pipeline
  localparam longint unsigned POP_TO_EFF_BOUND = 2 * NUM_SOURCES + 3;
  localparam longint unsigned POP_TO_QUIET_BOUND = POP_TO_EFF_BOUND + 1;
  localparam int unsigned SETTLE_WAIT = 2 * NUM_SOURCES + 8;
  localparam longint unsigned SETTLE_CYCLES = longint'(SETTLE_WAIT);
  localparam int unsigned HISTORY = 2 * NUM_SOURCES + 16;
  localparam int unsigned SAFETY_MARGIN = 8;
  // Wait two passes and a cycle after a source leaves, because the newest pass in the effective
  // watermark can have read it
  localparam longint unsigned QUIET_CYCLES = 2 * NUM_SOURCES + 1;

  logic                                                clk;
  logic                                                rst_n;

  // Lane FIFOs
  logic            [  NUM_LANES-1:0]                   fifo_push;
  logic            [  NUM_LANES-1:0][     ENTRY_W-1:0] fifo_data_in;
  logic            [  NUM_LANES-1:0][     ENTRY_W-1:0] fifo_data_out;
  logic            [  NUM_LANES-1:0]                   fifo_empty;
  logic            [  NUM_LANES-1:0]                   fifo_full;
  logic            [  NUM_LANES-1:0][FIFO_COUNT_W-1:0] fifo_count;

  // Tracker ports
  logic            [  NUM_LANES-1:0]                   wm_valid;
  logic            [  NUM_LANES-1:0][    SOURCE_W-1:0] wm_source;
  logic            [  NUM_LANES-1:0][      TIME_W-1:0] wm_time;
  logic            [  NUM_LANES-1:0]                   wm_pop;
  logic            [NUM_SOURCES-1:0]                   source_enable;
  logic            [NUM_SOURCES-1:0]                   next_enable;
  logic            [           15:0]                   tick_period;
  logic            [           11:0]                   idle_timeout;
  logic                                                stall;
  logic                                                restart;
  logic            [     TIME_W-1:0]                   eff_wm;
  logic                                                busy;
  logic            [NUM_SOURCES-1:0]                   source_active;
  logic                                                cnt_regressed;
  logic                                                cnt_accepted;

  // Reference model
  logic            [     TIME_W-1:0]                   m_wm               [NUM_SOURCES];
  int unsigned                                         m_age              [NUM_SOURCES];
  logic            [NUM_SOURCES-1:0]                   m_active;
  int unsigned                                         m_tick_count;
  bit                                                  m_pend_valid;
  int unsigned                                         m_pend_source;
  logic            [     TIME_W-1:0]                   m_pend_time;
  longint unsigned                                     m_pend_push_cycle;
  longint unsigned                                     m_pend_pop_cycle;
  longint unsigned                                     m_accepted;
  longint unsigned                                     m_regressed;
  longint unsigned                                     dut_accepted;
  longint unsigned                                     dut_regressed;

  // Checker state
  longint unsigned                                     cycle;
  longint unsigned                                     last_change_cycle;
  longint unsigned                                     last_restart_cycle;
  logic            [NUM_SOURCES-1:0]                   live_history       [    HISTORY];
  logic            [     TIME_W-1:0]                   eff_prev;
  int unsigned                                         errors;
  bit                                                  checks_on;

  // Latency measurement
  typedef struct {
    logic [TIME_W-1:0] target;
    longint unsigned   push_cycle;
    longint unsigned   pop_cycle;
  } target_t;

  target_t                       targets             [        $];
  longint unsigned               lat_count;
  longint unsigned               lat_push_sum;
  longint unsigned               lat_push_max;
  longint unsigned               lat_pop_max;
  longint unsigned               fifo_wait_max;

  // Stimulus queues in front of the FIFOs
  logic            [ENTRY_W-1:0] lane_queue          [NUM_LANES] [$];
  longint unsigned               push_cycles         [NUM_LANES] [$];
  longint unsigned               backpressure_cycles;
  int unsigned                   fifo_peak;
  int unsigned                   fold_hits;

  // Busy checks
  longint unsigned               last_pop_cycle;
  longint unsigned               quiet_from;
  logic [NUM_SOURCES-1:0]        quiet_live_prev;
  logic [NUM_SOURCES-1:0]        quiet_enable_prev;
  bit                            busy_prev;
  bit                            min_rose;
  logic [     TIME_W-1:0]        stretch_min;
  longint unsigned               bound_checks;
  longint unsigned               bound_tight;
  longint unsigned               bound_at_rise;
  longint unsigned               offer_checks;
  longint unsigned               pick_checks;
  longint unsigned               fall_checks;
  longint unsigned               busy_falls;
  longint unsigned               busy_after_pop_max;
  int unsigned                   judge_ptr;
  int unsigned                   judge_source;
  longint unsigned               judge_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_fifo
    gtw_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (fifo_push[l]),
        .i_data (fifo_data_in[l]),
        .i_pop  (wm_pop[l]),
        .o_data (fifo_data_out[l]),
        .o_empty(fifo_empty[l]),
        .o_full (fifo_full[l]),
        .o_count(fifo_count[l])
    );

    assign wm_valid[l]  = !fifo_empty[l];
    assign wm_source[l] = fifo_data_out[l][ENTRY_W-1-:SOURCE_W];
    assign wm_time[l]   = fifo_data_out[l][TIME_W-1:0];
  end

  gtw_wm_tracker #(
      .NUM_LANES  (NUM_LANES),
      .NUM_SOURCES(NUM_SOURCES)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_wm_valid     (wm_valid),
      .i_wm_source    (wm_source),
      .i_wm_time      (wm_time),
      .o_wm_pop       (wm_pop),
      .i_source_enable(source_enable),
      .i_tick_period  (tick_period),
      .i_idle_timeout (idle_timeout),
      .i_stall        (stall),
      .i_restart      (restart),
      .o_eff_wm       (eff_wm),
      .o_busy         (busy),
      .o_source_active(source_active),
      .o_cnt_regressed(cnt_regressed),
      .o_cnt_accepted (cnt_accepted)
  );

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Minimum over enabled active sources of the model
  function automatic bit model_min(output logic [TIME_W-1:0] value);
    bit found;
    found = 1'b0;
    value = '1;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (source_enable[s] && m_active[s] && (!found || (m_wm[s] < value))) begin
        value = m_wm[s];
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic void model_reset();
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      m_wm[s]  = '0;
      m_age[s] = 0;
    end
    m_active = '1;
    m_tick_count = 0;
    m_pend_valid = 1'b0;
    targets.delete();
  endfunction

  // Step the reference model on every rising edge
  always @(posedge clk) begin
    logic [NUM_SOURCES-1:0] live_before;
    logic [     TIME_W-1:0] min_before;
    logic [     TIME_W-1:0] min_after;
    bit                     found_before;
    bit                     found_after;
    bit                     tick;
    int                     updated;

    cycle <= cycle + 1;
    live_before  = m_active & source_enable;
    found_before = model_min(min_before);

    if (!rst_n || restart) begin
      bit pend_kept;
      pend_kept = rst_n && m_pend_valid;
      model_reset();
      // A watermark popped before a restart waits through it
      m_pend_valid = pend_kept;
      last_restart_cycle = cycle;
      last_change_cycle  = cycle;
    end else begin
      tick = (tick_period != 0) && !stall && (m_tick_count >= 32'(tick_period) - 1);
      updated = -1;

      // Apply the watermark popped in the previous cycle
      if (m_pend_valid) begin
        if (m_pend_time < m_wm[m_pend_source]) begin
          m_regressed++;
        end else begin
          m_accepted++;
          if (m_wm[m_pend_source] != m_pend_time && source_enable[m_pend_source]) begin
            last_change_cycle = cycle;
          end
          m_wm[m_pend_source] = m_pend_time;
          m_active[m_pend_source] = 1'b1;
          m_age[m_pend_source] = 0;
          updated = int'(m_pend_source);
        end
      end

      // Age every other source on a tick
      if (tick) begin
        for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
          if (int'(s) != updated) begin
            if (m_age[s] < AGE_LIMIT) begin
              m_age[s]++;
            end
            if ((idle_timeout != 0) && (m_age[s] >= 32'(idle_timeout))) begin
              m_active[s] = 1'b0;
            end
          end
        end
      end
      if (tick) begin
        m_tick_count = 0;
      end else if (!stall && (tick_period != 0)) begin
        m_tick_count++;
      end

      // Record a rise of the minimum for the latency figures
      found_after = model_min(min_after);
      if (updated >= 0 && found_after && (!found_before || (min_after > min_before)) && (min_after > eff_wm)) begin
        targets.push_back('{target: min_after, push_cycle: m_pend_push_cycle,
                          pop_cycle: m_pend_pop_cycle});
      end

      // Take this cycle's pop
      m_pend_valid = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (wm_pop[l]) begin
          m_pend_valid = 1'b1;
          m_pend_source = 32'(wm_source[l][$clog2(NUM_SOURCES)-1:0]);
          m_pend_time = wm_time[l];
          m_pend_push_cycle = push_cycles[l].pop_front();
          m_pend_pop_cycle = cycle;
          last_pop_cycle = cycle;
          if (cycle - m_pend_push_cycle > fifo_wait_max) begin
            fifo_wait_max = cycle - m_pend_push_cycle;
          end
        end
      end
    end

    if ((m_active & source_enable) != live_before) begin
      last_change_cycle = cycle;
    end
    for (int unsigned h = HISTORY - 1; h > 0; h--) begin
      live_history[h] = live_history[h-1];
    end
    live_history[0] = m_active & source_enable;
  end

  // Compare the tracker with the model after each edge
  always @(negedge clk) begin
    logic [TIME_W-1:0] min_value;
    logic [NUM_SOURCES-1:0] steady;
    logic [NUM_SOURCES-1:0] any_live;
    bit found;

    if (rst_n) begin
      dut_accepted += longint'(cnt_accepted);
      dut_regressed += longint'(cnt_regressed);
    end

    // The mask changes together with a restart pulse, which the model takes at the next edge
    if (rst_n && checks_on && !restart) begin
      found = model_min(min_value);

      if (source_active !== (m_active & source_enable)) begin
        fail($sformatf("active sources %h, model %h", source_active, m_active & source_enable));
      end

      // Never move back outside a restart
      if ((eff_wm < eff_prev) && (cycle - last_restart_cycle > 2)) begin
        fail($sformatf("effective watermark fell from %0d to %0d", eff_prev, eff_wm));
      end

      // A rise must not pass a source that was active and lower during the pass
      if ((eff_wm > eff_prev) && (cycle - last_restart_cycle > 64'(SAFETY_MARGIN + 2))) begin
        steady = '1;
        for (int unsigned h = 0; h <= SAFETY_MARGIN; h++) begin
          steady &= live_history[h];
        end
        for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
          if (steady[s] && (m_wm[s] < eff_wm)) begin
            fail($sformatf(
                 "effective watermark rose to %0d past active source %0d at %0d", eff_wm, s, m_wm[s]
                 ));
          end
        end
        any_live = '0;
        for (int unsigned h = 0; h < HISTORY; h++) begin
          any_live |= live_history[h];
        end
        if (any_live == '0) begin
          fail($sformatf("effective watermark moved to %0d with no active source", eff_wm));
        end
      end

      // Once the sources have been steady for two passes the minimum must show
      if (found && (cycle - last_change_cycle > SETTLE_CYCLES) && (cycle - last_restart_cycle > SETTLE_CYCLES)
          && (eff_wm < min_value)) begin
        fail($sformatf("effective watermark %0d still below the minimum %0d", eff_wm, min_value));
      end
    end

    // Close latency targets that are met or can no longer be met
    if (rst_n) begin
      found = model_min(min_value);
      for (int i = targets.size() - 1; i >= 0; i--) begin
        if (eff_wm >= targets[i].target) begin
          lat_count++;
          lat_push_sum += cycle - targets[i].push_cycle;
          if (cycle - targets[i].push_cycle > lat_push_max) begin
            lat_push_max = cycle - targets[i].push_cycle;
          end
          if (cycle - targets[i].pop_cycle > lat_pop_max) begin
            lat_pop_max = cycle - targets[i].pop_cycle;
          end
          if (checks_on && (cycle - targets[i].pop_cycle > POP_TO_EFF_BOUND)) begin
            fail($sformatf(
                 "watermark %0d popped at %0d took %0d cycles",
                 targets[i].target,
                 targets[i].pop_cycle,
                 cycle - targets[i].pop_cycle
                 ));
          end
          targets.delete(i);
        end else if (!found || (min_value < targets[i].target)) begin
          targets.delete(i);
        end
      end
    end

    eff_prev = eff_wm;
  end

  // Check busy against the model after each edge
  always @(negedge clk) begin
    logic [NUM_SOURCES-1:0] live;
    logic [     TIME_W-1:0] min_value;
    longint unsigned        since;
    bit                     found;

    live  = m_active & source_enable;
    found = model_min(min_value);

    // Restart the quiet stretch when a source leaves the live set or the enables change
    if (!rst_n || ((quiet_live_prev & ~live) != '0) || (source_enable != quiet_enable_prev)) begin
      quiet_from = cycle;
    end
    quiet_live_prev   = live;
    quiet_enable_prev = source_enable;

    if (rst_n && checks_on && !restart) begin
      // Hold busy from the offer through the pick register
      if (wm_valid != '0) begin
        offer_checks++;
        if (!busy) begin
          fail($sformatf("busy low with watermarks offered on lanes %b", wm_valid));
        end
      end
      if (m_pend_valid) begin
        pick_checks++;
        if (!busy) begin
          fail("busy low with a popped watermark not yet judged");
        end
      end

      // Require the minimum of the stored watermarks in the effective one while busy is low
      if (!busy && found && (cycle - quiet_from >= QUIET_CYCLES)) begin
        bound_checks++;
        if (eff_wm == min_value) begin
          bound_tight++;
        end
        if (busy_prev && min_rose) begin
          bound_at_rise++;
        end
        if (eff_wm < min_value) begin
          fail($sformatf("busy low with the effective watermark %0d below the minimum %0d",
                         eff_wm, min_value));
        end
      end

      // Let busy fall within two passes and the pipeline of the last pop or restart
      since = cycle - ((last_pop_cycle > last_restart_cycle) ? last_pop_cycle : last_restart_cycle);
      if (busy && (wm_valid == '0) && !m_pend_valid) begin
        fall_checks++;
        if (since >= POP_TO_QUIET_BOUND) begin
          fail($sformatf("busy still high %0d cycles after the last pop or restart", since));
        end
      end
      if (busy_prev && !busy) begin
        busy_falls++;
        if ((last_pop_cycle > last_restart_cycle) && (since > busy_after_pop_max)) begin
          busy_after_pop_max = since;
        end
      end
    end

    // Note a rise of the minimum during a busy stretch
    if (!busy || !busy_prev) begin
      min_rose = 1'b0;
      stretch_min = found ? min_value : '0;
    end else if (found && (min_value > stretch_min)) begin
      min_rose = 1'b1;
    end
    busy_prev = rst_n && busy;
  end

  // Record the scan position of each judged watermark for the busy test
  always @(posedge clk) begin
    if (rst_n && !restart && dut.pick_valid_r) begin
      judge_ptr = 32'(dut.scan_ptr_r);
      judge_source = 32'(dut.pick_source_r);
      judge_count++;
    end
  end

  // Feed the FIFOs from the lane queues
  always @(negedge clk) begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      fifo_push[l] <= 1'b0;
      if (rst_n && (lane_queue[l].size() != 0)) begin
        if (fifo_full[l]) begin
          backpressure_cycles++;
        end else begin
          fifo_push[l] <= 1'b1;
          fifo_data_in[l] <= lane_queue[l].pop_front();
          push_cycles[l].push_back(cycle);
        end
      end
      if (32'(fifo_count[l]) > fifo_peak) begin
        fifo_peak = 32'(fifo_count[l]);
      end
    end
  end

  // Count folds of a rejoining source for the rejoin test
  int unsigned fold_source;
  always @(posedge clk) begin
    if (rst_n && dut.upd_fold && (32'(dut.pick_source_r) == fold_source) && (dut.pick_time_r == 48'd1000)) begin
      fold_hits++;
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send(input int unsigned lane, input int unsigned source,
                      input logic [TIME_W-1:0] value);
    lane_queue[lane].push_back({SOURCE_W'(source), value});
  endtask

  function automatic bit lanes_empty();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if ((lane_queue[l].size() != 0) || !fifo_empty[l]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain_lanes();
    while (!lanes_empty()) begin
      wait_cycles(1);
    end
    wait_cycles(4);
  endtask

  // Apply a new enable mask together with the restart, as the block does on enable
  task automatic do_restart();
    drain_lanes();
    source_enable = next_enable;
    restart = 1'b1;
    wait_cycles(1);
    restart = 1'b0;
    wait_cycles(1);
    if (eff_wm != '0 || source_active != source_enable) begin
      fail("restart did not clear the watermarks");
    end
  endtask

  task automatic expect_eff(input logic [TIME_W-1:0] value, input string what);
    if (eff_wm != value) begin
      fail($sformatf("%s: effective watermark %0d, expected %0d", what, eff_wm, value));
    end
  endtask

  task automatic check_counts(input string what);
    wait_cycles(4);
    if (dut_accepted != m_accepted || dut_regressed != m_regressed) begin
      fail($sformatf(
           "%s: accepted %0d regressed %0d, model %0d and %0d",
           what,
           dut_accepted,
           dut_regressed,
           m_accepted,
           m_regressed
           ));
    end
  endtask

  // Send one value to every enabled source but one, spread over the lanes
  task automatic send_all(input logic [TIME_W-1:0] value, input int except = -1);
    int unsigned lane;
    lane = 0;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (source_enable[s] && (int'(s) != except)) begin
        send(lane, s, value);
        lane = (lane + 1 == NUM_LANES) ? 0 : lane + 1;
      end
    end
  endtask

  // Follow busy from the offer or pick to its fall, which must be the cycle after the value shows
  task automatic watch_fall(input logic [TIME_W-1:0] value, input string what);
    int shown = -1;
    for (int unsigned count = 0; !busy; count++) begin
      if (count > SETTLE_WAIT) begin
        fail($sformatf("%s: busy never rose", what));
        return;
      end
      wait_cycles(1);
    end
    for (int count = 0; busy; count++) begin
      if ((eff_wm >= value) && (shown < 0)) begin
        shown = count;
      end
      if ((shown >= 0) && (count > shown)) begin
        fail($sformatf("%s: effective watermark %0d with busy still high a cycle later", what, eff_wm));
        return;
      end
      if (count > 4 * SETTLE_WAIT) begin
        fail($sformatf("%s: busy never fell", what));
        return;
      end
      wait_cycles(1);
    end
    if (eff_wm != value) begin
      fail($sformatf("%s: busy fell with the effective watermark %0d, expected %0d", what, eff_wm,
                     value));
    end else if (shown < 0) begin
      fail($sformatf("%s: busy fell in the cycle the effective watermark first showed %0d", what, value));
    end
  endtask

  task automatic wait_eff(input logic [TIME_W-1:0] value, input string what);
    for (int unsigned count = 0; eff_wm != value; count++) begin
      if (count > 4 * SETTLE_WAIT) begin
        fail($sformatf("%s: effective watermark %0d never reached %0d", what, eff_wm, value));
        break;
      end
      wait_cycles(1);
    end
  endtask

  // Regressions, also while the source is idle
  task automatic test_regressions();
    $display("[%0d] regressions", cycle);
    do_restart();
    tick_period  = 16'd0;
    idle_timeout = 12'd0;
    send_all(48'd1000);
    drain_lanes();
    wait_cycles(SETTLE_WAIT);
    expect_eff(48'd1000, "all sources at 1000");
    send(0, 3, 48'd500);
    send(1, 3, 48'd999);
    send(2, 3, 48'd1000);
    send(3, 9, 48'd2000);
    send(3, 9, 48'd1999);
    drain_lanes();
    check_counts("after regressions");
    if (m_regressed < 3) begin
      fail("regressions were not exercised");
    end

    // Let source 5 go idle and send it a lower value
    tick_period  = 16'd2;
    idle_timeout = 12'd4;
    wait_cycles(20);
    if (source_active[5]) begin
      fail("source 5 did not time out");
    end
    send(1, 5, 48'd10);
    drain_lanes();
    if (source_active[5]) begin
      fail("a regressed watermark woke an idle source");
    end
    check_counts("after idle regression");
  endtask

  // A source idle at its scan that rejoins later in the same pass must hold the minimum
  task automatic test_rejoin();
    int unsigned trials_low;
    int unsigned trials_high;
    $display("[%0d] idle timeout and rejoin mid-pass", cycle);
    fold_source = 21;
    fold_hits   = 0;
    trials_low  = 0;
    trials_high = 0;
    for (int unsigned trial = 0; trial < 48; trial++) begin
      next_enable = '0;
      for (int unsigned s = 0; s < NUM_SOURCES; s += 4) begin
        next_enable[s] = 1'b1;
      end
      next_enable[21] = 1'b1;
      tick_period = 16'd4;
      idle_timeout = 12'd60;
      do_restart();
      send(2, 21, 48'd500);
      send_all(48'd5000, 21);
      drain_lanes();
      wait_eff(48'd500, "rejoin setup");

      // Keep the others alive until source 21 times out
      while (source_active[21]) begin
        send_all(48'd5000, 21);
        drain_lanes();
      end
      for (
          int unsigned wait_count = $urandom_range(NUM_SOURCES + 8); wait_count > 0; wait_count--
      ) begin
        if ((wait_count % 32) == 0) begin
          send_all(48'd5000, 21);
        end
        wait_cycles(1);
      end
      send(trial % NUM_LANES, 21, 48'd1000);
      // Look before source 21 can time out again
      for (int unsigned round = 0; round < 4; round++) begin
        send_all(48'd5000, 21);
        drain_lanes();
        wait_cycles(16);
      end
      if (eff_wm == 48'd1000) begin
        trials_low++;
      end else if (eff_wm == 48'd5000) begin
        trials_high++;
      end else begin
        fail($sformatf("rejoin: unexpected effective watermark %0d", eff_wm));
      end
    end
    $display(
        "  rejoin trials: %0d held at the rejoined value, %0d passed before the rejoin, %0d folds",
        trials_low, trials_high, fold_hits);
    if (fold_hits == 0 || trials_low == 0) begin
      fail("no rejoin landed after its scan in the same pass");
    end
  endtask

  // Every source idle leaves the effective watermark where it was
  task automatic test_all_idle();
    logic [TIME_W-1:0] held;
    $display("[%0d] all sources idle", cycle);
    next_enable = '0;
    next_enable[15:0] = '1;
    // All updates land inside the first tick period, so every source times out on the same tick
    tick_period = 16'd400;
    idle_timeout = 12'd2;
    do_restart();
    for (int unsigned source = 1; source < 16; source++) begin
      send(1 + source % (NUM_LANES - 1), source, 48'd7000);
    end
    drain_lanes();
    // Source 0 runs far ahead on lane 0 and is the last update before the timeout, so every
    // stale word a pass could pick up is far above the held watermark
    for (int unsigned slot = 0; slot < FIFO_DEPTH; slot++) begin
      send(0, 0, 48'd50_000 + 48'(slot));
    end
    drain_lanes();
    wait_eff(48'd7000, "idle setup");
    held = eff_wm;
    while (source_active != '0) begin
      if (eff_wm != held) begin
        fail("effective watermark moved before the timeout");
      end
      wait_cycles(1);
    end
    wait_cycles(4 * NUM_SOURCES);
    expect_eff(held, "all idle");

    // A rejoin at the held value keeps it, a second higher source does not move it
    send(0, 4, 48'd7000);
    drain_lanes();
    wait_cycles(SETTLE_WAIT);
    expect_eff(held, "rejoin at the held value");
    send(1, 6, 48'd9000);
    drain_lanes();
    wait_cycles(SETTLE_WAIT);
    expect_eff(48'd7000, "two sources after rejoin");
  endtask

  // Ticks stop while the block holds a port
  task automatic test_stall();
    $display("[%0d] stall-aware aging", cycle);
    next_enable  = '1;
    tick_period  = 16'd4;
    idle_timeout = 12'd10;
    do_restart();
    stall = 1'b1;
    send_all(48'd100);
    drain_lanes();
    wait_cycles(3000);
    if (source_active != source_enable) begin
      fail("sources aged out during a stall");
    end
    stall = 1'b0;
    wait_cycles(20);
    if (source_active != source_enable) begin
      fail("sources aged out too early after the stall");
    end
    wait_cycles(40);
    if (source_active != '0) begin
      fail("sources did not age out after the stall");
    end

    // No ticks with a zero period, no timeout with a zero limit
    tick_period = 16'd0;
    do_restart();
    wait_cycles(2000);
    if (source_active != source_enable) begin
      fail("a zero tick period still aged sources");
    end
    tick_period  = 16'd1;
    idle_timeout = 12'd0;
    wait_cycles(5000);
    if (source_active != source_enable) begin
      fail("a zero timeout still aged sources");
    end
  endtask

  // A restart in the middle of traffic
  task automatic test_restart();
    $display("[%0d] restart", cycle);
    next_enable  = '1;
    tick_period  = 16'd8;
    idle_timeout = 12'd50;
    do_restart();
    for (int unsigned round = 1; round < 6; round++) begin
      send_all(48'(round * 100));
    end
    wait_cycles(40);
    restart = 1'b1;
    wait_cycles(1);
    restart = 1'b0;
    wait_cycles(1);
    if (eff_wm != '0 || source_active != source_enable) begin
      fail("restart under traffic did not clear the watermarks");
    end
    drain_lanes();
    wait_cycles(SETTLE_WAIT);
    check_counts("after restart");
  endtask

  // A restart in the cycle after a pop, for each lane
  task automatic test_restart_after_pop();
    logic [TIME_W-1:0] value;
    $display("[%0d] restart in the cycle after a pop", cycle);
    tick_period  = 16'd0;
    idle_timeout = 12'd0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      next_enable = '0;
      next_enable[5 + lane] = 1'b1;
      do_restart();
      value = 48'(3000 + 100 * lane);
      send(lane, 5 + lane, value);
      while (!wm_pop[lane]) begin
        wait_cycles(1);
      end
      wait_cycles(1);
      restart = 1'b1;
      wait_cycles(1);
      restart = 1'b0;
      if (!busy) begin
        fail("busy low with a watermark held through the restart");
      end
      watch_fall(value, "watermark held through the restart");
      drain_lanes();
      wait_cycles(SETTLE_WAIT);
      expect_eff(value, "watermark popped before the restart");
      check_counts("restart after a pop");
    end
  endtask

  // One watermark raising the minimum at every scan position, for three sources
  task automatic test_busy();
    int unsigned lead;
    int unsigned sources[3];
    int unsigned this_pass;
    int unsigned next_pass;
    logic [TIME_W-1:0] value;
    $display("[%0d] busy against the scan position", cycle);
    sources = '{0, 21, NUM_SOURCES - 1};
    this_pass = 0;
    next_pass = 0;
    foreach (sources[i]) begin
      next_enable  = '1;
      tick_period  = 16'd0;
      idle_timeout = 12'd0;
      do_restart();
      send_all(48'd50_000, int'(sources[i]));
      send(0, sources[i], 48'd1000);
      drain_lanes();
      wait_cycles(SETTLE_WAIT);
      expect_eff(48'd1000, "busy setup");
      value = 48'd1000;

      // Aim each watermark at one scan position, after a first one that measures how far the scan
      // moves from a send to the judgement
      lead = 0;
      for (int unsigned position = 0; position <= NUM_SOURCES; position++) begin
        int unsigned target;
        int unsigned count_before;
        target = position % NUM_SOURCES;
        while (32'(dut.scan_ptr_r) != ((target + NUM_SOURCES - lead) % NUM_SOURCES)) begin
          wait_cycles(1);
        end
        count_before = 32'(judge_count);
        value += 48'd10;
        send(position % NUM_LANES, sources[i], value);
        watch_fall(value, $sformatf("source %0d at scan position %0d", sources[i], target));
        if (32'(judge_count) != count_before + 1 || judge_source != sources[i]) begin
          fail("busy test: the watermark was not judged once");
        end
        if (position == 0) begin
          lead = (judge_ptr + NUM_SOURCES - target) % NUM_SOURCES;
          continue;
        end
        if (judge_ptr != target) begin
          fail($sformatf("busy test: judged at scan position %0d, aimed at %0d", judge_ptr, target));
        end
        if (sources[i] > target) begin
          this_pass++;
        end else begin
          next_pass++;
        end
        wait_cycles(1 + position % 3);
      end
    end
    $display("  busy falls checked: %0d read by the same pass, %0d by the next", this_pass,
             next_pass);
    if (this_pass == 0 || next_pass == 0) begin
      fail("busy test missed a scan case");
    end
  endtask

  // A round of one watermark per source at two records per cycle
  task automatic test_round();
    longint unsigned bp_before;
    int unsigned sent;
    $display("[%0d] round of %0d watermarks", cycle, NUM_SOURCES);
    next_enable  = '1;
    tick_period  = 16'd0;
    idle_timeout = 12'd0;
    do_restart();
    send_all(48'd10_000);
    drain_lanes();
    wait_cycles(SETTLE_WAIT);
    for (int unsigned round = 1; round <= 8; round++) begin
      bp_before = backpressure_cycles;
      fifo_peak = 0;
      sent = 0;
      // One port per cycle, two lanes each
      for (int unsigned beat = 0; sent < NUM_SOURCES; beat++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          send(2 * (beat % 2) + half, (sent + round * 7) % NUM_SOURCES, 48'(10_000 + round * 100));
          sent++;
        end
        wait_cycles(1);
      end
      drain_lanes();
      if (backpressure_cycles != bp_before) begin
        fail($sformatf("round %0d: %0d back-pressure cycles", round, backpressure_cycles - bp_before
             ));
      end
      wait_cycles(SETTLE_WAIT);
      expect_eff(48'(10_000 + round * 100), "after a round");
    end
    $display("MEASURED wm_round_backpressure_cycles 0 fifo_peak_occupancy %0d of %0d", fifo_peak,
             FIFO_DEPTH);

    // Peak rate, all four lanes every cycle, measured only
    bp_before = backpressure_cycles;
    fifo_peak = 0;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      send(s % NUM_LANES, s, 48'd20_000);
    end
    drain_lanes();
    $display("MEASURED wm_burst_4_per_cycle_backpressure_cycles %0d fifo_peak_occupancy %0d",
             backpressure_cycles - bp_before, fifo_peak);
  endtask

  // Random traffic with regressions, stalls, timeouts and restarts
  task automatic test_random();
    logic [TIME_W-1:0] base;
    logic [TIME_W-1:0] last_sent[NUM_SOURCES];
    logic [TIME_W-1:0] value;
    int unsigned source;
    $display("[%0d] random traffic", cycle);
    base = 48'd100_000;
    for (int unsigned epoch = 0; epoch < 12; epoch++) begin
      next_enable = {$urandom, $urandom};
      if (epoch % 3 == 0) begin
        next_enable = '1;
      end
      if (next_enable == '0) begin
        next_enable[0] = 1'b1;
      end
      tick_period  = 16'($urandom_range(12, 1));
      idle_timeout = 12'($urandom_range(40, 4));
      do_restart();
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        last_sent[s] = base;
      end
      for (int unsigned step = 0; step < 2500; step++) begin
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if ($urandom_range(99) < 20) begin
            source = $urandom_range(NUM_SOURCES - 1);
            if ($urandom_range(99) < 10) begin
              value = last_sent[source] - 48'($urandom_range(500));
            end else begin
              value = ((last_sent[source] > base) ? last_sent[source] : base) +
                  48'($urandom_range(300));
              last_sent[source] = value;
            end
            send(l, source, value);
          end
        end
        if ($urandom_range(999) < 5) begin
          base += 48'($urandom_range(2000));
        end
        stall = ($urandom_range(99) < 10);
        wait_cycles(1);
      end
      stall = 1'b0;
      drain_lanes();
      wait_cycles(SETTLE_WAIT);
      check_counts($sformatf("random epoch %0d", epoch));
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    checks_on = 1'b0;
    eff_prev = '0;
    last_restart_cycle = 0;
    last_change_cycle = 0;
    m_accepted = 0;
    m_regressed = 0;
    dut_accepted = 0;
    dut_regressed = 0;
    lat_count = 0;
    lat_push_sum = 0;
    lat_push_max = 0;
    lat_pop_max = 0;
    fifo_wait_max = 0;
    backpressure_cycles = 0;
    fifo_peak = 0;
    fold_source = 0;
    fold_hits = 0;
    last_pop_cycle = 0;
    quiet_from = 0;
    quiet_live_prev = '0;
    quiet_enable_prev = '0;
    busy_prev = 1'b0;
    min_rose = 1'b0;
    stretch_min = '0;
    bound_checks = 0;
    bound_tight = 0;
    bound_at_rise = 0;
    offer_checks = 0;
    pick_checks = 0;
    fall_checks = 0;
    busy_falls = 0;
    busy_after_pop_max = 0;
    judge_ptr = 0;
    judge_source = 0;
    judge_count = 0;
    for (int unsigned h = 0; h < HISTORY; h++) begin
      live_history[h] = '0;
    end
    model_reset();
    fifo_push = '0;
    fifo_data_in = '0;
    source_enable = '1;
    next_enable = '1;
    tick_period = 16'd0;
    idle_timeout = 12'd0;
    stall = 1'b0;
    restart = 1'b0;

    $display("[0] reset");
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(1);
    checks_on = 1'b1;
    if (eff_wm != '0 || source_active != source_enable) begin
      fail("reset did not clear the watermarks");
    end

    test_regressions();
    test_rejoin();
    test_all_idle();
    test_stall();
    test_restart();
    test_restart_after_pop();
    test_busy();
    test_round();
    test_random();

    if (lat_count == 0) begin
      fail("no latency sample was taken");
    end
    $display("MEASURED wm_fifo_wait_max %0d cycles", fifo_wait_max);
    $display("MEASURED wm_push_to_eff_latency max %0d mean %0d cycles over %0d updates",
             lat_push_max, lat_push_sum / lat_count, lat_count);
    $display("MEASURED wm_pop_to_eff_latency max %0d cycles (bound %0d)", lat_pop_max,
             POP_TO_EFF_BOUND);
    $display("accepted %0d, regressed %0d", m_accepted, m_regressed);
    $display("busy checks: %0d offers, %0d picks, %0d bounds (%0d equal, %0d at a fall after a rise)",
             offer_checks, pick_checks, bound_checks, bound_tight, bound_at_rise);
    $display("busy falls: %0d, %0d cycles checked for the fall bound", busy_falls, fall_checks);
    $display("MEASURED wm_busy_after_last_pop max %0d cycles (bound %0d)", busy_after_pop_max,
             POP_TO_QUIET_BOUND);
    if (offer_checks == 0 || pick_checks == 0 || bound_checks == 0 || bound_tight == 0
        || bound_at_rise == 0 || fall_checks == 0 || busy_falls == 0) begin
      fail("a busy check never ran");
    end
    $display("ran %0d cycles", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
