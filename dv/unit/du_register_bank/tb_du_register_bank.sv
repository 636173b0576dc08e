// Register bank unit test

module tb_du_register_bank;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned ENVS = 2;

  logic                   clk;
  logic        [ENVS-1:0] done;
  int unsigned            errors [ENVS];
  int unsigned            cycles;

  // Formal size: 2 lanes, 2 banks, 2 campaigns of 16 registers, 4 words per parity
  tb_du_register_bank_env #(
    .NAME          ("formal"),
    .NUM_LANES     (2),
    .NUM_BANKS     (2),
    .CAMPAIGNS     (2),
    .INDEX_BITS    (4),
    .REGS_PER_WORD (4),
    .BANK          (1),
    .SEED          (11),
    .HOT_WORDS     (2),
    .SWEEP_ROUNDS  (60),
    .RANDOM_UPDATES(6000),
    .WALK_ROUNDS   (12)
  ) u_formal (
    .i_clk   (clk),
    .o_done  (done[0]),
    .o_errors(errors[0])
  );

  // Full size: 4 lanes, 4 banks, 1,024 campaigns of 256 registers, 8,192 words per parity
  tb_du_register_bank_env #(
    .NAME          ("full"),
    .NUM_LANES     (4),
    .NUM_BANKS     (4),
    .CAMPAIGNS     (1024),
    .INDEX_BITS    (8),
    .REGS_PER_WORD (8),
    .BANK          (2),
    .SEED          (22),
    .HOT_WORDS     (6),
    .SWEEP_ROUNDS  (60),
    .RANDOM_UPDATES(8000),
    .WALK_ROUNDS   (4)
  ) u_full (
    .i_clk   (clk),
    .o_done  (done[1]),
    .o_errors(errors[1])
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

module tb_du_register_bank_env
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter string       NAME = "full",
  parameter int unsigned NUM_LANES = 4,
  parameter int unsigned NUM_BANKS = 4,
  parameter int unsigned CAMPAIGNS = 1024,
  parameter int unsigned INDEX_BITS = 8,
  parameter int unsigned REGS_PER_WORD = 8,
  parameter int unsigned BANK = 0,
  parameter int unsigned SEED = 1,
  parameter int unsigned HOT_WORDS = 6,
  parameter int unsigned SWEEP_ROUNDS = 40,
  parameter int unsigned RANDOM_UPDATES = 6000,
  parameter int unsigned WALK_ROUNDS = 4
) (
  input  logic        i_clk,
  output logic        o_done,
  output int unsigned o_errors
);

  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned POSITION_BITS = $clog2(REGS_PER_WORD);
  localparam int unsigned INDEXES = 2 ** INDEX_BITS;
  localparam int unsigned WORDS_PER_CAMPAIGN = INDEXES / (NUM_BANKS * REGS_PER_WORD);
  localparam int unsigned WORDS = CAMPAIGNS * WORDS_PER_CAMPAIGN;
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned MAX_SPACING = 8;
  localparam int unsigned SWEEP_REPEATS = 4;
  localparam int unsigned MIN_SPACING_HITS = 20;

  // Cycles from acceptance (the cycle with i_upd_valid high) to the count pulse and to the RAM
  // write, and from a walk read request to its data
  localparam int unsigned LAT_COUNTED = 1;
  localparam int unsigned LAT_WRITE = 3;
  localparam int unsigned LAT_READ = 1;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    logic [63:0] cycle;
    logic        parity;
    logic [31:0] address;
    word_t       word;
  } expect_t;

  // Bank ports
  logic                                      rst_n;
  logic                                      upd_valid;
  update_tag_t                               upd_tag;
  logic         [NUM_LANES-1:0]              upd_mask;
  lane_counts_t [NUM_LANES-1:0]              upd_counts;
  logic         [1:0]                        flush_owns;
  logic         [1:0]                        release_pulse;
  logic                                      walk_parity;
  logic                                      walk_rd_en;
  logic         [ADDR_W-1:0]                 walk_rd_addr;
  logic                                      walk_rd_valid;
  logic         [WORD_W-1:0]                 walk_rd_data;
  logic                                      walk_clr_en;
  logic         [ADDR_W-1:0]                 walk_clr_addr;
  logic                                      init_done;
  logic         [1:0]                        has_data;
  logic         [1:0][DU_EVENTS_W-1:0]       events;
  logic         [1:0]                        parity_busy;
  logic         [UPD_EVENTS_W-1:0]           cnt_counted;

  gtw_du_register_bank #(
    .NUM_LANES    (NUM_LANES),
    .NUM_BANKS    (NUM_BANKS),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_upd_valid    (upd_valid),
    .i_upd_tag      (upd_tag),
    .i_upd_mask     (upd_mask),
    .i_upd_counts   (upd_counts),
    .i_flush_owns   (flush_owns),
    .i_release      (release_pulse),
    .i_walk_parity  (walk_parity),
    .i_walk_rd_en   (walk_rd_en),
    .i_walk_rd_addr (walk_rd_addr),
    .o_walk_rd_valid(walk_rd_valid),
    .o_walk_rd_data (walk_rd_data),
    .i_walk_clr_en  (walk_clr_en),
    .i_walk_clr_addr(walk_clr_addr),
    .o_init_done    (init_done),
    .o_has_data     (has_data),
    .o_events       (events),
    .o_parity_busy  (parity_busy),
    .o_cnt_counted  (cnt_counted)
  );

  // Register model: every register of every campaign, per parity
  logic [DU_REG_W-1:0] sketch[2][CAMPAIGNS][INDEXES];

  // Expected RAM writes and walk read data, oldest first
  expect_t write_expect[$];
  expect_t read_expect[$];

  // Cycle model of the counts and flags
  logic [1:0][63:0] events_model;
  logic [1:0]       has_data_model;
  logic             accept_valid[LAT_WRITE+1];
  logic             accept_parity[LAT_WRITE+1];
  logic [3:0]       accept_events[LAT_WRITE+1];
  logic [3:0]       issue_events;

  // RAM write ports, observed for the write check
  logic [1:0]              ram_wr_en;
  logic [1:0][ADDR_W-1:0]  ram_wr_addr;
  logic [1:0][WORD_W-1:0]  ram_wr_data;

  // Test state
  logic [63:0] cycle_count;
  logic [63:0] reset_end_cycle;
  logic [1:0]  traffic_parities;
  bit          walk_running;
  bit          init_seen;
  int unsigned errors;
  int unsigned hot_words[$];
  logic [63:0] last_issue[int unsigned];
  int unsigned last_position[int unsigned];

  // Coverage and figures
  int unsigned spacing_hits[2][2][MAX_SPACING+1];
  int unsigned total_updates;
  int unsigned total_records;
  int unsigned merged_lanes;
  int unsigned multi_lane_updates;
  int unsigned garbage_lanes;
  int unsigned update_writes;
  int unsigned walk_reads;
  int unsigned walk_clears;
  int unsigned walk_nonzero_reads;
  int unsigned beside_walk;
  int unsigned busy_walk_reads;
  int unsigned same_cycle_clears;
  int unsigned other_word_clears;
  int unsigned release_cycle_updates;
  int unsigned init_cycles[$];
  int unsigned dirty_words;
  int unsigned releases;
  int unsigned busy_cycles[2];

  event fill_go;

  for (genvar p = 0; p < 2; p++) begin : g_ram_probe
    assign ram_wr_en[p] = u_dut.g_parity[p].wr_en;
    assign ram_wr_addr[p] = u_dut.g_parity[p].wr_addr;
    assign ram_wr_data[p] = u_dut.g_parity[p].wr_data;

    // Fill the RAM with random words before reset
`ifndef GTW_RAM_MACROS
    always @(fill_go) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        word_t value;
        for (int unsigned k = 0; k < REGS_PER_WORD; k++) begin
          value[k*DU_REG_W+:DU_REG_W] = DU_REG_W'($urandom());
        end
        u_dut.g_parity[p].u_ram.mem[w] = value;
        if (value != '0) begin
          dirty_words++;
        end
      end
    end
`endif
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

  // Placement of register j of campaign c, as the interface specification gives it
  function automatic int unsigned word_of(input int unsigned campaign, input int unsigned index);
    return campaign * WORDS_PER_CAMPAIGN + (index >> (BANK_BITS + POSITION_BITS));
  endfunction

  function automatic int unsigned position_of(input int unsigned index);
    return (index >> BANK_BITS) % REGS_PER_WORD;
  endfunction

  function automatic int unsigned index_at(input int unsigned address,
                                           input int unsigned position);
    int unsigned upper;
    upper = address % WORDS_PER_CAMPAIGN;
    return (upper << (BANK_BITS + POSITION_BITS)) | (position << BANK_BITS) | BANK;
  endfunction

  function automatic word_t model_word(input logic parity, input int unsigned address);
    word_t       word;
    int unsigned campaign;
    campaign = address / WORDS_PER_CAMPAIGN;
    for (int unsigned k = 0; k < REGS_PER_WORD; k++) begin
      word[k*DU_REG_W+:DU_REG_W] = sketch[parity][campaign][index_at(address, k)];
    end
    return word;
  endfunction

  function automatic void model_clear_word(input logic parity, input int unsigned address);
    int unsigned campaign;
    campaign = address / WORDS_PER_CAMPAIGN;
    for (int unsigned k = 0; k < REGS_PER_WORD; k++) begin
      sketch[parity][campaign][index_at(address, k)] = '0;
    end
  endfunction

  function automatic void model_clear_all();
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned c = 0; c < CAMPAIGNS; c++) begin
        for (int unsigned j = 0; j < INDEXES; j++) begin
          sketch[p][c][j] = '0;
        end
      end
    end
  endfunction

  // Key: rank from bit 0, register index above it, campaign above the index
  function automatic logic [KEY_W-1:0] make_key(input int unsigned campaign,
                                                input int unsigned index,
                                                input int unsigned rank);
    return KEY_W'(rank) | (KEY_W'(index) << DU_REG_W) | (KEY_W'(campaign) << (DU_REG_W + INDEX_BITS));
  endfunction

  // Mostly small ranks as a hash gives them, with the largest and uniform ones mixed in
  function automatic int unsigned random_rank();
    int unsigned choice;
    choice = $urandom_range(0, 99);
    if (choice < 10) begin
      return RANK_MAX;
    end else if (choice < 20) begin
      return 1;
    end else if (choice < 60) begin
      return $urandom_range(1, RANK_MAX);
    end
    return $urandom_range(1, 8);
  endfunction

  function automatic int unsigned random_word();
    if ((hot_words.size() > 0) && ($urandom_range(0, 99) < 40)) begin
      return hot_words[$urandom_range(0, hot_words.size() - 1)];
    end
    return $urandom_range(0, WORDS - 1);
  endfunction

  function automatic logic pick_parity();
    if (traffic_parities == 2'b11) begin
      return 1'($urandom_range(0, 1));
    end
    return traffic_parities[1];
  endfunction

  // Drive random values on the update inputs while they are not valid
  function automatic void idle_inputs();
    upd_valid = 1'b0;
    upd_tag = update_tag_t'({$urandom(), $urandom()});
    upd_mask = NUM_LANES'($urandom());
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      upd_counts[l] = lane_counts_t'({$urandom(), $urandom()});
    end
    issue_events = '0;
  endfunction

  function automatic void idle_walk();
    walk_rd_en = 1'b0;
    walk_clr_en = 1'b0;
    walk_parity = 1'($urandom());
    walk_rd_addr = ADDR_W'($urandom());
    walk_clr_addr = ADDR_W'($urandom());
  endfunction

  // Drive one update for the coming cycle and apply it to the model
  function automatic void drive_update(input logic parity, input int unsigned address,
                                       input int unsigned position, input int unsigned rank);
    int unsigned campaign;
    int unsigned index;
    int unsigned slot;
    int unsigned records;
    int unsigned spacing;
    int unsigned lanes;
    logic [1:0]  impressions;
    logic [1:0]  clicks;
    logic [3:0]  sum;
    expect_t     expected;

    campaign = address / WORDS_PER_CAMPAIGN;
    index = index_at(address, position);
    if ((word_of(campaign, index) != address) || (position_of(index) != position)) begin
      fail("bench placement is inconsistent");
    end

    upd_valid = 1'b1;
    upd_tag = update_tag_t'({$urandom(), $urandom()});
    upd_tag.key = make_key(campaign, index, rank);
    upd_tag.parity = parity;
    do begin
      upd_mask = NUM_LANES'($urandom());
    end while (upd_mask == '0);
    sum = '0;
    lanes = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (upd_mask[l]) begin
        records = $urandom_range(1, 2);
        impressions = '0;
        clicks = '0;
        for (int unsigned r = 0; r < records; r++) begin
          if ($urandom_range(0, 1) == 1) begin
            impressions++;
          end else begin
            clicks++;
          end
        end
        upd_counts[l] = lane_counts_t'({$urandom(), $urandom()});
        upd_counts[l].impressions = impressions;
        upd_counts[l].clicks = clicks;
        sum += 4'(records);
        total_records += records;
        lanes++;
        if (records == 2) begin
          merged_lanes++;
        end
      end else if ($urandom_range(0, 3) == 0) begin
        // Unserved lanes must be ignored even when not zero
        upd_counts[l] = lane_counts_t'({$urandom(), $urandom()});
        garbage_lanes++;
      end else begin
        upd_counts[l] = '0;
      end
    end
    if (lanes > 1) begin
      multi_lane_updates++;
    end
    issue_events = sum;
    total_updates++;

    // Record the spacing to the previous update of the same word
    slot = (32'(parity) * WORDS) + address;
    if (last_issue.exists(slot)) begin
      spacing = 32'(cycle_count - last_issue[slot]);
      if ((spacing >= 1) && (spacing <= MAX_SPACING)) begin
        spacing_hits[parity][(last_position[slot] == position) ? 0 : 1][spacing]++;
      end
    end
    last_issue[slot] = cycle_count;
    last_position[slot] = position;

    // Apply the maximum and expect the whole word written back
    if (sketch[parity][campaign][index] < DU_REG_W'(rank)) begin
      sketch[parity][campaign][index] = DU_REG_W'(rank);
    end
    expected.cycle = cycle_count;
    expected.parity = parity;
    expected.address = address;
    expected.word = model_word(parity, address);
    write_expect.push_back(expected);
  endfunction

  task automatic issue(input logic parity, input int unsigned address, input int unsigned position,
                       input int unsigned rank);
    drive_update(parity, address, position, rank);
    @(negedge i_clk);
    idle_inputs();
  endtask

  task automatic idle(input int unsigned cycles);
    idle_inputs();
    repeat (cycles) @(negedge i_clk);
  endtask

  task automatic issue_random(input logic parity);
    issue(parity, random_word(), $urandom_range(0, REGS_PER_WORD - 1), random_rank());
  endtask

  // Wait until no update of the parity is left in the bank
  task automatic wait_quiet(input logic parity);
    bit quiet;
    do begin
      @(negedge i_clk);
      quiet = !parity_busy[parity];
      for (int unsigned i = 0; i < LAT_WRITE + 1; i++) begin
        quiet &= !(accept_valid[i] && (accept_parity[i] == parity));
      end
      foreach (write_expect[i]) begin
        quiet &= (write_expect[i].parity != parity);
      end
    end while (!quiet);
  endtask

  // Per-cycle checks of the counts, flags, writes and walk data
  always @(posedge i_clk) begin
    logic [1:0]  busy_want;
    logic [3:0]  counted_want;
    expect_t     expected;

    if (rst_n !== 1'b1) begin
      events_model <= '0;
      has_data_model <= '0;
      for (int unsigned i = 0; i < LAT_WRITE + 1; i++) begin
        accept_valid[i] <= 1'b0;
      end
    end else begin
      // Busy from acceptance up to the write, and the count one cycle after acceptance
      busy_want = '0;
      if (upd_valid) begin
        busy_want[upd_tag.parity] = 1'b1;
      end
      for (int unsigned i = 0; i < LAT_WRITE; i++) begin
        if (accept_valid[i]) begin
          busy_want[accept_parity[i]] = 1'b1;
        end
      end
      counted_want = accept_valid[LAT_COUNTED-1] ? accept_events[LAT_COUNTED-1] : '0;
      if (parity_busy !== busy_want) begin
        fail($sformatf("parity busy %b, expected %b", parity_busy, busy_want));
      end
      if (32'(cnt_counted) !== 32'(counted_want)) begin
        fail($sformatf("counted %0d events, expected %0d", cnt_counted, counted_want));
      end
      for (int unsigned p = 0; p < 2; p++) begin
        if (64'(events[p]) !== events_model[p]) begin
          fail($sformatf("parity %0d events %0d, expected %0d", p, events[p], events_model[p]));
        end
        if (has_data[p] !== has_data_model[p]) begin
          fail($sformatf("parity %0d has data %b, expected %b", p, has_data[p],
                         has_data_model[p]));
        end
        if (parity_busy[p] === 1'b1) begin
          busy_cycles[p]++;
        end
      end

      // Step the count model: a release clears, the update counted now adds
      for (int unsigned p = 0; p < 2; p++) begin
        logic [63:0] next_events;
        logic        next_has_data;
        next_events = release_pulse[p] ? '0 : events_model[p];
        next_has_data = release_pulse[p] ? 1'b0 : has_data_model[p];
        if (accept_valid[LAT_COUNTED-1] && (accept_parity[LAT_COUNTED-1] == 1'(p))) begin
          next_events += 64'(accept_events[LAT_COUNTED-1]);
          next_has_data = 1'b1;
        end
        events_model[p] <= next_events;
        has_data_model[p] <= next_has_data;
      end
      for (int unsigned i = LAT_WRITE; i > 0; i--) begin
        accept_valid[i] <= accept_valid[i-1];
        accept_parity[i] <= accept_parity[i-1];
        accept_events[i] <= accept_events[i-1];
      end
      accept_valid[0] <= upd_valid;
      accept_parity[0] <= upd_tag.parity;
      accept_events[0] <= issue_events;

      // Init done rises once, exactly when the sweep ends
      if (init_done === 1'b1) begin
        if (!init_seen) begin
          init_seen = 1'b1;
          init_cycles.push_back(32'(cycle_count - reset_end_cycle));
        end
      end else if (init_seen) begin
        fail("init done fell without a reset");
      end

      // RAM writes: the sweep, walk clears and update writes
      for (int unsigned p = 0; p < 2; p++) begin
        if (ram_wr_en[p] !== 1'b1) begin
          continue;
        end
        if (init_done !== 1'b1) begin
          if (ram_wr_data[p] !== '0) begin
            fail($sformatf("sweep writes nonzero data to parity %0d", p));
          end
        end else if (flush_owns[p]) begin
          if (!walk_clr_en || (walk_parity != 1'(p)) || (ram_wr_addr[p] != walk_clr_addr) ||
              (ram_wr_data[p] !== '0)) begin
            fail($sformatf("write to owned parity %0d that is no walk clear", p));
          end
        end else if (write_expect.size() == 0) begin
          fail($sformatf("unexpected write to parity %0d word %0d", p, ram_wr_addr[p]));
        end else begin
          expected = write_expect.pop_front();
          update_writes++;
          if ((cycle_count != expected.cycle + 64'(LAT_WRITE)) || (expected.parity != 1'(p)) ||
              (32'(ram_wr_addr[p]) != expected.address) || (ram_wr_data[p] !== expected.word)) begin
            fail($sformatf(
                 "write parity %0d word %0d data %h, expected parity %0d word %0d data %h from cycle %0d",
                 p, ram_wr_addr[p], ram_wr_data[p], expected.parity, expected.address,
                 expected.word, expected.cycle));
          end
        end
      end
      if ((write_expect.size() > 0) && (cycle_count >= write_expect[0].cycle + 64'(LAT_WRITE))) begin
        if (ram_wr_en[write_expect[0].parity] !== 1'b1) begin
          fail($sformatf("update of cycle %0d was never written", write_expect[0].cycle));
          void'(write_expect.pop_front());
        end
      end

      // Walk read data
      if (walk_rd_valid === 1'b1) begin
        if (read_expect.size() == 0) begin
          fail("walk read data with no read");
        end else begin
          expected = read_expect.pop_front();
          if ((cycle_count != expected.cycle + 64'(LAT_READ)) || (walk_rd_data !== expected.word)) begin
            fail($sformatf("walk read of parity %0d word %0d returned %h, expected %h",
                           expected.parity, expected.address, walk_rd_data, expected.word));
          end
        end
      end else if ((read_expect.size() > 0) && (cycle_count >= read_expect[0].cycle + 64'(LAT_READ))) begin
        fail($sformatf("walk read of cycle %0d returned nothing", read_expect[0].cycle));
        void'(read_expect.pop_front());
      end
    end
  end

  // Reset, with the RAMs holding random words or earlier data
  task automatic reset_bank(input bit fill);
    rst_n = 1'b0;
    flush_owns = 2'b11;
    release_pulse = 2'b00;
    idle_inputs();
    idle_walk();
    write_expect.delete();
    read_expect.delete();
    last_issue.delete();
    last_position.delete();
    init_seen = 1'b0;
    @(negedge i_clk);
    if (fill) begin
      -> fill_go;
    end
    repeat (4) @(negedge i_clk);
    model_clear_all();
    rst_n = 1'b1;
    reset_end_cycle = cycle_count;
    while (init_done !== 1'b1) begin
      @(negedge i_clk);
      if (32'(cycle_count - reset_end_cycle) > WORDS + 16) begin
        fail("init done never rose");
        break;
      end
    end
    $display("[%s] cycle %0d: register clear done", NAME, cycle_count);
  endtask

  // Read every word of an owned parity, with a clear of each word behind its read
  task automatic walk(input logic parity, input bit shuffle);
    int unsigned order[$];
    int unsigned cleared[$];
    int unsigned next;
    int unsigned lag;
    int unsigned address;
    expect_t     expected;

    for (int unsigned w = 0; w < WORDS; w++) begin
      order.push_back(w);
    end
    if (shuffle) begin
      order.shuffle();
    end
    next = 0;
    lag = $urandom_range(0, 3);
    while ((next < WORDS) || (cleared.size() > 0)) begin
      idle_walk();
      walk_parity = parity;
      if ((next < WORDS) && ($urandom_range(0, 99) < 85)) begin
        address = order[next];
        next++;
        walk_rd_en = 1'b1;
        walk_rd_addr = ADDR_W'(address);
        expected.cycle = cycle_count;
        expected.parity = parity;
        expected.address = address;
        expected.word = model_word(parity, address);
        read_expect.push_back(expected);
        cleared.push_back(address);
        walk_reads++;
        if (expected.word != '0) begin
          walk_nonzero_reads++;
        end
      end
      if ((cleared.size() > 0) && ((cleared.size() > lag) || (next == WORDS)) &&
          ($urandom_range(0, 99) < 90)) begin
        address = cleared.pop_front();
        walk_clr_en = 1'b1;
        walk_clr_addr = ADDR_W'(address);
        model_clear_word(parity, address);
        walk_clears++;
        if (walk_rd_en && (walk_rd_addr == walk_clr_addr)) begin
          same_cycle_clears++;
        end else if (walk_rd_en) begin
          other_word_clears++;
        end
      end
      if ($urandom_range(0, 99) < 5) begin
        lag = $urandom_range(0, 3);
      end
      @(negedge i_clk);
    end
    idle_walk();
    while (read_expect.size() > 0) begin
      @(negedge i_clk);
    end
  endtask

  // Hand a parity over to the walk and back, as window control does
  task automatic take_parity(input logic parity);
    traffic_parities[parity] = 1'b0;
    wait_quiet(parity);
    flush_owns[parity] = 1'b1;
    @(negedge i_clk);
  endtask

  task automatic release_parity(input logic parity, input bit update_now);
    flush_owns[parity] = 1'b0;
    release_pulse[parity] = 1'b1;
    releases++;
    if (update_now) begin
      // An update of the released parity in the release cycle counts for the new window
      issue_random(parity);
      release_cycle_updates++;
    end else begin
      @(negedge i_clk);
    end
    release_pulse[parity] = 1'b0;
    traffic_parities[parity] = 1'b1;
  endtask

  // The same word every d cycles, with other words, the other parity and idles between
  task automatic spacing_sweep(input int unsigned rounds);
    int unsigned address;
    int unsigned position;
    int unsigned choice;
    logic        parity;
    for (int unsigned spacing = 1; spacing <= MAX_SPACING; spacing++) begin
      $display("[%s] cycle %0d: spacing sweep, %0d cycles", NAME, cycle_count, spacing);
      for (int unsigned round = 0; round < rounds; round++) begin
        address = random_word();
        position = $urandom_range(0, REGS_PER_WORD - 1);
        parity = pick_parity();
        for (int unsigned repeat_index = 0; repeat_index < SWEEP_REPEATS; repeat_index++) begin
          // Same register or another register of the word
          if ($urandom_range(0, 1) == 1) begin
            position = $urandom_range(0, REGS_PER_WORD - 1);
          end
          issue(parity, address, position, random_rank());
          for (int unsigned gap = 1; gap < spacing; gap++) begin
            choice = $urandom_range(0, 9);
            if (choice < 3) begin
              idle(1);
            end else if ((choice < 6) && (traffic_parities == 2'b11)) begin
              issue(!parity, address, $urandom_range(0, REGS_PER_WORD - 1), random_rank());
            end else begin
              issue_random(pick_parity());
            end
          end
        end
      end
    end
  endtask

  task automatic random_traffic(input int unsigned count, input bit full_rate);
    for (int unsigned i = 0; i < count; i++) begin
      issue_random(pick_parity());
      if (!full_rate && ($urandom_range(0, 99) < 25)) begin
        idle($urandom_range(1, MAX_SPACING));
      end
    end
  endtask

  // Updates at full rate on the open parity for as long as the walk runs
  task automatic walk_traffic(input logic parity);
    while (walk_running) begin
      issue_random(parity);
      beside_walk++;
    end
  endtask

  task automatic flush(input logic parity, input bit shuffle, input bit busy_other,
                       input bit update_at_release);
    bit          update_now;
    int unsigned reads_before;
    $display("[%s] cycle %0d: walk of parity %0d%s", NAME, cycle_count, parity,
             busy_other ? " beside full-rate updates" : "");
    take_parity(parity);
    walk_running = 1'b1;
    reads_before = walk_reads;
    if (busy_other) begin
      fork
        begin
          walk(parity, shuffle);
          walk_running = 1'b0;
        end
        walk_traffic(!parity);
      join
      busy_walk_reads += walk_reads - reads_before;
    end else begin
      walk(parity, shuffle);
      walk_running = 1'b0;
    end
    update_now = update_at_release;
    release_parity(parity, update_now);
  endtask

  // The first update of a word after its clear must not take a word from an earlier update.
  // The pipeline still names the last word written, so that word is updated again right
  // after the walk, with no other update in between.
  task automatic stale_case(input logic parity);
    int unsigned address;
    $display("[%s] cycle %0d: update of a cleared word after a walk of parity %0d", NAME,
             cycle_count, parity);
    address = random_word();
    traffic_parities = 2'b00;
    wait_quiet(!parity);
    issue(parity, address, $urandom_range(0, REGS_PER_WORD - 1), RANK_MAX);
    flush(parity, 1'b0, 1'b0, 1'b0);
    issue(parity, address, $urandom_range(0, REGS_PER_WORD - 1), 1);
    traffic_parities = 2'b11;
  endtask

  // Every word of both parities must read zero
  task automatic check_zero();
    traffic_parities = 2'b00;
    for (int unsigned p = 0; p < 2; p++) begin
      wait_quiet(1'(p));
    end
    flush_owns = 2'b11;
    @(negedge i_clk);
    walk(1'b0, 1'b0);
    walk(1'b1, 1'b1);
    flush_owns = 2'b00;
    traffic_parities = 2'b11;
    @(negedge i_clk);
  endtask

  task automatic report_coverage();
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned same = 0; same < 2; same++) begin
        string line;
        line = "";
        for (int unsigned s = 1; s <= MAX_SPACING; s++) begin
          line = {line, $sformatf(" %0d", spacing_hits[p][same][s])};
          if (spacing_hits[p][same][s] < MIN_SPACING_HITS) begin
            fail($sformatf("parity %0d, %s register, spacing %0d seen only %0d times", p,
                           (same == 0) ? "same" : "other", s, spacing_hits[p][same][s]));
          end
        end
        $display("MEASURED %s parity %0d word updated again after 1..8 cycles, %s register:%s",
                 NAME, p, (same == 0) ? "same" : "other", line);
      end
    end
  endtask

  // Test sequence
  initial begin
    void'($urandom(SEED));
    o_done = 1'b0;
    errors = 0;
    walk_running = 1'b0;
    traffic_parities = 2'b11;
    total_updates = 0;
    total_records = 0;
    merged_lanes = 0;
    multi_lane_updates = 0;
    garbage_lanes = 0;
    update_writes = 0;
    walk_reads = 0;
    walk_clears = 0;
    walk_nonzero_reads = 0;
    beside_walk = 0;
    busy_walk_reads = 0;
    same_cycle_clears = 0;
    other_word_clears = 0;
    release_cycle_updates = 0;
    dirty_words = 0;
    releases = 0;
    busy_cycles = '{0, 0};
    foreach (spacing_hits[p, same, s]) begin
      spacing_hits[p][same][s] = 0;
    end
    for (int unsigned i = 0; i < HOT_WORDS; i++) begin
      hot_words.push_back($urandom_range(0, WORDS - 1));
    end

    // Start from random RAM contents
    $display("[%s] cycle 0: reset with random RAM contents, %0d words per parity", NAME, WORDS);
    reset_bank(1'b1);
`ifndef GTW_RAM_MACROS
    if (dirty_words == 0) begin
      fail("the RAMs held no nonzero word before reset");
    end
`endif
    check_zero();
    issue(1'b0, random_word(), $urandom_range(0, REGS_PER_WORD - 1), 1);
    stale_case(1'b1);

    // Updates at every spacing, then random traffic on both parities
    spacing_sweep(SWEEP_ROUNDS);
    $display("[%s] cycle %0d: random traffic", NAME, cycle_count);
    random_traffic(RANDOM_UPDATES, 1'b0);
    random_traffic(RANDOM_UPDATES / 4, 1'b1);

    // Windows alternate parity, and the walk of one runs beside updates of the other
    for (int unsigned round = 0; round < WALK_ROUNDS; round++) begin
      flush(1'(round % 2), (round % 4) >= 2, 1'b1, (round % 4) < 2);
      random_traffic(RANDOM_UPDATES / 4, round % 2 == 1);
    end
    stale_case(1'b0);

    // Reset with data in both RAMs and updates in flight
    $display("[%s] cycle %0d: reset during traffic", NAME, cycle_count);
    fork
      random_traffic(64, 1'b1);
      begin
        repeat (40) @(negedge i_clk);
        #1;
      end
    join_any
    disable fork;
    reset_bank(1'b0);
    check_zero();

    // Final traffic, then walk both parities against the model
    spacing_sweep(SWEEP_ROUNDS / 4);
    random_traffic(RANDOM_UPDATES / 4, 1'b0);
    flush(1'b0, 1'b0, 1'b1, 1'b0);
    traffic_parities = 2'b00;
    flush(1'b1, 1'b1, 1'b0, 1'b0);
    traffic_parities = 2'b00;
    idle(8);

    if ((write_expect.size() != 0) || (read_expect.size() != 0)) begin
      fail("writes or walk reads still pending at the end");
    end
    if ((parity_busy !== 2'b00) || (has_data !== 2'b00)) begin
      fail("bank busy or holding data at the end");
    end
    if (merged_lanes == 0) begin
      fail("no lane carried two records");
    end
    if ((NUM_LANES > 1) && (multi_lane_updates == 0)) begin
      fail("no update served several lanes");
    end
    if ((same_cycle_clears == 0) || (other_word_clears == 0) || (release_cycle_updates == 0)) begin
      fail("a walk or release case was never exercised");
    end
    if (beside_walk < busy_walk_reads) begin
      fail($sformatf("only %0d updates beside %0d walk reads", beside_walk, busy_walk_reads));
    end
    report_coverage();

    foreach (init_cycles[i]) begin
      $display("MEASURED %s register clear after reset %0d: %0d cycles for %0d words", NAME, i,
               init_cycles[i], WORDS);
      if (init_cycles[i] != WORDS) begin
        fail($sformatf("register clear took %0d cycles, expected %0d", init_cycles[i], WORDS));
      end
    end
    $display("MEASURED %s updates: %0d with %0d records, %0d lanes of two records, %0d of several lanes, %0d unserved lanes not zero",
             NAME, total_updates, total_records, merged_lanes, multi_lane_updates, garbage_lanes);
    $display("MEASURED %s update writes checked: %0d, latency %0d cycles", NAME, update_writes,
             LAT_WRITE);
    $display("MEASURED %s walk reads: %0d (%0d not zero), clears %0d (%0d with the read of the same word, %0d beside another read), updates beside walks %0d",
             NAME, walk_reads, walk_nonzero_reads, walk_clears, same_cycle_clears,
             other_word_clears, beside_walk);
    $display("MEASURED %s releases %0d, updates in the release cycle %0d, busy cycles parity 0 %0d, parity 1 %0d, words not zero before reset %0d",
             NAME, releases, release_cycle_updates, busy_cycles[0], busy_cycles[1], dirty_words);
    $display("[%s] done at cycle %0d with %0d errors", NAME, cycle_count, errors);
    o_done = 1'b1;
  end

endmodule
