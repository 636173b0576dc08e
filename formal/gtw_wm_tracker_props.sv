// Watermark tracker properties

module gtw_wm_tracker_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic [NUM_LANES-1:0]               i_wm_valid,
  input logic [NUM_LANES-1:0][SOURCE_W-1:0] i_wm_source,
  input logic [NUM_LANES-1:0][  TIME_W-1:0] i_wm_time,
  input logic [NUM_LANES-1:0]               o_wm_pop,
  input logic [NUM_SOURCES-1:0]             i_source_enable,
  input logic                               i_restart,
  input logic [TIME_W-1:0]                  o_eff_wm,
  input logic                               o_busy,
  input logic [NUM_SOURCES-1:0]             o_source_active
);

  localparam int unsigned SOURCE_IDX_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;
  // Wait two passes and a cycle after a source leaves, because the newest pass in the effective
  // watermark can have read it
  localparam int unsigned QUIET = 2 * NUM_SOURCES + 1;
  localparam int unsigned QUIET_W = $clog2(QUIET + 1);

  logic              steady_r;
  logic [TIME_W-1:0] popped_max;
  logic [TIME_W-1:0] popped_max_r;
  logic              last_pop_valid_r;
  logic [TIME_W-1:0] last_pop_time_r;
  logic              restart_r;

  // Shadow of the pick register and the source table
  logic                    judge_valid_r;
  logic [SOURCE_IDX_W-1:0] judge_source_r;
  logic [TIME_W-1:0]       judge_time_r;
  logic [TIME_W-1:0]       stored_r [NUM_SOURCES];

  // Busy claim
  logic [NUM_SOURCES-1:0]  live_r;
  logic [NUM_SOURCES-1:0]  enable_r;
  logic [QUIET_W-1:0]      quiet;
  logic [QUIET_W-1:0]      quiet_r;
  logic                    live_found;
  logic [TIME_W-1:0]       live_min;

  // Remember the watermark popped in the previous cycle
  always_ff @(posedge i_clk) begin
    last_pop_valid_r <= i_rst_n && (|o_wm_pop);
    restart_r <= i_rst_n && i_restart;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (o_wm_pop[l]) begin
        last_pop_time_r <= i_wm_time[l];
      end
    end
  end

  // Track the largest watermark popped since the last restart
  always_comb begin
    popped_max = popped_max_r;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (o_wm_pop[l] && (i_wm_time[l] > popped_max)) begin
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
  end

  // Judge each popped watermark in the next cycle, or after the restart that holds it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      judge_valid_r <= 1'b0;
    end else if (!i_restart) begin
      judge_valid_r <= |o_wm_pop;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (o_wm_pop[l]) begin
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
      if (o_source_active[s] && (stored_r[s] < live_min)) begin
        live_min = stored_r[s];
      end
      live_found |= o_source_active[s];
    end
  end

  // Count cycles since a source left the live set or the enables changed
  always_comb begin
    quiet = quiet_r;
    if (((live_r & ~o_source_active) != '0) || (enable_r != i_source_enable)) begin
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
    live_r <= o_source_active;
    enable_r <= i_source_enable;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    m_source_range :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wm_valid[l] |-> (32'(i_wm_source[l]) < NUM_SOURCES));
  end

  a_eff_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_restart |=> o_eff_wm >= $past(o_eff_wm));
  a_eff_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady_r |-> o_eff_wm <= popped_max_r);
  a_idle_includes_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy && (quiet == QUIET_W'(QUIET)) && live_found |-> o_eff_wm >= live_min);

endmodule

bind gtw_wm_tracker gtw_wm_tracker_props #(
  .NUM_LANES  (NUM_LANES),
  .NUM_SOURCES(NUM_SOURCES)
) u_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_wm_valid     (i_wm_valid),
  .i_wm_source    (i_wm_source),
  .i_wm_time      (i_wm_time),
  .o_wm_pop       (o_wm_pop),
  .i_source_enable(i_source_enable),
  .i_restart      (i_restart),
  .o_eff_wm       (o_eff_wm),
  .o_busy         (o_busy),
  .o_source_active(o_source_active)
);
