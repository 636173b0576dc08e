// Counter bank

module gtw_counter_bank
  import gtw_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
    parameter int unsigned BUCKETS = BUCKETS_DEF,
    parameter int unsigned WAYS = WAYS_DEF,
    localparam int unsigned LIVE_W = $clog2(2 * BUCKETS * WAYS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Updates from the crossbar
    input logic                         i_upd_valid,
    input update_tag_t                  i_upd_tag,
    input logic         [NUM_LANES-1:0] i_upd_mask,
    input lane_counts_t [NUM_LANES-1:0] i_upd_counts,

    // Table ownership
    input logic [1:0] i_flush_owns,
    input logic [1:0] i_release,

    // Flush port
    input  logic                              i_fl_rd_en,
    input  logic                              i_fl_clear,
    input  logic                              i_fl_parity,
    input  logic                              i_fl_sub,
    // A bank with fewer than 256 buckets uses only the low bits of the bucket.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [BUCKET_FIELD_W-1:0] i_fl_bucket,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_fl_init,
    output logic                              o_fl_rd_valid,
    output table_entry_t [          WAYS-1:0] o_fl_rd_data,

    // Spills and status
    output logic                                  o_spill_valid,
    output spill_t                                o_spill,
    output logic   [             1:0][LIVE_W-1:0] o_live_count,
    output logic   [             1:0][      31:0] o_spill_events,
    output logic   [             1:0]             o_parity_busy,
    output logic   [UPD_EVENTS_W-1:0]             o_cnt_counted,
    output logic   [UPD_EVENTS_W-1:0]             o_cnt_spilled
);

  localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1;
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned LOAD_W = $clog2(WAYS + 1);
  localparam int unsigned CAPACITY = 2 * BUCKETS * WAYS;
  localparam int unsigned SPILL_CNT_W = 32;
  localparam int unsigned MAX_LANES = 4;
  localparam int unsigned BUCKET_BITS = WAYS * TABLE_ENTRY_W;
  localparam int unsigned ADD_EVENTS_W = UPD_EVENTS_W + 1;
  localparam int unsigned ADD_COST_W = UPD_COST_W + 1;
  localparam int unsigned MAX_ADD_EVENTS = 2 * 2 * MAX_LANES;
  localparam longint unsigned MAX_ADD_COST = 64'(MAX_ADD_EVENTS) * ((64'd1 << COST_IN_W) - 1);

  typedef struct packed {
    logic [UPD_EVENTS_W-1:0] impressions;
    logic [UPD_EVENTS_W-1:0] clicks;
    logic [UPD_COST_W-1:0]   cost;
  } increment_t;

  // Increment of one update, or of two updates of one key in a row
  typedef struct packed {
    logic [ADD_EVENTS_W-1:0] impressions;
    logic [ADD_EVENTS_W-1:0] clicks;
    logic [ADD_COST_W-1:0]   cost;
  } addend_t;

  typedef struct packed {
    logic [COUNT_W-1:0] impressions;
    logic [COUNT_W-1:0] clicks;
    logic [COST_W-1:0]  cost;
  } counters_t;

  typedef struct packed {
    logic                parity;
    logic                sub;
    logic [BUCKET_W-1:0] bucket;
  } slot_t;

  typedef struct packed {
    slot_t            slot;
    logic [WAY_W-1:0] way;
  } location_t;

  typedef struct packed {
    logic [KEY_W-1:0]         key;
    logic                     parity;
    logic [1:0][BUCKET_W-1:0] bucket;
    increment_t               increment;
    logic [UPD_EVENTS_W-1:0]  events;
  } request_t;

  typedef table_entry_t [WAYS-1:0] bucket_t;

  // Parameter checks
  if ((BUCKETS < 2) || (BUCKETS > (1 << BUCKET_FIELD_W)) || ((BUCKETS & (BUCKETS - 1)) != 0)) begin : g_bad_buckets
    $error("BUCKETS must be a power of two from 2 to 256");
  end
  if ((NUM_LANES < 1) || (NUM_LANES > MAX_LANES)) begin : g_bad_lanes
    $error("NUM_LANES must be 1 to 4, so that an update carries at most 8 events");
  end

  function automatic table_entry_t make_entry(input logic [KEY_W-1:0] key,
                                              input counters_t counters);
    table_entry_t entry;
    entry.key = key;
    entry.impressions = counters.impressions;
    entry.clicks = counters.clicks;
    entry.cost = counters.cost;
    return entry;
  endfunction

  // Saturate on the carry out of the sum
  function automatic logic [COUNT_W-1:0] add_count(input logic [COUNT_W-1:0] base,
                                                   input logic [ADD_EVENTS_W-1:0] delta);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + (COUNT_W + 1)'(delta);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  function automatic logic [COST_W-1:0] add_cost(input logic [COST_W-1:0] base,
                                                 input logic [ADD_COST_W-1:0] delta);
    logic [COST_W:0] sum;
    sum = {1'b0, base} + (COST_W + 1)'(delta);
    return sum[COST_W] ? '1 : sum[COST_W-1:0];
  endfunction

  function automatic addend_t own_addend(input increment_t increment);
    addend_t addend;
    addend.impressions = ADD_EVENTS_W'(increment.impressions);
    addend.clicks = ADD_EVENTS_W'(increment.clicks);
    addend.cost = ADD_COST_W'(increment.cost);
    return addend;
  endfunction

  function automatic addend_t pair_addend(input increment_t first, input increment_t second);
    addend_t addend;
    addend.impressions = ADD_EVENTS_W'(first.impressions) + ADD_EVENTS_W'(second.impressions);
    addend.clicks = ADD_EVENTS_W'(first.clicks) + ADD_EVENTS_W'(second.clicks);
    addend.cost = ADD_COST_W'(first.cost) + ADD_COST_W'(second.cost);
    return addend;
  endfunction

  function automatic logic same_bucket(input slot_t slot, input logic parity, input logic sub,
                                       input logic [BUCKET_W-1:0] bucket);
    return (slot.parity == parity) && (slot.sub == sub) && (slot.bucket == bucket);
  endfunction

  function automatic logic [LOAD_W-1:0] count_used(input logic [WAYS-1:0] used);
    logic [LOAD_W-1:0] count;
    count = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      count += LOAD_W'(used[w]);
    end
    return count;
  endfunction

  function automatic logic [WAY_W-1:0] first_free(input logic [WAYS-1:0] used);
    logic [WAY_W-1:0] way;
    logic             found;
    way   = '0;
    found = 1'b0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (!used[w] && !found) begin
        way   = WAY_W'(w);
        found = 1'b1;
      end
    end
    return way;
  endfunction

  function automatic logic [WAY_W-1:0] encode_way(input logic [WAYS-1:0] onehot);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (onehot[w]) begin
        way |= WAY_W'(w);
      end
    end
    return way;
  endfunction

  // RAM ports, one bucket word per parity and sub-table
  bucket_t                                          ram_rd_data         [2][2];
  table_entry_t                                     update_entry;

  // Stage 1: RAM data and write log merge
  logic                                             s1_valid_r;
  request_t                                         s1_request_r;
  request_t                                         s1_request_nxt;

  // Stage 2: tag stage
  logic                                             s2_valid_r;
  request_t                                         s2_request_r;
  logic         [             1:0][       WAYS-1:0] s2_match_r;
  logic         [             1:0][       WAYS-1:0] s2_used_r;
  counters_t                                        s2_hit_counters_r;
  logic         [             1:0][       WAYS-1:0] s2_match_nxt;
  logic         [             1:0][       WAYS-1:0] s2_used_nxt;
  counters_t                                        s2_hit_counters_nxt;
  logic         [             1:0][       WAYS-1:0] s2_match_view;
  logic         [             1:0][       WAYS-1:0] s2_used_view;
  logic         [             1:0][     LOAD_W-1:0] s2_load;
  logic                                             s2_hit;
  addend_t                                          s2_own_addend;
  addend_t                                          s2_pair_addend;

  // Stage 3: count stage
  logic                                             s3_valid_r;
  logic                                             s3_write_r;
  logic                                             s3_insert_r;
  logic                                             s3_spill_r;
  logic                                             s3_chained_r;
  location_t                                        s3_location_r;
  logic         [       KEY_W-1:0]                  s3_key_r;
  increment_t                                       s3_increment_r;
  logic         [UPD_EVENTS_W-1:0]                  s3_events_r;
  counters_t                                        s3_base_r;
  addend_t                                          s3_addend_r;
  logic                                             s3_write_nxt;
  logic                                             s3_insert_nxt;
  logic                                             s3_spill_nxt;
  logic                                             s3_chained_nxt;
  location_t                                        s3_location_nxt;
  counters_t                                        s3_base_nxt;
  addend_t                                          s3_addend_nxt;

  // Stage 4: RAM write and spill
  logic                                             s4_valid_r;
  logic                                             s4_write_r;
  logic                                             s4_spill_r;
  location_t                                        s4_location_r;
  logic         [       KEY_W-1:0]                  s4_key_r;
  counters_t                                        s4_counters_r;
  increment_t                                       s4_increment_r;
  logic         [UPD_EVENTS_W-1:0]                  s4_events_r;
  counters_t                                        s4_counters_nxt;

  // Write issued one cycle before the one in stage 4
  logic                                             log_write_r;
  location_t                                        log_location_r;
  logic         [       KEY_W-1:0]                  log_key_r;
  counters_t                                        log_counters_r;

  // Per-parity status
  logic         [             1:0][     LIVE_W-1:0] live_count_r;
  logic         [             1:0][     LIVE_W-1:0] live_count_nxt;
  logic         [             1:0][SPILL_CNT_W-1:0] spill_events_r;
  logic         [             1:0][SPILL_CNT_W-1:0] spill_events_nxt;

  // Flush read return
  logic                                             fl_rd_valid_r;
  logic                                             fl_parity_r;
  logic                                             fl_sub_r;
  logic         [    BUCKET_W-1:0]                  fl_bucket;

  assign fl_bucket = i_fl_bucket[BUCKET_W-1:0];

  // Sum the served lanes
  always_comb begin
    s1_request_nxt = '0;
    s1_request_nxt.key = i_upd_tag.key;
    s1_request_nxt.parity = i_upd_tag.parity;
    s1_request_nxt.bucket[0] = i_upd_tag.bucket0[BUCKET_W-1:0];
    s1_request_nxt.bucket[1] = i_upd_tag.bucket1[BUCKET_W-1:0];
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_upd_mask[l]) begin
        s1_request_nxt.increment.impressions += UPD_EVENTS_W'(i_upd_counts[l].impressions);
        s1_request_nxt.increment.clicks += UPD_EVENTS_W'(i_upd_counts[l].clicks);
        s1_request_nxt.increment.cost += UPD_COST_W'(i_upd_counts[l].cost);
      end
    end
    s1_request_nxt.events = s1_request_nxt.increment.impressions + s1_request_nxt.increment.clicks;
  end

  // Stage 1 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_upd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_valid) begin
      s1_request_r <= s1_request_nxt;
    end
  end

  // An update U reads its buckets at the clock edge that ends its input cycle c, and the RAM
  // returns the old word for a write at that same edge. Writes issued in cycles c to c+3 are
  // therefore missing from the read data: they belong to the four updates that arrived in
  // cycles c-4 to c-1. In stage 1 (cycle c+1) the write log holds the write of cycle c and
  // stage 4 the write of cycle c+1, and both are merged here, older first.
  always_comb begin
    s2_match_nxt = '0;
    s2_used_nxt = '0;
    s2_hit_counters_nxt = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        table_entry_t view;
        view = ram_rd_data[s1_request_r.parity][s][w];
        if (log_write_r && same_bucket(
                log_location_r.slot, s1_request_r.parity, 1'(s), s1_request_r.bucket[s]
            ) && (log_location_r.way == WAY_W'(w))) begin
          view = make_entry(log_key_r, log_counters_r);
        end
        if (s4_write_r && same_bucket(
                s4_location_r.slot, s1_request_r.parity, 1'(s), s1_request_r.bucket[s]
            ) && (s4_location_r.way == WAY_W'(w))) begin
          view = update_entry;
        end
        s2_used_nxt[s][w]  = entry_in_use(view);
        s2_match_nxt[s][w] = entry_in_use(view) && (view.key == s1_request_r.key);
        if (s2_match_nxt[s][w]) begin
          s2_hit_counters_nxt.impressions |= view.impressions;
          s2_hit_counters_nxt.clicks |= view.clicks;
          s2_hit_counters_nxt.cost |= view.cost;
        end
      end
    end
  end

  // Stage 2 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_request_r <= s1_request_r;
      s2_match_r <= s2_match_nxt;
      s2_used_r <= s2_used_nxt;
      s2_hit_counters_r <= s2_hit_counters_nxt;
    end
  end

  // Form both increments ahead of the key compare, which then only selects one
  assign s2_own_addend  = own_addend(s2_request_r.increment);
  assign s2_pair_addend = pair_addend(s3_increment_r, s2_request_r.increment);

  // In stage 2 (cycle c+2) the view still lacks the writes of cycles c+2 and c+3. Stage 4
  // issues the first now and its entry is merged in full. The second belongs to the update
  // in stage 3, whose way and key are merged here and whose counts are not ready yet.
  always_comb begin
    logic [1:0] s4_same_bucket;
    logic [1:0] s3_same_bucket;
    logic       s4_key_equal;
    logic       s3_key_equal;
    logic       counts_from_s4;
    logic       counts_from_s3;

    s2_match_view  = s2_match_r;
    s2_used_view   = s2_used_r;
    s4_key_equal   = (s4_key_r == s2_request_r.key);
    s3_key_equal   = (s3_key_r == s2_request_r.key);
    counts_from_s4 = 1'b0;
    counts_from_s3 = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      s4_same_bucket[s] = s4_write_r &&
          same_bucket(s4_location_r.slot, s2_request_r.parity, 1'(s), s2_request_r.bucket[s]);
      s3_same_bucket[s] = s3_write_r &&
          same_bucket(s3_location_r.slot, s2_request_r.parity, 1'(s), s2_request_r.bucket[s]);
      counts_from_s4 |= s4_same_bucket[s] && s4_key_equal;
      counts_from_s3 |= s3_same_bucket[s] && s3_key_equal;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (s4_same_bucket[s] && (s4_location_r.way == WAY_W'(w))) begin
          s2_match_view[s][w] = s4_key_equal;
          s2_used_view[s][w]  = 1'b1;
        end
        if (s3_same_bucket[s] && (s3_location_r.way == WAY_W'(w))) begin
          s2_match_view[s][w] = s3_key_equal;
          s2_used_view[s][w]  = 1'b1;
        end
      end
    end

    // Pick the hit way, else a free way of the less loaded bucket
    s2_hit = |s2_match_view;
    s2_load[0] = count_used(s2_used_view[0]);
    s2_load[1] = count_used(s2_used_view[1]);
    s3_location_nxt.slot.parity = s2_request_r.parity;
    s3_spill_nxt = 1'b0;
    if (s2_hit) begin
      s3_location_nxt.slot.sub = |s2_match_view[1];
      s3_location_nxt.way = encode_way(s2_match_view[0] | s2_match_view[1]);
    end else if (s2_load[0] <= s2_load[1]) begin
      s3_location_nxt.slot.sub = 1'b0;
      s3_location_nxt.way = first_free(s2_used_view[0]);
      s3_spill_nxt = (s2_load[0] == LOAD_W'(WAYS));
    end else begin
      s3_location_nxt.slot.sub = 1'b1;
      s3_location_nxt.way = first_free(s2_used_view[1]);
    end
    s3_location_nxt.slot.bucket = s2_request_r.bucket[s3_location_nxt.slot.sub];
    s3_write_nxt = !s3_spill_nxt;
    s3_insert_nxt = !s2_hit && !s3_spill_nxt;
    s3_chained_nxt = counts_from_s3;

    // Choose the base and increment of the count stage, stage 3 ahead of stage 4. Behind the
    // same key in stage 3, take that update's base and add both increments. If that update
    // was itself chained, its base is one write old, so the stage 4 result is taken instead.
    if (counts_from_s3) begin
      s3_base_nxt   = s3_chained_r ? s4_counters_r : s3_base_r;
      s3_addend_nxt = s2_pair_addend;
    end else if (counts_from_s4) begin
      s3_base_nxt   = s4_counters_r;
      s3_addend_nxt = s2_own_addend;
    end else if (s2_hit) begin
      s3_base_nxt   = s2_hit_counters_r;
      s3_addend_nxt = s2_own_addend;
    end else begin
      s3_base_nxt   = '0;
      s3_addend_nxt = s2_own_addend;
    end
  end

  // Stage 3 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      s3_write_r   <= 1'b0;
      s3_insert_r  <= 1'b0;
      s3_spill_r   <= 1'b0;
      s3_chained_r <= 1'b0;
    end else begin
      s3_valid_r   <= s2_valid_r;
      s3_write_r   <= s2_valid_r && s3_write_nxt;
      s3_insert_r  <= s2_valid_r && s3_insert_nxt;
      s3_spill_r   <= s2_valid_r && s3_spill_nxt;
      s3_chained_r <= s2_valid_r && s3_chained_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_location_r <= s3_location_nxt;
      s3_key_r <= s2_request_r.key;
      s3_increment_r <= s2_request_r.increment;
      s3_events_r <= s2_request_r.events;
      s3_base_r <= s3_base_nxt;
      s3_addend_r <= s3_addend_nxt;
    end
  end

  // Add with saturation
  always_comb begin
    s4_counters_nxt.impressions = add_count(s3_base_r.impressions, s3_addend_r.impressions);
    s4_counters_nxt.clicks = add_count(s3_base_r.clicks, s3_addend_r.clicks);
    s4_counters_nxt.cost = add_cost(s3_base_r.cost, s3_addend_r.cost);
  end

  // Stage 4 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r  <= 1'b0;
      s4_write_r  <= 1'b0;
      s4_spill_r  <= 1'b0;
      log_write_r <= 1'b0;
    end else begin
      s4_valid_r  <= s3_valid_r;
      s4_write_r  <= s3_write_r;
      s4_spill_r  <= s3_spill_r;
      log_write_r <= s4_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_location_r <= s3_location_r;
      s4_key_r <= s3_key_r;
      s4_counters_r <= s4_counters_nxt;
      s4_increment_r <= s3_increment_r;
      s4_events_r <= s3_events_r;
    end
    if (s4_write_r) begin
      log_location_r <= s4_location_r;
      log_key_r <= s4_key_r;
      log_counters_r <= s4_counters_r;
    end
  end

  // Count live entries and spilled events
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      logic [SPILL_CNT_W:0] spill_sum;
      live_count_nxt[p] = live_count_r[p] +
          LIVE_W'(s3_insert_r && (s3_location_r.slot.parity == 1'(p)));
      spill_sum = {1'b0, spill_events_r[p]};
      if (s3_spill_r && (s3_location_r.slot.parity == 1'(p))) begin
        spill_sum += (SPILL_CNT_W + 1)'(s3_events_r);
      end
      spill_events_nxt[p] = spill_sum[SPILL_CNT_W] ? '1 : spill_sum[SPILL_CNT_W-1:0];
      if (i_release[p]) begin
        live_count_nxt[p]   = '0;
        spill_events_nxt[p] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_count_r   <= '0;
      spill_events_r <= '0;
    end else begin
      live_count_r   <= live_count_nxt;
      spill_events_r <= spill_events_nxt;
    end
  end

  // Return flush reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_rd_valid_r <= 1'b0;
    end else begin
      fl_rd_valid_r <= i_fl_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fl_rd_en) begin
      fl_parity_r <= i_fl_parity;
      fl_sub_r <= i_fl_sub;
    end
  end

  // Place the stage 4 entry in every way, so that the way enable alone picks its place
  assign update_entry = make_entry(s4_key_r, s4_counters_r);

  // Tables: one RAM of bucket words per parity and sub-table
  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar s = 0; s < 2; s++) begin : g_sub
      localparam logic PARITY = (p != 0);
      localparam logic SUB = (s != 0);

      logic                   rd_en;
      logic [   BUCKET_W-1:0] rd_addr;
      logic [BUCKET_BITS-1:0] rd_data;
      logic [       WAYS-1:0] wr_en;
      logic [   BUCKET_W-1:0] wr_addr;
      logic [BUCKET_BITS-1:0] wr_data;
      logic                   flush_write;
      logic                   update_write;

      // Give the ports to the flush while it owns the parity
      always_comb begin
        flush_write = i_fl_init || (i_fl_clear && (i_fl_parity == PARITY) && (i_fl_sub == SUB));
        update_write = s4_write_r && (s4_location_r.slot.parity == PARITY) &&
            (s4_location_r.slot.sub == SUB);
        if (i_flush_owns[p]) begin
          rd_en = i_fl_rd_en && (i_fl_parity == PARITY) && (i_fl_sub == SUB);
          rd_addr = fl_bucket;
          wr_en = {WAYS{flush_write}};
          wr_addr = fl_bucket;
          wr_data = '0;
        end else begin
          rd_en = i_upd_valid && (i_upd_tag.parity == PARITY);
          rd_addr = SUB ? i_upd_tag.bucket1[BUCKET_W-1:0] : i_upd_tag.bucket0[BUCKET_W-1:0];
          wr_en = '0;
          wr_en[s4_location_r.way] = update_write;
          wr_addr = s4_location_r.slot.bucket;
          wr_data = {WAYS{update_entry}};
        end
      end

      gtw_ram_1r1w #(
          .DEPTH   (BUCKETS),
          .WIDTH   (BUCKET_BITS),
          .SEGMENTS(WAYS)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (rd_en),
          .i_rd_addr(rd_addr),
          .o_rd_data(rd_data),
          .i_wr_en  (wr_en),
          .i_wr_addr(wr_addr),
          .i_wr_data(wr_data)
      );

      assign ram_rd_data[p][s] = bucket_t'(rd_data);
    end
  end

  // Drive outputs
  always_comb begin
    o_fl_rd_data = ram_rd_data[fl_parity_r][fl_sub_r];
    for (int unsigned p = 0; p < 2; p++) begin
      o_parity_busy[p] = (s1_valid_r && (s1_request_r.parity == 1'(p))) ||
          (s2_valid_r && (s2_request_r.parity == 1'(p))) ||
          (s3_valid_r && (s3_location_r.slot.parity == 1'(p))) ||
          (s4_valid_r && (s4_location_r.slot.parity == 1'(p)));
    end
  end

  assign o_fl_rd_valid = fl_rd_valid_r;
  assign o_spill_valid = s4_spill_r;
  assign o_spill.key = s4_key_r;
  assign o_spill.parity = s4_location_r.slot.parity;
  assign o_spill.impressions = s4_increment_r.impressions;
  assign o_spill.clicks = s4_increment_r.clicks;
  assign o_spill.cost = s4_increment_r.cost;
  assign o_live_count = live_count_r;
  assign o_spill_events = spill_events_r;
  assign o_cnt_counted = s4_write_r ? s4_events_r : '0;
  assign o_cnt_spilled = s4_spill_r ? s4_events_r : '0;

`ifndef SYNTHESIS
  // Ownership
  a_upd_parity_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> !i_flush_owns[i_upd_tag.parity]);
  a_stages_parity_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_parity_busy & i_flush_owns) == 2'b00);
  a_write_parity_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_write_r |-> !i_flush_owns[s4_location_r.slot.parity]);
  a_flush_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fl_rd_en || i_fl_clear) |-> i_flush_owns[i_fl_parity]);
  a_init_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fl_init |-> (i_flush_owns == 2'b11));
  a_release_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & o_parity_busy) == 2'b00);

  // Input contract
  a_upd_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> (i_upd_mask != '0));
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_records :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_upd_valid && i_upd_mask[l]) |->
        ((3'(i_upd_counts[l].impressions) + 3'(i_upd_counts[l].clicks)) inside {3'd1, 3'd2}));
  end

  // Tag and count stages
  a_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> $onehot0(s2_match_view));
  a_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_chained_r |-> (s4_write_r && (s4_location_r == s3_location_r) && (s4_key_r == s3_key_r)));
  a_forward_not_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_chained_r |-> !s3_insert_r);
  a_outcome_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> $onehot(
      {s3_write_r, s3_spill_r}
  ));
  a_spill_both_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && !s2_hit && (s2_load[0] == LOAD_W'(WAYS)) && (s2_load[1] == LOAD_W'(WAYS))) |=>
      s3_spill_r);
  a_way_keeps_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s4_write_r && log_write_r && (s4_location_r == log_location_r)) |->
      (s4_key_r == log_key_r));

  // Increment of the count stage
  a_addend_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && !s3_chained_r) |-> (s3_addend_r == own_addend(s3_increment_r)));
  a_addend_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_chained_r |-> (s3_addend_r == pair_addend(s4_increment_r, s3_increment_r)));
  a_addend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |->
      (((32'(s3_addend_r.impressions) + 32'(s3_addend_r.clicks)) inside {[1 : MAX_ADD_EVENTS]}) &&
       (64'(s3_addend_r.cost) <= MAX_ADD_COST)));
  a_write_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_write_r |-> entry_in_use(update_entry));

  // Table write enables: one way for an update, the whole word of zeros for a clear
  for (genvar p = 0; p < 2; p++) begin : g_write_check
    for (genvar s = 0; s < 2; s++) begin : g_sub_check
      a_update_one_way :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_flush_owns[p] |->
          (g_parity[p].g_sub[s].wr_en ==
           (g_parity[p].g_sub[s].update_write ? (WAYS'(1) << s4_location_r.way) : '0)));
      a_clear_whole_word :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_flush_owns[p] |->
          ((g_parity[p].g_sub[s].wr_en == '0) ||
           ((g_parity[p].g_sub[s].wr_en == '1) && (g_parity[p].g_sub[s].wr_data == '0))));
    end
  end

  // Counters
  for (genvar p = 0; p < 2; p++) begin : g_count_check
    a_live_capacity :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(live_count_r[p]) <= CAPACITY);
  end
`endif

endmodule
