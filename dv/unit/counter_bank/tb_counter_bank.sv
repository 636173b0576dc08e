// Counter bank unit test

module tb_counter_bank;

  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned ENVS = 4;

  logic                   clk;
  logic        [ENVS-1:0] done;
  int unsigned            errors [ENVS];
  int unsigned            cycles;

  // Formal size: 2 lanes, 2 buckets of 2 ways
  tb_counter_bank_env #(
      .NAME          ("formal"),
      .NUM_LANES     (2),
      .BUCKETS       (2),
      .WAYS          (2),
      .SEED          (11),
      .POOL_KEYS     (10),
      .GROUPS        (2),
      .GROUP_KEYS    (6),
      .RANDOM_UPDATES(8000),
      .FLUSH_UPDATES (600),
      .SWEEP_ROUNDS  (6),
      .COST_RUN      (0),
      .WINDOWS       (16)
  ) u_formal (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  // Collision heavy: 4 buckets of 2 ways
  tb_counter_bank_env #(
      .NAME          ("small"),
      .NUM_LANES     (4),
      .BUCKETS       (4),
      .WAYS          (2),
      .SEED          (22),
      .POOL_KEYS     (20),
      .GROUPS        (4),
      .GROUP_KEYS    (6),
      .RANDOM_UPDATES(8000),
      .FLUSH_UPDATES (600),
      .SWEEP_ROUNDS  (8),
      .COST_RUN      (8300),
      .WINDOWS       (16)
  ) u_small (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  // Collision heavy: 8 buckets of 4 ways
  tb_counter_bank_env #(
      .NAME          ("medium"),
      .NUM_LANES     (4),
      .BUCKETS       (8),
      .WAYS          (4),
      .SEED          (33),
      .POOL_KEYS     (80),
      .GROUPS        (4),
      .GROUP_KEYS    (12),
      .RANDOM_UPDATES(8000),
      .FLUSH_UPDATES (600),
      .SWEEP_ROUNDS  (8),
      .COST_RUN      (0),
      .WINDOWS       (16)
  ) u_medium (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  // Full size: 256 buckets of 8 ways
  tb_counter_bank_env #(
      .NAME          ("full"),
      .NUM_LANES     (4),
      .BUCKETS       (256),
      .WAYS          (8),
      .SEED          (44),
      .POOL_KEYS     (3000),
      .GROUPS        (8),
      .GROUP_KEYS    (20),
      .RANDOM_UPDATES(8000),
      .FLUSH_UPDATES (1500),
      .SWEEP_ROUNDS  (6),
      .COST_RUN      (8300),
      .WINDOWS       (6)
  ) u_full (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int unsigned total;
    wait (done == '1);
    total = 0;
    for (int unsigned i = 0; i < ENVS; i++) begin
      total += errors[i];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

module tb_counter_bank_env
  import gtw_pkg::*;
#(
    parameter string       NAME           = "full",
    parameter int unsigned NUM_LANES      = 4,
    parameter int unsigned BUCKETS        = 256,
    parameter int unsigned WAYS           = 8,
    parameter int unsigned SEED           = 1,
    parameter int unsigned POOL_KEYS      = 3000,
    parameter int unsigned GROUPS         = 8,
    parameter int unsigned GROUP_KEYS     = 20,
    parameter int unsigned RANDOM_UPDATES = 4000,
    parameter int unsigned FLUSH_UPDATES  = 1000,
    parameter int unsigned SWEEP_ROUNDS   = 6,
    parameter int unsigned COST_RUN       = 8300,
    parameter int unsigned WINDOWS        = 4
) (
    input  logic        i_clk,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1;
  localparam int unsigned LIVE_W = $clog2(2 * BUCKETS * WAYS + 1);
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam longint unsigned COST_MAX = (64'd1 << COST_W) - 1;
  localparam longint unsigned SPILL_EVENTS_MAX = (64'd1 << 32) - 1;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned MAX_LATENCY = 16;
  localparam int unsigned MAX_SPACING = 8;
  localparam int unsigned SWEEP_REPEATS = 6;
  localparam int unsigned RECENT_KEYS = 8;
  localparam int unsigned PRELOAD_KEYS = 4;
  localparam int unsigned PRELOAD_ROUNDS = 8;
  localparam int unsigned MAX_PRELOAD_ROUNDS = 64;
  localparam int unsigned UPDATE_WRITE_DELAY = 4;
  localparam int unsigned COST_RUN_UPDATES = 6;
  localparam int COST_NORMAL = 0;
  localparam int COST_HEAVY = 1;

  typedef enum logic [1:0] {
    OUTCOME_HIT,
    OUTCOME_INSERT,
    OUTCOME_SPILL
  } outcome_e;

  typedef struct packed {
    logic [63:0]             cycle;
    logic                    parity;
    logic [KEY_W-1:0]        key;
    outcome_e                outcome;
    logic [UPD_EVENTS_W-1:0] events;
    spill_t                  spill;
  } expect_t;

  typedef struct packed {
    logic [COUNT_W-1:0]        impressions;
    logic [COUNT_W-1:0]        clicks;
    logic [COST_W-1:0]         cost;
    logic                      sub;
    logic [BUCKET_FIELD_W-1:0] bucket;
    logic [7:0]                way;
  } ref_entry_t;

  typedef struct packed {
    logic [63:0]         cycle;
    logic                parity;
    logic                sub;
    logic [BUCKET_W-1:0] bucket;
    logic                expect_empty;
  } flush_expect_t;

  // Bank ports
  logic                                          rst_n;
  logic                                          upd_valid;
  update_tag_t                                   upd_tag;
  logic         [     NUM_LANES-1:0]             upd_mask;
  lane_counts_t [     NUM_LANES-1:0]             upd_counts;
  logic         [               1:0]             flush_owns;
  logic         [               1:0]             release_pulse;
  logic                                          fl_rd_en;
  logic                                          fl_clear;
  logic                                          fl_parity;
  logic                                          fl_sub;
  logic         [BUCKET_FIELD_W-1:0]             fl_bucket;
  logic                                          fl_init;
  logic                                          fl_rd_valid;
  table_entry_t [          WAYS-1:0]             fl_rd_data;
  logic                                          spill_valid;
  spill_t                                        spill;
  logic         [               1:0][LIVE_W-1:0] live_count;
  logic         [               1:0][      31:0] spill_events;
  logic         [               1:0]             parity_busy;
  logic         [  UPD_EVENTS_W-1:0]             cnt_counted;
  logic         [  UPD_EVENTS_W-1:0]             cnt_spilled;

  gtw_counter_bank #(
      .NUM_LANES(NUM_LANES),
      .BUCKETS  (BUCKETS),
      .WAYS     (WAYS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_upd_valid   (upd_valid),
      .i_upd_tag     (upd_tag),
      .i_upd_mask    (upd_mask),
      .i_upd_counts  (upd_counts),
      .i_flush_owns  (flush_owns),
      .i_release     (release_pulse),
      .i_fl_rd_en    (fl_rd_en),
      .i_fl_clear    (fl_clear),
      .i_fl_parity   (fl_parity),
      .i_fl_sub      (fl_sub),
      .i_fl_bucket   (fl_bucket),
      .i_fl_init     (fl_init),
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

  // Key pool and reference
  logic [KEY_W-1:0] pool[$];
  logic [KEY_W-1:0] group_pool[$];
  logic [2*BUCKET_FIELD_W-1:0] key_buckets[logic [KEY_W-1:0]];
  ref_entry_t ref_map[logic [KEY_W:0]];
  logic [KEY_W-1:0] ref_way_key[2][2][BUCKETS][WAYS];
  int unsigned ref_load[2][2][BUCKETS];
  int unsigned ref_live[2];
  longint unsigned ref_spill_events[2];
  expect_t pending[$];
  flush_expect_t flush_pending[$];
  bit flush_seen[logic [KEY_W:0]];
  logic [KEY_W:0] recent[$];

  // Observation state
  logic [63:0] cycle_count;
  bit monitor_on;
  logic [1:0] traffic_parities;
  int unsigned observed_live[2];
  longint unsigned observed_spill_events[2];
  int unsigned latency;
  int unsigned errors;
  int unsigned peak_live;
  int unsigned total_updates;
  int unsigned total_hits;
  int unsigned total_inserts;
  int unsigned total_spills;
  int unsigned flush_reads;

  // Backdoor into the table RAMs, used only to preload counters near their maximum
  event backdoor_go;
  logic backdoor_parity;
  logic backdoor_sub;
  logic [BUCKET_W-1:0] backdoor_bucket;
  int unsigned backdoor_way;
  table_entry_t backdoor_entry;

  // Cycles in which an update write and an update read meet in one bucket word
  int unsigned same_word_cycles;

  for (genvar p = 0; p < 2; p++) begin : g_backdoor_parity
    for (genvar s = 0; s < 2; s++) begin : g_backdoor_sub
      always @(backdoor_go) begin
        if ((backdoor_parity == 1'(p)) && (backdoor_sub == 1'(s))) begin
          u_dut.g_parity[p].g_sub[s].u_ram.mem[backdoor_bucket][backdoor_way*TABLE_ENTRY_W+:TABLE_ENTRY_W] =
              backdoor_entry;
        end
      end

      always @(posedge i_clk) begin
        if ((rst_n === 1'b1) && !flush_owns[p] && u_dut.g_parity[p].g_sub[s].rd_en &&
            (u_dut.g_parity[p].g_sub[s].wr_en != '0) &&
            (u_dut.g_parity[p].g_sub[s].rd_addr == u_dut.g_parity[p].g_sub[s].wr_addr)) begin
          same_word_cycles++;
        end
      end
    end
  end

  assign o_errors = errors;

  always @(posedge i_clk) begin
    cycle_count <= (rst_n === 1'b0) ? '0 : cycle_count + 1;
  end

  function automatic void fail(input string message);
    errors++;
    $error("[%s] cycle %0d: %s", NAME, cycle_count, message);
    if (errors >= MAX_ERRORS) begin
      $display("[%s] too many errors", NAME);
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic logic [BUCKET_W-1:0] bucket_of(input logic [KEY_W-1:0] key, input logic sub);
    logic [2*BUCKET_FIELD_W-1:0] fields;
    fields = key_buckets[key];
    return sub ? fields[BUCKET_FIELD_W+:BUCKET_W] : fields[0+:BUCKET_W];
  endfunction

  function automatic logic [KEY_W-1:0] new_key();
    logic [KEY_W-1:0] key;
    do begin
      key = $urandom();
    end while (key_buckets.exists(
        key
    ));
    return key;
  endfunction

  // New key on chosen buckets, with random bits above the bucket index
  function automatic logic [KEY_W-1:0] placed_key(input int unsigned bucket0,
                                                  input int unsigned bucket1);
    logic [   KEY_W-1:0] key;
    logic [BUCKET_FIELD_W-1:0] high;
    key = new_key();
    high = BUCKET_FIELD_W'($urandom()) & ~BUCKET_FIELD_W'(BUCKETS - 1);
    key_buckets[key] = {high | BUCKET_FIELD_W'(bucket1), high | BUCKET_FIELD_W'(bucket0)};
    return key;
  endfunction

  // Build random keys and groups that share a bucket
  function automatic void make_pool();
    logic [BUCKET_FIELD_W-1:0] group_bucket0;
    logic [BUCKET_FIELD_W-1:0] group_bucket1;
    logic [         KEY_W-1:0] key;
    for (int unsigned i = 0; i < POOL_KEYS; i++) begin
      key = new_key();
      key_buckets[key] = 16'($urandom());
      pool.push_back(key);
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_bucket0 = 8'($urandom());
      group_bucket1 = 8'($urandom());
      for (int unsigned k = 0; k < GROUP_KEYS; k++) begin
        key = new_key();
        // Odd groups share only bucket 0
        if (g % 2 == 1) begin
          group_bucket1 = 8'($urandom());
        end
        key_buckets[key] = {group_bucket1, group_bucket0};
        group_pool.push_back(key);
      end
    end
  endfunction

  function automatic logic [COUNT_W-1:0] add_count(input logic [COUNT_W-1:0] base,
                                                   input longint unsigned delta);
    longint unsigned sum;
    sum = longint'(base) + delta;
    return (sum > COUNT_MAX) ? COUNT_W'(COUNT_MAX) : COUNT_W'(sum);
  endfunction

  function automatic logic [COST_W-1:0] add_cost(input logic [COST_W-1:0] base,
                                                 input longint unsigned delta);
    longint unsigned sum;
    sum = longint'(base) + delta;
    return (sum > COST_MAX) ? COST_W'(COST_MAX) : COST_W'(sum);
  endfunction

  function automatic logic [COST_IN_W-1:0] record_cost(input int mode);
    int unsigned choice;
    if (mode == COST_HEAVY) begin
      return 32'hFFFF_FFFF - 32'($urandom_range(0, 1000));
    end
    choice = $urandom_range(0, 9);
    if (choice == 0) begin
      return '0;
    end else if (choice == 1) begin
      return 32'hFFFF_FFFF;
    end else if (choice == 2) begin
      return 32'($urandom());
    end
    return 32'($urandom_range(0, 100000));
  endfunction

  // Apply one update to the reference in issue order
  function automatic void reference_update(
      input logic [KEY_W-1:0] key, input logic parity, input logic [UPD_EVENTS_W-1:0] impressions,
      input logic [UPD_EVENTS_W-1:0] clicks, input logic [UPD_COST_W-1:0] cost);
    expect_t                    expected;
    ref_entry_t                 entry;
    logic        [     KEY_W:0] index;
    logic        [BUCKET_W-1:0] bucket0;
    logic        [BUCKET_W-1:0] bucket1;
    logic        [BUCKET_W-1:0] bucket;
    int unsigned                way;
    int unsigned                load0;
    int unsigned                load1;
    logic                       sub;

    index = {parity, key};
    expected.cycle = cycle_count;
    expected.parity = parity;
    expected.key = key;
    expected.events = impressions + clicks;
    expected.spill.key = key;
    expected.spill.parity = parity;
    expected.spill.impressions = impressions;
    expected.spill.clicks = clicks;
    expected.spill.cost = cost;
    total_updates++;
    if (ref_map.exists(index)) begin
      entry = ref_map[index];
      entry.impressions = add_count(entry.impressions, 64'(impressions));
      entry.clicks = add_count(entry.clicks, 64'(clicks));
      entry.cost = add_cost(entry.cost, 64'(cost));
      ref_map[index] = entry;
      expected.outcome = OUTCOME_HIT;
      total_hits++;
    end else begin
      bucket0 = bucket_of(key, 1'b0);
      bucket1 = bucket_of(key, 1'b1);
      load0   = ref_load[parity][0][bucket0];
      load1   = ref_load[parity][1][bucket1];
      if ((load0 <= load1) && (load0 == WAYS)) begin
        expected.outcome = OUTCOME_SPILL;
        ref_spill_events[parity] += 64'(expected.events);
        total_spills++;
      end else begin
        sub = (load1 < load0);
        bucket = sub ? bucket1 : bucket0;
        way = sub ? load1 : load0;
        entry.sub = sub;
        entry.bucket = BUCKET_FIELD_W'(bucket);
        entry.way = 8'(way);
        entry.impressions = add_count('0, 64'(impressions));
        entry.clicks = add_count('0, 64'(clicks));
        entry.cost = add_cost('0, 64'(cost));
        ref_map[index] = entry;
        ref_way_key[parity][sub][bucket][way] = key;
        ref_load[parity][sub][bucket]++;
        ref_live[parity]++;
        if (ref_live[parity] > peak_live) begin
          peak_live = ref_live[parity];
        end
        expected.outcome = OUTCOME_INSERT;
        total_inserts++;
      end
    end
    pending.push_back(expected);
  endfunction

  // Drive random values on the update inputs while they are not valid
  function automatic void idle_inputs();
    upd_valid = 1'b0;
    upd_tag   = update_tag_t'({$urandom(), $urandom()});
    upd_mask  = NUM_LANES'($urandom());
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      upd_counts[l] = lane_counts_t'({$urandom(), $urandom()});
    end
  endfunction

  // Issue one update for one cycle
  task automatic issue(input logic [KEY_W-1:0] key, input logic parity, input int cost_mode);
    logic        [UPD_EVENTS_W-1:0] impressions;
    logic        [UPD_EVENTS_W-1:0] clicks;
    logic        [  UPD_COST_W-1:0] cost;
    int unsigned                    records;
    logic        [             1:0] lane_impressions;
    logic        [             1:0] lane_clicks;
    logic        [     COST_IN_W:0] lane_cost;

    upd_valid = 1'b1;
    upd_tag.key = key;
    upd_tag.parity = parity;
    upd_tag.bucket0 = key_buckets[key][0+:BUCKET_FIELD_W];
    upd_tag.bucket1 = key_buckets[key][BUCKET_FIELD_W+:BUCKET_FIELD_W];
    if (cost_mode == COST_HEAVY) begin
      upd_mask = '1;
    end else begin
      do begin
        upd_mask = NUM_LANES'($urandom());
      end while (upd_mask == '0);
    end
    impressions = '0;
    clicks = '0;
    cost = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (upd_mask[l]) begin
        records = (cost_mode == COST_HEAVY) ? 2 : $urandom_range(1, 2);
        lane_impressions = '0;
        lane_clicks = '0;
        lane_cost = '0;
        for (int unsigned r = 0; r < records; r++) begin
          if ($urandom_range(0, 1) == 1) begin
            lane_impressions++;
          end else begin
            lane_clicks++;
          end
          lane_cost += (COST_IN_W + 1)'(record_cost(cost_mode));
        end
        upd_counts[l].impressions = lane_impressions;
        upd_counts[l].clicks = lane_clicks;
        upd_counts[l].cost = lane_cost;
        impressions += UPD_EVENTS_W'(lane_impressions);
        clicks += UPD_EVENTS_W'(lane_clicks);
        cost += UPD_COST_W'(lane_cost);
      end else if ($urandom_range(0, 3) == 0) begin
        // Unserved lanes must be ignored even when not zero
        upd_counts[l] = lane_counts_t'({$urandom(), $urandom()});
      end else begin
        upd_counts[l] = '0;
      end
    end
    reference_update(key, parity, impressions, clicks, cost);
    recent.push_back({parity, key});
    if (recent.size() > RECENT_KEYS) begin
      void'(recent.pop_front());
    end
    @(negedge i_clk);
    idle_inputs();
  endtask

  task automatic idle(input int unsigned cycles);
    idle_inputs();
    repeat (cycles) @(negedge i_clk);
  endtask

  function automatic logic pick_parity();
    if (traffic_parities == 2'b11) begin
      return 1'($urandom_range(0, 1));
    end
    return traffic_parities[1];
  endfunction

  function automatic bit pending_has(input logic parity);
    foreach (pending[i]) begin
      if (pending[i].parity == parity) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_quiet(input logic parity);
    int unsigned quiet;
    quiet = 0;
    while (quiet < 2) begin
      @(negedge i_clk);
      if (!parity_busy[parity] && !pending_has(parity)) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Random keys, repeats of recent keys and colliding keys at random gaps
  task automatic random_traffic(input int unsigned count);
    logic        [KEY_W-1:0] key;
    logic                    parity;
    logic        [  KEY_W:0] previous;
    int unsigned             choice;
    for (int unsigned i = 0; i < count; i++) begin
      choice = $urandom_range(0, 99);
      parity = pick_parity();
      if ((choice < 15) && (recent.size() > 0)) begin
        previous = recent[$urandom_range(0, recent.size()-1)];
        key = previous[KEY_W-1:0];
        if (traffic_parities[previous[KEY_W]]) begin
          parity = previous[KEY_W];
        end
      end else if (choice < 40) begin
        key = group_pool[$urandom_range(0, group_pool.size()-1)];
      end else begin
        key = pool[$urandom_range(0, pool.size()-1)];
      end
      issue(key, parity, COST_NORMAL);
      if ($urandom_range(0, 99) < 30) begin
        idle($urandom_range(1, MAX_SPACING));
      end
    end
  endtask

  // The same key every d cycles, with bucket mates, the other parity and idles in between
  task automatic spacing_sweep(input int unsigned rounds);
    logic        [KEY_W-1:0] key;
    logic        [KEY_W-1:0] mate;
    logic                    parity;
    int unsigned             group;
    int unsigned             choice;
    for (int unsigned spacing = 1; spacing <= MAX_SPACING; spacing++) begin
      $display("[%s] cycle %0d: spacing sweep, %0d cycles", NAME, cycle_count, spacing);
      for (int unsigned round = 0; round < rounds; round++) begin
        group = $urandom_range(0, GROUPS - 1);
        key = group_pool[group*GROUP_KEYS+$urandom_range(0, GROUP_KEYS-1)];
        parity = pick_parity();
        for (int unsigned repeat_index = 0; repeat_index < SWEEP_REPEATS; repeat_index++) begin
          issue(key, parity, COST_NORMAL);
          for (int unsigned slot = 1; slot < spacing; slot++) begin
            choice = $urandom_range(0, 9);
            if (choice < 3) begin
              idle(1);
            end else if (choice < 6) begin
              mate = group_pool[group*GROUP_KEYS+$urandom_range(0, GROUP_KEYS-1)];
              issue(mate, parity, COST_NORMAL);
            end else if ((choice < 8) && (traffic_parities == 2'b11)) begin
              issue(key, !parity, COST_NORMAL);
            end else begin
              issue(pool[$urandom_range(0, pool.size()-1)], pick_parity(), COST_NORMAL);
            end
          end
        end
      end
    end
  endtask

  // Write the counters of one live entry through the backdoor and into the reference
  task automatic preload_counts(input logic [KEY_W-1:0] key, input logic parity,
                                input logic [COUNT_W-1:0] impressions,
                                input logic [COUNT_W-1:0] clicks, input logic [COST_W-1:0] cost);
    ref_entry_t entry;
    entry = ref_map[{parity, key}];
    entry.impressions = impressions;
    entry.clicks = clicks;
    entry.cost = cost;
    ref_map[{parity, key}] = entry;
    backdoor_parity = parity;
    backdoor_sub = entry.sub;
    backdoor_bucket = BUCKET_W'(entry.bucket);
    backdoor_way = 32'(entry.way);
    backdoor_entry.key = key;
    backdoor_entry.impressions = entry.impressions;
    backdoor_entry.clicks = entry.clicks;
    backdoor_entry.cost = entry.cost;
    ->backdoor_go;
    @(negedge i_clk);
  endtask

  task automatic preload(input logic [KEY_W-1:0] key, input logic parity);
    preload_counts(key, parity, COUNT_W'(COUNT_MAX - $urandom_range(0, 6)),
                   COUNT_W'(COUNT_MAX - $urandom_range(0, 6)),
                   COST_W'(COST_MAX - $urandom_range(0, 1 << 20)));
  endtask

  // Saturate cost by traffic, and every counter from preloaded values
  task automatic saturation_test(input logic parity);
    logic        [KEY_W-1:0] key;
    logic        [KEY_W-1:0] candidates[$];
    logic        [KEY_W-1:0] chosen    [$];
    ref_entry_t              entry;
    int unsigned             rounds;
    bit                      saturated;
    candidates = {pool, group_pool};
    foreach (candidates[i]) begin
      if (ref_map.exists({parity, candidates[i]}) && (chosen.size() < PRELOAD_KEYS + 1)) begin
        chosen.push_back(candidates[i]);
      end
    end
    if (chosen.size() < PRELOAD_KEYS + 1) begin
      fail("too few live keys for the saturation test");
      return;
    end
    key = chosen.pop_front();
    if (COST_RUN > 0) begin
      $display("[%s] cycle %0d: cost saturation, %0d updates back to back", NAME, cycle_count,
               COST_RUN);
      repeat (COST_RUN) issue(key, parity, COST_HEAVY);
      if (ref_map[{parity, key}].cost != COST_W'(COST_MAX)) begin
        fail("cost run too short to saturate the reference");
      end
    end
    $display("[%s] cycle %0d: counter saturation from preloaded entries", NAME, cycle_count);
    while (pending.size() > 0) begin
      @(negedge i_clk);
    end
    idle(3);
    foreach (chosen[i]) begin
      preload(chosen[i], parity);
    end
    // Keep updating until every counter of every preloaded key has saturated
    rounds = 0;
    do begin
      saturated = 1'b1;
      foreach (chosen[i]) begin
        issue(chosen[i], parity, COST_NORMAL);
        if ($urandom_range(0, 1) == 1) begin
          idle($urandom_range(1, 3));
        end
        entry = ref_map[{parity, chosen[i]}];
        if ((entry.impressions != COUNT_W'(COUNT_MAX)) || (entry.clicks != COUNT_W'(COUNT_MAX)) ||
            (entry.cost != COST_W'(COST_MAX))) begin
          saturated = 1'b0;
        end
      end
      rounds++;
    end while ((rounds < PRELOAD_ROUNDS) || (!saturated && (rounds < MAX_PRELOAD_ROUNDS)));
    if (!saturated) begin
      fail("preloaded counters did not saturate in the reference");
    end
  endtask

  // Issue one key at the given cycles, idle in between
  task automatic issue_pattern(input logic [KEY_W-1:0] key, input logic parity,
                               input int unsigned offsets[$], input int cost_mode);
    int unsigned now;
    now = 0;
    foreach (offsets[i]) begin
      if (offsets[i] > now) begin
        idle(offsets[i] - now);
      end
      issue(key, parity, cost_mode);
      now = offsets[i] + 1;
    end
    idle(2 * UPDATE_WRITE_DELAY);
  endtask

  task automatic wait_idle();
    while (pending.size() > 0) begin
      @(negedge i_clk);
    end
    idle(3);
  endtask

  // Insert a key in the cycle in which the previous insert writes the same bucket word. The
  // RAM returns the word without that write, and the new key must still take the next way.
  // Two fillers load sub-table 1 first, so that both inserts choose sub-table 0.
  task automatic same_word_insert(input logic parity);
    logic        [KEY_W-1:0] filler_first;
    logic        [KEY_W-1:0] filler_second;
    logic        [KEY_W-1:0] first;
    logic        [KEY_W-1:0] second;
    int unsigned             bucket;
    int unsigned             filler_bucket;
    int unsigned             other_bucket;
    int unsigned             cycles_before;
    $display("[%s] cycle %0d: parity %0d, insert beside a write of the same word", NAME,
             cycle_count, parity);
    bucket = $urandom_range(0, BUCKETS - 1);
    filler_bucket = (bucket + 1) % BUCKETS;
    other_bucket = $urandom_range(0, BUCKETS - 1);
    filler_first = placed_key(filler_bucket, other_bucket);
    filler_second = placed_key(filler_bucket, other_bucket);
    first = placed_key(bucket, other_bucket);
    second = placed_key(bucket, other_bucket);
    if ((ref_load[parity][0][bucket] != 0) || (ref_load[parity][0][filler_bucket] != 0) ||
        (ref_load[parity][1][other_bucket] != 0)) begin
      fail("same-word insert needs an empty table");
    end
    issue_pattern(filler_first, parity, '{0}, COST_NORMAL);
    issue_pattern(filler_second, parity, '{0}, COST_NORMAL);
    cycles_before = same_word_cycles;
    issue(first, parity, COST_NORMAL);
    idle(UPDATE_WRITE_DELAY - 1);
    issue(second, parity, COST_NORMAL);
    idle(2 * UPDATE_WRITE_DELAY);
    if (same_word_cycles == cycles_before) begin
      fail("the second insert did not read the word in the cycle of the first write");
    end
    if ((ref_map[{parity, first}].sub != 1'b0) || (ref_map[{parity, second}].sub != 1'b0) ||
        (ref_map[{parity, second}].way != 8'd1)) begin
      fail("the reference did not place both keys in one bucket word");
    end
  endtask

  // One key at cycles 0, 1, 4 and another at 0, 1, 2, 5, first as inserts and then as hits
  task automatic merge_order(input logic parity);
    logic [KEY_W-1:0] first;
    logic [KEY_W-1:0] second;
    $display("[%s] cycle %0d: parity %0d, merge order", NAME, cycle_count, parity);
    first = placed_key($urandom_range(0, BUCKETS - 1), $urandom_range(0, BUCKETS - 1));
    second = placed_key($urandom_range(0, BUCKETS - 1), $urandom_range(0, BUCKETS - 1));
    repeat (2) begin
      issue_pattern(first, parity, '{0, 1, 4}, COST_NORMAL);
      issue_pattern(second, parity, '{0, 1, 2, 5}, COST_NORMAL);
    end
  endtask

  // Three updates in a row, so that stage 3 and stage 4 both hold the key, then one more
  // after every spacing
  task automatic spacing_both_matching(input logic parity);
    logic [KEY_W-1:0] key;
    $display("[%s] cycle %0d: parity %0d, stages 3 and 4 matching at every spacing", NAME,
             cycle_count, parity);
    key = placed_key($urandom_range(0, BUCKETS - 1), $urandom_range(0, BUCKETS - 1));
    for (int unsigned spacing = 1; spacing <= MAX_SPACING; spacing++) begin
      issue_pattern(key, parity, '{0, 1, 2, 2 + spacing}, COST_NORMAL);
    end
  endtask

  // Preload a cost that saturates on the third of six back-to-back updates of one key
  task automatic cost_saturation_run(input logic parity);
    logic        [KEY_W-1:0] key;
    longint unsigned         headroom;
    int                      saturated_at;
    $display("[%s] cycle %0d: parity %0d, cost saturation inside a run", NAME, cycle_count,
             parity);
    key = placed_key($urandom_range(0, BUCKETS - 1), $urandom_range(0, BUCKETS - 1));
    issue_pattern(key, parity, '{0}, COST_NORMAL);
    wait_idle();
    headroom = 64'(5 * NUM_LANES) << COST_IN_W;
    preload_counts(key, parity, COUNT_W'(COUNT_MAX - 3 * NUM_LANES),
                   COUNT_W'(COUNT_MAX - 3 * NUM_LANES), COST_W'(COST_MAX - headroom));
    saturated_at = -1;
    for (int unsigned i = 0; i < COST_RUN_UPDATES; i++) begin
      issue(key, parity, COST_HEAVY);
      if ((saturated_at < 0) && (ref_map[{parity, key}].cost == COST_W'(COST_MAX))) begin
        saturated_at = i;
      end
    end
    idle(2 * UPDATE_WRITE_DELAY);
    if ((saturated_at < 1) || (saturated_at > COST_RUN_UPDATES - 2)) begin
      fail($sformatf("cost saturated at update %0d of the run, not inside it", saturated_at));
    end
  endtask

  // Directed cases on an empty table, each parity checked by a flush, then a clear of each
  // parity beside updates of the other
  task automatic directed_cases();
    for (int unsigned p = 0; p < 2; p++) begin
      same_word_insert(1'(p));
      flush_parity(1'(p));
      merge_order(1'(p));
      spacing_both_matching(1'(p));
      cost_saturation_run(1'(p));
      flush_parity(1'(p));
    end
    $display("[%s] cycle %0d: clears beside updates of the other parity", NAME, cycle_count);
    random_traffic(RANDOM_UPDATES / 8);
    flush_parity(1'b0, 1'b1);
    flush_parity(1'b1, 1'b1);
  endtask

  // Read every bucket of a parity through the flush port. Beside a clear, the other parity
  // takes an update in every cycle, read at the cleared index in sub-table 0 and written at
  // the cleared index in sub-table 1.
  task automatic flush_pass(input logic parity, input logic clear, input logic expect_empty,
                            input bit beside = 1'b0);
    flush_expect_t               expected;
    logic          [   KEY_W-1:0] beside_keys[BUCKETS];
    int unsigned                 target;
    if (beside) begin
      for (int unsigned b = 0; b < BUCKETS; b++) begin
        beside_keys[b] = placed_key(b, b);
      end
    end
    flush_seen.delete();
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned b = 0; b < BUCKETS; b++) begin
        fl_rd_en = 1'b1;
        fl_clear = clear;
        fl_parity = parity;
        fl_sub = 1'(s);
        fl_bucket = BUCKET_FIELD_W'(b) | (BUCKET_FIELD_W'($urandom()) & ~BUCKET_FIELD_W'(BUCKETS - 1));
        expected.cycle = cycle_count;
        expected.parity = parity;
        expected.sub = 1'(s);
        expected.bucket = BUCKET_W'(b);
        expected.expect_empty = expect_empty;
        flush_pending.push_back(expected);
        if (beside) begin
          target = (s == 0) ? b : ((b + UPDATE_WRITE_DELAY) % BUCKETS);
          issue(beside_keys[target], !parity, COST_NORMAL);
        end else begin
          @(negedge i_clk);
        end
        fl_rd_en = 1'b0;
        fl_clear = 1'b0;
        fl_parity = 1'($urandom());
        fl_sub = 1'($urandom());
        if (!beside && ($urandom_range(0, 7) == 0)) begin
          repeat ($urandom_range(1, 3)) @(negedge i_clk);
        end
      end
    end
    while (flush_pending.size() > 0) begin
      @(negedge i_clk);
    end
    if (!expect_empty && (flush_seen.num() != ref_live[parity])) begin
      fail($sformatf(
           "flush of parity %0d found %0d keys, reference holds %0d",
           parity,
           flush_seen.num(),
           ref_live[parity]
           ));
    end
  endtask

  function automatic void release_reference(input logic parity);
    logic [KEY_W:0] index;
    logic [KEY_W:0] doomed[$];
    if (ref_map.first(index) != 0) begin
      do begin
        if (index[KEY_W] == parity) begin
          doomed.push_back(index);
        end
      end while (ref_map.next(
          index
      ) != 0);
    end
    foreach (doomed[i]) begin
      ref_map.delete(doomed[i]);
    end
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned b = 0; b < BUCKETS; b++) begin
        ref_load[parity][s][b] = 0;
      end
    end
    ref_live[parity] = 0;
    ref_spill_events[parity] = 0;
    observed_live[parity] = 0;
    observed_spill_events[parity] = 0;
  endfunction

  // Hand a parity to the flush, check and clear it, and release it
  task automatic flush_parity(input logic parity, input bit beside = 1'b0);
    longint unsigned spilled;
    wait_quiet(parity);
    $display("[%s] cycle %0d: flush of parity %0d, %0d live keys", NAME, cycle_count, parity,
             ref_live[parity]);
    flush_owns[parity] = 1'b1;
    if (32'(live_count[parity]) != ref_live[parity]) begin
      fail($sformatf(
           "live count of parity %0d is %0d, expected %0d",
           parity,
           live_count[parity],
           ref_live[parity]
           ));
    end
    spilled = (ref_spill_events[parity] > SPILL_EVENTS_MAX) ? SPILL_EVENTS_MAX :
        ref_spill_events[parity];
    if (64'(spill_events[parity]) != spilled) begin
      fail($sformatf(
           "spill events of parity %0d are %0d, expected %0d", parity, spill_events[parity], spilled
           ));
    end
    flush_pass(parity, 1'b0, 1'b0);
    flush_pass(parity, 1'b1, 1'b0, beside);
    flush_pass(parity, 1'b0, 1'b1);
    release_pulse[parity] = 1'b1;
    @(negedge i_clk);
    release_pulse[parity] = 1'b0;
    flush_owns[parity] = 1'b0;
    release_reference(parity);
    if ((live_count[parity] != '0) || (spill_events[parity] != '0)) begin
      fail($sformatf("parity %0d counts not cleared by the release", parity));
    end
  endtask

  // Check returns, busy flags and counters every cycle
  task automatic check_cycle();
    expect_t                   expected;
    flush_expect_t             flush_expected;
    table_entry_t              want;
    ref_entry_t                entry;
    logic          [KEY_W-1:0] key;
    bit                        busy_expected;
    int unsigned               age;

    for (int unsigned p = 0; p < 2; p++) begin
      busy_expected = 1'b0;
      foreach (pending[i]) begin
        if ((pending[i].parity == 1'(p)) && (pending[i].cycle < cycle_count)) begin
          busy_expected = 1'b1;
        end
      end
      if (parity_busy[p] != busy_expected) begin
        fail($sformatf("parity %0d busy is %0b, expected %0b", p, parity_busy[p], busy_expected));
      end
    end

    if ((cnt_counted != '0) || (cnt_spilled != '0) || spill_valid) begin
      if ((pending.size() == 0) || (pending[0].cycle >= cycle_count)) begin
        fail("outcome without a pending update");
      end else begin
        expected = pending.pop_front();
        age = 32'(cycle_count - expected.cycle);
        if (latency == 0) begin
          latency = age;
        end else if (age != latency) begin
          fail($sformatf("outcome after %0d cycles, earlier ones after %0d", age, latency));
        end
        if (expected.outcome == OUTCOME_SPILL) begin
          if (!spill_valid || (spill != expected.spill) || (cnt_spilled != expected.events) ||
              (cnt_counted != '0)) begin
            fail($sformatf(
                 "spill of key %h parity %0d: valid %0b spill %h spilled %0d counted %0d, expected %h %0d",
                 expected.key,
                 expected.parity,
                 spill_valid,
                 spill,
                 cnt_spilled,
                 cnt_counted,
                 expected.spill,
                 expected.events
                 ));
          end
          observed_spill_events[expected.parity] += 64'(expected.events);
        end else begin
          if (spill_valid || (cnt_spilled != '0) || (cnt_counted != expected.events)) begin
            fail($sformatf(
                 "update of key %h parity %0d: counted %0d spilled %0d spill %0b, expected %0d counted",
                 expected.key,
                 expected.parity,
                 cnt_counted,
                 cnt_spilled,
                 spill_valid,
                 expected.events
                 ));
          end
          if (expected.outcome == OUTCOME_INSERT) begin
            observed_live[expected.parity]++;
          end
        end
      end
    end else if ((pending.size() > 0) && (cycle_count - pending[0].cycle > 64'(MAX_LATENCY))) begin
      fail($sformatf("no outcome for key %h after %0d cycles", pending[0].key, MAX_LATENCY));
      void'(pending.pop_front());
    end

    // Skip an owned parity, whose reference is cleared at the release
    for (int unsigned p = 0; p < 2; p++) begin
      if (flush_owns[p]) begin
        continue;
      end
      if ((32'(live_count[p]) < observed_live[p]) || (32'(live_count[p]) > ref_live[p])) begin
        fail($sformatf(
             "live count of parity %0d is %0d, outside %0d to %0d",
             p,
             live_count[p],
             observed_live[p],
             ref_live[p]
             ));
      end
      if ((64'(spill_events[p]) < observed_spill_events[p]) ||
          (64'(spill_events[p]) > ref_spill_events[p])) begin
        fail($sformatf(
             "spill events of parity %0d are %0d, outside %0d to %0d",
             p,
             spill_events[p],
             observed_spill_events[p],
             ref_spill_events[p]
             ));
      end
    end

    if (fl_rd_valid) begin
      if ((flush_pending.size() == 0) || (flush_pending[0].cycle != cycle_count - 1)) begin
        fail("flush read data without a read one cycle before");
      end else begin
        flush_expected = flush_pending.pop_front();
        flush_reads++;
        for (int unsigned w = 0; w < WAYS; w++) begin
          want = '0;
          if (!flush_expected.expect_empty &&
              (w < ref_load[flush_expected.parity][flush_expected.sub][flush_expected.bucket])) begin
            key = ref_way_key[flush_expected.parity][flush_expected.sub][flush_expected.bucket][w];
            entry = ref_map[{flush_expected.parity, key}];
            want.key = key;
            want.impressions = entry.impressions;
            want.clicks = entry.clicks;
            want.cost = entry.cost;
          end
          if (fl_rd_data[w] != want) begin
            fail($sformatf(
                 "parity %0d sub %0d bucket %0d way %0d holds %h, expected %h",
                 flush_expected.parity,
                 flush_expected.sub,
                 flush_expected.bucket,
                 w,
                 fl_rd_data[w],
                 want
                 ));
          end
          if (entry_in_use(fl_rd_data[w])) begin
            if (flush_seen.exists({flush_expected.parity, fl_rd_data[w].key})) begin
              fail($sformatf(
                   "key %h found twice in parity %0d", fl_rd_data[w].key, flush_expected.parity));
            end
            flush_seen[{flush_expected.parity, fl_rd_data[w].key}] = 1'b1;
          end
        end
      end
    end else if ((flush_pending.size() > 0) && (flush_pending[0].cycle < cycle_count - 1)) begin
      fail("flush read returned no data");
      void'(flush_pending.pop_front());
    end
  endtask

  always @(negedge i_clk) begin
    if (monitor_on) begin
      check_cycle();
    end
  end

  // Test sequence
  initial begin
    logic parity;

    void'($urandom(SEED));
    o_done = 1'b0;
    errors = 0;
    monitor_on = 1'b0;
    latency = 0;
    peak_live = 0;
    total_updates = 0;
    total_hits = 0;
    total_inserts = 0;
    total_spills = 0;
    flush_reads = 0;
    traffic_parities = 2'b11;
    for (int unsigned p = 0; p < 2; p++) begin
      ref_live[p] = 0;
      ref_spill_events[p] = 0;
      observed_live[p] = 0;
      observed_spill_events[p] = 0;
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned b = 0; b < BUCKETS; b++) begin
          ref_load[p][s][b] = 0;
        end
      end
    end
    make_pool();

    // Reset with both tables owned, as after reset of the block
    rst_n = 1'b0;
    flush_owns = 2'b11;
    release_pulse = 2'b00;
    fl_rd_en = 1'b0;
    fl_clear = 1'b0;
    fl_parity = 1'b0;
    fl_sub = 1'b0;
    fl_bucket = '0;
    fl_init = 1'b0;
    idle_inputs();
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    @(negedge i_clk);
    monitor_on = 1'b1;

    // Clear both tables from their random start
    $display("[%s] cycle %0d: table clear, %0d buckets x %0d ways", NAME, cycle_count, BUCKETS,
             WAYS);
    for (int unsigned b = 0; b < BUCKETS; b++) begin
      fl_init   = 1'b1;
      fl_bucket = BUCKET_FIELD_W'(b);
      @(negedge i_clk);
    end
    fl_init = 1'b0;
    flush_pass(1'b0, 1'b0, 1'b1);
    flush_pass(1'b1, 1'b0, 1'b1);
    release_pulse = 2'b11;
    flush_owns = 2'b00;
    @(negedge i_clk);
    release_pulse = 2'b00;
    directed_cases();

    // Windows alternate parity; the closed one is flushed while the other takes traffic
    for (int unsigned window = 0; window < WINDOWS; window++) begin
      parity = 1'(window % 2);
      traffic_parities = 2'b11;
      if (window % 2 == 0) begin
        spacing_sweep(SWEEP_ROUNDS);
      end
      $display("[%s] cycle %0d: window %0d, random traffic", NAME, cycle_count, window);
      random_traffic(RANDOM_UPDATES);
      if (window == 1) begin
        saturation_test(parity);
        random_traffic(RANDOM_UPDATES / 4);
      end
      traffic_parities = (parity == 1'b0) ? 2'b10 : 2'b01;
      fork
        flush_parity(parity);
        random_traffic(FLUSH_UPDATES);
      join
    end

    // Flush what is left
    traffic_parities = 2'b00;
    flush_parity(1'b0);
    flush_parity(1'b1);
    idle(4);
    if ((pending.size() != 0) || (flush_pending.size() != 0)) begin
      fail("updates or flush reads still pending at the end");
    end
    if (parity_busy != 2'b00) begin
      fail("bank busy at the end");
    end

    $display("MEASURED %s update latency: %0d cycles", NAME, latency);
    $display("MEASURED %s updates: %0d (hits %0d, inserts %0d, spills %0d)", NAME, total_updates,
             total_hits, total_inserts, total_spills);
    $display("MEASURED %s peak live entries in one parity: %0d of %0d", NAME, peak_live,
             2 * BUCKETS * WAYS);
    $display("[%s] done at cycle %0d with %0d errors, %0d flush reads checked", NAME, cycle_count,
             errors, flush_reads);
    o_done = 1'b1;
  end

endmodule
