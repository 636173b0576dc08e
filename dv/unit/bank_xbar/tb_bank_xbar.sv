// Bank crossbar unit test

module tb_bank_xbar;
  import gtw_pkg::*;

  localparam int unsigned NUM_LANES = 2 * NUM_PORTS_DEF;
  localparam int unsigned NUM_BANKS = NUM_BANKS_DEF;
  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF;
  localparam int unsigned SEED = 32'h1A2E_0002;
  localparam int unsigned SPREAD_LIMIT = 4;
  localparam int unsigned WAIT_LIMIT = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned STORM_CYCLES = 10_000;

  typedef enum int unsigned {
    SOURCE_OFF,
    SOURCE_RANDOM,
    SOURCE_ONE_KEY,
    SOURCE_BANK_SPREAD
  } source_mode_e;

  typedef struct {
    longint unsigned impressions;
    longint unsigned clicks;
    longint unsigned cost;
  } totals_t;

  logic                                        clk;
  logic                                        rst_n;
  logic         [NUM_LANES-1:0][NUM_BANKS-1:0] head_valid;
  queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0] head;
  logic         [NUM_LANES-1:0][NUM_BANKS-1:0] pop;
  logic         [NUM_BANKS-1:0]                upd_valid;
  update_tag_t  [NUM_BANKS-1:0]                upd_tag;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0] upd_mask;
  lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0] upd_counts;
  logic         [          1:0]                parity_busy;

  gtw_bank_xbar #(
    .NUM_LANES(NUM_LANES),
    .NUM_BANKS(NUM_BANKS)
  ) u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_head_valid (head_valid),
    .i_head       (head),
    .i_hold       ('0),
    .o_pop        (pop),
    .o_upd_valid  (upd_valid),
    .o_upd_tag    (upd_tag),
    .o_upd_mask   (upd_mask),
    .o_upd_counts (upd_counts),
    .o_parity_busy(parity_busy)
  );

  // Lane queues in front of the crossbar, with the combine rule of the lane
  queue_entry_t lane_q[NUM_LANES][NUM_BANKS][$];
  int unsigned lane_id_q[NUM_LANES][NUM_BANKS][$];
  bit lane_prev_valid[NUM_LANES];
  int unsigned lane_prev_bank[NUM_LANES];
  int unsigned next_id;

  // Lane sources
  source_mode_e source_mode[NUM_LANES];
  int unsigned source_load[NUM_LANES];
  int unsigned source_bank[NUM_LANES];
  logic [KEY_W-1:0] source_key[NUM_LANES];
  int unsigned key_pool;
  logic [KEY_W-1:0] key_base;
  bit pending_valid[NUM_LANES];
  queue_entry_t pending_entry[NUM_LANES];

  // Reference arbitration state, in unbounded counts
  longint ref_service[NUM_BANKS][NUM_LANES];
  int unsigned ref_age[NUM_BANKS][NUM_LANES];

  // Expected update registers
  bit exp_valid[NUM_BANKS];
  update_tag_t exp_tag[NUM_BANKS];
  logic [NUM_LANES-1:0] exp_mask[NUM_BANKS];
  lane_counts_t exp_counts[NUM_BANKS][NUM_LANES];

  // Delivery accounting per parity and key
  totals_t sent[logic [KEY_W:0]];
  totals_t received[logic [KEY_W:0]];

  // Fairness measurement
  longint unsigned served_records[NUM_BANKS][NUM_LANES];
  bit pair_open[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_low[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_high[NUM_BANKS][NUM_LANES][NUM_LANES];
  int unsigned head_seen_id[NUM_LANES][NUM_BANKS];
  int unsigned head_since[NUM_LANES][NUM_BANKS];
  longint unsigned scenario_spread[NUM_BANKS];
  int unsigned scenario_wait[NUM_BANKS];
  longint unsigned scenario_records[NUM_BANKS];
  int unsigned scenario_merges[NUM_BANKS];
  longint unsigned worst_spread;
  int unsigned worst_wait;

  // Run statistics
  int unsigned cycle;
  int unsigned errors;
  int unsigned total_merges;
  int unsigned two_record_heads;
  logic [NUM_LANES-1:0] last_pop_mask[NUM_BANKS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned records_of(input queue_entry_t entry);
    return int'(entry.impressions) + int'(entry.clicks);
  endfunction

  function automatic int unsigned bank_of(input logic [KEY_W-1:0] key);
    logic [HASH_W-1:0] hash;
    hash = key_hash(key);
    return int'(hash[BANK_BITS-1:0]);
  endfunction

  function automatic logic [KEY_W:0] key_id(input logic parity, input logic [KEY_W-1:0] key);
    return {parity, key};
  endfunction

  // Build a one-record entry for a key
  function automatic queue_entry_t make_entry(input logic [KEY_W-1:0] key, input logic parity,
                                              input bit click, input logic [COST_IN_W-1:0] cost);
    queue_entry_t entry;
    logic [HASH_W-1:0] hash;
    hash = key_hash(key);
    entry.key = key;
    entry.parity = parity;
    entry.bucket1 = hash[HASH_BUCKET1_LSB+:BUCKET_FIELD_W];
    entry.bucket0 = hash[HASH_BUCKET0_LSB+:BUCKET_FIELD_W];
    entry.impressions = click ? 2'd0 : 2'd1;
    entry.clicks = click ? 2'd1 : 2'd0;
    entry.cost = {1'b0, cost};
    return entry;
  endfunction

  // Find a key whose hash selects a bank
  function automatic logic [KEY_W-1:0] key_for_bank(input int unsigned bank,
                                                    input logic [KEY_W-1:0] start);
    logic [KEY_W-1:0] key;
    int unsigned found_bank;
    key = start;
    found_bank = bank_of(key);
    while (found_bank != bank) begin
      key = key + 1'b1;
      found_bank = bank_of(key);
    end
    return key;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic void add_totals(ref totals_t totals_map[logic [KEY_W:0]],
                                     input logic [KEY_W:0] id, input logic [1:0] impressions,
                                     input logic [1:0] clicks, input logic [COST_IN_W:0] cost);
    totals_t totals;
    if (totals_map.exists(id)) begin
      totals = totals_map[id];
    end else begin
      totals = '{0, 0, 0};
    end
    totals.impressions += impressions;
    totals.clicks += clicks;
    totals.cost += cost;
    totals_map[id] = totals;
  endfunction

  // Enqueue at a lane queue, with the combine rule of the lane
  function automatic bit lane_enqueue(input int unsigned lane, input int unsigned bank,
                                      input queue_entry_t entry);
    int unsigned size;
    bit combined;
    queue_entry_t tail;
    size = lane_q[lane][bank].size();
    if (size >= QUEUE_DEPTH) begin
      return 1'b0;
    end
    combined = 1'b0;
    if (size >= 2 && lane_prev_valid[lane] && lane_prev_bank[lane] == bank) begin
      tail = lane_q[lane][bank][size-1];
      combined = (records_of(tail) == 1) && (tail.key == entry.key) &&
          (tail.parity == entry.parity);
    end
    if (combined) begin
      tail.impressions += entry.impressions;
      tail.clicks += entry.clicks;
      tail.cost += entry.cost;
      lane_q[lane][bank][size-1] = tail;
    end else begin
      lane_q[lane][bank].push_back(entry);
      lane_id_q[lane][bank].push_back(next_id);
      next_id++;
    end
    lane_prev_valid[lane] = 1'b1;
    lane_prev_bank[lane] = bank;
    add_totals(sent, key_id(entry.parity, entry.key), entry.impressions, entry.clicks, entry.cost);
    return 1'b1;
  endfunction

  // Draw the next record of a lane source
  function automatic queue_entry_t source_entry(input int unsigned lane);
    logic [KEY_W-1:0] key;
    logic parity;
    parity = 1'b0;
    case (source_mode[lane])
      SOURCE_ONE_KEY: key = source_key[lane];
      SOURCE_BANK_SPREAD: key = key_for_bank(source_bank[lane], $urandom());
      default: begin
        key = key_base + KEY_W'($urandom_range(key_pool - 1));
        parity = chance(20) ? 1'b1 : 1'b0;
      end
    endcase
    return make_entry(key, parity, chance(30), $urandom());
  endfunction

  // Check the update registers against the previous cycle
  task automatic check_registered();
    logic [1:0] expected_busy;
    expected_busy = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (upd_valid[b] !== exp_valid[b]) begin
        fail($sformatf("bank %0d update valid %0b, expected %0b", b, upd_valid[b], exp_valid[b]));
      end
      if (upd_mask[b] !== exp_mask[b]) begin
        fail($sformatf("bank %0d mask %b, expected %b", b, upd_mask[b], exp_mask[b]));
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (upd_counts[b][l] !== exp_counts[b][l]) begin
          fail($sformatf(
               "bank %0d lane %0d counts %h, expected %h", b, l, upd_counts[b][l], exp_counts[b][l]
               ));
        end
      end
      if (exp_valid[b]) begin
        expected_busy[exp_tag[b].parity] = 1'b1;
        if (upd_tag[b] !== exp_tag[b]) begin
          fail($sformatf("bank %0d tag %h, expected %h", b, upd_tag[b], exp_tag[b]));
        end
        if (bank_of(upd_tag[b].key) != b) begin
          fail($sformatf(
               "bank %0d got key %h of bank %0d", b, upd_tag[b].key, bank_of(upd_tag[b].key)));
        end
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (upd_mask[b][l]) begin
            add_totals(received, key_id(upd_tag[b].parity, upd_tag[b].key),
                       upd_counts[b][l].impressions, upd_counts[b][l].clicks,
                       upd_counts[b][l].cost);
          end
        end
      end
    end
    if (parity_busy !== expected_busy) begin
      fail($sformatf("parity busy %b, expected %b", parity_busy, expected_busy));
    end
  endtask

  // Present the lane queue heads, with noise behind invalid heads
  task automatic drive_heads();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        head_valid[l][b] = rst_n && (lane_q[l][b].size() != 0);
        if (head_valid[l][b]) begin
          head[l][b] = lane_q[l][b][0];
        end else begin
          head[l][b] = make_entry($urandom(), 1'($urandom()), 1'($urandom()), $urandom());
        end
      end
    end
  endtask

  // Grant and merge by the reference rule, and compare the pops
  task automatic reference_grant();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      int granted;
      logic [NUM_LANES-1:0] expected;
      logic [NUM_LANES-1:0] actual;
      longint low;
      longint high;

      granted = -1;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (head_valid[l][b]) begin
          if (granted < 0 || ref_service[b][l] < ref_service[b][granted]
              || (ref_service[b][l] == ref_service[b][granted]
                  && ref_age[b][l] > ref_age[b][granted])) begin
            granted = l;
          end
        end
      end

      expected = '0;
      if (granted >= 0) begin
        expected[granted] = 1'b1;
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (head_valid[l][b] && l != granted
              && head[l][b].key == head[granted][b].key
              && head[l][b].parity == head[granted][b].parity
              && ref_service[b][l] == ref_service[b][granted]) begin
            expected[l] = 1'b1;
          end
        end
      end

      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        actual[l] = pop[l][b];
      end
      last_pop_mask[b] = actual;
      if (actual !== expected) begin
        fail($sformatf("bank %0d pops %b, expected %b", b, actual, expected));
      end

      // Every popped head must match the granted key with the granted count
      if (granted >= 0) begin
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (actual[l] && (!head_valid[l][b] || head[l][b].key != head[granted][b].key
              || head[l][b].parity != head[granted][b].parity
              || ref_service[b][l] != ref_service[b][granted])) begin
            fail($sformatf("bank %0d lane %0d merged against the rule", b, l));
          end
        end
        if ($countones(actual) > 1) begin
          scenario_merges[b] += $countones(actual) - 1;
          total_merges += $countones(actual) - 1;
        end
      end

      // Expected update registers
      exp_valid[b] = (granted >= 0);
      exp_mask[b] = expected;
      exp_tag[b] = '0;
      if (granted >= 0) begin
        exp_tag[b].key = head[granted][b].key;
        exp_tag[b].parity = head[granted][b].parity;
        exp_tag[b].bucket1 = head[granted][b].bucket1;
        exp_tag[b].bucket0 = head[granted][b].bucket0;
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        exp_counts[b][l] = '0;
        if (expected[l]) begin
          exp_counts[b][l].impressions = head[l][b].impressions;
          exp_counts[b][l].clicks = head[l][b].clicks;
          exp_counts[b][l].cost = head[l][b].cost;
        end
      end

      // Advance the reference counts and ages
      low = 0;
      high = 0;
      if (granted >= 0) begin
        longint floor_count;
        floor_count = ref_service[b][granted];
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (expected[l]) begin
            ref_service[b][l] += records_of(head[l][b]);
          end else if (!head_valid[l][b] && ref_service[b][l] < floor_count) begin
            ref_service[b][l] = floor_count;
          end
        end
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        ref_age[b][l] = (head_valid[l][b] && !expected[l]) ? ref_age[b][l] + 1 : 0;
      end
    end
  endtask

  // Measure records served, spread between backlogged lanes and head waits
  task automatic measure();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      longint served_before[NUM_LANES];
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        served_before[l] = longint'(served_records[b][l]);
        if (head_valid[l][b]) begin
          if (head_seen_id[l][b] != lane_id_q[l][b][0]) begin
            head_seen_id[l][b] = lane_id_q[l][b][0];
            head_since[l][b] = cycle;
          end
          if (records_of(head[l][b]) == 2) begin
            two_record_heads++;
          end
        end
        if (pop[l][b] && head_valid[l][b]) begin
          int unsigned waited;
          waited = cycle - head_since[l][b];
          if (waited > scenario_wait[b]) begin
            scenario_wait[b] = waited;
          end
          if (waited > WAIT_LIMIT) begin
            fail($sformatf("bank %0d lane %0d head waited %0d cycles", b, l, waited));
          end
          served_records[b][l] += records_of(head[l][b]);
          scenario_records[b] += records_of(head[l][b]);
        end
      end

      // Spread over every interval in which both lanes stay backlogged
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        for (int unsigned j = i + 1; j < NUM_LANES; j++) begin
          if (head_valid[i][b] && head_valid[j][b]) begin
            longint difference;
            longint spread;
            if (!pair_open[b][i][j]) begin
              pair_open[b][i][j] = 1'b1;
              pair_low[b][i][j] = served_before[i] - served_before[j];
              pair_high[b][i][j] = served_before[i] - served_before[j];
            end
            difference = longint'(served_records[b][i]) - longint'(served_records[b][j]);
            if (difference < pair_low[b][i][j]) begin
              pair_low[b][i][j] = difference;
            end
            if (difference > pair_high[b][i][j]) begin
              pair_high[b][i][j] = difference;
            end
            spread = pair_high[b][i][j] - pair_low[b][i][j];
            if (spread > longint'(scenario_spread[b])) begin
              scenario_spread[b] = longint'(spread);
            end
            if (spread > SPREAD_LIMIT) begin
              fail($sformatf("bank %0d lanes %0d and %0d served spread %0d", b, i, j, spread));
            end
          end else begin
            pair_open[b][i][j] = 1'b0;
          end
        end
      end
    end
  endtask

  // Feed the lane queues and remove the popped heads
  task automatic update_lanes();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (!pending_valid[l] && source_mode[l] != SOURCE_OFF && chance(source_load[l])) begin
        pending_entry[l] = source_entry(l);
        pending_valid[l] = 1'b1;
      end
      if (pending_valid[l]) begin
        if (lane_enqueue(l, bank_of(pending_entry[l].key), pending_entry[l])) begin
          pending_valid[l] = 1'b0;
        end
      end
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (pop[l][b] && head_valid[l][b]) begin
          void'(lane_q[l][b].pop_front());
          void'(lane_id_q[l][b].pop_front());
        end
      end
    end
  endtask

  task automatic step();
    check_registered();
    drive_heads();
    #1;
    reference_grant();
    measure();
    update_lanes();
    @(negedge clk);
    cycle++;
  endtask

  task automatic clear_state();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        lane_q[l][b].delete();
        lane_id_q[l][b].delete();
        head_seen_id[l][b] = 0;
        head_since[l][b] = cycle;
      end
      lane_prev_valid[l] = 1'b0;
      pending_valid[l] = 1'b0;
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      exp_valid[b] = 1'b0;
      exp_mask[b] = '0;
      exp_tag[b] = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        ref_service[b][l] = 0;
        ref_age[b][l] = 0;
        exp_counts[b][l] = '0;
        for (int unsigned k = 0; k < NUM_LANES; k++) begin
          pair_open[b][l][k] = 1'b0;
        end
      end
    end
    sent.delete();
    received.delete();
  endtask

  // Hold reset for some cycles, dropping everything queued
  task automatic apply_reset(input int unsigned count);
    rst_n = 1'b0;
    clear_state();
    drive_heads();
    repeat (count) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    next_id = next_id + 1;
  endtask

  task automatic sources_off();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      source_mode[l] = SOURCE_OFF;
    end
  endtask

  task automatic start_scenario(input string name);
    $display("[%0d] %s", cycle, name);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      scenario_spread[b] = 0;
      scenario_wait[b] = 0;
      scenario_records[b] = 0;
      scenario_merges[b] = 0;
    end
  endtask

  // Report the figures of a scenario for every bank it used
  task automatic report_scenario(input string name);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (scenario_records[b] != 0) begin
        $display(
            "MEASURED %s bank %0d: spread %0d records, head wait %0d cycles, %0d records, %0d merges",
            name, b, scenario_spread[b], scenario_wait[b], scenario_records[b], scenario_merges[b]);
      end
      if (scenario_spread[b] > worst_spread) begin
        worst_spread = scenario_spread[b];
      end
      if (scenario_wait[b] > worst_wait) begin
        worst_wait = scenario_wait[b];
      end
    end
  endtask

  // Stop the sources, empty the queues and compare the totals per key
  task automatic drain_and_compare(input string name);
    int unsigned queued;
    int unsigned guard;
    int unsigned keys;
    sources_off();
    guard = 0;
    do begin
      queued = 0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        queued += pending_valid[l];
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          queued += lane_q[l][b].size();
        end
      end
      step();
      guard++;
    end while (queued != 0 && guard < 10_000);
    step();
    if (queued != 0) begin
      fail($sformatf("%s: queues did not drain", name));
    end

    keys = 0;
    foreach (sent[id]) begin
      keys++;
      if (!received.exists(id)) begin
        fail($sformatf("%s: key %h never delivered", name, id));
      end else if (received[id].impressions != sent[id].impressions
                   || received[id].clicks != sent[id].clicks
                   || received[id].cost != sent[id].cost) begin
        fail($sformatf(
             "%s: key %h delivered %0d/%0d/%0d, sent %0d/%0d/%0d",
             name,
             id,
             received[id].impressions,
             received[id].clicks,
             received[id].cost,
             sent[id].impressions,
             sent[id].clicks,
             sent[id].cost
             ));
      end
    end
    foreach (received[id]) begin
      if (!sent.exists(id)) begin
        fail($sformatf("%s: key %h delivered but never sent", name, id));
      end
    end
    $display("[%0d] %s: %0d keys delivered exactly", cycle, name, keys);
    sent.delete();
    received.delete();
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) step();
  endtask

  task automatic expect_pops(input int unsigned bank, input logic [NUM_LANES-1:0] expected,
                             input string what);
    step();
    if (last_pop_mask[bank] !== expected) begin
      fail($sformatf(
           "%s: bank %0d popped %b, expected %b", what, bank, last_pop_mask[bank], expected));
    end
  endtask

  function automatic void preload(input int unsigned lane, input logic [KEY_W-1:0] key,
                                  input int unsigned records);
    queue_entry_t entry;
    entry = make_entry(key, 1'b0, 1'b0, 32'(lane + 1));
    if (records == 2) begin
      entry.clicks = 2'd1;
    end
    lane_q[lane][bank_of(key)].push_back(entry);
    lane_id_q[lane][bank_of(key)].push_back(next_id);
    next_id++;
    add_totals(sent, key_id(entry.parity, entry.key), entry.impressions, entry.clicks, entry.cost);
  endfunction

  // Hand-worked grant sequences
  task automatic directed();
    logic [KEY_W-1:0] key[8];

    start_scenario("directed: merge of equal heads");
    apply_reset(2);
    key[0] = key_for_bank(0, 32'h0000_0100);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      preload(l, key[0], 1);
    end
    expect_pops(0, 4'b1111, "four equal heads");
    drain_and_compare("directed merge");

    start_scenario("directed: merge needs equal counts");
    apply_reset(2);
    key[0] = key_for_bank(1, 32'h0000_0200);
    key[1] = key_for_bank(1, key[0] + 1'b1);
    key[2] = key_for_bank(1, key[1] + 1'b1);
    key[3] = key_for_bank(1, key[2] + 1'b1);
    preload(0, key[0], 1);
    preload(0, key[1], 1);
    preload(1, key[2], 1);
    preload(3, key[0], 2);
    expect_pops(1, 4'b1001, "equal key, equal count");
    expect_pops(1, 4'b0010, "lowest count first");
    expect_pops(1, 4'b0001, "last head");
    preload(0, key[3], 1);
    preload(1, key[3], 1);
    expect_pops(1, 4'b0010, "equal key, lower count");
    expect_pops(1, 4'b0001, "equal key, count one ahead");
    drain_and_compare("directed counts");

    start_scenario("directed: older head first");
    apply_reset(2);
    key[0] = key_for_bank(2, 32'h0000_0300);
    key[1] = key_for_bank(2, key[0] + 1'b1);
    key[2] = key_for_bank(2, key[1] + 1'b1);
    preload(0, key[0], 1);
    preload(3, key[1], 1);
    expect_pops(2, 4'b0001, "tie to the lowest lane");
    preload(1, key[2], 1);
    expect_pops(2, 4'b1000, "older head beats lower lane");
    expect_pops(2, 4'b0010, "younger head");
    drain_and_compare("directed age");

    start_scenario("directed: idle lane banks no credit");
    apply_reset(2);
    key[0] = key_for_bank(3, 32'h0000_0400);
    for (int unsigned i = 0; i < 5; i++) begin
      key[0] = key_for_bank(3, key[0] + 1'b1);
      preload(0, key[0], 1);
    end
    run_cycles(5);
    for (int unsigned i = 0; i < 3; i++) begin
      key[0] = key_for_bank(3, key[0] + 1'b1);
      preload(0, key[0], 1);
      key[0] = key_for_bank(3, key[0] + 1'b1);
      preload(2, key[0], 1);
    end
    expect_pops(3, 4'b0100, "raised idle lane one behind");
    expect_pops(3, 4'b0001, "equal count, older head");
    expect_pops(3, 4'b0100, "alternate");
    expect_pops(3, 4'b0001, "alternate");
    expect_pops(3, 4'b0100, "alternate");
    expect_pops(3, 4'b0001, "alternate");
    drain_and_compare("directed idle");
    report_scenario("directed");
  endtask

  task automatic random_traffic(input int unsigned cycles, input int unsigned pool,
                                input int unsigned load_low, input int unsigned load_high,
                                input int unsigned reset_at);
    key_pool = pool;
    key_base = $urandom();
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      source_mode[l] = SOURCE_RANDOM;
      source_load[l] = $urandom_range(load_high, load_low);
    end
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("[%0d] reset under traffic", cycle);
        apply_reset(3);
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          preload(l, key_base + KEY_W'(l % 2), 1);
        end
      end
      step();
    end
  endtask

  initial begin
    logic [KEY_W-1:0] storm_key;
    int unsigned storm_bank;

    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    next_id = 1;
    total_merges = 0;
    two_record_heads = 0;
    worst_spread = 0;
    worst_wait = 0;
    key_pool = 1;
    key_base = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      source_mode[l] = SOURCE_OFF;
      source_load[l] = 0;
      source_bank[l] = 0;
      source_key[l] = '0;
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      last_pop_mask[b] = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        served_records[b][l] = 0;
      end
    end
    rst_n = 1'b0;
    head_valid = '0;
    head = '0;

    $display("[0] reset from random state");
    @(negedge clk);
    apply_reset(4);

    directed();

    // Random keys on every bank
    start_scenario("random: small key pool");
    random_traffic(6_000, 6, 40, 100, 3_000);
    drain_and_compare("random small pool");
    report_scenario("random_small_pool");
    start_scenario("random: large key pool");
    random_traffic(4_000, 4096, 20, 80, 4_000);
    drain_and_compare("random large pool");
    report_scenario("random_large_pool");

    // Storm of one key from every lane, then spread keys of the same bank
    start_scenario("storm: one key on four lanes");
    storm_key = 32'hC0FF_EE00;
    storm_bank = bank_of(storm_key);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      source_mode[l] = SOURCE_ONE_KEY;
      source_key[l] = storm_key;
      source_load[l] = 100;
    end
    run_cycles(STORM_CYCLES);
    report_scenario("storm_one_key");
    start_scenario("storm: spread keys in one bank");
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      source_mode[l] = SOURCE_BANK_SPREAD;
      source_bank[l] = storm_bank;
    end
    run_cycles(STORM_CYCLES);
    drain_and_compare("storm");
    report_scenario("storm_spread_keys");

    // Distinct keys on lane 0 against combined two-record heads on lane 2
    start_scenario("mixed storm: one-record and two-record heads");
    sources_off();
    source_mode[0] = SOURCE_BANK_SPREAD;
    source_bank[0] = 1;
    source_load[0] = 100;
    source_mode[2] = SOURCE_ONE_KEY;
    source_key[2] = key_for_bank(1, 32'h5EED_0000);
    source_load[2] = 100;
    two_record_heads = 0;
    run_cycles(STORM_CYCLES);
    $display("MEASURED mixed_storm two-record head cycles %0d", two_record_heads);
    if (two_record_heads == 0) begin
      fail("mixed storm produced no two-record heads");
    end
    drain_and_compare("mixed storm");
    report_scenario("mixed_storm");

    // One lane alone on a bank, then a second lane joins
    start_scenario("late join: lane 1 alone, then lane 3");
    sources_off();
    source_mode[1] = SOURCE_BANK_SPREAD;
    source_bank[1] = 2;
    source_load[1] = 100;
    run_cycles(1_000);
    source_mode[3] = SOURCE_BANK_SPREAD;
    source_bank[3] = 2;
    source_load[3] = 100;
    run_cycles(3_000);
    drain_and_compare("late join");
    report_scenario("late_join");

    $display(
        "MEASURED worst spread %0d records (limit %0d), worst head wait %0d cycles (limit %0d)",
        worst_spread, SPREAD_LIMIT, worst_wait, WAIT_LIMIT);
    $display("MEASURED merges %0d", total_merges);
    if (total_merges == 0) begin
      fail("no merge seen");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
