// Test plan cover points

module gtw_window_ctrl_cover
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 4
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic    [NUM_LANES-1:0]               i_force_req,
  input logic    [NUM_LANES-1:0][WINDOW_W-1:0] i_force_window,
  input bounds_t                               i_bounds,
  input logic    [          1:0][         1:0] i_table_state,
  input logic                                  i_freeze,
  input logic                                  i_ingest_open,
  input logic                                  i_drain_done,
  input logic                                  i_cnt_skip
);

  logic force_current;
  logic flush_running;

  // Match a force-close against the current window
  always_comb begin
    force_current = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      force_current |= i_force_req[l] && (i_force_window[l] == i_bounds.cur_index);
    end
    flush_running = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      flush_running |= (table_state_e'(i_table_state[p]) inside {TABLE_DRAINING, TABLE_FLUSHING});
    end
  end

  c_force_during_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) force_current && flush_running);

  c_skip_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_skip);

  // A committed skip keeps the freeze for the boundary rebuild, so only an abandoned one
  // drops it after two cycles with ingest still open.
  c_skip_abandon :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_freeze) && i_ingest_open ##1 i_freeze ##1 !i_freeze);

  c_drain_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_drain_done));

endmodule

module gtw_wm_tracker_cover
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_restart,
  input logic [NUM_SOURCES-1:0] i_source_enable,
  input logic [NUM_SOURCES-1:0] i_source_active,
  input logic                   i_cnt_regressed
);

  c_wm_regression :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_regressed);

  // Only aging clears an active bit, because a restart sets them all. Disabled sources
  // are left out, since every one of them ages out soon after the enable.
  c_idle_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((($past(i_source_active) & ~i_source_active & i_source_enable) != '0) && !$past(i_restart)));

endmodule

module gtw_lane_classifier_cover
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_enq_valid,
  input logic [BANK_BITS-1:0] i_enq_bank,
  input logic [NUM_BANKS-1:0] i_enq_ready,
  input logic                 i_cnt_early
);

  c_queue_full_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid && !i_enq_ready[i_enq_bank]);

  c_early_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_early);

endmodule

module gtw_lane_queues_cover
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1)
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic                                i_enq_valid,
  input logic [BANK_BITS-1:0]                i_enq_bank,
  input logic [NUM_BANKS-1:0]                i_enq_ready,
  input logic [NUM_BANKS-1:0]                i_pop,
  input logic [NUM_BANKS-1:0][OCC_W-1:0]     i_occupancy
);

  // An accepted enqueue without a pop that leaves the occupancy unchanged went into the tail
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    c_queue_combine :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_enq_valid && (int'(i_enq_bank) == b) && i_enq_ready[b] && !i_pop[b]
        ##1 i_occupancy[b] == $past(i_occupancy[b]));
  end

endmodule

module gtw_bank_xbar_cover
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic [NUM_BANKS-1:0]                i_upd_valid,
  input logic [NUM_BANKS-1:0][NUM_LANES-1:0] i_upd_mask
);

  logic merge_three;
  logic merge_four;

  // Count the lanes served by each update
  always_comb begin
    merge_three = 1'b0;
    merge_four = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      merge_three |= i_upd_valid[b] && ($countones(i_upd_mask[b]) == 3);
      merge_four |= i_upd_valid[b] && ($countones(i_upd_mask[b]) == 4);
    end
  end

  c_merge_three_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) merge_three);

  c_merge_four_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) merge_four);

endmodule

module gtw_counter_bank_cover
  import gtw_pkg::*;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input logic        i_upd_valid,
  input update_tag_t i_upd_tag,
  input logic        i_spill_valid
);

  c_bank_spill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_spill_valid);

  c_bucket_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid && $past(i_upd_valid) && (i_upd_tag.parity == $past(i_upd_tag.parity))
      && (i_upd_tag.bucket0 == $past(i_upd_tag.bucket0)));

endmodule

module gtw_side_ring_cover
  import gtw_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_half_full,
  input logic [CNT_INCR_W-1:0] i_cnt_dropped_late
);

  c_late_drop_ring_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_cnt_dropped_late != '0) && i_half_full);

endmodule

module gtw_out_merger_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_tvalid,
  input logic i_tready,
  input logic i_flush_active
);

  c_output_stall_in_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tready && i_flush_active);

endmodule

module gtw_top_cover
  import gtw_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [OUT_W-1:0] i_tdata,
  input logic             i_tvalid,
  input logic             i_tready
);

  out_record_t record;
  logic        beat;

  assign record = out_record_t'(i_tdata);
  assign beat = i_tvalid && i_tready;

  c_cost_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && (record.kind == OUT_KIND_RESULT) && record.flags[FLAG_SAT_COST]);

  c_spill_correction :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat && (record.kind == OUT_KIND_SPILL));

endmodule

bind gtw_window_ctrl gtw_window_ctrl_cover #(
  .NUM_LANES(NUM_LANES)
) u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_force_req   (i_force_req),
  .i_force_window(i_force_window),
  .i_bounds      (o_bounds),
  .i_table_state (o_table_state),
  .i_freeze      (o_freeze),
  .i_ingest_open (o_ingest_open),
  .i_drain_done  (o_drain_done),
  .i_cnt_skip    (o_cnt_skip)
);

bind gtw_wm_tracker gtw_wm_tracker_cover #(
  .NUM_SOURCES(NUM_SOURCES)
) u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_restart      (i_restart),
  .i_source_enable(i_source_enable),
  .i_source_active(o_source_active),
  .i_cnt_regressed(o_cnt_regressed)
);

bind gtw_lane_classifier gtw_lane_classifier_cover #(
  .NUM_BANKS(NUM_BANKS)
) u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_enq_valid(o_enq_valid),
  .i_enq_bank (o_enq_bank),
  .i_enq_ready(i_enq_ready),
  .i_cnt_early(o_cnt_early)
);

bind gtw_lane_queues gtw_lane_queues_cover #(
  .NUM_BANKS  (NUM_BANKS),
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_enq_valid(i_enq_valid),
  .i_enq_bank (i_enq_bank),
  .i_enq_ready(o_enq_ready),
  .i_pop      (i_pop),
  .i_occupancy(o_occupancy)
);

bind gtw_bank_xbar gtw_bank_xbar_cover #(
  .NUM_LANES(NUM_LANES),
  .NUM_BANKS(NUM_BANKS)
) u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_upd_valid(o_upd_valid),
  .i_upd_mask (o_upd_mask)
);

bind gtw_counter_bank gtw_counter_bank_cover u_cover (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_upd_valid  (i_upd_valid),
  .i_upd_tag    (i_upd_tag),
  .i_spill_valid(o_spill_valid)
);

bind gtw_side_ring gtw_side_ring_cover u_cover (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_half_full       (o_half_full),
  .i_cnt_dropped_late(o_cnt_dropped_late)
);

bind gtw_out_merger gtw_out_merger_cover u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_tvalid      (o_tvalid),
  .i_tready      (i_tready),
  .i_flush_active(i_flush_active)
);

bind gtw_top gtw_top_cover u_cover (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_tdata (o_m_axis_tdata),
  .i_tvalid(o_m_axis_tvalid),
  .i_tready(i_m_axis_tready)
);
