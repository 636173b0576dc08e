// Lane bank queues

module gtw_lane_queues
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1)
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_enq_valid,
  input  logic         [BANK_BITS-1:0]            i_enq_bank,
  input  queue_entry_t                            i_enq_entry,
  output logic         [NUM_BANKS-1:0]            o_enq_ready,
  output logic         [NUM_BANKS-1:0]            o_head_valid,
  output queue_entry_t [NUM_BANKS-1:0]            o_head,
  input  logic         [NUM_BANKS-1:0]            i_pop,
  output logic         [          1:0]            o_parity_busy,
  output logic         [NUM_BANKS-1:0][OCC_W-1:0] o_occupancy
);

  localparam int unsigned PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam logic [OCC_W-1:0] OCC_FULL = OCC_W'(QUEUE_DEPTH);
  localparam logic [OCC_W-1:0] OCC_COMBINE_MIN = OCC_W'(2);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(QUEUE_DEPTH - 1);

  // Entry storage
  queue_entry_t                                  slots_r         [NUM_BANKS][QUEUE_DEPTH];
  logic         [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] used_r;

  // Queue pointers
  logic         [NUM_BANKS-1:0][      PTR_W-1:0] rd_ptr_r;
  logic         [NUM_BANKS-1:0][      PTR_W-1:0] wr_ptr_r;
  logic         [NUM_BANKS-1:0][      PTR_W-1:0] tail_ptr;
  logic         [NUM_BANKS-1:0][      OCC_W-1:0] occ_r;

  // Copy of the lane's previous enqueue
  logic                                          prev_valid_r;
  logic         [BANK_BITS-1:0]                  prev_bank_r;
  logic         [    KEY_W-1:0]                  prev_key_r;
  logic                                          prev_parity_r;
  logic                                          prev_single_r;
  lane_counts_t                                  prev_counts_r;

  // Enqueue decision
  logic                                          enq_fire;
  logic                                          enq_single;
  logic                                          combine;
  lane_counts_t                                  enq_counts;
  lane_counts_t                                  combined_counts;
  logic         [NUM_BANKS-1:0]                  push;
  logic         [NUM_BANKS-1:0]                  combine_bank;

  // Derive per-queue status
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      o_enq_ready[b] = (occ_r[b] != OCC_FULL);
      o_head_valid[b] = (occ_r[b] != '0);
      o_head[b] = slots_r[b][rd_ptr_r[b]];
      tail_ptr[b] = (wr_ptr_r[b] == '0) ? PTR_LAST : wr_ptr_r[b] - 1'b1;
    end
  end

  assign o_occupancy = occ_r;

  assign enq_counts.impressions = i_enq_entry.impressions;
  assign enq_counts.clicks = i_enq_entry.clicks;
  assign enq_counts.cost = i_enq_entry.cost;
  assign enq_single = ((3'(i_enq_entry.impressions) + 3'(i_enq_entry.clicks)) == 3'd1);

  // Decide between a new entry and a combine into the tail
  // The tail of the target queue is the lane's previous enqueue whenever that went to the same
  // queue, so the compare uses the copy in prev_* rather than a read of the tail slot.
  assign enq_fire = i_enq_valid && o_enq_ready[i_enq_bank];
  assign combine = enq_fire
      && prev_valid_r
      && (prev_bank_r == i_enq_bank)
      && (occ_r[i_enq_bank] >= OCC_COMBINE_MIN)
      && prev_single_r
      && (prev_key_r == i_enq_entry.key)
      && (prev_parity_r == i_enq_entry.parity);

  assign combined_counts.impressions = prev_counts_r.impressions + enq_counts.impressions;
  assign combined_counts.clicks = prev_counts_r.clicks + enq_counts.clicks;
  assign combined_counts.cost = prev_counts_r.cost + enq_counts.cost;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      push[b] = enq_fire && !combine && (i_enq_bank == BANK_BITS'(b));
      combine_bank[b] = combine && (i_enq_bank == BANK_BITS'(b));
    end
  end

  // Advance pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      occ_r <= '0;
      used_r <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (push[b]) begin
          wr_ptr_r[b] <= (wr_ptr_r[b] == PTR_LAST) ? '0 : wr_ptr_r[b] + 1'b1;
          used_r[b][wr_ptr_r[b]] <= 1'b1;
        end
        if (i_pop[b]) begin
          rd_ptr_r[b] <= (rd_ptr_r[b] == PTR_LAST) ? '0 : rd_ptr_r[b] + 1'b1;
          used_r[b][rd_ptr_r[b]] <= 1'b0;
        end
        occ_r[b] <= occ_r[b] + OCC_W'(push[b]) - OCC_W'(i_pop[b]);
      end
    end
  end

  // Track the previous enqueue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_bank_r <= '0;
      prev_single_r <= 1'b0;
    end else if (enq_fire) begin
      prev_valid_r <= 1'b1;
      prev_bank_r <= i_enq_bank;
      prev_single_r <= !combine && enq_single;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_fire) begin
      prev_key_r <= i_enq_entry.key;
      prev_parity_r <= i_enq_entry.parity;
      prev_counts_r <= enq_counts;
    end
  end

  // Write new entries and combined tails
  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (push[b]) begin
        slots_r[b][wr_ptr_r[b]] <= i_enq_entry;
      end
      if (combine_bank[b]) begin
        slots_r[b][tail_ptr[b]].impressions <= combined_counts.impressions;
        slots_r[b][tail_ptr[b]].clicks <= combined_counts.clicks;
        slots_r[b][tail_ptr[b]].cost <= combined_counts.cost;
      end
    end
  end

  // Report queued parities
  always_comb begin
    o_parity_busy = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
        o_parity_busy[0] |= used_r[b][s] && !slots_r[b][s].parity;
        o_parity_busy[1] |= used_r[b][s] && slots_r[b][s].parity;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0][OCC_W-1:0] used_count;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      used_count[b] = '0;
      for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
        used_count[b] += OCC_W'(used_r[b][s]);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert
    a_pop_needs_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[b] |-> o_head_valid[b]);
    a_push_not_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[b] |-> (occ_r[b] != OCC_FULL));
    a_occupancy_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r[b] <= OCC_FULL);
    a_used_matches_occupancy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r[b] == used_count[b]);
    a_combine_one_record_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) combine_bank[b] |->
        (occ_r[b] >= OCC_COMBINE_MIN)
        && ((3'(slots_r[b][tail_ptr[b]].impressions) + 3'(slots_r[b][tail_ptr[b]].clicks)) == 3'd1)
        && (slots_r[b][tail_ptr[b]].key == i_enq_entry.key)
        && (slots_r[b][tail_ptr[b]].parity == i_enq_entry.parity));
  end

  a_enq_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> enq_single);
  a_enq_bank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid |-> (32'(i_enq_bank) < NUM_BANKS));
`endif

endmodule
