// Side ring conservation and busy properties for simulation

module gtw_side_ring_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned RING_COLUMNS = RING_COLUMNS_DEF,
  parameter int unsigned RING_COL_DEPTH = RING_COL_DEPTH_DEF
) (
  input logic                             i_clk,
  input logic                             i_rst_n,
  input logic        [NUM_LANES-1:0]      i_lane_valid,
  input side_entry_t [NUM_LANES-1:0]      i_lane_entry,
  input logic        [NUM_BANKS-1:0]      i_spill_valid,
  input spill_t      [NUM_BANKS-1:0]      i_spill,
  input logic        [CNT_INCR_W-1:0]     i_cnt_corrected,
  input logic        [CNT_INCR_W-1:0]     i_cnt_dropped_late,
  input logic        [CNT_INCR_W-1:0]     i_cnt_dropped_spill,
  input logic        [31:0]               i_occ,
  input logic        [31:0]               i_rd_row,
  input logic        [31:0]               i_rd_col,
  input logic                             i_inflight,
  input side_entry_t                      i_inflight_data,
  input logic                             i_corr_valid,
  input logic                             i_corr_ready,
  input logic                             i_busy
);

  localparam int unsigned NUM_INPUTS = NUM_LANES + NUM_BANKS;
  localparam int unsigned CAPACITY = RING_COLUMNS * RING_COL_DEPTH;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 3;

  // Events offered, corrected and dropped since reset
  longint unsigned offered_r;
  longint unsigned corrected_r;
  longint unsigned dropped_r;
  longint unsigned offered_now;

  // Events held in staging, the ring, the read in flight and the output buffer
  longint unsigned stage_events[NUM_INPUTS];
  longint unsigned ring_events [CAPACITY];
  longint unsigned out_events;
  longint unsigned held;
  int unsigned     read_index;

  // Entries offered less those dropped on a full staging buffer and those taken at the output
  logic            [NUM_INPUTS-1:0] offered_inputs;
  logic            [NUM_INPUTS-1:0] stage_full;
  int unsigned     entries_r;
  int unsigned     entries_now;

  function automatic longint unsigned events(side_entry_t e);
    return longint'(e.impressions) + longint'(e.clicks);
  endfunction

  always_comb begin
    offered_now = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_lane_valid[l]) begin
        offered_now += events(i_lane_entry[l]);
      end
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_spill_valid[b]) begin
        offered_now += longint'(i_spill[b].impressions) + longint'(i_spill[b].clicks);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= 0;
      corrected_r <= 0;
      dropped_r <= 0;
    end else begin
      offered_r <= offered_r + offered_now;
      corrected_r <= corrected_r + longint'(i_cnt_corrected);
      dropped_r <= dropped_r + longint'(i_cnt_dropped_late) + longint'(i_cnt_dropped_spill);
    end
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_stage_events
    always_comb begin
      stage_events[i] = 0;
      for (int unsigned s = 0; s < STAGE_DEPTH; s++) begin
        if (((s >= 32'(g_stage[i].u_stage.rd_ptr_r)) ? s - 32'(g_stage[i].u_stage.rd_ptr_r) :
             s + STAGE_DEPTH - 32'(g_stage[i].u_stage.rd_ptr_r)) < 32'(g_stage[i].u_stage.count_r)) begin
          stage_events[i] += events(g_stage[i].u_stage.slots_r[s]);
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_stage_full
    assign stage_full[i] = (32'(g_stage[i].u_stage.count_r) == STAGE_DEPTH);
  end

  assign offered_inputs = {i_spill_valid, i_lane_valid};

  always_comb begin
    entries_now = entries_r;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      if (offered_inputs[i] && !stage_full[i]) begin
        entries_now++;
      end
    end
    if (i_corr_valid && i_corr_ready) begin
      entries_now--;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= 0;
    end else begin
      entries_r <= entries_now;
    end
  end

  assign read_index = i_rd_row * RING_COLUMNS + i_rd_col;

  for (genvar q = 0; q < CAPACITY; q++) begin : g_ring_events
    int unsigned offset;

    assign offset = (q >= read_index) ? q - read_index : q + CAPACITY - read_index;
    assign ring_events[q] = (offset < i_occ) ?
        events(g_column[q % RING_COLUMNS].u_column.mem[q / RING_COLUMNS]) : 0;
  end

  always_comb begin
    out_events = 0;
    for (int unsigned s = 0; s < OUT_DEPTH; s++) begin
      if (((s >= 32'(u_out.rd_ptr_r)) ? s - 32'(u_out.rd_ptr_r) : s + OUT_DEPTH - 32'(u_out.rd_ptr_r)) <
          32'(u_out.count_r)) begin
        out_events += events(u_out.slots_r[s]);
      end
    end
    held = out_events + (i_inflight ? events(i_inflight_data) : 0);
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      held += stage_events[i];
    end
    for (int unsigned q = 0; q < CAPACITY; q++) begin
      held += ring_events[q];
    end
  end

  // Nothing leaves that was not offered
  a_ring_no_invention :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offered_r >= corrected_r + dropped_r);

  // Offered = corrected + dropped + held
  a_ring_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offered_r == corrected_r + dropped_r + held);

  // Busy exactly while an entry is inside
  a_ring_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy == (entries_r != 0));

endmodule

bind gtw_side_ring gtw_side_ring_props #(
  .NUM_LANES     (NUM_LANES),
  .NUM_BANKS     (NUM_BANKS),
  .RING_COLUMNS  (RING_COLUMNS),
  .RING_COL_DEPTH(RING_COL_DEPTH)
) u_side_ring_props (
  .i_clk              (i_clk),
  .i_rst_n            (i_rst_n),
  .i_lane_valid       (i_lane_valid),
  .i_lane_entry       (i_lane_entry),
  .i_spill_valid      (i_spill_valid),
  .i_spill            (i_spill),
  .i_cnt_corrected    (o_cnt_corrected),
  .i_cnt_dropped_late (o_cnt_dropped_late),
  .i_cnt_dropped_spill(o_cnt_dropped_spill),
  .i_occ              (32'(occ_r)),
  .i_rd_row           (32'(rd_row_r)),
  .i_rd_col           (32'(rd_col_r)),
  .i_inflight         (inflight_r),
  .i_inflight_data    (col_rd_data[inflight_col_r]),
  .i_corr_valid       (o_corr_valid),
  .i_corr_ready       (i_corr_ready),
  .i_busy             (o_busy)
);
