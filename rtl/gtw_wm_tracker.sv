// Watermark tracker

module gtw_wm_tracker
  import gtw_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
    localparam int unsigned TICK_W = 16,
    localparam int unsigned AGE_W = 12
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic [  NUM_LANES-1:0]               i_wm_valid,
    input  logic [  NUM_LANES-1:0][SOURCE_W-1:0] i_wm_source,
    input  logic [  NUM_LANES-1:0][  TIME_W-1:0] i_wm_time,
    output logic [  NUM_LANES-1:0]               o_wm_pop,
    input  logic [NUM_SOURCES-1:0]               i_source_enable,
    input  logic [     TICK_W-1:0]               i_tick_period,
    input  logic [      AGE_W-1:0]               i_idle_timeout,
    input  logic                                 i_stall,
    input  logic                                 i_restart,
    output logic [     TIME_W-1:0]               o_eff_wm,
    output logic                                 o_busy,
    output logic [NUM_SOURCES-1:0]               o_source_active,
    output logic                                 o_cnt_regressed,
    output logic                                 o_cnt_accepted
);

  localparam int unsigned LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned SOURCE_IDX_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(NUM_LANES - 1);
  localparam logic [SOURCE_IDX_W-1:0] LAST_SOURCE = SOURCE_IDX_W'(NUM_SOURCES - 1);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Lane arbitration
  logic [      LANE_W-1:0] rr_ptr_r;
  logic [      LANE_W-1:0] rr_ptr_nxt;
  logic [   NUM_LANES-1:0] upper_valid;
  logic [      LANE_W-1:0] pick_lane;
  logic                    pop_en;

  // Popped watermark
  logic                    pick_valid_r;
  logic                    pick_valid_nxt;
  logic [SOURCE_IDX_W-1:0] pick_source_r;
  logic [SOURCE_IDX_W-1:0] pick_source_nxt;
  logic [      TIME_W-1:0] pick_time_r;
  logic [      TIME_W-1:0] pick_time_nxt;

  // Source table
  logic [      TIME_W-1:0] wm_r            [NUM_SOURCES];
  logic [      TIME_W-1:0] wm_nxt          [NUM_SOURCES];
  logic [       AGE_W-1:0] age_r           [NUM_SOURCES];
  logic [       AGE_W-1:0] age_nxt         [NUM_SOURCES];
  logic [ NUM_SOURCES-1:0] active_r;
  logic [ NUM_SOURCES-1:0] active_nxt;

  // Update
  logic [      TIME_W-1:0] stored_wm;
  logic                    upd_regress;
  logic                    upd_accept;
  logic                    upd_fold;

  // Age tick
  logic [      TICK_W-1:0] tick_count_r;
  logic [      TICK_W-1:0] tick_count_nxt;
  logic                    tick;

  // Scan read stage
  logic [SOURCE_IDX_W-1:0] scan_ptr_r;
  logic [SOURCE_IDX_W-1:0] scan_ptr_nxt;
  logic                    scan_valid_r;
  logic                    scan_hit_r;
  logic                    scan_hit_nxt;
  logic                    scan_first_r;
  logic                    scan_last_r;
  logic [      TIME_W-1:0] scan_value_r;
  logic                    fold_valid_r;
  logic                    fold_valid_nxt;
  logic [      TIME_W-1:0] fold_value_r;

  // Running minimum
  logic                    base_valid;
  logic                    take_base;
  logic                    take_scan;
  logic                    min_found;
  logic [      TIME_W-1:0] min_value;
  logic                    run_found_r;
  logic                    run_found_nxt;
  logic [      TIME_W-1:0] run_min_r;
  logic [      TIME_W-1:0] run_min_nxt;

  // Pass result and effective watermark
  logic                    pass_done_r;
  logic                    pass_done_nxt;
  logic                    pass_found_r;
  logic                    pass_found_nxt;
  logic [      TIME_W-1:0] pass_min_r;
  logic [      TIME_W-1:0] pass_min_nxt;
  logic [      TIME_W-1:0] eff_wm_r;
  logic [      TIME_W-1:0] eff_wm_nxt;

  // Taken watermarks not yet in the effective watermark
  logic                    taken_this_r;
  logic                    taken_this_nxt;
  logic                    taken_later_r;
  logic                    taken_later_nxt;
  logic [             2:0] ending_r;
  logic [             2:0] ending_nxt;

  logic                    cnt_regressed_r;
  logic                    cnt_accepted_r;

  // Pick the first valid lane at or after the pointer
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      upper_valid[l] = i_wm_valid[l] && (LANE_W'(l) >= rr_ptr_r);
    end
    pick_lane = '0;
    for (int unsigned l = NUM_LANES; l > 0; l--) begin
      if (i_wm_valid[l-1]) begin
        pick_lane = LANE_W'(l - 1);
      end
    end
    for (int unsigned l = NUM_LANES; l > 0; l--) begin
      if (upper_valid[l-1]) begin
        pick_lane = LANE_W'(l - 1);
      end
    end
  end

  // Pop nothing during a restart
  assign pop_en = (|i_wm_valid) && !i_restart;

  always_comb begin
    o_wm_pop = '0;
    o_wm_pop[pick_lane] = pop_en;
  end

  // Advance the round-robin pointer
  always_comb begin
    rr_ptr_nxt = rr_ptr_r;
    if (pop_en) begin
      rr_ptr_nxt = (pick_lane == LAST_LANE) ? '0 : pick_lane + 1'b1;
    end
  end

  // Register the popped watermark. One popped in the cycle before a restart is kept through it and
  // then judged against the cleared table, as a watermark still in its FIFO would be, so that
  // every watermark taken is counted once.
  always_comb begin
    pick_valid_nxt  = pop_en;
    pick_source_nxt = i_wm_source[pick_lane][SOURCE_IDX_W-1:0];
    pick_time_nxt   = i_wm_time[pick_lane];
    if (i_restart) begin
      pick_valid_nxt  = pick_valid_r;
      pick_source_nxt = pick_source_r;
      pick_time_nxt   = pick_time_r;
    end
  end

  // Check against the stored watermark
  assign stored_wm = wm_r[pick_source_r];
  assign upd_regress = pick_valid_r && (pick_time_r < stored_wm);
  assign upd_accept = pick_valid_r && !upd_regress;

  // Fold into the running minimum when the scan has already read this source in the current pass
  assign upd_fold = upd_accept && i_source_enable[pick_source_r] && (pick_source_r <= scan_ptr_r);

  // Count unstalled cycles to the next tick
  assign tick = (i_tick_period != '0) && !i_stall && (tick_count_r >= i_tick_period - 1'b1);

  always_comb begin
    tick_count_nxt = tick_count_r;
    if (i_restart) begin
      tick_count_nxt = '0;
    end else if (tick) begin
      tick_count_nxt = '0;
    end else if (!i_stall && (i_tick_period != '0)) begin
      tick_count_nxt = tick_count_r + 1'b1;
    end
  end

  // Update the source table
  always_comb begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      wm_nxt[s] = wm_r[s];
      age_nxt[s] = age_r[s];
      active_nxt[s] = active_r[s];
      if (i_restart) begin
        wm_nxt[s] = '0;
        age_nxt[s] = '0;
        active_nxt[s] = 1'b1;
      end else if (upd_accept && (pick_source_r == SOURCE_IDX_W'(s))) begin
        wm_nxt[s] = pick_time_r;
        age_nxt[s] = '0;
        active_nxt[s] = 1'b1;
      end else if (tick) begin
        if (age_r[s] != AGE_MAX) begin
          age_nxt[s] = age_r[s] + 1'b1;
        end
        if ((i_idle_timeout != '0) && (age_nxt[s] >= i_idle_timeout)) begin
          active_nxt[s] = 1'b0;
        end
      end
    end
  end

  // Step the scan pointer
  always_comb begin
    scan_ptr_nxt = (scan_ptr_r == LAST_SOURCE) ? '0 : scan_ptr_r + 1'b1;
    if (i_restart) begin
      scan_ptr_nxt = '0;
    end
    scan_hit_nxt   = active_r[scan_ptr_r] && i_source_enable[scan_ptr_r];
    fold_valid_nxt = upd_fold && !i_restart;
  end

  // Take the minimum of the running value, the scanned source and a fold
  always_comb begin
    base_valid = !scan_first_r && run_found_r;
    take_base = base_valid
        && (!scan_hit_r || (run_min_r <= scan_value_r))
        && (!fold_valid_r || (run_min_r <= fold_value_r));
    take_scan = !take_base && scan_hit_r && (!fold_valid_r || (scan_value_r <= fold_value_r));
    min_found = base_valid || scan_hit_r || fold_valid_r;
    if (take_base) begin
      min_value = run_min_r;
    end else if (take_scan) begin
      min_value = scan_value_r;
    end else begin
      min_value = fold_value_r;
    end
  end

  always_comb begin
    run_found_nxt = run_found_r;
    run_min_nxt = run_min_r;
    pass_done_nxt = 1'b0;
    pass_found_nxt = pass_found_r;
    pass_min_nxt = pass_min_r;
    if (i_restart) begin
      run_found_nxt  = 1'b0;
      pass_found_nxt = 1'b0;
    end else if (scan_valid_r) begin
      run_found_nxt = min_found;
      run_min_nxt   = min_value;
      if (scan_last_r) begin
        pass_done_nxt  = 1'b1;
        pass_found_nxt = min_found;
        pass_min_nxt   = min_value;
      end
    end
  end

  // Raise the effective watermark after a pass that saw an active source
  always_comb begin
    eff_wm_nxt = eff_wm_r;
    if (i_restart) begin
      eff_wm_nxt = '0;
    end else if (pass_done_r && pass_found_r && (pass_min_r > eff_wm_r)) begin
      eff_wm_nxt = pass_min_r;
    end
  end

  // Follow each taken watermark to the end of the first pass that reads its new value: this pass
  // when the scan has not reached its source yet, otherwise the next one. A fold cannot raise the
  // minimum of a pass that has already read the old value. The minimum of a pass reaches the
  // effective watermark two cycles after the read of the last source, and busy holds one cycle
  // more, so that window control's registered compares have seen the new value when it falls.
  always_comb begin
    taken_this_nxt  = taken_this_r || (upd_accept && (pick_source_r > scan_ptr_r));
    taken_later_nxt = taken_later_r || (upd_accept && (pick_source_r <= scan_ptr_r));
    ending_nxt      = {ending_r[1:0], 1'b0};
    if (scan_ptr_r == LAST_SOURCE) begin
      ending_nxt[0]   = taken_this_r;
      taken_this_nxt  = taken_later_nxt;
      taken_later_nxt = 1'b0;
    end
    if (i_restart) begin
      taken_this_nxt  = 1'b0;
      taken_later_nxt = 1'b0;
      ending_nxt      = '0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_ptr_r <= '0;
      pick_valid_r <= 1'b0;
      tick_count_r <= '0;
      scan_ptr_r <= '0;
      scan_valid_r <= 1'b0;
      fold_valid_r <= 1'b0;
      run_found_r <= 1'b0;
      pass_done_r <= 1'b0;
      pass_found_r <= 1'b0;
      eff_wm_r <= '0;
      taken_this_r <= 1'b0;
      taken_later_r <= 1'b0;
      ending_r <= '0;
      active_r <= '1;
      cnt_regressed_r <= 1'b0;
      cnt_accepted_r <= 1'b0;
    end else begin
      rr_ptr_r <= rr_ptr_nxt;
      pick_valid_r <= pick_valid_nxt;
      tick_count_r <= tick_count_nxt;
      scan_ptr_r <= scan_ptr_nxt;
      scan_valid_r <= !i_restart;
      fold_valid_r <= fold_valid_nxt;
      run_found_r <= run_found_nxt;
      pass_done_r <= pass_done_nxt && !i_restart;
      pass_found_r <= pass_found_nxt;
      eff_wm_r <= eff_wm_nxt;
      taken_this_r <= taken_this_nxt;
      taken_later_r <= taken_later_nxt;
      ending_r <= ending_nxt;
      active_r <= active_nxt;
      cnt_regressed_r <= upd_regress && !i_restart;
      cnt_accepted_r <= upd_accept && !i_restart;
    end
  end

  // Source watermarks and ages
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      if (!i_rst_n) begin
        wm_r[s]  <= '0;
        age_r[s] <= '0;
      end else begin
        wm_r[s]  <= wm_nxt[s];
        age_r[s] <= age_nxt[s];
      end
    end
  end

  // Data registers
  always_ff @(posedge i_clk) begin
    pick_source_r <= pick_source_nxt;
    pick_time_r <= pick_time_nxt;
    scan_hit_r <= scan_hit_nxt;
    scan_first_r <= (scan_ptr_r == '0);
    scan_last_r <= (scan_ptr_r == LAST_SOURCE);
    scan_value_r <= wm_r[scan_ptr_r];
    fold_value_r <= pick_time_r;
    run_min_r <= run_min_nxt;
    pass_min_r <= pass_min_nxt;
  end

  assign o_eff_wm = eff_wm_r;
  assign o_busy = (|i_wm_valid) || pick_valid_r || taken_this_r || taken_later_r || (|ending_r);
  assign o_source_active = active_r & i_source_enable;
  assign o_cnt_regressed = cnt_regressed_r;
  assign o_cnt_accepted = cnt_accepted_r;

`ifndef SYNTHESIS
  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wm_pop));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wm_pop & ~i_wm_valid) == '0);
  a_pop_source_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> (32'(pick_source_r) < NUM_SOURCES));
  a_scan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(scan_ptr_r) < NUM_SOURCES);
  a_update_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cnt_regressed && o_cnt_accepted));
  a_eff_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_restart |=> o_eff_wm >= $past(
      o_eff_wm
  ));
  a_eff_from_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_restart && (eff_wm_nxt != eff_wm_r) |-> pass_done_r && pass_found_r);
  a_restart_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restart |=> (o_eff_wm == '0) && (active_r == '1));
  a_stored_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_accept && !i_restart |=> wm_r[$past(
      pick_source_r
  )] >= $past(
      stored_wm
  ));
`endif

endmodule
