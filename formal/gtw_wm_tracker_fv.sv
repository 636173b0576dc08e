// Watermark tracker harness

module gtw_wm_tracker_fv
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2,
  parameter int unsigned NUM_SOURCES = 2
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic [NUM_LANES-1:0]               i_wm_valid,
  input logic [NUM_LANES-1:0][SOURCE_W-1:0] i_wm_source,
  input logic [NUM_LANES-1:0][  TIME_W-1:0] i_wm_time,
  input logic [NUM_SOURCES-1:0]             i_source_enable,
  input logic [15:0]                        i_tick_period,
  input logic [11:0]                        i_idle_timeout,
  input logic                               i_stall,
  input logic                               i_restart
);

  localparam int unsigned SOURCE_IDX_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;
  // Wait two passes and a cycle after a source leaves, because the newest pass in the effective
  // watermark can have read it
  localparam int unsigned QUIET = 2 * NUM_SOURCES + 1;
  localparam int unsigned QUIET_W = $clog2(QUIET + 1);

  logic                 first_r = 1'b1;
  logic [NUM_LANES-1:0] pop;
  logic [TIME_W-1:0]    eff_wm;
  logic                 steady_r;
  logic [TIME_W-1:0]    eff_wm_r;
  logic [TIME_W-1:0]    popped_max;
  logic [TIME_W-1:0]    popped_max_r;
  logic                 last_pop_valid_r;
  logic [TIME_W-1:0]    last_pop_time_r;
  logic                 restart_r;

  // Shadow of the pick register and the source table
  logic                    judge_valid_r;
  logic [SOURCE_IDX_W-1:0] judge_source_r;
  logic [TIME_W-1:0]       judge_time_r;
  logic [TIME_W-1:0]       stored_r [NUM_SOURCES];

  // Busy claim
  logic                    busy;
  logic                    busy_r;
  logic                    rose_r;
  logic [NUM_SOURCES-1:0]  live;
  logic [NUM_SOURCES-1:0]  live_r;
  logic [NUM_SOURCES-1:0]  enable_r;
  logic [QUIET_W-1:0]      quiet;
  logic [QUIET_W-1:0]      quiet_r;
  logic                    live_found;
  logic [TIME_W-1:0]       live_min;

  gtw_wm_tracker #(
    .NUM_LANES  (NUM_LANES),
    .NUM_SOURCES(NUM_SOURCES)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wm_valid     (i_wm_valid),
    .i_wm_source    (i_wm_source),
    .i_wm_time      (i_wm_time),
    .o_wm_pop       (pop),
    .i_source_enable(i_source_enable),
    .i_tick_period  (i_tick_period),
    .i_idle_timeout (i_idle_timeout),
    .i_stall        (i_stall),
    .i_restart      (i_restart),
    .o_eff_wm       (eff_wm),
    .o_busy         (busy),
    .o_source_active(live),
    .o_cnt_regressed(),
    .o_cnt_accepted ()
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Keep sources in the table, as the classifier does
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_wm_valid[l]) begin
        assume (32'(i_wm_source[l]) < NUM_SOURCES);
      end
    end
  end

  // Remember the watermark popped in the previous cycle
  always_ff @(posedge i_clk) begin
    last_pop_valid_r <= i_rst_n && (|pop);
    restart_r <= i_rst_n && i_restart;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (pop[l]) begin
        last_pop_time_r <= i_wm_time[l];
      end
    end
  end

  // Track the largest watermark popped since the last restart
  always_comb begin
    popped_max = popped_max_r;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (pop[l] && (i_wm_time[l] > popped_max)) begin
        popped_max = i_wm_time[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steady_r <= 1'b0;
      popped_max_r <= '0;
    end else if (i_restart) begin
      // A watermark popped in the cycle before a restart is kept through it
      steady_r <= 1'b0;
      if (last_pop_valid_r) begin
        popped_max_r <= last_pop_time_r;
      end else if (!restart_r) begin
        popped_max_r <= '0;
      end
    end else begin
      steady_r <= 1'b1;
      popped_max_r <= popped_max;
    end
    eff_wm_r <= eff_wm;
  end

  // Check that the effective watermark never falls and never passes what the sources sent
  always_comb begin
    if (i_rst_n && steady_r) begin
      assert (eff_wm >= eff_wm_r);
    end
    if (!first_r) begin
      assert (eff_wm <= popped_max_r);
    end
  end

  // Reach a rise of the effective watermark up to the largest report
  always_comb begin
    if (i_rst_n && steady_r) begin
      cover ((eff_wm > eff_wm_r) && (eff_wm == popped_max_r));
    end
  end

  // Bound every value that can reach the minimum, which makes the check above inductive
  always_comb begin
    if (!first_r) begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        assert (u_dut.wm_r[s] <= popped_max_r);
      end
      assert (!u_dut.pick_valid_r || (u_dut.pick_time_r <= popped_max_r));
      assert (!last_pop_valid_r || (u_dut.pick_valid_r && (u_dut.pick_time_r == last_pop_time_r)));
      assert (!u_dut.fold_valid_r || (u_dut.fold_value_r <= popped_max_r));
      assert (!(u_dut.scan_valid_r && u_dut.scan_hit_r) || (u_dut.scan_value_r <= popped_max_r));
      assert (!u_dut.run_found_r || (u_dut.run_min_r <= popped_max_r));
      assert (!u_dut.pass_found_r || (u_dut.pass_min_r <= popped_max_r));
    end
  end

  // Judge each popped watermark in the next cycle, or after the restart that holds it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_valid_r <= 1'b0;
    end else if (!i_restart) begin
      judge_valid_r <= |pop;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (pop[l]) begin
        judge_source_r <= i_wm_source[l][SOURCE_IDX_W-1:0];
        judge_time_r <= i_wm_time[l];
      end
    end
  end

  // Store every watermark not below its source's stored one
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (!i_rst_n || i_restart) begin
        stored_r[s] <= '0;
      end else if (judge_valid_r && (32'(judge_source_r) == s) && (judge_time_r >= stored_r[s])) begin
        stored_r[s] <= judge_time_r;
      end
    end
  end

  // Take the minimum over the enabled active sources
  always_comb begin
    live_found = 1'b0;
    live_min = '1;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (live[s] && (stored_r[s] < live_min)) begin
        live_min = stored_r[s];
      end
      live_found |= live[s];
    end
  end

  // Count cycles since a source left the live set or the enables changed
  always_comb begin
    quiet = quiet_r;
    if (((live_r & ~live) != '0) || (enable_r != i_source_enable)) begin
      quiet = '0;
    end else if (quiet_r < QUIET_W'(QUIET)) begin
      quiet = quiet_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else begin
      quiet_r <= quiet;
    end
    live_r <= live;
    enable_r <= i_source_enable;
    busy_r <= i_rst_n && busy;
    rose_r <= eff_wm > eff_wm_r;
  end

  // Check the shadow against the tracker, and the effective watermark against the table while
  // busy is low
  always_comb begin
    if (!first_r) begin
      assert (judge_valid_r == u_dut.pick_valid_r);
      assert (!judge_valid_r || (judge_source_r == u_dut.pick_source_r));
      assert (!judge_valid_r || (judge_time_r == u_dut.pick_time_r));
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        assert (stored_r[s] == u_dut.wm_r[s]);
      end
    end
    if (i_rst_n && !first_r && !busy && (quiet == QUIET_W'(QUIET)) && live_found) begin
      assert (eff_wm >= live_min);
    end
  end

  // Reach a fall of busy in the cycle after a rise to the minimum
  always_comb begin
    if (i_rst_n && steady_r) begin
      cover (busy_r && !busy && (quiet == QUIET_W'(QUIET)) && live_found && rose_r && (eff_wm == live_min));
    end
  end

endmodule
