// Late, early and spill ring

module gtw_side_ring
  import gtw_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
    parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
    parameter int unsigned RING_COLUMNS = RING_COLUMNS_DEF,
    parameter int unsigned RING_COL_DEPTH = RING_COL_DEPTH_DEF
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic        [ NUM_LANES-1:0]               i_lane_valid,
    input  side_entry_t [ NUM_LANES-1:0]               i_lane_entry,
    input  logic        [ NUM_BANKS-1:0]               i_spill_valid,
    input  spill_t      [ NUM_BANKS-1:0]               i_spill,
    input  logic        [           1:0][WINDOW_W-1:0] i_parity_window,
    output logic                                       o_corr_valid,
    output logic        [     OUT_W-1:0]               o_corr_data,
    input  logic                                       i_corr_ready,
    output logic                                       o_half_full,
    output logic                                       o_busy,
    output logic        [CNT_INCR_W-1:0]               o_cnt_corrected,
    output logic        [CNT_INCR_W-1:0]               o_cnt_dropped_late,
    output logic        [CNT_INCR_W-1:0]               o_cnt_dropped_spill,
    output logic                                       o_cnt_corr_records
);

  localparam int unsigned NUM_INPUTS = NUM_LANES + NUM_BANKS;
  localparam int unsigned INPUT_W = (NUM_INPUTS > 1) ? $clog2(NUM_INPUTS) : 1;
  localparam int unsigned RANK_W = $clog2(NUM_INPUTS + 1);
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned COL_W = (RING_COLUMNS > 1) ? $clog2(RING_COLUMNS) : 1;
  localparam int unsigned ROW_W = (RING_COL_DEPTH > 1) ? $clog2(RING_COL_DEPTH) : 1;
  localparam int unsigned CAPACITY = RING_COLUMNS * RING_COL_DEPTH;
  localparam int unsigned OCC_W = $clog2(CAPACITY + 1);
  localparam int unsigned MOVE_W = $clog2(RING_COLUMNS + 1);
  // Three entries cover the RAM latency plus one waiting record, so the ring
  // drains at one record per cycle without crediting a pop in the same cycle.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Staging
  side_entry_t [  NUM_INPUTS-1:0]                    stage_in;
  logic        [  NUM_INPUTS-1:0]                    stage_valid;
  logic        [  NUM_INPUTS-1:0]                    stage_push;
  logic        [  NUM_INPUTS-1:0]                    stage_drop;
  logic        [  NUM_INPUTS-1:0]                    stage_pop;
  side_entry_t [  NUM_INPUTS-1:0]                    stage_head;
  logic        [  NUM_INPUTS-1:0]                    stage_empty;
  logic        [  NUM_INPUTS-1:0]                    stage_full;
  logic        [  NUM_INPUTS-1:0][STAGE_COUNT_W-1:0] stage_count;

  // Moves into the ring
  logic        [     INPUT_W-1:0]                    prio_r;
  logic        [     INPUT_W-1:0]                    prio_nxt;
  logic        [       OCC_W-1:0]                    occ_r;
  logic        [       OCC_W-1:0]                    room;
  logic        [      MOVE_W-1:0]                    move_limit;
  logic        [  NUM_INPUTS-1:0][       RANK_W-1:0] rank;
  logic        [      MOVE_W-1:0]                    move_count;
  logic        [       COL_W-1:0]                    wr_col_r;
  logic        [       ROW_W-1:0]                    wr_row_r;
  logic        [       ROW_W-1:0]                    wr_row_next;
  logic        [RING_COLUMNS-1:0]                    col_wr_en;
  logic        [RING_COLUMNS-1:0][        ROW_W-1:0] col_wr_addr;
  side_entry_t [RING_COLUMNS-1:0]                    col_wr_data;

  // Reads out of the ring
  logic        [       COL_W-1:0]                    rd_col_r;
  logic        [       ROW_W-1:0]                    rd_row_r;
  logic                                              rd_issue;
  logic                                              inflight_r;
  logic        [       COL_W-1:0]                    inflight_col_r;
  side_entry_t [RING_COLUMNS-1:0]                    col_rd_data;
  side_entry_t                                       out_head;
  logic                                              out_empty;
  logic                                              out_full;
  logic        [ OUT_COUNT_W-1:0]                    out_count;
  logic                                              out_pop;
  out_record_t                                       corr_rec;

  // Convert spills as they are staged
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      stage_in[l] = i_lane_entry[l];
      stage_valid[l] = i_lane_valid[l];
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      stage_in[NUM_LANES+b] = '0;
      stage_in[NUM_LANES+b].kind = SIDE_SPILL;
      stage_in[NUM_LANES+b].key = i_spill[b].key;
      stage_in[NUM_LANES+b].impressions = i_spill[b].impressions;
      stage_in[NUM_LANES+b].clicks = i_spill[b].clicks;
      stage_in[NUM_LANES+b].cost = i_spill[b].cost;
      stage_in[NUM_LANES+b].stamp = TIME_W'(i_parity_window[i_spill[b].parity]);
      stage_valid[NUM_LANES+b] = i_spill_valid[b];
    end
  end

  // Stage or drop each input, judged on the registered fill
  assign stage_push = stage_valid & ~stage_full;
  assign stage_drop = stage_valid & stage_full;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_stage
    gtw_fifo #(
        .WIDTH(SIDE_ENTRY_W),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (stage_push[i]),
        .i_data (stage_in[i]),
        .i_pop  (stage_pop[i]),
        .o_data (stage_head[i]),
        .o_empty(stage_empty[i]),
        .o_full (stage_full[i]),
        .o_count(stage_count[i])
    );
  end

  // Count dropped events
  always_comb begin
    o_cnt_dropped_late  = '0;
    o_cnt_dropped_spill = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      o_cnt_dropped_late += CNT_INCR_W'(stage_drop[l]);
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (stage_drop[NUM_LANES+b]) begin
        o_cnt_dropped_spill += CNT_INCR_W'(i_spill[b].impressions) + CNT_INCR_W'(i_spill[b].clicks);
      end
    end
  end

  // Rank waiting heads from the rotating priority and grant as many as fit
  assign room = OCC_W'(CAPACITY) - occ_r;
  assign move_limit = (32'(room) < RING_COLUMNS) ? MOVE_W'(room) : MOVE_W'(RING_COLUMNS);

  always_comb begin
    logic [NUM_INPUTS-1:0] ahead;
    logic [RANK_W-1:0] waiting;
    waiting = '0;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      for (int unsigned j = 0; j < NUM_INPUTS; j++) begin
        if (i >= 32'(prio_r)) begin
          ahead[j] = (j >= 32'(prio_r)) && (j < i);
        end else begin
          ahead[j] = (j >= 32'(prio_r)) || (j < i);
        end
      end
      rank[i] = '0;
      for (int unsigned j = 0; j < NUM_INPUTS; j++) begin
        rank[i] += RANK_W'(ahead[j] && !stage_empty[j]);
      end
      stage_pop[i] = !stage_empty[i] && (32'(rank[i]) < 32'(move_limit));
      waiting += RANK_W'(!stage_empty[i]);
    end
    move_count = (32'(waiting) < 32'(move_limit)) ? MOVE_W'(32'(waiting)) : move_limit;
  end

  // Restart the priority after the last input served
  always_comb begin
    prio_nxt = prio_r;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      if (stage_pop[i] && (32'(rank[i]) + 1 == 32'(move_count))) begin
        prio_nxt = (i == NUM_INPUTS - 1) ? '0 : INPUT_W'(i + 1);
      end
    end
  end

  // Place granted entries at consecutive positions
  assign wr_row_next = (32'(wr_row_r) == RING_COL_DEPTH - 1) ? '0 : wr_row_r + 1'b1;

  always_comb begin
    for (int unsigned c = 0; c < RING_COLUMNS; c++) begin
      int unsigned offset;
      offset = (c >= 32'(wr_col_r)) ? c - 32'(wr_col_r) : c + RING_COLUMNS - 32'(wr_col_r);
      col_wr_en[c] = (offset < 32'(move_count));
      col_wr_addr[c] = (c >= 32'(wr_col_r)) ? wr_row_r : wr_row_next;
      col_wr_data[c] = '0;
      for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
        if (stage_pop[i] && (32'(rank[i]) == offset)) begin
          col_wr_data[c] |= stage_head[i];
        end
      end
    end
  end

  // Read one entry per cycle while the output buffer has room
  assign rd_issue = (occ_r != '0) && (32'(out_count) + 32'(inflight_r) < OUT_DEPTH);

  for (genvar c = 0; c < RING_COLUMNS; c++) begin : g_column
    gtw_ram_1r1w #(
        .DEPTH(RING_COL_DEPTH),
        .WIDTH(SIDE_ENTRY_W)
    ) u_column (
        .i_clk    (i_clk),
        .i_rd_en  (rd_issue && (32'(rd_col_r) == c)),
        .i_rd_addr(rd_row_r),
        .o_rd_data(col_rd_data[c]),
        .i_wr_en  (col_wr_en[c]),
        .i_wr_addr(col_wr_addr[c]),
        .i_wr_data(col_wr_data[c])
    );
  end

  // Advance ring pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '0;
      occ_r <= '0;
      wr_col_r <= '0;
      wr_row_r <= '0;
      rd_col_r <= '0;
      rd_row_r <= '0;
      inflight_r <= 1'b0;
      inflight_col_r <= '0;
    end else begin
      prio_r <= prio_nxt;
      occ_r  <= occ_r + OCC_W'(move_count) - OCC_W'(rd_issue);
      if (32'(wr_col_r) + 32'(move_count) >= RING_COLUMNS) begin
        wr_col_r <= COL_W'(32'(wr_col_r) + 32'(move_count) - RING_COLUMNS);
        wr_row_r <= wr_row_next;
      end else begin
        wr_col_r <= wr_col_r + COL_W'(move_count);
      end
      if (rd_issue) begin
        if (32'(rd_col_r) == RING_COLUMNS - 1) begin
          rd_col_r <= '0;
          rd_row_r <= (32'(rd_row_r) == RING_COL_DEPTH - 1) ? '0 : rd_row_r + 1'b1;
        end else begin
          rd_col_r <= rd_col_r + 1'b1;
        end
      end
      inflight_r <= rd_issue;
      inflight_col_r <= rd_col_r;
    end
  end

  // Buffer read data for the output
  assign out_pop = o_corr_valid && i_corr_ready;

  gtw_fifo #(
      .WIDTH(SIDE_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (inflight_r),
      .i_data (col_rd_data[inflight_col_r]),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_full (out_full),
      .o_count(out_count)
  );

  // Format the correction record
  always_comb begin
    corr_rec = '0;
    if (out_head.kind == SIDE_LATE) begin
      corr_rec.kind = OUT_KIND_LATE;
    end else if (out_head.kind == SIDE_EARLY) begin
      corr_rec.kind = OUT_KIND_EARLY;
    end else begin
      corr_rec.kind = OUT_KIND_SPILL;
    end
    corr_rec.source = out_head.source;
    corr_rec.key = out_head.key;
    corr_rec.impressions = COUNT_W'(out_head.impressions);
    corr_rec.clicks = COUNT_W'(out_head.clicks);
    corr_rec.cost = COST_W'(out_head.cost);
    if (out_head.kind == SIDE_SPILL) begin
      corr_rec.window = out_head.stamp[WINDOW_W-1:0];
    end else begin
      corr_rec.time_ms = out_head.stamp;
    end
  end

  assign o_corr_valid = !out_empty;
  assign o_corr_data = OUT_W'(corr_rec);
  assign o_cnt_corrected = out_pop ? CNT_INCR_W'(out_head.impressions) + CNT_INCR_W'(out_head.clicks) : '0;
  assign o_cnt_corr_records = out_pop;
  assign o_half_full = (32'(occ_r) > CAPACITY / 2);
  assign o_busy = !(&stage_empty) || (occ_r != '0) || inflight_r || !out_empty;

`ifndef SYNTHESIS
  int granted;
  int unsigned write_index;
  int unsigned read_index;

  assign granted = $countones(stage_pop);
  assign write_index = 32'(wr_row_r) * RING_COLUMNS + 32'(wr_col_r);
  assign read_index = 32'(rd_row_r) * RING_COLUMNS + 32'(rd_col_r);

  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occ_r) <= CAPACITY);
  a_occupancy_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_index + 32'(occ_r)) % CAPACITY == write_index);
  a_move_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granted == int'(move_count));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> !out_full);
  // The formatter splits system calls inside properties, so it skips this one.
  // verilog_format: off
  a_corr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_corr_valid && !i_corr_ready) |=> o_corr_valid && $stable(o_corr_data));
  // verilog_format: on

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_stage_check
    a_stage_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(stage_count[i]) <= STAGE_DEPTH);
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lane_valid[l] |-> ((i_lane_entry[l].kind == SIDE_LATE) || (i_lane_entry[l].kind == SIDE_EARLY)));
  end
`endif

endmodule
