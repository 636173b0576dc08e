// Lane queues unit test

module tb_lane_queues;
  import gtw_pkg::*;

  localparam int unsigned NUM_BANKS = NUM_BANKS_DEF;
  localparam int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF;
  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SEED = 32'h1A2E_0001;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RANDOM_PHASE_CYCLES = 5_000;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    enq_valid;
  logic         [BANK_BITS-1:0]            enq_bank;
  queue_entry_t                            enq_entry;
  logic         [NUM_BANKS-1:0]            enq_ready;
  logic         [NUM_BANKS-1:0]            head_valid;
  queue_entry_t [NUM_BANKS-1:0]            head;
  logic         [NUM_BANKS-1:0]            pop;
  logic         [          1:0]            parity_busy;
  logic         [NUM_BANKS-1:0][OCC_W-1:0] occupancy;

  gtw_lane_queues #(
    .NUM_BANKS  (NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_enq_valid  (enq_valid),
    .i_enq_bank   (enq_bank),
    .i_enq_entry  (enq_entry),
    .o_enq_ready  (enq_ready),
    .o_head_valid (head_valid),
    .o_head       (head),
    .i_pop        (pop),
    .o_parity_busy(parity_busy),
    .o_occupancy  (occupancy)
  );

  // Reference queues
  queue_entry_t model_q[NUM_BANKS][$];
  bit model_prev_valid;
  int unsigned model_prev_bank;

  // Run statistics
  int unsigned cycle;
  int unsigned errors;
  int unsigned enqueues;
  int unsigned combines;
  int unsigned pops_done;
  int unsigned full_stalls;
  int unsigned peak_occupancy;
  int unsigned combine_with_pop;
  int unsigned discarded;

  // Pending record of the lane, held until it is taken
  bit pending_valid;
  int unsigned pending_bank;
  queue_entry_t pending_entry;

  // Random traffic knobs
  int unsigned enq_percent;
  int unsigned pop_percent;
  int unsigned key_pool;
  int unsigned parity_mode;
  int unsigned stray_percent;
  logic [KEY_W-1:0] key_base;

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

  // Compare every output with the reference queues
  task automatic check_outputs();
    logic [1:0] expected_busy;
    expected_busy = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      int unsigned size;
      size = model_q[b].size();
      if (int'(occupancy[b]) != size) begin
        fail($sformatf("bank %0d occupancy %0d, expected %0d", b, occupancy[b], size));
      end
      if (head_valid[b] !== (size != 0)) begin
        fail($sformatf("bank %0d head valid %0b, expected %0b", b, head_valid[b], size != 0));
      end
      if (enq_ready[b] !== (size < QUEUE_DEPTH)) begin
        fail($sformatf("bank %0d ready %0b with %0d entries", b, enq_ready[b], size));
      end
      if (size != 0 && head[b] !== model_q[b][0]) begin
        fail($sformatf("bank %0d head %h, expected %h", b, head[b], model_q[b][0]));
      end
      for (int unsigned s = 0; s < size; s++) begin
        expected_busy[model_q[b][s].parity] = 1'b1;
      end
    end
    if (parity_busy !== expected_busy) begin
      fail($sformatf("parity busy %b, expected %b", parity_busy, expected_busy));
    end
  endtask

  // Apply one clock edge to the reference queues
  task automatic model_edge(input bit valid, input int unsigned bank, input queue_entry_t entry,
                            input logic [NUM_BANKS-1:0] pops, output bit fired,
                            output bit combined);
    int unsigned size;
    fired = 1'b0;
    combined = 1'b0;
    if (!rst_n) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        discarded += model_q[b].size();
        model_q[b].delete();
      end
      model_prev_valid = 1'b0;
      return;
    end

    size = model_q[bank].size();
    fired = valid && (size < QUEUE_DEPTH);
    if (valid && !fired) begin
      full_stalls++;
    end
    if (fired) begin
      queue_entry_t tail;
      if (size != 0) begin
        tail = model_q[bank][size-1];
      end
      combined = model_prev_valid && (model_prev_bank == bank) && (size >= 2) &&
          (records_of(tail) == 1) && (tail.key == entry.key) && (tail.parity == entry.parity);
      if (combined) begin
        tail.impressions += entry.impressions;
        tail.clicks += entry.clicks;
        tail.cost += entry.cost;
        model_q[bank][size-1] = tail;
        combines++;
        if (pops[bank]) begin
          combine_with_pop++;
        end
      end else begin
        model_q[bank].push_back(entry);
      end
      model_prev_valid = 1'b1;
      model_prev_bank = bank;
      enqueues++;
    end

    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (pops[b]) begin
        void'(model_q[b].pop_front());
        pops_done++;
      end
      if (model_q[b].size() > peak_occupancy) begin
        peak_occupancy = model_q[b].size();
      end
    end
  endtask

  // Drive one cycle and advance the reference
  task automatic drive_cycle(input bit valid, input int unsigned bank, input queue_entry_t entry,
                             input logic [NUM_BANKS-1:0] pops, output bit fired);
    bit combined;
    if (rst_n) begin
      check_outputs();
    end
    enq_valid = valid;
    enq_entry = valid ? entry : make_entry($urandom(), 1'($urandom()), 1'($urandom()), $urandom());
    enq_bank = BANK_BITS'(bank);
    pop = pops;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (rst_n && pops[b] && model_q[b].size() == 0) begin
        fail($sformatf("testbench pops empty bank %0d", b));
      end
    end
    model_edge(valid, bank, entry, pops, fired, combined);
    @(negedge clk);
    cycle++;
  endtask

  task automatic idle_cycles(input int unsigned count);
    bit fired;
    queue_entry_t entry;
    entry = '0;
    repeat (count) drive_cycle(1'b0, 0, entry, '0, fired);
  endtask

  // Send one record to a chosen queue, retrying until it is taken
  task automatic send_to(input queue_entry_t entry, input int unsigned bank,
                         input logic [NUM_BANKS-1:0] pops);
    bit fired;
    drive_cycle(1'b1, bank, entry, pops, fired);
    while (!fired) begin
      drive_cycle(1'b1, bank, entry, '0, fired);
    end
  endtask

  task automatic send(input queue_entry_t entry, input logic [NUM_BANKS-1:0] pops);
    send_to(entry, bank_of(entry.key), pops);
  endtask

  task automatic apply_reset(input int unsigned count);
    bit fired;
    queue_entry_t entry;
    rst_n = 1'b0;
    pending_valid = 1'b0;
    repeat (count) begin
      entry = make_entry($urandom(), 1'(($urandom())), 1'($urandom()), $urandom());
      drive_cycle(1'($urandom()), $urandom_range(NUM_BANKS - 1), entry, NUM_BANKS'($urandom()),
                  fired);
    end
    rst_n = 1'b1;
  endtask

  // Pop every queue until empty
  task automatic drain();
    bit fired;
    logic [NUM_BANKS-1:0] pops;
    queue_entry_t entry;
    entry = '0;
    do begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        pops[b] = (model_q[b].size() != 0);
      end
      drive_cycle(1'b0, 0, entry, pops, fired);
    end while (pops != '0);
  endtask

  task automatic expect_occupancy(input int unsigned bank, input int unsigned expected,
                                  input string what);
    if (int'(occupancy[bank]) != expected) begin
      fail($sformatf(
           "%s: bank %0d occupancy %0d, expected %0d", what, bank, occupancy[bank], expected));
    end
  endtask

  // Pop one bank and compare the head with a hand-written record count
  task automatic expect_pop(input int unsigned bank, input int unsigned records, input string what);
    bit fired;
    queue_entry_t entry;
    entry = '0;
    if (!head_valid[bank] || records_of(head[bank]) != records) begin
      fail($sformatf(
           "%s: bank %0d head holds %0d records, expected %0d",
           what,
           bank,
           records_of(
               head[bank]
           ),
           records
           ));
    end
    drive_cycle(1'b0, 0, entry, NUM_BANKS'(1) << bank, fired);
  endtask

  // Combine rule cases
  task automatic directed_combine();
    logic [KEY_W-1:0] key_a;
    logic [KEY_W-1:0] key_b;
    logic [KEY_W-1:0] key_c;
    logic [KEY_W-1:0] key_d;
    logic [KEY_W-1:0] key_e;
    logic [KEY_W-1:0] key_x;
    logic [KEY_W-1:0] key_y;
    logic [KEY_W-1:0] key_z;
    logic [COST_IN_W-1:0] cost_first;
    logic [COST_IN_W-1:0] cost_second;
    logic [COST_IN_W:0] expected_cost;

    $display("[%0d] directed: combine rule", cycle);
    key_a = key_for_bank(0, 32'h0000_1000);
    key_b = key_for_bank(1, 32'h0000_2000);
    key_c = key_for_bank(2, 32'h0000_3000);
    key_d = key_for_bank(2, 32'h0000_4000);
    key_e = key_for_bank(3, 32'h0000_5000);
    key_x = key_for_bank(1, 32'h0000_6000);
    key_y = key_for_bank(2, 32'h0000_7000);
    key_z = key_for_bank(3, 32'h0000_8000);

    // Five records of one key give entries of 1, 2 and 2 records
    cost_first = 32'hFFFF_FFF0;
    cost_second = 32'h0000_0020;
    send(make_entry(key_a, 1'b0, 1'b0, 32'd7), '0);
    send(make_entry(key_a, 1'b0, 1'b1, 32'd9), '0);
    send(make_entry(key_a, 1'b0, 1'b0, cost_first), '0);
    send(make_entry(key_a, 1'b0, 1'b1, 32'd1), '0);
    send(make_entry(key_a, 1'b0, 1'b1, cost_second), '0);
    idle_cycles(1);
    expect_occupancy(0, 3, "five equal records");
    expect_pop(0, 1, "first entry");
    expected_cost = {1'b0, cost_first} + {1'b0, 32'd9};
    if (head[0].cost != expected_cost || head[0].impressions != 2'd1
        || head[0].clicks != 2'd1) begin
      fail($sformatf("combined entry %h", head[0]));
    end
    expect_pop(0, 2, "second entry");
    expect_pop(0, 2, "third entry");

    // A record to another queue in between prevents the combine, even with the same key
    send(make_entry(key_x, 1'b0, 1'b0, 32'd1), '0);
    send(make_entry(key_b, 1'b0, 1'b0, 32'd2), '0);
    send(make_entry(key_c, 1'b0, 1'b0, 32'd3), '0);
    send(make_entry(key_b, 1'b0, 1'b0, 32'd4), '0);
    idle_cycles(1);
    expect_occupancy(1, 3, "previous enqueue elsewhere");
    send_to(make_entry(key_b, 1'b0, 1'b0, 32'd5), 0, '0);
    send(make_entry(key_b, 1'b0, 1'b0, 32'd6), '0);
    idle_cycles(1);
    expect_occupancy(1, 4, "same key through another queue");

    // Different parity does not combine, equal parity does
    send(make_entry(key_y, 1'b0, 1'b0, 32'd1), '0);
    send(make_entry(key_d, 1'b0, 1'b0, 32'd2), '0);
    send(make_entry(key_d, 1'b1, 1'b0, 32'd3), '0);
    idle_cycles(1);
    expect_occupancy(2, 4, "parity change");
    send(make_entry(key_d, 1'b1, 1'b1, 32'd4), '0);
    idle_cycles(1);
    expect_occupancy(2, 4, "same parity");

    // Occupancy one does not combine, so the head never changes
    drain();
    send(make_entry(key_e, 1'b1, 1'b0, 32'd5), '0);
    send(make_entry(key_e, 1'b1, 1'b0, 32'd6), '0);
    idle_cycles(1);
    expect_occupancy(3, 2, "single entry queue");

    // Combine and pop of the same queue in one cycle
    drain();
    send(make_entry(key_z, 1'b0, 1'b0, 32'd1), '0);
    send(make_entry(key_e, 1'b0, 1'b0, 32'd2), '0);
    send(make_entry(key_e, 1'b0, 1'b1, 32'd3), NUM_BANKS'(4'b1000));
    idle_cycles(1);
    expect_occupancy(3, 1, "combine with pop");
    expect_pop(3, 2, "combined after pop");
    drain();
  endtask

  // Full queue, no credit for a same-cycle pop
  task automatic directed_full();
    logic [KEY_W-1:0] key;
    logic [KEY_W-1:0] last_key;
    bit fired;
    queue_entry_t entry;

    $display("[%0d] directed: full queue", cycle);
    key = 32'h0010_0000;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      key = key_for_bank(1, key + 1'b1);
      send(make_entry(key, 1'($urandom()), 1'b0, $urandom()), '0);
    end
    last_key = key;
    idle_cycles(1);
    if (enq_ready[1] !== 1'b0) begin
      fail("full queue shows ready");
    end
    expect_occupancy(1, QUEUE_DEPTH, "filled queue");

    // Hold a record that would combine with the tail while the queue is full
    entry = make_entry(last_key, model_q[1][QUEUE_DEPTH-1].parity, 1'b1, 32'd11);
    for (int unsigned i = 0; i < 3; i++) begin
      drive_cycle(1'b1, 1, entry, '0, fired);
      if (fired) begin
        fail("enqueue into a full queue");
      end
    end
    drive_cycle(1'b1, 1, entry, NUM_BANKS'(4'b0010), fired);
    if (fired) begin
      fail("enqueue used the credit of a same-cycle pop");
    end
    expect_occupancy(1, QUEUE_DEPTH - 1, "pop without credit");
    drive_cycle(1'b1, 1, entry, '0, fired);
    if (!fired) begin
      fail("enqueue refused after a pop");
    end
    expect_occupancy(1, QUEUE_DEPTH - 1, "combine after pop");
    drain();

    // Fill every queue at once
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        key = key_for_bank(b, key + 1'b1);
        send(make_entry(key, 1'(i % 2), 1'(i / 2 % 2), $urandom()), '0);
      end
    end
    idle_cycles(1);
    if (enq_ready !== '0) begin
      fail($sformatf("all queues full but ready %b", enq_ready));
    end
    drain();
  endtask

  // Parity busy follows the queued entries
  task automatic directed_parity();
    logic [KEY_W-1:0] key;
    $display("[%0d] directed: parity busy", cycle);
    idle_cycles(1);
    if (parity_busy !== 2'b00) begin
      fail("parity busy with empty queues");
    end
    key = key_for_bank(2, 32'h0020_0000);
    send(make_entry(key, 1'b1, 1'b0, 32'd1), '0);
    idle_cycles(1);
    if (parity_busy !== 2'b10) begin
      fail($sformatf("parity busy %b after a parity 1 entry", parity_busy));
    end
    key = key_for_bank(0, key + 1'b1);
    send(make_entry(key, 1'b0, 1'b0, 32'd1), '0);
    idle_cycles(1);
    if (parity_busy !== 2'b11) begin
      fail($sformatf("parity busy %b with both parities", parity_busy));
    end
    expect_pop(2, 1, "parity 1 entry");
    if (parity_busy !== 2'b01) begin
      fail($sformatf("parity busy %b after the parity 1 pop", parity_busy));
    end
    drain();
  endtask

  // Draw the next record of the random traffic
  function automatic queue_entry_t random_entry();
    logic [KEY_W-1:0] key;
    logic parity;
    key = key_base + KEY_W'($urandom_range(key_pool - 1));
    case (parity_mode)
      0: parity = 1'b0;
      1: parity = 1'b1;
      default: parity = chance(10) ? 1'($urandom()) : pending_entry.parity;
    endcase
    return make_entry(key, parity, 1'($urandom()), $urandom());
  endfunction

  task automatic random_phase(input int unsigned cycles, input int unsigned enq_pct,
                              input int unsigned pop_pct, input int unsigned pool,
                              input int unsigned parity_sel, input int unsigned reset_at);
    bit fired;
    logic [NUM_BANKS-1:0] pops;
    enq_percent = enq_pct;
    pop_percent = pop_pct;
    key_pool = pool;
    parity_mode = parity_sel;
    stray_percent = (pool <= 4) ? 15 : 0;
    key_base = $urandom();
    $display("[%0d] random: enqueue %0d%%, pop %0d%%, %0d keys, parity mode %0d", cycle, enq_pct,
             pop_pct, pool, parity_sel);
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        $display("[%0d] reset under traffic", cycle);
        apply_reset(2);
      end
      if (!pending_valid && chance(enq_percent)) begin
        pending_entry = random_entry();
        pending_bank = bank_of(pending_entry.key);
        if (chance(stray_percent)) begin
          pending_bank = $urandom_range(NUM_BANKS - 1);
        end
        pending_valid = 1'b1;
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        pops[b] = (model_q[b].size() != 0) && chance(pop_percent);
      end
      drive_cycle(pending_valid, pending_bank, pending_entry, pops, fired);
      if (fired) begin
        pending_valid = 1'b0;
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    enqueues = 0;
    combines = 0;
    pops_done = 0;
    full_stalls = 0;
    peak_occupancy = 0;
    combine_with_pop = 0;
    discarded = 0;
    pending_valid = 1'b0;
    pending_entry = '0;
    model_prev_valid = 1'b0;
    model_prev_bank = 0;
    enq_valid = 1'b0;
    enq_bank = '0;
    enq_entry = '0;
    pop = '0;
    rst_n = 1'b0;

    $display("[0] reset from random state");
    @(negedge clk);
    apply_reset(4);

    // Access in the first cycle after reset
    send(make_entry(key_for_bank(0, 32'h0030_0000), 1'b0, 1'b0, 32'd1), '0);
    drain();

    directed_combine();
    directed_full();
    directed_parity();

    random_phase(RANDOM_PHASE_CYCLES, 60, 50, 4, 2, RANDOM_PHASE_CYCLES);
    random_phase(RANDOM_PHASE_CYCLES, 100, 20, 2, 2, RANDOM_PHASE_CYCLES);
    random_phase(RANDOM_PHASE_CYCLES, 90, 70, 1, 0, RANDOM_PHASE_CYCLES);
    random_phase(RANDOM_PHASE_CYCLES, 100, 95, 3, 1, RANDOM_PHASE_CYCLES);
    random_phase(RANDOM_PHASE_CYCLES, 80, 30, 64, 2, RANDOM_PHASE_CYCLES / 2);
    random_phase(RANDOM_PHASE_CYCLES, 100, 50, 8, 2, RANDOM_PHASE_CYCLES);
    random_phase(RANDOM_PHASE_CYCLES, 30, 5, 2, 2, RANDOM_PHASE_CYCLES);
    random_phase(RANDOM_PHASE_CYCLES, 100, 35, 4, 2, 1_000);
    pending_valid = 1'b0;
    drain();
    idle_cycles(2);

    $display("MEASURED lane_queues enqueues %0d", enqueues);
    $display("MEASURED lane_queues combines %0d (%0d with a pop of the same queue)", combines,
             combine_with_pop);
    $display("MEASURED lane_queues pops %0d", pops_done);
    $display("MEASURED lane_queues full stall cycles %0d", full_stalls);
    $display("MEASURED lane_queues peak occupancy %0d of %0d", peak_occupancy, QUEUE_DEPTH);

    if (combines == 0 || combine_with_pop == 0 || full_stalls == 0
        || peak_occupancy != QUEUE_DEPTH) begin
      fail("random traffic missed a combine, a combine with pop or a full queue");
    end
    if (enqueues != combines + pops_done + discarded) begin
      fail($sformatf(
           "%0d enqueues against %0d combines, %0d pops and %0d lost to reset",
           enqueues,
           combines,
           pops_done,
           discarded
           ));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
