// Window control properties

module gtw_window_ctrl_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic [TIME_W-1:0]                  i_lateness,
  input logic                               i_enable,
  input logic                               i_enable_set,
  input logic                               i_drain_req,
  input logic [TIME_W-1:0]                  i_eff_wm,
  input logic [NUM_LANES-1:0]               i_force_req,
  input logic [NUM_LANES-1:0][WINDOW_W-1:0] i_force_window,
  input logic [1:0]                         i_table_live,
  input logic [1:0]                         i_parity_busy,
  input logic                               i_output_busy,
  input bounds_t                            o_bounds,
  input logic [1:0][1:0]                    o_table_state,
  input logic                               o_ingest_open,
  input logic                               o_tracker_restart,
  input logic                               o_init_done,
  input logic                               o_idle,
  input logic                               o_drain_done,
  input logic                               o_cnt_closed,
  input logic                               o_cnt_skip
);

  logic                steady_r;
  logic [TIME_W-1:0]   lateness_r;
  logic                drain_seen_r;
  logic [1:0]          busy_r;
  logic                wm_cause;
  logic                force_cause;
  logic                drain_cause;
  logic                closed;
  logic [WINDOW_W-1:0] index_r;
  logic [1:0][1:0]     table_state_r;

  // Take the lateness of the run when window control loads it
  always_ff @(posedge i_clk) begin
    if (o_tracker_restart) begin
      lateness_r <= i_lateness;
    end
  end

  // Add two times, holding at all ones past the top of the range
  function automatic logic [TIME_W-1:0] saturating_sum(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TIME_W] ? '1 : sum[TIME_W-1:0];
  endfunction

  // Remember whether a drain runs and the busy flags of the last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steady_r <= 1'b0;
      drain_seen_r <= 1'b0;
      busy_r <= '0;
    end else begin
      steady_r <= 1'b1;
      if (i_enable_set) begin
        drain_seen_r <= 1'b0;
      end else if (i_drain_req) begin
        drain_seen_r <= 1'b1;
      end
      busy_r <= i_parity_busy;
    end
    index_r <= o_bounds.cur_index;
    table_state_r <= o_table_state;
  end

  // Evaluate the close causes
  always_comb begin
    wm_cause = i_eff_wm >= saturating_sum(o_bounds.next_start, lateness_r);
    force_cause = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      force_cause |= i_force_req[l] && (i_force_window[l] == o_bounds.cur_index);
    end
    // A drain step closes the current window while either open window holds data
    drain_cause = drain_seen_r && !o_drain_done && ((i_table_live != '0) || (i_parity_busy != '0) || (busy_r != '0));
  end

  // Recognize a close by the boundary shift
  assign closed = steady_r && (o_bounds.cur_index != index_r) && !o_cnt_skip && !o_tracker_restart;

  m_enable_set_edge :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_enable_set |-> i_enable && !$past(i_enable));
  m_drain_disabled :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_req |-> !i_enable);
  m_eff_monotonic :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_tracker_restart |=> i_eff_wm >= $past(i_eff_wm));

  a_close_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady_r |-> o_cnt_closed == closed);
  a_close_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    closed |-> $past(wm_cause) || $past(drain_cause)
      || ($past(force_cause, 2) && ($past(o_bounds.cur_index, 2) == $past(o_bounds.cur_index))));
  a_close_tables_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    closed |-> (table_state_r[!index_r[0]] == TABLE_OPEN) && (table_state_r[index_r[0]] == TABLE_OPEN)
      && (o_table_state[index_r[0]] == TABLE_DRAINING));
  a_close_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    closed |-> (o_bounds.cur_index == index_r + 1'b1)
      && (o_bounds.cur_start == $past(o_bounds.next_start))
      && (o_bounds.next_start == $past(o_bounds.next_end))
      && (o_bounds.next_end == $past(o_bounds.far_end)));

  a_init_done_tables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_init_done == ((o_table_state[0] != TABLE_CLEARING) && (o_table_state[1] != TABLE_CLEARING)));
  a_idle_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> o_init_done);

  a_drain_done_output_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_drain_done) |-> !$past(i_output_busy));
  a_idle_output_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> !$past(i_output_busy));

  a_ingest_closed_at_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable_set |-> !o_ingest_open);

  for (genvar p = 0; p < 2; p++) begin : g_parity
    a_flush_after_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_table_state[p] == TABLE_FLUSHING) && ($past(o_table_state[p]) != TABLE_FLUSHING) |->
        ($past(o_table_state[p]) == TABLE_DRAINING) && !$past(i_parity_busy[p])
        && !$past(i_parity_busy[p], 2));
  end

endmodule

bind gtw_window_ctrl gtw_window_ctrl_props #(
  .NUM_LANES(NUM_LANES)
) u_props (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_lateness       (i_cfg.lateness),
  .i_enable         (i_enable),
  .i_enable_set     (i_enable_set),
  .i_drain_req      (i_drain_req),
  .i_eff_wm         (i_eff_wm),
  .i_force_req      (i_force_req),
  .i_force_window   (i_force_window),
  .i_table_live     (i_table_live),
  .i_parity_busy    (i_parity_busy),
  .i_output_busy    (i_output_busy),
  .o_bounds         (o_bounds),
  .o_table_state    (o_table_state),
  .o_ingest_open    (o_ingest_open),
  .o_tracker_restart(o_tracker_restart),
  .o_init_done      (o_init_done),
  .o_idle           (o_idle),
  .o_drain_done     (o_drain_done),
  .o_cnt_closed     (o_cnt_closed),
  .o_cnt_skip       (o_cnt_skip)
);
