// Window control harness

module gtw_window_ctrl_fv
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2,
  parameter int unsigned MAX_WINDOW_LEN = 7,
  parameter int unsigned MAX_ORIGIN = 15
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input config_t                            i_cfg,
  input logic                               i_enable,
  input logic                               i_enable_set,
  input logic                               i_drain_req,
  input logic [TIME_W-1:0]                  i_eff_wm,
  input logic [NUM_LANES-1:0]               i_force_req,
  input logic [NUM_LANES-1:0][WINDOW_W-1:0] i_force_window,
  input logic                               i_init_done,
  input logic                               i_flush_done,
  input logic [1:0]                         i_table_live,
  input logic [1:0]                         i_parity_busy,
  input logic                               i_pipeline_busy,
  input logic                               i_output_busy
);

  // Load and skip states of window control, whose names cannot be reached through the instance
  localparam logic [2:0] LOAD_IDLE = 3'd0;
  localparam logic [2:0] LOAD_NEXT_END = 3'd2;
  localparam logic [2:0] LOAD_FAR_END = 3'd3;
  localparam logic [2:0] LOAD_FAR_NEXT = 3'd4;
  localparam logic [2:0] SKIP_IDLE = 3'd0;
  localparam logic [2:0] SKIP_DIVIDE = 3'd2;
  localparam logic [2:0] SKIP_CHECK = 3'd4;

  logic                       first_r = 1'b1;
  bounds_t                    bounds;
  logic       [1:0][1:0]      table_state;
  logic                       ingest_open;
  logic                       tracker_restart;
  logic                       init_done;
  logic                       idle;
  logic                       drain_done;
  logic                       cnt_closed;
  logic                       cnt_skip;

  // Causes seen in the current cycle
  logic                       wm_cause;
  logic                       force_cause;
  logic                       drain_cause;
  logic                       holds;
  logic                       closed;

  // History
  logic                       steady_r;
  logic                       steady_rr;
  config_t                    cfg_r;
  logic                       enable_r;
  logic                       restart_r;
  logic       [TIME_W-1:0]    eff_wm_r;
  bounds_t                    bounds_r;
  logic       [1:0][1:0]      table_state_r;
  logic       [1:0]           busy_r;
  logic       [1:0]           busy_rr;
  logic                       wm_cause_r;
  logic                       force_cause_r;
  logic                       force_cause_rr;
  logic       [WINDOW_W-1:0]  force_index_r;
  logic                       drain_cause_r;
  logic                       drain_seen_r;
  logic                       drain_done_r;
  logic                       idle_r;
  logic                       output_busy_r;
  logic                       output_busy_rr;
  logic                       holds_r;
  logic                       bounds_valid_r;
  logic       [TIME_W-1:0]    prev_far_end_r;
  logic       [TIME_W-1:0]    prev_far_next_r;
  logic       [TIME_W-1:0]    prev_window_len_r;
  logic       [TIME_W-1:0]    prev_lateness_r;

  gtw_window_ctrl #(
    .NUM_LANES(NUM_LANES)
  ) u_dut (
    .i_clk                  (i_clk),
    .i_rst_n                (i_rst_n),
    .i_cfg                  (i_cfg),
    .i_enable               (i_enable),
    .i_enable_set           (i_enable_set),
    .i_drain_req            (i_drain_req),
    .i_eff_wm               (i_eff_wm),
    .i_force_req            (i_force_req),
    .i_force_window         (i_force_window),
    .i_init_done            (i_init_done),
    .i_flush_done           (i_flush_done),
    .i_table_live           (i_table_live),
    .i_parity_busy          (i_parity_busy),
    .i_pipeline_busy        (i_pipeline_busy),
    .i_output_busy          (i_output_busy),
    .o_bounds               (bounds),
    .o_table_open           (),
    .o_table_state          (table_state),
    .o_flush_owns           (),
    .o_release              (),
    .o_parity_window        (),
    .o_freeze               (),
    .o_ingest_open          (ingest_open),
    .o_tracker_restart      (tracker_restart),
    .o_init_done            (init_done),
    .o_idle                 (idle),
    .o_drain_done           (drain_done),
    .o_flush_start          (),
    .o_flush_parity         (),
    .o_flush_window         (),
    .o_flush_window_start   (),
    .o_flush_windows_covered(),
    .o_flush_scan           (),
    .o_cnt_closed           (cnt_closed),
    .o_cnt_force            (),
    .o_cnt_skip             (cnt_skip)
  );

  // Add two times, holding at all ones past the top of the range
  function automatic logic [TIME_W-1:0] saturating_sum(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TIME_W] ? '1 : sum[TIME_W-1:0];
  endfunction

  function automatic logic ordered(input logic [TIME_W-1:0] lower, input logic [TIME_W-1:0] upper);
    return (lower < upper) || ((lower == '1) && (upper == '1));
  endfunction

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Hold a small legal configuration
  always_comb begin
    assume ((i_cfg.window_len != '0) && (i_cfg.window_len <= TIME_W'(MAX_WINDOW_LEN)));
    assume (i_cfg.lateness < i_cfg.window_len);
    assume (i_cfg.origin <= TIME_W'(MAX_ORIGIN));
    if (!first_r) begin
      assume (i_cfg == cfg_r);
    end
  end

  // Follow the register and tracker contracts
  always_comb begin
    if (i_enable_set) begin
      assume (i_enable && !enable_r);
    end
    if (i_drain_req) begin
      assume (!i_enable);
    end
    if (steady_r && !restart_r) begin
      assume (i_eff_wm >= eff_wm_r);
    end
  end

  // Evaluate the close causes
  always_comb begin
    wm_cause = i_eff_wm >= saturating_sum(bounds.next_start, i_cfg.lateness);
    force_cause = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      force_cause |= i_force_req[l] && (i_force_window[l] == bounds.cur_index);
    end
    holds = (i_table_live != '0) || (i_parity_busy != '0) || (busy_r != '0);
    drain_cause = drain_seen_r && !drain_done && holds;
    closed = steady_r && (bounds.cur_index != bounds_r.cur_index) && !cnt_skip && !tracker_restart;
  end

  // Record the history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steady_r <= 1'b0;
      steady_rr <= 1'b0;
      enable_r <= 1'b0;
      drain_seen_r <= 1'b0;
      busy_r <= '0;
    end else begin
      steady_r <= 1'b1;
      steady_rr <= steady_r;
      enable_r <= i_enable;
      if (i_enable_set) begin
        drain_seen_r <= 1'b0;
      end else if (i_drain_req) begin
        drain_seen_r <= 1'b1;
      end
      busy_r <= i_parity_busy;
    end
    cfg_r <= i_cfg;
    restart_r <= tracker_restart;
    eff_wm_r <= i_eff_wm;
    bounds_r <= bounds;
    table_state_r <= table_state;
    busy_rr <= busy_r;
    wm_cause_r <= wm_cause;
    force_cause_r <= force_cause;
    force_cause_rr <= force_cause_r;
    force_index_r <= bounds_r.cur_index;
    drain_cause_r <= drain_cause;
    drain_done_r <= drain_done;
    idle_r <= idle;
    output_busy_r <= i_output_busy;
    output_busy_rr <= output_busy_r;
    holds_r <= holds;
    bounds_valid_r <= u_dut.bounds_valid_r;
    prev_far_end_r <= u_dut.far_end_r;
    prev_far_next_r <= u_dut.far_next_r;
    prev_window_len_r <= u_dut.window_len_r;
    prev_lateness_r <= u_dut.lateness_r;
  end

  // Check every close against its cause and the table states
  always_comb begin
    if (i_rst_n && steady_r) begin
      assert (cnt_closed == closed);
    end
    if (i_rst_n && closed) begin
      assert (wm_cause_r || (force_cause_rr && (force_index_r == bounds_r.cur_index)) || drain_cause_r);
      assert (table_state_r[!bounds_r.cur_index[0]] == TABLE_OPEN);
      assert (table_state_r[bounds_r.cur_index[0]] == TABLE_OPEN);
      assert (table_state[bounds_r.cur_index[0]] == TABLE_DRAINING);
      assert (bounds.cur_index == bounds_r.cur_index + 1'b1);
      assert (bounds.cur_start == bounds_r.next_start);
      assert (bounds.next_start == bounds_r.next_end);
      assert (bounds.next_end == bounds_r.far_end);
    end
  end

  // Check that a drain ends only when neither open window holds data
  always_comb begin
    if (i_rst_n && steady_r && drain_done && !drain_done_r) begin
      assert (!holds_r || !bounds_valid_r);
    end
  end

  // Check that a drain ends and idle rises only after a cycle with the output quiet
  always_comb begin
    if (i_rst_n && steady_r && drain_done && !drain_done_r) begin
      assert (!output_busy_r);
    end
    if (i_rst_n && steady_r && idle) begin
      assert (!output_busy_r);
    end
  end

  // Check that the boundaries rise until they are held at all ones
  always_comb begin
    if (i_rst_n && u_dut.bounds_valid_r && (u_dut.load_state_r == LOAD_IDLE)) begin
      assert (ordered(u_dut.cur_start_r, u_dut.next_start_r));
      assert (ordered(u_dut.next_start_r, u_dut.next_end_r));
      assert (ordered(u_dut.next_end_r, u_dut.far_end_r));
      assert (ordered(u_dut.far_end_r, u_dut.far_next_r));
      assert (ordered(u_dut.threshold_r, u_dut.threshold_next_r));
    end
  end

  // Check that the clear shows as done exactly while no table clears, and idle only after it
  always_comb begin
    if (i_rst_n && steady_r) begin
      assert (init_done == (table_state[0] != TABLE_CLEARING));
      assert (!idle || init_done);
    end
  end

  // Check that ingest is closed in the cycle of an enable
  always_comb begin
    if (i_rst_n && i_enable_set) begin
      assert (!ingest_open);
    end
  end

  // Check that a table is flushed only after two quiet cycles
  always_comb begin
    if (i_rst_n && steady_r && steady_rr) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if ((table_state[p] == TABLE_FLUSHING) && (table_state_r[p] != TABLE_FLUSHING)) begin
          assert (table_state_r[p] == TABLE_DRAINING);
          assert (!busy_r[p] && !busy_rr[p]);
        end
      end
    end
  end

  // Reach a close by each cause, a flush, and a drain end and an idle rise just after a busy output
  always_comb begin
    if (i_rst_n) begin
      cover (closed && wm_cause_r && !force_cause_rr && !drain_cause_r);
      cover (closed && force_cause_rr && !wm_cause_r && !drain_cause_r);
      cover (closed && drain_cause_r && !wm_cause_r && !force_cause_rr);
      cover (steady_r && (table_state[0] == TABLE_FLUSHING) && (table_state_r[0] != TABLE_FLUSHING));
      cover (steady_r && drain_done && !drain_done_r && output_busy_rr && bounds_valid_r);
      cover (steady_r && idle && !idle_r && output_busy_rr);
    end
  end

  // Hold the boundary, index and drain relations that make the checks above inductive
  always_comb begin
    logic settled;
    logic loaded;
    settled = u_dut.bounds_valid_r && (u_dut.load_state_r == LOAD_IDLE);
    loaded = u_dut.bounds_valid_r || (u_dut.load_state_r != LOAD_IDLE) || (u_dut.skip_state_r != SKIP_IDLE);
    if (i_rst_n && steady_r) begin
      assert (u_dut.load_state_r <= LOAD_FAR_NEXT);
      assert (u_dut.skip_state_r <= SKIP_CHECK);
      assert (u_dut.next_index_r == u_dut.cur_index_r + 1'b1);
      if (loaded) begin
        assert (u_dut.window_len_r == i_cfg.window_len);
        assert (u_dut.lateness_r == i_cfg.lateness);
      end
      if (settled || (u_dut.load_state_r inside {LOAD_NEXT_END, LOAD_FAR_END, LOAD_FAR_NEXT})) begin
        assert (u_dut.next_start_r == saturating_sum(u_dut.cur_start_r, i_cfg.window_len));
      end
      if (settled || (u_dut.load_state_r inside {LOAD_FAR_END, LOAD_FAR_NEXT})) begin
        assert (u_dut.next_end_r == saturating_sum(u_dut.next_start_r, i_cfg.window_len));
        assert (u_dut.threshold_r == saturating_sum(u_dut.next_start_r, i_cfg.lateness));
      end
      if (settled || (u_dut.load_state_r == LOAD_FAR_NEXT)) begin
        assert (u_dut.far_end_r == saturating_sum(u_dut.next_end_r, i_cfg.window_len));
        assert (u_dut.threshold_next_r == saturating_sum(u_dut.next_end_r, i_cfg.lateness));
      end
      if (settled) begin
        assert (u_dut.far_next_r == saturating_sum(u_dut.far_end_r, i_cfg.window_len));
      end
      assert (u_dut.after_far_next_r == saturating_sum(prev_far_next_r, prev_window_len_r));
      assert (u_dut.far_threshold_r == saturating_sum(prev_far_end_r, prev_lateness_r));
      if (u_dut.close) begin
        assert (u_dut.after_far_next_r == saturating_sum(u_dut.far_next_r, i_cfg.window_len));
        assert (u_dut.far_threshold_r == saturating_sum(u_dut.far_end_r, i_cfg.lateness));
      end
      if (u_dut.skip_state_r >= SKIP_DIVIDE) begin
        assert (u_dut.skip_base_less_r == u_dut.skip_base_r - i_cfg.window_len);
        assert ($signed(u_dut.rem_r) < $signed({1'b0, i_cfg.window_len}));
        assert ($signed(u_dut.rem_r) >= -$signed({1'b0, i_cfg.window_len}));
      end
      if (u_dut.skip_state_r == SKIP_CHECK) begin
        assert (u_dut.skip_base_r - u_dut.new_start_r < i_cfg.window_len);
      end
      assert ((table_state[0] == TABLE_CLEARING) == (table_state[1] == TABLE_CLEARING));
      if (table_state[0] == TABLE_CLEARING) begin
        assert (!u_dut.flush_busy_r && (u_dut.skip_state_r == SKIP_IDLE));
      end
      if (u_dut.skip_state_r != SKIP_IDLE) begin
        assert ((table_state[0] == TABLE_OPEN) && (table_state[1] == TABLE_OPEN) && !u_dut.flush_busy_r);
      end
      for (int unsigned p = 0; p < 2; p++) begin
        assert ((table_state[p] == TABLE_FLUSHING)
            == (u_dut.flush_busy_r && u_dut.flush_kind_scan_r && (u_dut.flush_parity_r == 1'(p))));
      end
      assert (u_dut.drain_active_r == (drain_seen_r && !drain_done));
      assert (u_dut.busy_prev_r == busy_r);
    end
  end

endmodule
