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

  // Buffer whole buckets, at most FLUSH_FIFO_DEPTH entries. A read holds its slot for three
  // cycles (issue, return, hand-off), so three slots keep one read per cycle going and more
  // would only add flops.
  localparam int unsigned SLOT_LIMIT = FLUSH_FIFO_DEPTH / WAYS;
  localparam int unsigned SLOTS = (SLOT_LIMIT < 3) ? SLOT_LIMIT : 3;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1);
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

  typedef struct packed {
    logic [KEY_W-1:0]   key;
    logic [COUNT_W-1:0] impressions;
    logic [COUNT_W-1:0] clicks;
    logic [COST_W-1:0]  cost;
  } result_t;

  // Control state
  state_e                         state_r;
  state_e                         state_nxt;
  logic                           init_done_r;
  logic            [  BANK_W-1:0] bank_r;
  logic                           sub_r;
  logic            [BUCKET_W-1:0] bucket_r;
  logic                           inflight_r;
  logic            [CREDIT_W-1:0] credits_r;
  logic            [  SLOT_W-1:0] slot_wr_r;
  logic            [  SLOT_W-1:0] slot_rd_r;
  logic            [    WAYS-1:0] slot_mask_r       [SLOTS];
  logic            [RESULT_W-1:0] results_r;
  logic                           parity_r;
  logic                           scan_r;

  // Command and data state
  logic            [WINDOW_W-1:0] window_r;
  logic            [  TIME_W-1:0] window_start_r;
  logic            [        31:0] windows_covered_r;
  logic            [        31:0] spill_sum_r;
  result_t         [    WAYS-1:0] slot_data_r       [SLOTS];

  // Datapath
  logic                           start;
  logic                           table_live;
  logic                           last_read;
  logic                           issue;
  table_entry_t    [    WAYS-1:0] return_bucket;
  logic            [    WAYS-1:0] return_mask;
  logic                           capture;
  logic                           return_empty;
  logic            [    WAYS-1:0] head_mask;
  logic            [    WAYS-1:0] head_pick;
  result_t         [    WAYS-1:0] head_slot;
  logic                           head_valid;
  logic                           head_last;
  result_t                        head_entry;
  logic                           result_taken;
  logic                           drained;
  logic            [        31:0] spill_sum;
  out_record_t                    result_rec;
  out_window_end_t                end_rec;

  // Take a command only when idle
  assign start = i_start && (state_r == ST_IDLE);

  always_comb begin
    table_live = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      table_live |= (i_live_count[b][i_parity] != '0);
    end
  end

  // Issue one bucket read per cycle while a slot is free
  assign issue = (state_r == ST_SCAN) && (credits_r != '0);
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

  // Pick the returning bank
  always_comb begin
    return_bucket = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_fl_rd_valid[b]) begin
        return_bucket |= i_fl_rd_data[b];
      end
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      return_mask[w] = entry_in_use(return_bucket[w]);
    end
  end

  // Park buckets with live entries, release the credit of empty ones at once
  assign capture = inflight_r && (return_mask != '0);
  assign return_empty = inflight_r && (return_mask == '0);

  // Serialize the oldest slot, lowest way first
  always_comb begin
    head_mask = '0;
    head_slot = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (32'(slot_rd_r) == s) begin
        head_mask |= slot_mask_r[s];
        head_slot |= slot_data_r[s];
      end
    end
    head_pick  = head_mask & (~head_mask + 1'b1);
    head_valid = (head_mask != '0);
    head_last  = ((head_mask & ~head_pick) == '0);
    head_entry = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (head_pick[w]) begin
        head_entry |= head_slot[w];
      end
    end
  end

  assign result_taken = head_valid && i_rec_ready;
  assign drained = (state_r == ST_DRAIN) && !inflight_r && !head_valid;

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

  // Track credits, one whole slot per read in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
      credits_r  <= CREDIT_W'(SLOTS);
    end else begin
      inflight_r <= issue;
      credits_r <= credits_r - CREDIT_W'(issue) + CREDIT_W'(return_empty)
          + CREDIT_W'(result_taken && head_last);
    end
  end

  // Move slot pointers and masks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_wr_r <= '0;
      slot_rd_r <= '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_mask_r[s] <= '0;
      end
    end else begin
      if (capture) begin
        slot_mask_r[slot_wr_r] <= return_mask;
        slot_wr_r <= (32'(slot_wr_r) == SLOTS - 1) ? '0 : slot_wr_r + 1'b1;
      end
      if (result_taken) begin
        slot_mask_r[slot_rd_r] <= head_mask & ~head_pick;
        if (head_last) begin
          slot_rd_r <= (32'(slot_rd_r) == SLOTS - 1) ? '0 : slot_rd_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        slot_data_r[slot_wr_r][w].key <= return_bucket[w].key;
        slot_data_r[slot_wr_r][w].impressions <= return_bucket[w].impressions;
        slot_data_r[slot_wr_r][w].clicks <= return_bucket[w].clicks;
        slot_data_r[slot_wr_r][w].cost <= return_bucket[w].cost;
      end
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
  logic [CREDIT_W+1:0] slots_used;

  always_comb begin
    slots_used = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slots_used += (CREDIT_W + 2)'(slot_mask_r[s] != '0);
    end
  end

  initial begin
    if (SLOTS == 0) begin
      $error("flush buffer must hold at least one bucket");
    end
  end

  a_credits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credits_r) <= SLOTS);
  a_credits_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits_r) + 32'(inflight_r) + 32'(slots_used) == SLOTS);
  a_issue_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (credits_r != '0));
  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fl_rd_valid != '0) == inflight_r);
  a_return_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_fl_rd_valid));
  a_read_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fl_rd_en));
  a_no_result_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_END) |-> (!head_valid && !inflight_r && (slots_used == '0)));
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
