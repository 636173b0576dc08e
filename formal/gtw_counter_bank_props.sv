// Counter bank map properties for simulation

module gtw_counter_bank_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 4,
  parameter int unsigned BUCKETS = 256,
  parameter int unsigned WAYS = 8,
  localparam int unsigned LIVE_W = $clog2(2 * BUCKETS * WAYS + 1),
  localparam int unsigned BUCKET_W = $clog2(BUCKETS),
  localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
  input logic                                  i_clk,
  input logic                                  i_rst_n,
  input logic                                  i_upd_valid,
  input update_tag_t                           i_upd_tag,
  input logic         [   NUM_LANES-1:0]       i_upd_mask,
  input lane_counts_t [   NUM_LANES-1:0]       i_upd_counts,
  input logic         [             1:0]       i_release,
  input logic                                  i_fl_rd_en,
  input logic                                  i_fl_clear,
  input logic                                  i_fl_parity,
  input logic                                  i_fl_sub,
  input logic         [BUCKET_FIELD_W-1:0]     i_fl_bucket,
  input logic                                  i_fl_init,
  input logic         [             1:0]       i_flush_owns,
  input logic                                  o_fl_rd_valid,
  input table_entry_t [        WAYS-1:0]       o_fl_rd_data,
  input logic                                  o_spill_valid,
  input spill_t                                o_spill,
  input logic         [             1:0][LIVE_W-1:0] o_live_count,
  input logic         [             1:0][31:0] o_spill_events,
  input logic         [             1:0]       o_parity_busy,
  input logic         [UPD_EVENTS_W-1:0]       o_cnt_counted,
  input logic         [UPD_EVENTS_W-1:0]       o_cnt_spilled,
  input logic                                  i_s4_write,
  input logic                                  i_s4_spill,
  input logic                                  i_s4_parity,
  input logic                                  i_s4_sub,
  input logic         [    BUCKET_W-1:0]       i_s4_bucket,
  input logic         [       WAY_W-1:0]       i_s4_way,
  input logic         [       KEY_W-1:0]       i_s4_key,
  input logic         [     COUNT_W-1:0]       i_s4_impressions,
  input logic         [     COUNT_W-1:0]       i_s4_clicks,
  input logic         [      COST_W-1:0]       i_s4_cost
);

  localparam int unsigned STAGES = 4;
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam longint unsigned COST_MAX = (64'd1 << COST_W) - 1;
  localparam longint unsigned SPILL_MAX = (64'd1 << 32) - 1;

  typedef table_entry_t [WAYS-1:0] bucket_t;

  typedef struct packed {
    logic [KEY_W-1:0]         key;
    logic                     parity;
    logic [1:0][BUCKET_W-1:0] bucket;
    logic [UPD_EVENTS_W-1:0]  impressions;
    logic [UPD_EVENTS_W-1:0]  clicks;
    logic [UPD_COST_W-1:0]    cost;
    logic [UPD_EVENTS_W-1:0]  events;
  } request_t;

  request_t                         request;
  logic         [    STAGES-1:0]    stage_valid_r;
  request_t     [    STAGES-1:0]    stage_req_r;
  request_t                         last;
  logic         [           1:0]    shadow_busy;
  logic         [ BUCKETS-1:0]      init_seen_r;
  logic                             ready;

  // Both buckets of the update in stage 4, read from the table
  table_entry_t [1:0][1:0][WAYS-1:0] bucket_view;
  table_entry_t [1:0][WAYS-1:0]      view;
  logic         [1:0][WAYS-1:0]      used;
  logic         [1:0][WAYS-1:0]      match;
  int unsigned                       load    [2];
  logic                              hit;
  logic                              expect_spill;
  logic                              expect_sub;
  logic         [       WAY_W-1:0]   expect_way;
  table_entry_t                      expect_old;
  logic                              duplicate;

  // Flush read expectation
  table_entry_t [1:0][1:0][WAYS-1:0] flush_view;
  table_entry_t [    WAYS-1:0]       read_expect_r;
  logic                              read_check_r;

  // Running totals
  longint unsigned                   events_in;
  longint unsigned                   events_out;
  longint unsigned                   events_in_flight;
  int unsigned                       inserts     [2];
  longint unsigned                   spilled     [2];

  // Read the table through the hierarchy. Every earlier update has been written when an update
  // reaches stage 4, so the table itself is the reference state. This also keeps the check
  // valid after a testbench preloads entries through the backdoor.
  for (genvar p = 0; p < 2; p++) begin : g_view_parity
    for (genvar s = 0; s < 2; s++) begin : g_view_sub
      assign bucket_view[p][s] = bucket_t'(g_parity[p].g_sub[s].u_ram.mem[last.bucket[s]]);
      assign flush_view[p][s] =
          bucket_t'(g_parity[p].g_sub[s].u_ram.mem[i_fl_bucket[BUCKET_W-1:0]]);
    end
  end

  function automatic logic [COUNT_W-1:0] add_count(input logic [COUNT_W-1:0] base,
                                                   input logic [UPD_EVENTS_W-1:0] delta);
    longint unsigned sum;
    sum = longint'(base) + longint'(delta);
    return (sum > COUNT_MAX) ? COUNT_W'(COUNT_MAX) : COUNT_W'(sum);
  endfunction

  function automatic logic [COST_W-1:0] add_cost(input logic [COST_W-1:0] base,
                                                 input logic [UPD_COST_W-1:0] delta);
    longint unsigned sum;
    sum = longint'(base) + longint'(delta);
    return (sum > COST_MAX) ? COST_W'(COST_MAX) : COST_W'(sum);
  endfunction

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

  // Follow the pipeline one stage per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      init_seen_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], i_upd_valid};
      if (i_fl_init) begin
        init_seen_r[i_fl_bucket[BUCKET_W-1:0]] <= 1'b1;
      end
    end
    stage_req_r <= {stage_req_r[STAGES-2:0], request};
  end

  always_comb begin
    last = stage_req_r[STAGES-1];
    ready = &init_seen_r;
    shadow_busy = '0;
    events_in_flight = 0;
    for (int unsigned i = 0; i < STAGES; i++) begin
      if (stage_valid_r[i]) begin
        shadow_busy[stage_req_r[i].parity] = 1'b1;
        events_in_flight += longint'(stage_req_r[i].events);
      end
    end
  end

  // Decide the update in stage 4 from the table as it stands
  always_comb begin
    view = bucket_view[last.parity];
    hit = 1'b0;
    expect_old = '0;
    expect_sub = 1'b0;
    expect_way = '0;
    duplicate = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      load[s] = 0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        used[s][w] = entry_in_use(view[s][w]);
        match[s][w] = entry_in_use(view[s][w]) && (view[s][w].key == last.key);
        load[s] += int'(used[s][w]);
        if (match[s][w]) begin
          duplicate |= hit;
          hit = 1'b1;
          expect_old = view[s][w];
          expect_sub = 1'(s);
          expect_way = WAY_W'(w);
        end
      end
    end
    expect_spill = !hit && (load[0] == WAYS) && (load[1] == WAYS);
    if (!hit && !expect_spill) begin
      expect_sub = (load[1] < load[0]);
      expect_way = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (!used[expect_sub][w]) begin
          expect_way = WAY_W'(w);
        end
      end
    end
  end

  // Capture the bucket that a flush read returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_check_r <= 1'b0;
    end else begin
      read_check_r <= i_fl_rd_en && ready;
    end
    read_expect_r <= flush_view[i_fl_parity][i_fl_sub];
  end

  // Keep running totals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_in <= 0;
      events_out <= 0;
      inserts <= '{0, 0};
      spilled <= '{0, 0};
    end else begin
      events_in <= events_in + (i_upd_valid ? longint'(request.events) : 0);
      events_out <= events_out + longint'(o_cnt_counted) + longint'(o_cnt_spilled);
      for (int unsigned p = 0; p < 2; p++) begin
        if (i_release[p]) begin
          inserts[p] <= 0;
          spilled[p] <= 0;
        end else if (stage_valid_r[STAGES-1] && (last.parity == 1'(p))) begin
          if (expect_spill) begin
            spilled[p] <= (spilled[p] + last.events > SPILL_MAX) ? SPILL_MAX :
                spilled[p] + last.events;
          end else if (!hit) begin
            inserts[p] <= inserts[p] + 1;
          end
        end
      end
    end
  end

  // Pipeline and ownership
  a_map_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_parity_busy == shadow_busy);
  a_map_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (shadow_busy & i_flush_owns) == 2'b00);

  // Outcome of every update against the table
  a_map_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_valid_r[STAGES-1] && ready) |->
      ((i_s4_write == !expect_spill) && (i_s4_spill == expect_spill)));
  a_map_location :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_valid_r[STAGES-1] && ready && !expect_spill) |->
      ((i_s4_parity == last.parity) && (i_s4_sub == expect_sub) &&
       (i_s4_bucket == last.bucket[expect_sub]) && (i_s4_way == expect_way) &&
       (i_s4_key == last.key)));
  a_map_counters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_valid_r[STAGES-1] && ready && !expect_spill) |->
      ((i_s4_impressions == add_count(expect_old.impressions, last.impressions)) &&
       (i_s4_clicks == add_count(expect_old.clicks, last.clicks)) &&
       (i_s4_cost == add_cost(expect_old.cost, last.cost))));
  a_map_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_valid_r[STAGES-1] && ready) |-> !duplicate);

  // Spills
  a_map_spill_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_spill_valid && ready) |-> (!hit && (load[0] == WAYS) && (load[1] == WAYS)));
  a_map_spill_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spill_valid |->
      (stage_valid_r[STAGES-1] && (o_spill.key == last.key) && (o_spill.parity == last.parity) &&
       (o_spill.impressions == last.impressions) && (o_spill.clicks == last.clicks) &&
       (o_spill.cost == last.cost)));

  // Flush reads
  a_map_flush_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_check_r |-> (o_fl_rd_valid && (o_fl_rd_data == read_expect_r)));

  // Events and counters
  a_map_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (events_in - events_out) == events_in_flight);
  a_map_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cnt_counted + o_cnt_spilled) == (stage_valid_r[STAGES-1] ? last.events : '0));
  for (genvar p = 0; p < 2; p++) begin : g_parity_check
    a_map_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ready && !(stage_valid_r[STAGES-1] && (last.parity == 1'(p)))) |->
        (32'(o_live_count[p]) == inserts[p]));
    a_map_spill_events :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (ready && !(stage_valid_r[STAGES-1] && (last.parity == 1'(p)))) |->
        (64'(o_spill_events[p]) == spilled[p]));
  end

endmodule

bind gtw_counter_bank gtw_counter_bank_props #(
  .NUM_LANES(NUM_LANES),
  .BUCKETS  (BUCKETS),
  .WAYS     (WAYS)
) u_map_props (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_upd_valid     (i_upd_valid),
  .i_upd_tag       (i_upd_tag),
  .i_upd_mask      (i_upd_mask),
  .i_upd_counts    (i_upd_counts),
  .i_release       (i_release),
  .i_fl_rd_en      (i_fl_rd_en),
  .i_fl_clear      (i_fl_clear),
  .i_fl_parity     (i_fl_parity),
  .i_fl_sub        (i_fl_sub),
  .i_fl_bucket     (i_fl_bucket),
  .i_fl_init       (i_fl_init),
  .i_flush_owns    (i_flush_owns),
  .o_fl_rd_valid   (o_fl_rd_valid),
  .o_fl_rd_data    (o_fl_rd_data),
  .o_spill_valid   (o_spill_valid),
  .o_spill         (o_spill),
  .o_live_count    (o_live_count),
  .o_spill_events  (o_spill_events),
  .o_parity_busy   (o_parity_busy),
  .o_cnt_counted   (o_cnt_counted),
  .o_cnt_spilled   (o_cnt_spilled),
  .i_s4_write      (s4_write_r),
  .i_s4_spill      (s4_spill_r),
  .i_s4_parity     (s4_location_r.slot.parity),
  .i_s4_sub        (s4_location_r.slot.sub),
  .i_s4_bucket     (s4_location_r.slot.bucket),
  .i_s4_way        (s4_location_r.way),
  .i_s4_key        (s4_key_r),
  .i_s4_impressions(s4_counters_r.impressions),
  .i_s4_clicks     (s4_counters_r.clicks),
  .i_s4_cost       (s4_counters_r.cost)
);
