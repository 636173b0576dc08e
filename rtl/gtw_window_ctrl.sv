// Window control

module gtw_window_ctrl
  import gtw_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 4,
    localparam int unsigned COVERED_W = 32
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // The tick period and idle timeout fields of the configuration belong to the watermark tracker
    // verilator lint_off UNUSEDSIGNAL
    input  config_t                               i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  i_enable,
    input  logic                                  i_enable_set,
    input  logic                                  i_drain_req,
    input  logic    [   TIME_W-1:0]               i_eff_wm,
    input  logic    [NUM_LANES-1:0]               i_force_req,
    input  logic    [NUM_LANES-1:0][WINDOW_W-1:0] i_force_window,
    input  logic                                  i_init_done,
    input  logic                                  i_flush_done,
    input  logic    [          1:0]               i_table_live,
    input  logic    [          1:0]               i_parity_busy,
    input  logic                                  i_pipeline_busy,
    input  logic                                  i_output_busy,
    output bounds_t                               o_bounds,
    output logic    [          1:0]               o_table_open,
    output logic    [          1:0][         1:0] o_table_state,
    output logic    [          1:0]               o_flush_owns,
    output logic    [          1:0]               o_release,
    output logic    [          1:0][WINDOW_W-1:0] o_parity_window,
    output logic                                  o_freeze,
    output logic                                  o_ingest_open,
    output logic                                  o_tracker_restart,
    output logic                                  o_init_done,
    output logic                                  o_idle,
    output logic                                  o_drain_done,
    output logic                                  o_flush_start,
    output logic                                  o_flush_parity,
    output logic    [ WINDOW_W-1:0]               o_flush_window,
    output logic    [   TIME_W-1:0]               o_flush_window_start,
    output logic    [COVERED_W-1:0]               o_flush_windows_covered,
    output logic                                  o_flush_scan,
    output logic                                  o_cnt_closed,
    output logic                                  o_cnt_force,
    output logic                                  o_cnt_skip
);

  localparam int unsigned STEP_W = $clog2(TIME_W);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(TIME_W - 1);
  localparam int unsigned SETTLE_W = 2;
  localparam logic [SETTLE_W-1:0] DRAIN_SETTLE = SETTLE_W'(2);
  localparam logic [TIME_W-1:0] TIME_MAX = '1;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_NEXT_START,
    LOAD_NEXT_END,
    LOAD_FAR_END,
    LOAD_FAR_NEXT
  } load_state_e;

  typedef enum logic [2:0] {
    SKIP_IDLE,
    SKIP_DIFF,
    SKIP_DIVIDE,
    SKIP_FREEZE,
    SKIP_CHECK
  } skip_state_e;

  // Table ownership
  table_state_e                 state_r                [2];
  table_state_e                 state_nxt              [2];
  logic                         quiet_r;
  logic                         quiet_nxt;

  // Window geometry taken at the load
  logic         [   TIME_W-1:0] window_len_r;
  logic         [   TIME_W-1:0] lateness_r;

  // Window index and boundaries
  logic                         bounds_valid_r;
  logic                         bounds_valid_nxt;
  load_state_e                  load_state_r;
  load_state_e                  load_state_nxt;
  logic         [ WINDOW_W-1:0] cur_index_r;
  logic         [ WINDOW_W-1:0] cur_index_nxt;
  logic         [ WINDOW_W-1:0] next_index_r;
  logic         [ WINDOW_W-1:0] next_index_nxt;
  logic         [ WINDOW_W-1:0] closed_index_r;
  logic         [ WINDOW_W-1:0] closed_index_nxt;
  logic         [   TIME_W-1:0] closed_start_r;
  logic         [   TIME_W-1:0] closed_start_nxt;
  logic         [   TIME_W-1:0] cur_start_r;
  logic         [   TIME_W-1:0] cur_start_nxt;
  logic         [   TIME_W-1:0] next_start_r;
  logic         [   TIME_W-1:0] next_start_nxt;
  logic         [   TIME_W-1:0] next_end_r;
  logic         [   TIME_W-1:0] next_end_nxt;
  logic         [   TIME_W-1:0] far_end_r;
  logic         [   TIME_W-1:0] far_end_nxt;
  logic         [   TIME_W-1:0] far_next_r;
  logic         [   TIME_W-1:0] far_next_nxt;
  logic         [   TIME_W-1:0] threshold_r;
  logic         [   TIME_W-1:0] threshold_nxt;
  logic         [   TIME_W-1:0] threshold_next_r;
  logic         [   TIME_W-1:0] threshold_next_nxt;

  // Boundary sums, and those that a close takes, formed a cycle ahead
  logic         [   TIME_W-1:0] next_start_sum;
  logic         [   TIME_W-1:0] next_end_sum;
  logic         [   TIME_W-1:0] far_end_sum;
  logic         [   TIME_W-1:0] far_next_sum;
  logic         [   TIME_W-1:0] threshold_sum;
  logic         [   TIME_W-1:0] threshold_next_sum;
  logic         [   TIME_W-1:0] after_far_next_r;
  logic         [   TIME_W-1:0] far_threshold_r;

  // Busy one cycle back, so that a record between two busy flags is still seen
  logic         [          1:0] busy_prev_r;

  // Registered close causes
  logic                         wm_ge_cur_r;
  logic                         wm_ge_next_r;
  logic                         force_hit_r;
  logic                         force_hit_nxt;
  logic                         compare_valid_r;
  logic                         compare_valid_nxt;

  // Close decision
  logic                         cur_parity;
  logic                         drain_parity;
  logic                         both_open;
  logic                         clearing;
  logic                         opening;
  logic                         settled;
  logic                         tables_empty;
  logic                         holds_cur;
  logic                         holds_next;
  logic                         wm_rule;
  logic                         force_rule;
  logic                         drain_rule;
  logic                         close_cause;
  logic                         close;
  logic                         load_start;
  logic                         skip_start;
  logic                         skip_commit;
  logic                         skip_abandon;
  logic                         flush_go;

  // Flush command
  logic                         flush_busy_r;
  logic                         flush_busy_nxt;
  logic                         flush_kind_scan_r;
  logic                         flush_kind_scan_nxt;
  logic                         flush_start_r;
  logic                         flush_start_nxt;
  logic                         flush_parity_r;
  logic                         flush_parity_nxt;
  logic         [ WINDOW_W-1:0] flush_window_r;
  logic         [ WINDOW_W-1:0] flush_window_nxt;
  logic         [   TIME_W-1:0] flush_window_start_r;
  logic         [   TIME_W-1:0] flush_window_start_nxt;
  logic         [COVERED_W-1:0] flush_covered_r;
  logic         [COVERED_W-1:0] flush_covered_nxt;
  logic         [          1:0] release_r;
  logic         [          1:0] release_nxt;

  // Drain
  logic                         drain_active_r;
  logic                         drain_active_nxt;
  logic                         drain_done_r;
  logic                         drain_done_nxt;
  logic         [ SETTLE_W-1:0] settle_r;
  logic         [ SETTLE_W-1:0] settle_nxt;
  logic                         drain_ready;
  logic                         drain_step;
  logic                         drain_finish;

  // Skip-ahead search
  skip_state_e                  skip_state_r;
  skip_state_e                  skip_state_nxt;
  logic                         skip_hold_r;
  logic                         skip_hold_nxt;
  logic         [   TIME_W-1:0] skip_base_r;
  logic         [   TIME_W-1:0] skip_base_nxt;
  logic         [   TIME_W-1:0] skip_base_less_r;
  logic         [   TIME_W-1:0] skip_base_less_nxt;
  logic         [   TIME_W-1:0] dividend_r;
  logic         [   TIME_W-1:0] dividend_nxt;
  logic         [     TIME_W:0] rem_r;
  logic         [     TIME_W:0] rem_nxt;
  logic         [   TIME_W-1:0] quotient_r;
  logic         [   TIME_W-1:0] quotient_nxt;
  logic         [   STEP_W-1:0] step_r;
  logic         [   STEP_W-1:0] step_nxt;
  logic         [ WINDOW_W-1:0] new_index_r;
  logic         [ WINDOW_W-1:0] new_index_nxt;
  logic         [   TIME_W-1:0] new_start_r;
  logic         [   TIME_W-1:0] new_start_nxt;
  logic         [   TIME_W-1:0] base_less_start;
  logic         [   TIME_W-1:0] base_less_len;
  logic                         rem_negative;
  logic         [   TIME_W+1:0] partial;
  logic         [   TIME_W+1:0] divisor_term;
  logic         [   TIME_W+1:0] trial;
  logic                         fits;
  logic         [   TIME_W-1:0] skip_anchor;
  logic         [   TIME_W-1:0] skip_start_sum;
  logic         [ WINDOW_W-1:0] skip_index_sum;
  logic         [COVERED_W-1:0] skip_covered;

  // Other outputs
  logic                         freeze_r;
  logic                         freeze_nxt;
  logic                         tracker_restart_r;
  logic                         idle_r;
  logic                         idle_nxt;
  logic                         cnt_closed_r;
  logic                         cnt_force_r;
  logic                         cnt_skip_r;

  // A drain can leave the current window past the last window that can hold data, and the
  // boundaries kept ahead of it can then pass 2^48. Such a boundary is held at all ones, which
  // every legal time and watermark stays below, so each comparison against it stays exact.
  function automatic logic [TIME_W-1:0] saturating_sum(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TIME_W] ? TIME_MAX : sum[TIME_W-1:0];
  endfunction

  // Summarize table and control state
  always_comb begin
    cur_parity = cur_index_r[0];
    drain_parity = closed_index_r[0];
    both_open = (state_r[0] == TABLE_OPEN) && (state_r[1] == TABLE_OPEN);
    clearing = (state_r[0] == TABLE_CLEARING) || (state_r[1] == TABLE_CLEARING);
    opening = clearing && i_init_done;
    settled = bounds_valid_r && (load_state_r == LOAD_IDLE) && (skip_state_r == SKIP_IDLE) && !i_enable_set;
    tables_empty = (i_table_live == '0) && (i_parity_busy == '0);
    holds_cur = i_table_live[cur_parity] || i_parity_busy[cur_parity] || busy_prev_r[cur_parity];
    holds_next = i_table_live[!cur_parity] || i_parity_busy[!cur_parity] || busy_prev_r[!cur_parity];
  end

  // Match force requests against the current window
  always_comb begin
    force_hit_nxt = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      force_hit_nxt |= i_force_req[l] && (i_force_window[l] == cur_index_r);
    end
  end

  // Decide the close of the current window
  always_comb begin
    wm_rule = compare_valid_r && wm_ge_cur_r;
    force_rule = compare_valid_r && force_hit_r;

    // A drain waits for every record that can still reach a table or raise the watermark, so that none
    // lands in a window or closes one after the drain has judged it empty.
    drain_ready = both_open && !flush_busy_r && (load_state_r == LOAD_IDLE) && (skip_state_r == SKIP_IDLE)
        && !i_enable_set && !i_pipeline_busy;
    // Each drain step judges the windows open at that point, so records that a pending close let in
    // after the request are still closed in. A step closes only while a table holds data.
    drain_step = drain_active_r && drain_ready && (settle_r == DRAIN_SETTLE);
    drain_rule = drain_step && bounds_valid_r && (holds_cur || holds_next);

    close_cause = settled && (wm_rule || force_rule || drain_rule);
    // Skip while disabled too, or a drain behind a far watermark closes empty windows one flush at a time
    skip_start = settled && both_open && !flush_busy_r && tables_empty && compare_valid_r && wm_ge_next_r
        && !skip_hold_r;
    close = close_cause && both_open && !skip_start;
    // Records on their way out cannot change a window, so only the end of a drain waits for them
    drain_finish = drain_step && !drain_rule && !close && !i_output_busy;

    load_start = i_enable_set && (idle_r || !bounds_valid_r);
    skip_commit = (skip_state_r == SKIP_CHECK) && tables_empty && (busy_prev_r == '0);
    skip_abandon = (skip_state_r == SKIP_CHECK) && !skip_commit;

    flush_go = (state_r[drain_parity] == TABLE_DRAINING) && !i_parity_busy[drain_parity] && quiet_r
        && !flush_busy_r;
    compare_valid_nxt = bounds_valid_r && (load_state_r == LOAD_IDLE) && !close && !skip_commit && !load_start;
  end

  // Form each boundary sum from registers
  always_comb begin
    next_start_sum = saturating_sum(cur_start_r, window_len_r);
    next_end_sum = saturating_sum(next_start_r, window_len_r);
    threshold_sum = saturating_sum(next_start_r, lateness_r);
    far_end_sum = saturating_sum(next_end_r, window_len_r);
    threshold_next_sum = saturating_sum(next_end_r, lateness_r);
    far_next_sum = saturating_sum(far_end_r, window_len_r);
  end

  // Load, shift or commit the boundaries
  always_comb begin
    bounds_valid_nxt = bounds_valid_r;
    load_state_nxt = load_state_r;
    cur_index_nxt = cur_index_r;
    next_index_nxt = next_index_r;
    closed_index_nxt = closed_index_r;
    closed_start_nxt = closed_start_r;
    cur_start_nxt = cur_start_r;
    next_start_nxt = next_start_r;
    next_end_nxt = next_end_r;
    far_end_nxt = far_end_r;
    far_next_nxt = far_next_r;
    threshold_nxt = threshold_r;
    threshold_next_nxt = threshold_next_r;

    if (load_start) begin
      bounds_valid_nxt = 1'b0;
      load_state_nxt = LOAD_NEXT_START;
      cur_index_nxt = '0;
      next_index_nxt = WINDOW_W'(1'b1);
      cur_start_nxt = i_cfg.origin;
    end else if (skip_commit) begin
      load_state_nxt = LOAD_NEXT_START;
      cur_index_nxt  = new_index_r;
      next_index_nxt = new_index_r + 1'b1;
      cur_start_nxt  = new_start_r;
    end else if (close) begin
      cur_index_nxt = next_index_r;
      next_index_nxt = next_index_r + 1'b1;
      closed_index_nxt = cur_index_r;
      closed_start_nxt = cur_start_r;
      cur_start_nxt = next_start_r;
      next_start_nxt = next_end_r;
      next_end_nxt = far_end_r;
      far_end_nxt = far_next_r;
      far_next_nxt = after_far_next_r;
      threshold_nxt = threshold_next_r;
      threshold_next_nxt = far_threshold_r;
    end else begin
      // Build the boundaries one add per cycle after a load or skip
      unique case (load_state_r)
        LOAD_IDLE: begin
        end
        LOAD_NEXT_START: begin
          next_start_nxt = next_start_sum;
          load_state_nxt = LOAD_NEXT_END;
        end
        LOAD_NEXT_END: begin
          next_end_nxt   = next_end_sum;
          threshold_nxt  = threshold_sum;
          load_state_nxt = LOAD_FAR_END;
        end
        LOAD_FAR_END: begin
          far_end_nxt = far_end_sum;
          threshold_next_nxt = threshold_next_sum;
          load_state_nxt = LOAD_FAR_NEXT;
        end
        LOAD_FAR_NEXT: begin
          far_next_nxt = far_next_sum;
          bounds_valid_nxt = 1'b1;
          load_state_nxt = LOAD_IDLE;
        end
      endcase
    end
  end

  // Move the table states
  always_comb begin
    state_nxt   = state_r;
    release_nxt = '0;
    quiet_nxt   = (state_r[drain_parity] == TABLE_DRAINING) && !i_parity_busy[drain_parity];

    if (opening) begin
      state_nxt[0] = TABLE_OPEN;
      state_nxt[1] = TABLE_OPEN;
    end
    if (close) begin
      state_nxt[cur_parity] = TABLE_DRAINING;
    end
    if (flush_go) begin
      state_nxt[drain_parity] = TABLE_FLUSHING;
    end
    if (i_flush_done && flush_busy_r && flush_kind_scan_r) begin
      state_nxt[flush_parity_r]   = TABLE_OPEN;
      release_nxt[flush_parity_r] = 1'b1;
    end
  end

  // Issue flush commands
  always_comb begin
    flush_busy_nxt = flush_busy_r;
    flush_kind_scan_nxt = flush_kind_scan_r;
    flush_start_nxt = 1'b0;
    flush_parity_nxt = flush_parity_r;
    flush_window_nxt = flush_window_r;
    flush_window_start_nxt = flush_window_start_r;
    flush_covered_nxt = flush_covered_r;

    if (i_flush_done) begin
      flush_busy_nxt = 1'b0;
    end
    if (flush_go) begin
      flush_busy_nxt = 1'b1;
      flush_kind_scan_nxt = 1'b1;
      flush_start_nxt = 1'b1;
      flush_parity_nxt = drain_parity;
      flush_window_nxt = closed_index_r;
      flush_window_start_nxt = closed_start_r;
      flush_covered_nxt = COVERED_W'(1'b1);
    end else if (skip_commit) begin
      flush_busy_nxt = 1'b1;
      flush_kind_scan_nxt = 1'b0;
      flush_start_nxt = 1'b1;
      flush_parity_nxt = cur_parity;
      flush_window_nxt = cur_index_r;
      flush_window_start_nxt = cur_start_r;
      flush_covered_nxt = skip_covered;
    end
  end

  // Step the drain until neither open window holds data
  always_comb begin
    drain_active_nxt = drain_active_r;
    drain_done_nxt = drain_done_r;
    settle_nxt = '0;
    if (drain_active_r && drain_ready && !close) begin
      settle_nxt = (settle_r == DRAIN_SETTLE) ? settle_r : settle_r + 1'b1;
    end

    if (i_enable_set) begin
      drain_active_nxt = 1'b0;
      drain_done_nxt   = 1'b0;
    end else if (i_drain_req) begin
      drain_active_nxt = 1'b1;
      drain_done_nxt = 1'b0;
      settle_nxt = '0;
    end else if (drain_finish) begin
      drain_active_nxt = 1'b0;
      drain_done_nxt   = 1'b1;
    end
  end

  // Form the sums of the search, one add each
  always_comb begin
    base_less_start = skip_base_r - cur_start_r;
    base_less_len = skip_base_r - window_len_r;

    // Divide without restoring. The sign of the remainder chooses whether the step adds or subtracts
    // the length, so a step is one add with no select behind it.
    rem_negative = rem_r[TIME_W];
    partial = {rem_r, dividend_r[TIME_W-1]};
    divisor_term = {2'b00, window_len_r} ^ {(TIME_W + 2) {!rem_negative}};
    trial = partial + divisor_term + (TIME_W + 2)'(!rem_negative);
    fits = !trial[TIME_W+1];

    // A negative final remainder is one length short, so the start is taken from the base less one length
    skip_anchor = rem_negative ? skip_base_less_r : skip_base_r;
    skip_start_sum = skip_anchor - rem_r[TIME_W-1:0];
    skip_index_sum = cur_index_r + quotient_r[WINDOW_W-1:0];
    skip_covered = (quotient_r[TIME_W-1:COVERED_W] != '0) ? '1 : quotient_r[COVERED_W-1:0];
  end

  // Search for the window that holds the watermark less the lateness
  always_comb begin
    skip_state_nxt = skip_state_r;
    skip_hold_nxt = skip_hold_r;
    skip_base_nxt = skip_base_r;
    skip_base_less_nxt = skip_base_less_r;
    dividend_nxt = dividend_r;
    rem_nxt = rem_r;
    quotient_nxt = quotient_r;
    step_nxt = step_r;
    new_index_nxt = new_index_r;
    new_start_nxt = new_start_r;

    if (close || load_start) begin
      skip_hold_nxt = 1'b0;
    end

    unique case (skip_state_r)
      SKIP_IDLE: begin
        if (skip_start) begin
          skip_base_nxt  = i_eff_wm - lateness_r;
          skip_state_nxt = SKIP_DIFF;
        end
      end
      SKIP_DIFF: begin
        dividend_nxt = base_less_start;
        skip_base_less_nxt = base_less_len;
        rem_nxt = '0;
        quotient_nxt = '0;
        step_nxt = LAST_STEP;
        skip_state_nxt = SKIP_DIVIDE;
      end
      SKIP_DIVIDE: begin
        rem_nxt = trial[TIME_W:0];
        quotient_nxt = {quotient_r[TIME_W-2:0], fits};
        dividend_nxt = {dividend_r[TIME_W-2:0], 1'b0};
        step_nxt = step_r - 1'b1;
        if (step_r == '0) begin
          skip_state_nxt = SKIP_FREEZE;
        end
      end
      SKIP_FREEZE: begin
        new_start_nxt  = skip_start_sum;
        new_index_nxt  = skip_index_sum;
        skip_state_nxt = SKIP_CHECK;
      end
      SKIP_CHECK: begin
        // A record that reached a lane during the search was classified against the old
        // boundaries, so any data in either table cancels the skip.
        if (skip_abandon) begin
          skip_hold_nxt = 1'b1;
        end
        skip_state_nxt = SKIP_IDLE;
      end
    endcase
  end

  // Hold the lanes around the commit and while boundaries are rebuilt
  always_comb begin
    freeze_nxt = (skip_state_nxt == SKIP_FREEZE) || (skip_state_nxt == SKIP_CHECK) || (load_state_nxt != LOAD_IDLE);
    idle_nxt = (both_open || opening) && (i_table_live == '0) && !i_pipeline_busy && !i_output_busy && !flush_busy_r
        && !close_cause && !skip_start && (skip_state_r == SKIP_IDLE) && !i_enable_set && !i_drain_req;
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r[0] <= TABLE_CLEARING;
      state_r[1] <= TABLE_CLEARING;
      quiet_r <= 1'b0;
      busy_prev_r <= '0;
      bounds_valid_r <= 1'b0;
      load_state_r <= LOAD_IDLE;
      cur_index_r <= '0;
      next_index_r <= WINDOW_W'(1'b1);
      closed_index_r <= '0;
      compare_valid_r <= 1'b0;
      flush_busy_r <= 1'b0;
      flush_kind_scan_r <= 1'b0;
      flush_start_r <= 1'b0;
      flush_parity_r <= 1'b0;
      release_r <= '0;
      drain_active_r <= 1'b0;
      drain_done_r <= 1'b0;
      settle_r <= '0;
      skip_state_r <= SKIP_IDLE;
      skip_hold_r <= 1'b0;
      freeze_r <= 1'b0;
      tracker_restart_r <= 1'b0;
      idle_r <= 1'b0;
      cnt_closed_r <= 1'b0;
      cnt_force_r <= 1'b0;
      cnt_skip_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      quiet_r <= quiet_nxt;
      busy_prev_r <= i_parity_busy;
      bounds_valid_r <= bounds_valid_nxt;
      load_state_r <= load_state_nxt;
      cur_index_r <= cur_index_nxt;
      next_index_r <= next_index_nxt;
      closed_index_r <= closed_index_nxt;
      compare_valid_r <= compare_valid_nxt;
      flush_busy_r <= flush_busy_nxt;
      flush_kind_scan_r <= flush_kind_scan_nxt;
      flush_start_r <= flush_start_nxt;
      flush_parity_r <= flush_parity_nxt;
      release_r <= release_nxt;
      drain_active_r <= drain_active_nxt;
      drain_done_r <= drain_done_nxt;
      settle_r <= settle_nxt;
      skip_state_r <= skip_state_nxt;
      skip_hold_r <= skip_hold_nxt;
      freeze_r <= freeze_nxt;
      tracker_restart_r <= load_start;
      idle_r <= idle_nxt;
      cnt_closed_r <= close;
      cnt_force_r <= close && force_rule && !wm_rule;
      cnt_skip_r <= skip_commit;
    end
  end

  // Boundary and datapath registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_start_r <= '0;
      next_start_r <= '0;
      next_end_r <= '0;
      far_end_r <= '0;
      far_next_r <= '0;
      threshold_r <= '0;
      threshold_next_r <= '0;
      closed_start_r <= '0;
    end else begin
      cur_start_r <= cur_start_nxt;
      next_start_r <= next_start_nxt;
      next_end_r <= next_end_nxt;
      far_end_r <= far_end_nxt;
      far_next_r <= far_next_nxt;
      threshold_r <= threshold_nxt;
      threshold_next_r <= threshold_next_nxt;
      closed_start_r <= closed_start_nxt;
    end
  end

  // Add ahead the sums that a close takes. No close comes in the cycle after far_end or far_next
  // changes, so they are current whenever one does.
  always_ff @(posedge i_clk) begin
    after_far_next_r <= saturating_sum(far_next_r, window_len_r);
    far_threshold_r  <= saturating_sum(far_end_r, lateness_r);
  end

  // Keep the geometry of the loaded windows, whatever the registers hold later
  always_ff @(posedge i_clk) begin
    if (load_start) begin
      window_len_r <= i_cfg.window_len;
      lateness_r   <= i_cfg.lateness;
    end
  end

  always_ff @(posedge i_clk) begin
    wm_ge_cur_r <= i_eff_wm >= threshold_r;
    wm_ge_next_r <= i_eff_wm >= threshold_next_r;
    force_hit_r <= force_hit_nxt;
    flush_window_r <= flush_window_nxt;
    flush_window_start_r <= flush_window_start_nxt;
    flush_covered_r <= flush_covered_nxt;
    skip_base_r <= skip_base_nxt;
    skip_base_less_r <= skip_base_less_nxt;
    dividend_r <= dividend_nxt;
    rem_r <= rem_nxt;
    quotient_r <= quotient_nxt;
    step_r <= step_nxt;
    new_index_r <= new_index_nxt;
    new_start_r <= new_start_nxt;
  end

  // Outputs
  always_comb begin
    o_bounds.cur_index = cur_index_r;
    o_bounds.cur_start = cur_start_r;
    o_bounds.next_start = next_start_r;
    o_bounds.next_end = next_end_r;
    o_bounds.far_end = far_end_r;
    for (int unsigned p = 0; p < 2; p++) begin
      o_table_open[p]  = (state_r[p] == TABLE_OPEN);
      o_table_state[p] = state_r[p];
      o_flush_owns[p]  = (state_r[p] == TABLE_FLUSHING) || (state_r[p] == TABLE_CLEARING);
      if (1'(p) == cur_parity) begin
        o_parity_window[p] = cur_index_r;
      end else if ((state_r[p] == TABLE_DRAINING) || (state_r[p] == TABLE_FLUSHING)) begin
        o_parity_window[p] = closed_index_r;
      end else begin
        o_parity_window[p] = next_index_r;
      end
    end
  end

  assign o_release = release_r;
  assign o_freeze = freeze_r;
  // Close ingest in the cycle of an enable too. The boundaries still read as valid then, and an
  // enable from idle reloads them in the next cycle.
  assign o_ingest_open = i_enable && !i_enable_set && !clearing && bounds_valid_r && (load_state_r == LOAD_IDLE);
  assign o_tracker_restart = tracker_restart_r;
  // Show the clear as done in the cycle the tables open, together with IDLE
  assign o_init_done = !clearing;
  assign o_idle = idle_r;
  assign o_drain_done = drain_done_r;
  assign o_flush_start = flush_start_r;
  assign o_flush_parity = flush_parity_r;
  assign o_flush_window = flush_window_r;
  assign o_flush_window_start = flush_window_start_r;
  assign o_flush_windows_covered = flush_covered_r;
  assign o_flush_scan = flush_kind_scan_r;
  assign o_cnt_closed = cnt_closed_r;
  assign o_cnt_force = cnt_force_r;
  assign o_cnt_skip = cnt_skip_r;

`ifndef SYNTHESIS
  function automatic logic in_flush(input table_state_e state);
    return (state == TABLE_DRAINING) || (state == TABLE_FLUSHING);
  endfunction

  // Boundaries rise strictly until both are held at all ones
  function automatic logic ordered(input logic [TIME_W-1:0] lower, input logic [TIME_W-1:0] upper);
    return (lower < upper) || ((lower == TIME_MAX) && (upper == TIME_MAX));
  endfunction

  a_close_other_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close |-> (state_r[!cur_parity] == TABLE_OPEN) && (state_r[cur_parity] == TABLE_OPEN));
  a_single_flush_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(in_flush(
      state_r[0]
  ) && in_flush(
      state_r[1]
  )));
  a_flush_after_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush_start && o_flush_scan |->
      ((($past(
      i_parity_busy, 1
  ) | $past(
      i_parity_busy, 2
  )) & (2'b01 << o_flush_parity)) == 2'b00));
  a_flush_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_start_nxt |-> !flush_busy_r);
  a_flush_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> flush_busy_r);
  a_release_from_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_nxt != '0 |-> state_r[flush_parity_r] == TABLE_FLUSHING);
  a_bounds_increasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bounds_valid_r && (load_state_r == LOAD_IDLE) |->
      ordered(cur_start_r, next_start_r) && ordered(next_start_r, next_end_r) && ordered(next_end_r, far_end_r)
      && ordered(far_end_r, far_next_r));
  a_threshold_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bounds_valid_r && (load_state_r == LOAD_IDLE) |-> ordered(threshold_r, threshold_next_r));
  a_commit_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_commit |-> o_freeze && $past(
      o_freeze
  ));
  a_skip_past_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_commit |-> quotient_r >= TIME_W'(2'd2));
  a_no_close_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing |-> !close && !skip_start);
  a_release_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_release));
  a_close_sums_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close |-> (after_far_next_r == saturating_sum(far_next_r, window_len_r))
      && (far_threshold_r == saturating_sum(far_end_r, lateness_r)));
  a_close_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |=> !close);
  a_remainder_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skip_state_r inside {SKIP_DIVIDE, SKIP_FREEZE}) && (window_len_r != '0) |->
      ($signed(rem_r) < $signed({1'b0, window_len_r})) && ($signed(rem_r) >= -$signed({1'b0, window_len_r})));
  a_skip_start_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skip_state_r == SKIP_CHECK) && (window_len_r != '0) |->
      (skip_base_r - new_start_r < window_len_r) && (new_start_r - cur_start_r == quotient_r * window_len_r));
`endif

endmodule
