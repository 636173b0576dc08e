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
  input logic                               i_restart,
  input logic [TIME_W-1:0]                  o_eff_wm
);

  logic              steady_r;
  logic [TIME_W-1:0] popped_max;
  logic [TIME_W-1:0] popped_max_r;
  logic              last_pop_valid_r;
  logic [TIME_W-1:0] last_pop_time_r;
  logic              restart_r;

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

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    m_source_range :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wm_valid[l] |-> (32'(i_wm_source[l]) < NUM_SOURCES));
  end

  a_eff_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_restart |=> o_eff_wm >= $past(o_eff_wm));
  a_eff_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady_r |-> o_eff_wm <= popped_max_r);

endmodule

bind gtw_wm_tracker gtw_wm_tracker_props #(
  .NUM_LANES  (NUM_LANES),
  .NUM_SOURCES(NUM_SOURCES)
) u_props (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_wm_valid (i_wm_valid),
  .i_wm_source(i_wm_source),
  .i_wm_time  (i_wm_time),
  .o_wm_pop   (o_wm_pop),
  .i_restart  (i_restart),
  .o_eff_wm   (o_eff_wm)
);
