// Flush scanner

module gtw_flush_scanner
  import gtw_pkg::*;
#(
    parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
    parameter int unsigned BUCKETS = BUCKETS_DEF,
    parameter int unsigned WAYS = WAYS_DEF,
    parameter int unsigned FLUSH_FIFO_DEPTH = FLUSH_FIFO_DEPTH_DEF,
    localparam int unsigned LIVE_W = $clog2(2 * BUCKETS * WAYS + 1)
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_start,
    input  logic                                                    i_parity,
    input  logic         [      WINDOW_W-1:0]                       i_window,
    input  logic         [        TIME_W-1:0]                       i_window_start,
    input  logic         [              31:0]                       i_windows_covered,
    input  logic                                                    i_scan,
    input  logic         [     NUM_BANKS-1:0][     1:0][LIVE_W-1:0] i_live_count,
    input  logic         [     NUM_BANKS-1:0][     1:0][      31:0] i_spill_events,
    output logic         [     NUM_BANKS-1:0]                       o_fl_rd_en,
    output logic         [     NUM_BANKS-1:0]                       o_fl_clear,
    output logic                                                    o_fl_parity,
    output logic                                                    o_fl_sub,
    output logic         [BUCKET_FIELD_W-1:0]                       o_fl_bucket,
    output logic                                                    o_fl_init,
    input  logic         [     NUM_BANKS-1:0]                       i_fl_rd_valid,
    input  table_entry_t [     NUM_BANKS-1:0][WAYS-1:0]             i_fl_rd_data,
    output logic                                                    o_done,
    output logic                                                    o_init_done,
    output logic                                                    o_active,
    output logic                                                    o_rec_valid,
    output logic         [         OUT_W-1:0]                       o_rec_data,
    input  logic                                                    i_rec_ready,
    output logic                                                    o_cnt_results
);

  // Buffer entries in WAYS columns of ROWS rows, position p in column p % WAYS and row p / WAYS.
  // Each column is its own small array, so no flop array crosses the synthesis memory limit.
  localparam int unsigned ROWS = FLUSH_FIFO_DEPTH / WAYS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned COLUMN_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned WAY_COUNT_W = $clog2(WAYS + 1);
  localparam int unsigned FILL_W = $clog2(FLUSH_FIFO_DEPTH + 1);
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1;
  localparam int unsigned RESULT_W = 32;

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_SCAN,
    ST_DRAIN,
    ST_END
  } state_e;

  // Control state
  state_e                            state_r;
  state_e                            state_nxt;
  logic                              init_done_r;
  logic            [     BANK_W-1:0] bank_r;
  logic                              sub_r;
  logic            [   BUCKET_W-1:0] bucket_r;
  logic                              inflight_r;
  logic            [       WAYS-1:0] stage_mask_r;
  logic            [WAY_COUNT_W-1:0] stage_count_r;
  logic            [     FILL_W-1:0] fill_r;
  logic            [   COLUMN_W-1:0] wr_column_r;
  logic            [      ROW_W-1:0] wr_row_r;
  logic            [   COLUMN_W-1:0] rd_column_r;
  logic            [      ROW_W-1:0] rd_row_r;
  logic            [   RESULT_W-1:0] results_r;
  logic                              parity_r;
  logic                              scan_r;

  // Command and data state
  logic            [   WINDOW_W-1:0] window_r;
  logic            [     TIME_W-1:0] window_start_r;
  logic            [           31:0] windows_covered_r;
  logic            [           31:0] spill_sum_r;
  table_entry_t    [       WAYS-1:0] stage_data_r;

  // Datapath
  logic                              start;
  logic                              table_live;
  logic                              last_read;
  logic                              room;
  logic                              issue;
  table_entry_t    [       WAYS-1:0] return_bucket;
  logic            [       WAYS-1:0] return_mask;
  logic            [WAY_COUNT_W-1:0] return_count;
  logic            [   COLUMN_W-1:0] stage_rank        [WAYS];
  int unsigned                       wr_column_sum;
  logic            [      ROW_W-1:0] wr_row_next;
  logic            [      ROW_W-1:0] rd_row_next;
  table_entry_t    [       WAYS-1:0] column_head;
  table_entry_t                      head_entry;
  logic                              head_valid;
  logic                              result_taken;
  logic                              drained;
  logic            [           31:0] spill_sum;
  out_record_t                       result_rec;
  out_window_end_t                   end_rec;

  // Take a command only when idle
  assign start = i_start && (state_r == ST_IDLE);

  always_comb begin
    table_live = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      table_live |= (i_live_count[b][i_parity] != '0);
    end
  end

  // Read only while the FIFO has room for everything in flight and one full bucket more. The
  // returning bucket counts as full because its count is not registered yet. A result leaving in
  // this cycle is not credited, which keeps i_rec_ready out of the read enable.
  assign room = 32'(fill_r) + 32'(stage_count_r) + WAYS * (32'(inflight_r) + 1) <= FLUSH_FIFO_DEPTH;
  assign issue = (state_r == ST_SCAN) && room;
  assign last_read = (32'(bank_r) == NUM_BANKS - 1) && sub_r && (32'(bucket_r) == BUCKETS - 1);

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      o_fl_rd_en[b] = issue && (32'(bank_r) == b);
    end
  end

  assign o_fl_clear = o_fl_rd_en;
  assign o_fl_parity = parity_r;
  assign o_fl_sub = sub_r;
  assign o_fl_init = (state_r == ST_INIT);

  always_comb begin
    o_fl_bucket = '0;
    o_fl_bucket[BUCKET_W-1:0] = bucket_r;
  end

  // Pick the returning bank and find its ways in use
  always_comb begin
    return_bucket = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_fl_rd_valid[b]) begin
        return_bucket |= i_fl_rd_data[b];
      end
    end
    return_count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      return_mask[w] = entry_in_use(return_bucket[w]);
      if (return_mask[w]) begin
        return_count += 1'b1;
      end
    end
  end

  // Stage the returned bucket ahead of compaction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_mask_r  <= '0;
      stage_count_r <= '0;
    end else begin
      stage_mask_r  <= return_mask;
      stage_count_r <= return_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      stage_data_r <= return_bucket;
    end
  end

  // Rank each staged way among the ways in use, lowest way first
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      stage_rank[w] = '0;
      for (int unsigned v = 0; v < w; v++) begin
        if (stage_mask_r[v]) begin
          stage_rank[w] += 1'b1;
        end
      end
    end
  end

  // Write into each column the staged entry whose rank lands on it
  for (genvar c = 0; c < WAYS; c++) begin : g_column
    table_entry_t                entries_r [ROWS];
    logic         [COLUMN_W-1:0] offset;
    logic         [   ROW_W-1:0] row;
    logic                        write;
    table_entry_t                column_in;

    always_comb begin
      if (32'(wr_column_r) <= c) begin
        offset = COLUMN_W'(c - 32'(wr_column_r));
        row    = wr_row_r;
      end else begin
        offset = COLUMN_W'(c + WAYS - 32'(wr_column_r));
        row    = wr_row_next;
      end
      write = (32'(offset) < 32'(stage_count_r));
      column_in = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (stage_mask_r[w] && (stage_rank[w] == offset)) begin
          column_in |= stage_data_r[w];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (write) begin
        entries_r[row] <= column_in;
      end
    end

    // Select the head row by compare, since ROWS need not be a power of two
    always_comb begin
      column_head[c] = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (32'(rd_row_r) == r) begin
          column_head[c] = entries_r[r];
        end
      end
    end
  end

  // Move the FIFO pointers and fill
  assign wr_column_sum = 32'(wr_column_r) + 32'(stage_count_r);
  assign wr_row_next   = (32'(wr_row_r) == ROWS - 1) ? '0 : wr_row_r + 1'b1;
  assign rd_row_next   = (32'(rd_row_r) == ROWS - 1) ? '0 : rd_row_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      wr_column_r <= '0;
      wr_row_r <= '0;
      rd_column_r <= '0;
      rd_row_r <= '0;
    end else begin
      fill_r <= FILL_W'(32'(fill_r) + 32'(stage_count_r) - 32'(result_taken));
      if (wr_column_sum >= WAYS) begin
        wr_column_r <= COLUMN_W'(wr_column_sum - WAYS);
        wr_row_r <= wr_row_next;
      end else begin
        wr_column_r <= COLUMN_W'(wr_column_sum);
      end
      if (result_taken) begin
        if (32'(rd_column_r) == WAYS - 1) begin
          rd_column_r <= '0;
          rd_row_r <= rd_row_next;
        end else begin
          rd_column_r <= rd_column_r + 1'b1;
        end
      end
    end
  end

  // Present the FIFO head
  always_comb begin
    head_entry = '0;
    for (int unsigned c = 0; c < WAYS; c++) begin
      if (32'(rd_column_r) == c) begin
        head_entry = column_head[c];
      end
    end
  end

  assign head_valid = (fill_r != '0);
  assign result_taken = head_valid && i_rec_ready;
  assign drained = (state_r == ST_DRAIN) && !inflight_r && (stage_count_r == '0) && !head_valid;

  // Sequence the scanner
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_INIT: begin
        if (32'(bucket_r) == BUCKETS - 1) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (start) begin
          state_nxt = (i_scan && table_live) ? ST_SCAN : ST_DRAIN;
        end
      end
      ST_SCAN: begin
        if (issue && last_read) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drained) begin
          state_nxt = ST_END;
        end
      end
      ST_END: begin
        if (i_rec_ready) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_INIT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_INIT;
      init_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if ((state_r == ST_INIT) && (state_nxt == ST_IDLE)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Walk banks fastest, then sub-tables, then buckets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
      sub_r <= 1'b0;
      bucket_r <= '0;
    end else if (state_r == ST_INIT) begin
      bucket_r <= (32'(bucket_r) == BUCKETS - 1) ? '0 : bucket_r + 1'b1;
    end else if (start) begin
      bank_r <= '0;
      sub_r <= 1'b0;
      bucket_r <= '0;
    end else if (issue) begin
      if (32'(bank_r) == NUM_BANKS - 1) begin
        bank_r <= '0;
        sub_r  <= !sub_r;
        if (sub_r) begin
          bucket_r <= (32'(bucket_r) == BUCKETS - 1) ? '0 : bucket_r + 1'b1;
        end
      end else begin
        bank_r <= bank_r + 1'b1;
      end
    end
  end

  // Mark the read whose data returns next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
    end else begin
      inflight_r <= issue;
    end
  end

  // Count accepted results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      results_r <= '0;
    end else if (start) begin
      results_r <= '0;
    end else if (result_taken) begin
      results_r <= results_r + 1'b1;
    end
  end

  // Hold the command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b0;
      scan_r   <= 1'b0;
    end else if (start) begin
      parity_r <= i_parity;
      scan_r   <= i_scan;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      window_r <= i_window;
      window_start_r <= i_window_start;
      windows_covered_r <= i_windows_covered;
    end
  end

  // Sum spill counts while draining, frozen once the window end is shown
  always_comb begin
    spill_sum = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      spill_sum += i_spill_events[b][parity_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DRAIN) begin
      spill_sum_r <= spill_sum;
    end
  end

  // Format results and the window end
  always_comb begin
    result_rec = '0;
    result_rec.kind = OUT_KIND_RESULT;
    result_rec.flags[FLAG_SAT_IMPRESSIONS] = &head_entry.impressions;
    result_rec.flags[FLAG_SAT_CLICKS] = &head_entry.clicks;
    result_rec.flags[FLAG_SAT_COST] = &head_entry.cost;
    result_rec.window = window_r;
    result_rec.key = head_entry.key;
    result_rec.impressions = head_entry.impressions;
    result_rec.clicks = head_entry.clicks;
    result_rec.cost = head_entry.cost;
    result_rec.time_ms = window_start_r;

    end_rec = '0;
    end_rec.kind = OUT_KIND_WINDOW_END;
    end_rec.flags[FLAG_SKIP] = !scan_r;
    end_rec.window = window_r;
    end_rec.result_records = results_r;
    end_rec.spilled_events = spill_sum_r;
    end_rec.windows_covered = windows_covered_r;
    end_rec.window_start = window_start_r;
  end

  assign o_rec_valid = head_valid || (state_r == ST_END);
  assign o_rec_data = (state_r == ST_END) ? OUT_W'(end_rec) : OUT_W'(result_rec);
  assign o_cnt_results = result_taken;
  assign o_done = (state_r == ST_END) && i_rec_ready;
  assign o_init_done = init_done_r;
  assign o_active = (state_r == ST_SCAN) || (state_r == ST_DRAIN) || (state_r == ST_END);

`ifndef SYNTHESIS
  logic [31:0] returned_entries;
  int unsigned wr_position;
  int unsigned rd_position;

  assign wr_position = 32'(wr_row_r) * WAYS + 32'(wr_column_r);
  assign rd_position = 32'(rd_row_r) * WAYS + 32'(rd_column_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      returned_entries <= '0;
    end else begin
      returned_entries <= returned_entries + 32'(return_count);
    end
  end

  initial begin
    if ((FLUSH_FIFO_DEPTH < WAYS) || (FLUSH_FIFO_DEPTH % WAYS != 0)) begin
      $error("flush FIFO depth must be a nonzero multiple of WAYS");
    end
  end

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= FLUSH_FIFO_DEPTH);
  a_room_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fill_r) + 32'(stage_count_r) + WAYS * 32'(inflight_r) <= FLUSH_FIFO_DEPTH);
  a_write_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(fill_r) + 32'(stage_count_r) - 32'(result_taken) <= FLUSH_FIFO_DEPTH);
  a_pointers_match_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_position + FLUSH_FIFO_DEPTH - rd_position) % FLUSH_FIFO_DEPTH
      == 32'(fill_r) % FLUSH_FIFO_DEPTH);
  // verilog_format: off
  a_stage_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(stage_count_r) == $countones(stage_mask_r));
  // verilog_format: on
  a_head_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> entry_in_use(head_entry));
  a_every_entry_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_END) |-> (results_r == returned_entries));
  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fl_rd_valid != '0) == inflight_r);
  a_return_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_fl_rd_valid));
  a_read_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fl_rd_en));
  a_no_result_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_END) |-> (!head_valid && !inflight_r && (stage_count_r == '0)));
  a_empty_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == ST_INIT) || (state_r == ST_IDLE))
      |-> (!head_valid && !inflight_r && (stage_count_r == '0)));
  a_no_read_outside_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_fl_rd_en != '0) |-> (state_r == ST_SCAN));
  // The formatter splits system calls inside properties, so it skips this one.
  // verilog_format: off
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rec_valid && !i_rec_ready) |=> o_rec_valid && $stable(o_rec_data));
  // verilog_format: on
  a_init_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);
  a_done_ends_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_active);
`endif

endmodule
