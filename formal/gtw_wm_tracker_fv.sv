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
    .o_source_active(),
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

endmodule
