// Counter bank against an abstract map

module gtw_counter_bank_fv
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2,
  parameter int unsigned BUCKETS = 2,
  parameter int unsigned WAYS = 2,
  parameter int unsigned KEYS = 5,
  parameter int unsigned MAX_COST = 3
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic                                i_upd_valid,
  input update_tag_t                         i_upd_tag,
  input logic         [     NUM_LANES-1:0]   i_upd_mask,
  input lane_counts_t [     NUM_LANES-1:0]   i_upd_counts,
  input logic         [               1:0]   i_take,
  input logic         [               1:0]   i_give,
  input logic                                i_fl_rd_en,
  input logic                                i_fl_clear,
  input logic                                i_fl_parity,
  input logic                                i_fl_sub,
  input logic         [BUCKET_FIELD_W-1:0]   i_fl_bucket,
  input logic                                i_fl_init
);

  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned LOAD_W = $clog2(WAYS + 1);
  localparam int unsigned LIVE_W = $clog2(2 * BUCKETS * WAYS + 1);
  localparam int unsigned KEY_INDEX_W = (KEYS > 1) ? $clog2(KEYS) : 1;
  localparam int unsigned STAGES = 4;
  localparam int unsigned BALANCE_W = 8;
  localparam int unsigned SPILL_CNT_W = 32;
  localparam int unsigned LOCATIONS = 2 * WAYS * BUCKETS;

  typedef struct packed {
    logic [KEY_W-1:0]         key;
    logic                     parity;
    logic [1:0][BUCKET_W-1:0] bucket;
    logic [UPD_EVENTS_W-1:0]  impressions;
    logic [UPD_EVENTS_W-1:0]  clicks;
    logic [UPD_COST_W-1:0]    cost;
    logic [UPD_EVENTS_W-1:0]  events;
  } request_t;

  typedef struct packed {
    logic [COUNT_W-1:0] impressions;
    logic [COUNT_W-1:0] clicks;
    logic [COST_W-1:0]  cost;
  } counts_t;

  // Place of one key of one parity in the abstract map
  typedef struct packed {
    logic             present;
    logic             spilled;
    logic             sub;
    logic [WAY_W-1:0] way;
  } ghost_t;

  typedef ghost_t [1:0][KEYS-1:0] ghost_map_t;

  // What the map expects at one table location
  typedef struct packed {
    logic         present;
    table_entry_t entry;
  } placed_t;
  typedef logic [KEYS-1:0][1:0][BUCKET_W-1:0] bucket_map_t;

  // What the map does with one update
  typedef struct packed {
    logic                 hit;
    logic                 spill;
    logic                 insert;
    logic [1:0][WAYS-1:0] used;
    ghost_t               entry;
  } outcome_t;

  logic                                   first_r = 1'b1;

  // Bucket pairs, and the one key whose counts are followed, free at the start and then held.
  // Counts are compared for that key only. It is chosen freely, so the proof covers every key,
  // while the solver follows one sum instead of one per key.
  bucket_map_t                            bucket_map;
  logic         [       KEY_INDEX_W-1:0] tracked_key;
  logic                                   tracked_parity;

  // Ownership handed between the update path and the flush
  logic         [                  1:0] own_r;
  logic         [                  1:0] own_nxt;
  logic         [                  1:0] release_r;
  logic         [                  1:0] can_take;
  logic         [                  1:0] can_give;
  logic         [           BUCKETS-1:0] init_seen_r;
  logic                                   ready;

  // Shadow of the bank pipeline, stage 0 being the bank's stage 1
  request_t                               request;
  logic         [           STAGES-1:0] stage_valid_r;
  request_t     [           STAGES-1:0] stage_req_r;
  logic         [           STAGES-1:0] stage_tracked;
  logic         [                  1:0] shadow_busy;

  // Abstract map and the outcome of the updates in the last two stages
  ghost_map_t                             ghost_r;
  ghost_map_t                             ghost_nxt;
  ghost_map_t                             ghost_after_last;
  counts_t                                tracked_r;
  counts_t                                tracked_after_last;
  logic         [                  1:0][LIVE_W-1:0] inserts_r;
  logic         [                  1:0][SPILL_CNT_W-1:0] spill_events_r;
  logic         [                  1:0] table_empty;
  request_t                               last;
  request_t                               penultimate;
  outcome_t                               last_outcome;
  outcome_t                               penultimate_outcome;
  logic         [                  1:0][LOAD_W-1:0] last_load;
  counts_t                                penultimate_counts;
  logic                                   chained_expected;
  counts_t                                last_counts_r;

  // Flush read expectation
  logic                                   read_pending_r;
  logic                                   read_check_r;
  logic                                   read_parity_r;
  placed_t      [              WAYS-1:0] read_expect_r;
  placed_t      [              WAYS-1:0] read_expect;

  // Event balance
  logic         [         BALANCE_W-1:0] events_in_r;
  logic         [         BALANCE_W-1:0] events_out_r;
  logic         [         BALANCE_W-1:0] events_in_flight;

  // Bank outputs
  logic                                   fl_rd_valid;
  table_entry_t [              WAYS-1:0] fl_rd_data;
  logic                                   spill_valid;
  spill_t                                 spill;
  logic         [                  1:0][LIVE_W-1:0] live_count;
  logic         [                  1:0][      31:0] spill_events;
  logic         [                  1:0] parity_busy;
  logic         [      UPD_EVENTS_W-1:0] cnt_counted;
  logic         [      UPD_EVENTS_W-1:0] cnt_spilled;

  // Table contents and RAM read registers, seen through the hierarchy
  table_entry_t [1:0][1:0][WAYS-1:0][BUCKETS-1:0] ram_word;
  table_entry_t [1:0][1:0][WAYS-1:0]              ram_read;

  function automatic logic [KEY_INDEX_W-1:0] key_index(input logic [KEY_W-1:0] key);
    return key[KEY_INDEX_W-1:0];
  endfunction

  function automatic logic [COUNT_W-1:0] add_count(input logic [COUNT_W-1:0] base,
                                                   input logic [UPD_EVENTS_W-1:0] delta);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + (COUNT_W + 1)'(delta);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  function automatic logic [COST_W-1:0] add_cost(input logic [COST_W-1:0] base,
                                                 input logic [UPD_COST_W-1:0] delta);
    logic [COST_W:0] sum;
    sum = {1'b0, base} + (COST_W + 1)'(delta);
    return sum[COST_W] ? '1 : sum[COST_W-1:0];
  endfunction

  function automatic logic [SPILL_CNT_W-1:0] add_spill(input logic [SPILL_CNT_W-1:0] base,
                                                       input logic [UPD_EVENTS_W-1:0] delta);
    logic [SPILL_CNT_W:0] sum;
    sum = {1'b0, base} + (SPILL_CNT_W + 1)'(delta);
    return sum[SPILL_CNT_W] ? '1 : sum[SPILL_CNT_W-1:0];
  endfunction

  function automatic counts_t add_counts(input counts_t base,
                                         input logic [UPD_EVENTS_W-1:0] impressions,
                                         input logic [UPD_EVENTS_W-1:0] clicks,
                                         input logic [UPD_COST_W-1:0] cost);
    counts_t counts;
    counts.impressions = add_count(base.impressions, impressions);
    counts.clicks = add_count(base.clicks, clicks);
    counts.cost = add_cost(base.cost, cost);
    return counts;
  endfunction

  function automatic logic counts_in_use(input counts_t counts);
    return (counts.impressions != '0) || (counts.clicks != '0);
  endfunction

  function automatic counts_t entry_counts(input table_entry_t entry);
    counts_t counts;
    counts.impressions = entry.impressions;
    counts.clicks = entry.clicks;
    counts.cost = entry.cost;
    return counts;
  endfunction

  // Entry that the map places at one table location, with the followed counts
  function automatic placed_t map_entry(input ghost_map_t map, input bucket_map_t buckets,
                                        input counts_t counts, input logic parity,
                                        input logic sub, input logic [WAY_W-1:0] way,
                                        input logic [BUCKET_W-1:0] bucket);
    placed_t placed;
    placed = '0;
    for (int unsigned k = 0; k < KEYS; k++) begin
      if (map[parity][k].present && (map[parity][k].sub == sub) && (map[parity][k].way == way) &&
          (buckets[k][sub] == bucket)) begin
        placed.present = 1'b1;
        placed.entry.key = KEY_W'(k);
      end
    end
    placed.entry.impressions = counts.impressions;
    placed.entry.clicks = counts.clicks;
    placed.entry.cost = counts.cost;
    return placed;
  endfunction

  // A way is in use exactly where the map has a key. Compare keys everywhere and counts where
  // the followed key sits.
  function automatic logic same_entry(input table_entry_t seen, input placed_t expected,
                                      input logic followed);
    return (entry_in_use(seen) == expected.present) &&
        (!expected.present ||
         ((seen.key == expected.entry.key) &&
          (!followed || (entry_counts(seen) == entry_counts(expected.entry)))));
  endfunction

  // Hit the key, else insert into the less loaded bucket, else spill
  function automatic outcome_t decide(input ghost_map_t map, input bucket_map_t buckets,
                                      input request_t req);
    outcome_t               outcome;
    logic [1:0][LOAD_W-1:0] load;
    ghost_t                 old;
    old = map[req.parity][key_index(req.key)];
    outcome = '0;
    outcome.hit = old.present;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned k = 0; k < KEYS; k++) begin
        if (map[req.parity][k].present && (map[req.parity][k].sub == 1'(s)) &&
            (buckets[k][s] == req.bucket[s])) begin
          outcome.used[s][map[req.parity][k].way] = 1'b1;
        end
      end
      load[s] = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        load[s] += LOAD_W'(outcome.used[s][w]);
      end
    end

    outcome.entry = old;
    if (!old.present) begin
      outcome.entry = '0;
      if ((load[0] == LOAD_W'(WAYS)) && (load[1] == LOAD_W'(WAYS))) begin
        outcome.spill = 1'b1;
      end else begin
        outcome.insert = 1'b1;
        outcome.entry.sub = (load[1] < load[0]);
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (!outcome.used[outcome.entry.sub][w]) begin
            outcome.entry.way = WAY_W'(w);
          end
        end
      end
    end
    outcome.entry.present = 1'b1;
    outcome.entry.spilled = 1'b0;
    return outcome;
  endfunction

  function automatic ghost_map_t apply(input ghost_map_t map, input request_t req,
                                       input outcome_t outcome);
    ghost_map_t next;
    next = map;
    if (outcome.spill) begin
      next[req.parity][key_index(req.key)].spilled = 1'b1;
    end else begin
      next[req.parity][key_index(req.key)] = outcome.entry;
    end
    return next;
  endfunction

  gtw_counter_bank #(
    .NUM_LANES(NUM_LANES),
    .BUCKETS  (BUCKETS),
    .WAYS     (WAYS)
  ) u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_upd_valid   (i_upd_valid),
    .i_upd_tag     (i_upd_tag),
    .i_upd_mask    (i_upd_mask),
    .i_upd_counts  (i_upd_counts),
    .i_flush_owns  (own_r),
    .i_release     (release_r),
    .i_fl_rd_en    (i_fl_rd_en),
    .i_fl_clear    (i_fl_clear),
    .i_fl_parity   (i_fl_parity),
    .i_fl_sub      (i_fl_sub),
    .i_fl_bucket   (i_fl_bucket),
    .i_fl_init     (i_fl_init),
    .o_fl_rd_valid (fl_rd_valid),
    .o_fl_rd_data  (fl_rd_data),
    .o_spill_valid (spill_valid),
    .o_spill       (spill),
    .o_live_count  (live_count),
    .o_spill_events(spill_events),
    .o_parity_busy (parity_busy),
    .o_cnt_counted (cnt_counted),
    .o_cnt_spilled (cnt_spilled)
  );

  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar s = 0; s < 2; s++) begin : g_sub
      for (genvar w = 0; w < WAYS; w++) begin : g_way
        assign ram_read[p][s][w] =
            u_dut.g_parity[p].g_sub[s].u_ram.rd_data_r[w*TABLE_ENTRY_W+:TABLE_ENTRY_W];
        for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket
          assign ram_word[p][s][w][b] =
              u_dut.g_parity[p].g_sub[s].u_ram.mem[b][w*TABLE_ENTRY_W+:TABLE_ENTRY_W];
        end
      end
    end
  end

  // Start in reset and hold the free choices
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    bucket_map <= bucket_map;
    tracked_key <= tracked_key;
    tracked_parity <= tracked_parity;
  end

  // Sum the served lanes
  always_comb begin
    request = '0;
    request.key = i_upd_tag.key;
    request.parity = i_upd_tag.parity;
    request.bucket[0] = i_upd_tag.bucket0[BUCKET_W-1:0];
    request.bucket[1] = i_upd_tag.bucket1[BUCKET_W-1:0];
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_upd_mask[l]) begin
        request.impressions += UPD_EVENTS_W'(i_upd_counts[l].impressions);
        request.clicks += UPD_EVENTS_W'(i_upd_counts[l].clicks);
        request.cost += UPD_COST_W'(i_upd_counts[l].cost);
      end
    end
    request.events = request.impressions + request.clicks;
  end

  // Restrict the inputs to what the crossbar and window control produce
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume (32'(tracked_key) < KEYS);
    if (i_upd_valid) begin
      assume (i_upd_tag.key < KEY_W'(KEYS));
      assume (request.bucket == bucket_map[key_index(i_upd_tag.key)]);
      assume (i_upd_mask != '0);
      assume (!own_r[i_upd_tag.parity]);
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_upd_mask[l]) begin
          assume ((3'(i_upd_counts[l].impressions) + 3'(i_upd_counts[l].clicks)) inside {3'd1, 3'd2});
          assume (i_upd_counts[l].cost <= (COST_IN_W + 1)'(MAX_COST));
        end
      end
    end
    if (i_fl_rd_en || i_fl_clear) begin
      assume (own_r[i_fl_parity]);
    end
    if (i_fl_init) begin
      assume (own_r == 2'b11);
    end
  end

  // Track the pipeline one stage per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], i_upd_valid};
    end
    stage_req_r <= {stage_req_r[STAGES-2:0], request};
  end

  always_comb begin
    shadow_busy = '0;
    events_in_flight = '0;
    for (int unsigned i = 0; i < STAGES; i++) begin
      stage_tracked[i] = (stage_req_r[i].parity == tracked_parity) &&
          (stage_req_r[i].key == KEY_W'(tracked_key));
      if (stage_valid_r[i]) begin
        shadow_busy[stage_req_r[i].parity] = 1'b1;
        events_in_flight += BALANCE_W'(stage_req_r[i].events);
      end
    end
  end

  // Hand a parity to the flush only when none of its updates is in flight. Give it back only
  // once every entry has been cleared, with a release in the next cycle as window control does.
  always_comb begin
    ready = &init_seen_r;
    for (int unsigned p = 0; p < 2; p++) begin
      table_empty[p] = 1'b1;
      for (int unsigned k = 0; k < KEYS; k++) begin
        table_empty[p] &= !ghost_r[p][k].present;
      end
      can_take[p] = !shadow_busy[p] && !(i_upd_valid && (i_upd_tag.parity == 1'(p)));
      can_give[p] = ready && table_empty[p];
      own_nxt[p] = own_r[p] ? !(i_give[p] && can_give[p]) : (i_take[p] && can_take[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= 2'b11;
      release_r <= '0;
      init_seen_r <= '0;
    end else begin
      own_r <= own_nxt;
      release_r <= own_r & ~own_nxt;
      if (i_fl_init) begin
        init_seen_r[i_fl_bucket[BUCKET_W-1:0]] <= 1'b1;
      end
    end
  end

  // Decide the updates in the last two stages as the map would, in order, and add the counts
  // of the followed key one update at a time. The bank adds two increments at once behind an
  // update of the same key, so the proof also shows that this equals two saturating adds.

  always_comb begin
    last = stage_req_r[STAGES-1];
    penultimate = stage_req_r[STAGES-2];
    last_outcome = decide(ghost_r, bucket_map, last);
    ghost_after_last = stage_valid_r[STAGES-1] ? apply(ghost_r, last, last_outcome) : ghost_r;
    tracked_after_last = tracked_r;
    if (stage_valid_r[STAGES-1] && stage_tracked[STAGES-1] && !last_outcome.spill) begin
      tracked_after_last = last_counts_r;
    end
    penultimate_outcome = decide(ghost_after_last, bucket_map, penultimate);
    penultimate_counts = add_counts(penultimate_outcome.hit ? tracked_after_last : '0,
                                    penultimate.impressions, penultimate.clicks, penultimate.cost);
    chained_expected = stage_valid_r[STAGES-2] && stage_valid_r[STAGES-1] && !last_outcome.spill &&
        (last.key == penultimate.key) && (last.parity == penultimate.parity);
    for (int unsigned s = 0; s < 2; s++) begin
      last_load[s] = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        last_load[s] += LOAD_W'(last_outcome.used[s][w]);
      end
    end
  end

  // Apply updates, clears and releases to the map
  always_comb begin
    ghost_nxt = ghost_after_last;
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned k = 0; k < KEYS; k++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          if ((i_fl_init || (i_fl_clear && (i_fl_parity == 1'(p)) && (i_fl_sub == 1'(s)))) &&
              (bucket_map[k][s] == i_fl_bucket[BUCKET_W-1:0])) begin
            ghost_nxt[p][k].spilled = 1'b0;
            if (ghost_r[p][k].sub == 1'(s)) begin
              ghost_nxt[p][k] = '0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ghost_r <= '0;
      inserts_r <= '0;
      spill_events_r <= '0;
    end else begin
      ghost_r <= ghost_nxt;
      if (stage_valid_r[STAGES-1] && last_outcome.insert) begin
        inserts_r[last.parity] <= inserts_r[last.parity] + 1'b1;
      end
      if (stage_valid_r[STAGES-1] && last_outcome.spill) begin
        spill_events_r[last.parity] <= add_spill(spill_events_r[last.parity], last.events);
      end
      for (int unsigned p = 0; p < 2; p++) begin
        if (release_r[p]) begin
          inserts_r[p] <= '0;
          spill_events_r[p] <= '0;
        end
      end
    end
    tracked_r <= tracked_after_last;
    last_counts_r <= penultimate_counts;
  end

  // Capture the expected bucket of a flush read
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      read_expect[w] = map_entry(ghost_r, bucket_map, tracked_r, i_fl_parity, i_fl_sub,
                                 WAY_W'(w), i_fl_bucket[BUCKET_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_check_r <= 1'b0;
    end else begin
      read_pending_r <= i_fl_rd_en;
      read_check_r <= i_fl_rd_en && ready;
    end
    read_parity_r <= i_fl_parity;
    read_expect_r <= read_expect;
  end

  // Count events in and out of the bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_in_r <= '0;
      events_out_r <= '0;
    end else begin
      events_in_r <= events_in_r + (i_upd_valid ? BALANCE_W'(request.events) : '0);
      events_out_r <= events_out_r + BALANCE_W'(cnt_counted) + BALANCE_W'(cnt_spilled);
    end
  end

  // Check the bank against the map
  always_comb begin
    if (i_rst_n && !first_r) begin
      // Shadow, ownership and busy flags agree
      assert (parity_busy == shadow_busy);
      assert (fl_rd_valid == read_pending_r);
      assert (ready || (own_r == 2'b11));
      assert ((release_r & shadow_busy) == 2'b00);
      for (int unsigned i = 0; i < STAGES; i++) begin
        if (stage_valid_r[i]) begin
          assert (stage_req_r[i].key < KEY_W'(KEYS));
          assert (stage_req_r[i].bucket == bucket_map[key_index(stage_req_r[i].key)]);
          assert (stage_req_r[i].events == stage_req_r[i].impressions + stage_req_r[i].clicks);
          assert ((stage_req_r[i].events != '0) &&
                  (32'(stage_req_r[i].events) <= 2 * NUM_LANES));
          assert (!own_r[stage_req_r[i].parity]);
          assert (ready);
        end
      end

      // A spill only when both buckets are full and the key is absent
      assert (spill_valid == (stage_valid_r[STAGES-1] && last_outcome.spill));
      if (spill_valid) begin
        assert (!last_outcome.hit);
        assert ((last_load[0] == LOAD_W'(WAYS)) && (last_load[1] == LOAD_W'(WAYS)));
        assert (spill.key == last.key);
        assert (spill.parity == last.parity);
        assert (spill.impressions == last.impressions);
        assert (spill.clicks == last.clicks);
        assert (spill.cost == last.cost);
      end
      assert (cnt_counted ==
              ((stage_valid_r[STAGES-1] && !last_outcome.spill) ? last.events : '0));
      assert (cnt_spilled == (spill_valid ? last.events : '0));

      // Events in equal counted plus spilled plus in flight
      assert (BALANCE_W'(events_in_r - events_out_r) == events_in_flight);

      // Counters and the map itself, per parity
      for (int unsigned p = 0; p < 2; p++) begin
        logic pending_insert;
        logic pending_spill;
        pending_insert = stage_valid_r[STAGES-1] && last_outcome.insert && (last.parity == 1'(p));
        pending_spill = stage_valid_r[STAGES-1] && last_outcome.spill && (last.parity == 1'(p));
        assert (live_count[p] == inserts_r[p] + LIVE_W'(pending_insert));
        assert (spill_events[p] ==
                (pending_spill ? add_spill(spill_events_r[p], last.events) : spill_events_r[p]));
        for (int unsigned k = 0; k < KEYS; k++) begin
          assert (!(ghost_r[p][k].spilled && ghost_r[p][k].present));
          for (int unsigned j = k + 1; j < KEYS; j++) begin
            assert (!(ghost_r[p][k].present && ghost_r[p][j].present &&
                      (ghost_r[p][k].sub == ghost_r[p][j].sub) &&
                      (ghost_r[p][k].way == ghost_r[p][j].way) &&
                      (bucket_map[k][ghost_r[p][k].sub] == bucket_map[j][ghost_r[p][k].sub])));
          end
        end
      end

      // Every cleared table location holds what the map places there
      assert (ready || (table_empty == 2'b11));
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned s = 0; s < 2; s++) begin
          for (int unsigned w = 0; w < WAYS; w++) begin
            for (int unsigned b = 0; b < BUCKETS; b++) begin
              if (init_seen_r[b]) begin
                placed_t expected;
                expected = map_entry(ghost_r, bucket_map, tracked_r, 1'(p), 1'(s), WAY_W'(w),
                                     BUCKET_W'(b));
                assert (same_entry(ram_word[p][s][w][b], expected,
                                   (tracked_parity == 1'(p)) &&
                                   (expected.entry.key == KEY_W'(tracked_key))));
              end
            end
          end
        end
      end

      // No key in two ways of one parity
      if (ready) begin
        for (int unsigned p = 0; p < 2; p++) begin
          for (int unsigned x = 0; x < LOCATIONS; x++) begin
            for (int unsigned y = x + 1; y < LOCATIONS; y++) begin
              table_entry_t first_entry;
              table_entry_t second_entry;
              first_entry = ram_word[p][x/(WAYS*BUCKETS)][(x/BUCKETS)%WAYS][x%BUCKETS];
              second_entry = ram_word[p][y/(WAYS*BUCKETS)][(y/BUCKETS)%WAYS][y%BUCKETS];
              assert (!(entry_in_use(first_entry) && entry_in_use(second_entry) &&
                        (first_entry.key == second_entry.key)));
            end
          end
        end
      end

      // A flush read returns the bucket of the map
      if (read_check_r) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          assert (same_entry(fl_rd_data[w], read_expect_r[w],
                             (read_parity_r == tracked_parity) &&
                             (read_expect_r[w].entry.key == KEY_W'(tracked_key))));
        end
      end
    end
  end

  // Relate every pipeline stage to the map, so that the proof closes by induction
  always_comb begin
    if (i_rst_n && !first_r) begin
      // Requests carried by the stages
      assert (u_dut.s1_valid_r == stage_valid_r[0]);
      assert (u_dut.s2_valid_r == stage_valid_r[1]);
      assert (u_dut.s3_valid_r == stage_valid_r[2]);
      assert (u_dut.s4_valid_r == stage_valid_r[3]);
      if (stage_valid_r[0]) begin
        assert (u_dut.s1_request_r.key == stage_req_r[0].key);
        assert (u_dut.s1_request_r.parity == stage_req_r[0].parity);
        assert (u_dut.s1_request_r.bucket == stage_req_r[0].bucket);
        assert (u_dut.s1_request_r.increment.impressions == stage_req_r[0].impressions);
        assert (u_dut.s1_request_r.increment.clicks == stage_req_r[0].clicks);
        assert (u_dut.s1_request_r.increment.cost == stage_req_r[0].cost);
        assert (u_dut.s1_request_r.events == stage_req_r[0].events);
      end
      if (stage_valid_r[1]) begin
        assert (u_dut.s2_request_r.key == stage_req_r[1].key);
        assert (u_dut.s2_request_r.parity == stage_req_r[1].parity);
        assert (u_dut.s2_request_r.bucket == stage_req_r[1].bucket);
        assert (u_dut.s2_request_r.increment.impressions == stage_req_r[1].impressions);
        assert (u_dut.s2_request_r.increment.clicks == stage_req_r[1].clicks);
        assert (u_dut.s2_request_r.increment.cost == stage_req_r[1].cost);
        assert (u_dut.s2_request_r.events == stage_req_r[1].events);
      end
      if (stage_valid_r[2]) begin
        assert (u_dut.s3_key_r == penultimate.key);
        assert (u_dut.s3_increment_r.impressions == penultimate.impressions);
        assert (u_dut.s3_increment_r.clicks == penultimate.clicks);
        assert (u_dut.s3_increment_r.cost == penultimate.cost);
        assert (u_dut.s3_events_r == penultimate.events);
      end
      if (stage_valid_r[3]) begin
        assert (u_dut.s4_key_r == last.key);
        assert (u_dut.s4_increment_r.impressions == last.impressions);
        assert (u_dut.s4_increment_r.clicks == last.clicks);
        assert (u_dut.s4_increment_r.cost == last.cost);
        assert (u_dut.s4_events_r == last.events);
      end

      // Stage 4 holds the outcome of its update on the map
      assert (u_dut.s4_write_r == (stage_valid_r[3] && !last_outcome.spill));
      assert (u_dut.s4_spill_r == (stage_valid_r[3] && last_outcome.spill));
      if (stage_valid_r[3]) begin
        assert (u_dut.s4_location_r.slot.parity == last.parity);
        if (!last_outcome.spill) begin
          assert (u_dut.s4_location_r.slot.sub == last_outcome.entry.sub);
          assert (u_dut.s4_location_r.slot.bucket == last.bucket[last_outcome.entry.sub]);
          assert (u_dut.s4_location_r.way == last_outcome.entry.way);
          assert (counts_in_use(u_dut.s4_counters_r));
          if (stage_tracked[3]) begin
            assert (last_counts_r == add_counts(last_outcome.hit ? tracked_r : '0,
                                                last.impressions, last.clicks, last.cost));
            assert (u_dut.s4_counters_r == last_counts_r);
          end
        end
      end

      // Stage 3 holds the outcome of its update on the map after stage 4
      assert (u_dut.s3_write_r == (stage_valid_r[2] && !penultimate_outcome.spill));
      assert (u_dut.s3_spill_r == (stage_valid_r[2] && penultimate_outcome.spill));
      assert (u_dut.s3_insert_r == (stage_valid_r[2] && penultimate_outcome.insert));
      assert (u_dut.s3_chained_r == chained_expected);
      if (stage_valid_r[2]) begin
        assert (u_dut.s3_location_r.slot.parity == penultimate.parity);
        if (u_dut.s3_chained_r) begin
          assert (u_dut.s3_addend_r.impressions ==
                  (UPD_EVENTS_W + 1)'(last.impressions) + (UPD_EVENTS_W + 1)'(penultimate.impressions));
          assert (u_dut.s3_addend_r.clicks ==
                  (UPD_EVENTS_W + 1)'(last.clicks) + (UPD_EVENTS_W + 1)'(penultimate.clicks));
          assert (u_dut.s3_addend_r.cost ==
                  (UPD_COST_W + 1)'(last.cost) + (UPD_COST_W + 1)'(penultimate.cost));
        end else begin
          assert (u_dut.s3_addend_r.impressions == (UPD_EVENTS_W + 1)'(penultimate.impressions));
          assert (u_dut.s3_addend_r.clicks == (UPD_EVENTS_W + 1)'(penultimate.clicks));
          assert (u_dut.s3_addend_r.cost == (UPD_COST_W + 1)'(penultimate.cost));
        end
        if (!penultimate_outcome.spill) begin
          assert (u_dut.s3_location_r.slot.sub == penultimate_outcome.entry.sub);
          assert (u_dut.s3_location_r.slot.bucket ==
                  penultimate.bucket[penultimate_outcome.entry.sub]);
          assert (u_dut.s3_location_r.way == penultimate_outcome.entry.way);

          // Behind the same key the base is the one before the stage 4 update
          if (stage_tracked[2] && u_dut.s3_chained_r) begin
            assert (u_dut.s3_base_r == (last_outcome.hit ? tracked_r : '0));
          end
          if (stage_tracked[2] && !u_dut.s3_chained_r) begin
            assert (u_dut.s3_base_r == (penultimate_outcome.hit ? tracked_after_last : '0));
          end
          if (stage_tracked[2]) begin
            assert (u_dut.s4_counters_nxt == penultimate_counts);
          end
        end
      end

      // Stage 2 holds the buckets as the map has them now
      if (stage_valid_r[1]) begin
        for (int unsigned s = 0; s < 2; s++) begin
          for (int unsigned w = 0; w < WAYS; w++) begin
            placed_t expected;
            logic    match;
            expected = map_entry(ghost_r, bucket_map, tracked_r, stage_req_r[1].parity, 1'(s),
                                 WAY_W'(w), stage_req_r[1].bucket[s]);
            match = expected.present && (expected.entry.key == stage_req_r[1].key);
            assert (u_dut.s2_used_r[s][w] == expected.present);
            assert (u_dut.s2_match_r[s][w] == match);
            if (match && stage_tracked[1]) begin
              assert (u_dut.s2_hit_counters_r == entry_counts(expected.entry));
            end
          end
        end
      end

      // Stage 1 sees the RAM as the map has it, less the write in the log
      if (u_dut.log_write_r) begin
        placed_t expected;
        expected = map_entry(ghost_r, bucket_map, tracked_r, u_dut.log_location_r.slot.parity,
                             u_dut.log_location_r.slot.sub, u_dut.log_location_r.way,
                             u_dut.log_location_r.slot.bucket);
        assert (expected.present && (expected.entry.key == u_dut.log_key_r));
        assert (counts_in_use(u_dut.log_counters_r));
        if ((u_dut.log_location_r.slot.parity == tracked_parity) &&
            (u_dut.log_key_r == KEY_W'(tracked_key))) begin
          assert (u_dut.log_counters_r == entry_counts(expected.entry));
        end
      end
      if (stage_valid_r[0]) begin
        for (int unsigned s = 0; s < 2; s++) begin
          for (int unsigned w = 0; w < WAYS; w++) begin
            if (!(u_dut.log_write_r && (u_dut.log_location_r.slot.parity == stage_req_r[0].parity) &&
                  (u_dut.log_location_r.slot.sub == 1'(s)) &&
                  (u_dut.log_location_r.slot.bucket == stage_req_r[0].bucket[s]) &&
                  (u_dut.log_location_r.way == WAY_W'(w)))) begin
              placed_t expected;
              expected = map_entry(ghost_r, bucket_map, tracked_r, stage_req_r[0].parity, 1'(s),
                                   WAY_W'(w), stage_req_r[0].bucket[s]);
              assert (same_entry(ram_read[stage_req_r[0].parity][s][w], expected,
                                 (stage_req_r[0].parity == tracked_parity) &&
                                 (expected.entry.key == KEY_W'(tracked_key))));
            end
          end
        end
      end
    end
  end

  // Reach spills, flush reads and every spacing of two updates to one key
  always_comb begin
    if (i_rst_n && !first_r) begin
      cover (spill_valid);
      cover (read_check_r && entry_in_use(fl_rd_data[0]) && (fl_rd_data[0].impressions > 32'd1));
      cover (read_check_r && entry_in_use(fl_rd_data[0]) && entry_in_use(fl_rd_data[1]));
      cover (stage_valid_r[2] && u_dut.s3_chained_r && stage_tracked[2] &&
             (tracked_after_last.impressions > 32'd1));
      for (int unsigned i = 0; i < STAGES; i++) begin
        cover (i_upd_valid && stage_valid_r[i] && (stage_req_r[i].key == i_upd_tag.key) &&
               (stage_req_r[i].parity == i_upd_tag.parity));
      end
    end
  end

endmodule
