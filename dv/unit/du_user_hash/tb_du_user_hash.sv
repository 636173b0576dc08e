// User hash unit test

module tb_du_user_hash_env
  import gtw_pkg::*;
#(
  parameter string NAME = "full",
  parameter int unsigned SEED = 1,
  parameter int unsigned CAMPAIGNS = 1024,
  parameter int unsigned INDEX_BITS = 8,
  parameter bit DISTRIBUTION = 1'b1
) (
  input  logic        clk,
  output bit          done,
  output int unsigned errors
);

  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned REST_W = 64 - INDEX_BITS;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned INDEXES = 2 ** INDEX_BITS;
  localparam int unsigned DIST_IDS = 65536;
  localparam int unsigned RANK_BINS = 13;

  // Upper 0.1% points of the chi-square distribution for 255 and 12 degrees of freedom
  localparam real CRITICAL_INDEX = 330.520;
  localparam real CRITICAL_RANK = 32.909;

  // Worked examples of the specification
  localparam logic [63:0] EXAMPLE_USER[2] = '{64'h0, 64'h1234_5678_9ABC_DEF0};
  localparam logic [63:0] EXAMPLE_HASH[2] = '{64'h181E_AB23_19C6_7A5C, 64'hD555_341F_7368_454F};
  localparam int unsigned EXAMPLE_INDEX[2] = '{24, 213};
  localparam int unsigned EXAMPLE_RANK[2] = '{4, 2};

  typedef enum int {
    SET_NONE,
    SET_SEQUENTIAL,
    SET_STRIDE,
    SET_RANDOM,
    SETS
  } dist_set_e;

  typedef enum int {
    GEN_MIXED,
    GEN_SEQUENTIAL,
    GEN_STRIDE,
    GEN_RANDOM_ID
  } generator_e;

  // One record on its way through the unit, with what must come out
  typedef struct {
    logic [RECORD_W-1:0]  data;
    bit                   keep_err;
    logic [1:0]           type_sel;
    int unsigned          push_cycle;
    bit                   tight;
    dist_set_e            dist_set;
    int                   example;
    logic [RECORD_W-1:0]  out_data;
    bit                   out_reserved_bad;
    bit                   out_reserved_free;
    logic [EXCLUDE_W-1:0] out_exclude;
    bit                   counted;
    int unsigned          index;
    int unsigned          rank;
  } item_t;

  logic                 rst_n;
  logic [1:0]           type_sel;
  logic                 rec_push;
  logic [RECORD_W-1:0]  rec_data;
  logic                 rec_keep_err;
  logic                 rec_ready;
  logic                 out_push;
  logic [RECORD_W-1:0]  out_data;
  logic                 out_keep_err;
  logic [EXCLUDE_W-1:0] out_exclude;
  logic                 out_ready;
  logic                 busy;

  gtw_du_user_hash #(
    .CAMPAIGNS (CAMPAIGNS),
    .INDEX_BITS(INDEX_BITS)
  ) u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_type_sel    (type_sel),
    .i_rec_push    (rec_push),
    .i_rec_data    (rec_data),
    .i_rec_keep_err(rec_keep_err),
    .o_rec_ready   (rec_ready),
    .o_rec_push    (out_push),
    .o_rec_data    (out_data),
    .o_rec_keep_err(out_keep_err),
    .o_rec_exclude (out_exclude),
    .i_rec_ready   (out_ready),
    .o_busy        (busy)
  );

  // Stimulus knobs, in percent per cycle
  int unsigned  push_pct;
  int unsigned  ready_pct;
  int unsigned  stall_pct;
  int unsigned  stall_left;
  generator_e   generator;
  logic [63:0]  id_counter;
  item_t        staged;

  // Scoreboard
  item_t        pending[$];
  item_t        directed[$];
  int unsigned  cycle;
  int unsigned  pushed;
  int unsigned  popped;
  int unsigned  dropped_by_reset;
  int unsigned  records_checked;
  int unsigned  counted_seen;
  int unsigned  tight_checked;
  int unsigned  full_stalls;
  int unsigned  resets_under_traffic;
  int unsigned  exclusion_seen[EXCLUDE_W][2];
  int unsigned  reserved_bad_seen[2];
  int unsigned  bad_version_seen;
  int unsigned  bad_type_seen;
  int unsigned  keep_err_seen;
  int unsigned  watermarks_seen;
  int unsigned  examples_checked[2];
  int unsigned  campaign_edge_seen[3];
  bit           rank_seen[RANK_MAX+1];
  bit           index_seen[INDEXES];
  int unsigned  type_sel_seen[4];
  int unsigned  index_bins[SETS][256];
  int unsigned  rank_bins[SETS][RANK_BINS];
  int unsigned  set_records[SETS];

  task automatic fail(input string message);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // User hash, as written in the specification
  function automatic logic [63:0] spec_hash(input logic [63:0] u);
    logic [63:0] x;
    x = ~u + (u << 21);
    x = x ^ (x >> 24);
    x = x + (x << 3) + (x << 8);
    x = x ^ (x >> 14);
    x = x + (x << 2) + (x << 4);
    x = x ^ (x >> 28);
    x = x + (x << 31);
    x = x ^ (x >> 31);
    x = x + (x << 7) + (x << 26);
    return x ^ (x >> 33);
  endfunction

  function automatic int unsigned spec_index(input logic [63:0] h);
    return int'(h >> REST_W);
  endfunction

  // Count leading zeros below the index, plus one
  function automatic int unsigned spec_rank(input logic [63:0] h);
    int unsigned zeros;
    zeros = 0;
    for (int b = int'(REST_W) - 1; b >= 0; b--) begin
      if (h[b]) break;
      zeros++;
    end
    return zeros + 1;
  endfunction

  // Inverse of an odd number modulo 2^64 by Newton steps
  function automatic logic [63:0] odd_inverse(input logic [63:0] a);
    logic [63:0] inverse;
    inverse = a;
    repeat (6) inverse = inverse * (64'd2 - a * inverse);
    return inverse;
  endfunction

  // Undo x ^ (x >> s)
  function automatic logic [63:0] unshift(input logic [63:0] y, input int unsigned s);
    logic [63:0] x;
    x = y;
    for (int unsigned k = s; k < 64; k += s) x ^= y >> k;
    return x;
  endfunction

  // Find the user whose hash is h, to aim at a chosen index and rank
  function automatic logic [63:0] user_for_hash(input logic [63:0] h);
    logic [63:0] x;
    x = unshift(h, 33);
    x = x * odd_inverse(64'd1 + (64'd1 << 7) + (64'd1 << 26));
    x = unshift(x, 31);
    x = x * odd_inverse(64'd1 + (64'd1 << 31));
    x = unshift(x, 28);
    x = x * odd_inverse(64'd21);
    x = unshift(x, 14);
    x = x * odd_inverse(64'd265);
    x = unshift(x, 24);
    return (x + 64'd1) * odd_inverse((64'd1 << 21) - 64'd1);
  endfunction

  // Update key: rank from bit 0, index above it, campaign above the index
  function automatic logic [31:0] spec_key(input int unsigned campaign, input int unsigned index,
                                           input int unsigned rank);
    return 32'(rank) | (32'(index) << 6) | (32'(campaign) << (6 + INDEX_BITS));
  endfunction

  function automatic logic [RECORD_W-1:0] pack(
      input logic [7:0] version, input logic [7:0] rec_type, input logic [15:0] source,
      input logic [31:0] ad_id, input logic [47:0] time_ms, input logic [15:0] reserved0,
      input logic [31:0] cost, input logic [15:0] campaign, input logic [15:0] reserved2,
      input logic [63:0] user);
    logic [RECORD_W-1:0] bits;
    bits = '0;
    bits[7:0] = version;
    bits[15:8] = rec_type;
    bits[31:16] = source;
    bits[63:32] = ad_id;
    bits[111:64] = time_ms;
    bits[127:112] = reserved0;
    bits[159:128] = cost;
    bits[175:160] = campaign;
    bits[191:176] = reserved2;
    bits[255:192] = user;
    return bits;
  endfunction

  // Work out what the classifier must see for one input record
  function automatic item_t expect_item(input item_t item);
    logic [7:0] version;
    logic [7:0] rec_type;
    logic [15:0] campaign;
    logic [63:0] h;
    bit version_ok;
    bit reserved_bad;
    bit is_event;

    version = item.data[7:0];
    rec_type = item.data[15:8];
    campaign = item.data[175:160];
    version_ok = (version == 8'd1) || (version == 8'd2);
    if (version == 8'd2) begin
      reserved_bad = (item.data[127:112] != 0) || (item.data[191:176] != 0);
    end else begin
      reserved_bad = (item.data[127:112] != 0) || (item.data[255:160] != 0);
    end
    is_event = !item.keep_err && version_ok && (rec_type == 8'd1 || rec_type == 8'd2) &&
               !reserved_bad;

    item.out_exclude = '0;
    if (is_event) begin
      if (version == 8'd1) begin
        item.out_exclude[EXCLUDE_NO_USER] = 1'b1;
      end else if (32'(campaign) >= CAMPAIGNS) begin
        item.out_exclude[EXCLUDE_CAMPAIGN] = 1'b1;
      end else if (!item.type_sel[rec_type-1]) begin
        item.out_exclude[EXCLUDE_FILTERED] = 1'b1;
      end
    end
    item.counted = is_event && (item.out_exclude == '0);

    h = spec_hash(item.data[255:192]);
    item.index = spec_index(h);
    item.rank = spec_rank(h);

    // Bytes 14 and 15 carry the reserved verdict, which matters only for versions 1 and 2
    item.out_data = '0;
    item.out_data[111:0] = item.data[111:0];
    item.out_data[63:32] = item.counted ? spec_key(32'(campaign), item.index, item.rank) : '0;
    item.out_reserved_bad = reserved_bad;
    item.out_reserved_free = !version_ok;
    return item;
  endfunction

  // Compare one output record with the head of the scoreboard
  task automatic check_output(input item_t item);
    logic [RECORD_W-1:0] seen;
    logic [RECORD_W-1:0] wanted;
    int unsigned latency;
    int unsigned index;
    int unsigned rank;

    seen = out_data;
    wanted = item.out_data;
    if (item.out_reserved_free || item.out_reserved_bad) begin
      seen[127:112] = '0;
    end
    if (seen !== wanted) begin
      fail($sformatf("record %0d: data %h, expected %h", popped, out_data, item.out_data));
    end
    if (!item.out_reserved_free && item.out_reserved_bad && (out_data[127:112] == '0)) begin
      fail($sformatf("record %0d: failed reserved check not passed on", popped));
    end
    if (out_keep_err !== item.keep_err) begin
      fail($sformatf("record %0d: keep error %b, expected %b", popped, out_keep_err,
                     item.keep_err));
    end
    if (out_exclude !== item.out_exclude) begin
      fail($sformatf("record %0d: exclusion %b, expected %b", popped, out_exclude,
                     item.out_exclude));
    end

    latency = cycle - item.push_cycle;
    if (latency < LATENCY) begin
      fail($sformatf("record %0d left after %0d cycles", popped, latency));
    end
    if (item.tight) begin
      tight_checked++;
      if (latency != LATENCY) begin
        fail($sformatf("record %0d left after %0d cycles without a stall", popped, latency));
      end
    end

    records_checked++;
    if (!item.counted) return;

    // Index and rank as the unit placed them in the key
    counted_seen++;
    rank = 32'(out_data[37:32]);
    index = (out_data[63:32] >> 6) & (INDEXES - 1);
    rank_seen[rank] = 1'b1;
    index_seen[index] = 1'b1;
    if (item.example >= 0) begin
      examples_checked[item.example]++;
      if (INDEX_BITS == 8 && (index != EXAMPLE_INDEX[item.example] ||
                              rank != EXAMPLE_RANK[item.example])) begin
        fail($sformatf("example %0d: index %0d rank %0d", item.example, index, rank));
      end
      if (index != spec_index(EXAMPLE_HASH[item.example]) ||
          rank != spec_rank(EXAMPLE_HASH[item.example])) begin
        fail($sformatf("example %0d: index %0d rank %0d against the given hash", item.example,
                       index, rank));
      end
    end
    if (item.dist_set != SET_NONE) begin
      set_records[item.dist_set]++;
      if (INDEX_BITS == 8) index_bins[item.dist_set][index]++;
      rank_bins[item.dist_set][(rank >= RANK_BINS) ? RANK_BINS - 1 : rank - 1]++;
    end
  endtask

  // Compare the unit with the scoreboard at every edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      if (pending.size() != 0) resets_under_traffic++;
      dropped_by_reset += pending.size();
      pending.delete();
    end else begin
      if (rec_ready !== (out_ready || pending.size() < LATENCY)) begin
        fail($sformatf("ready %b with %0d records inside and output ready %b", rec_ready,
                       pending.size(), out_ready));
      end
      if (busy !== (pending.size() != 0)) begin
        fail($sformatf("busy %b with %0d records inside", busy, pending.size()));
      end
      if (!rec_ready) full_stalls++;

      if (out_push) begin
        if (!out_ready) fail("record pushed while the classifier was not ready");
        if (pending.size() == 0) begin
          fail("record out of an empty unit");
        end else begin
          check_output(pending.pop_front());
          popped++;
        end
      end

      if (rec_push) begin
        item_t item;
        if (!rec_ready) fail("testbench pushed while the unit was not ready");
        item = expect_item(staged);
        item.push_cycle = cycle;
        pending.push_back(item);
        pushed++;
      end
    end
  end

  function automatic item_t blank_item();
    item_t item;
    item.data = '0;
    item.keep_err = 1'b0;
    item.type_sel = type_sel;
    item.push_cycle = 0;
    item.tight = 1'b0;
    item.dist_set = SET_NONE;
    item.example = -1;
    item.out_data = '0;
    item.out_reserved_bad = 1'b0;
    item.out_reserved_free = 1'b0;
    item.out_exclude = '0;
    item.counted = 1'b0;
    item.index = 0;
    item.rank = 0;
    return item;
  endfunction

  function automatic logic [63:0] random_user();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [15:0] random_campaign();
    case ($urandom_range(9))
      0: return 16'(CAMPAIGNS - 1);
      1: return 16'(CAMPAIGNS);
      2: return 16'hFFFF;
      3: return 16'($urandom());
      default: return 16'($urandom_range(CAMPAIGNS - 1));
    endcase
  endfunction

  function automatic item_t event_item(input logic [7:0] version, input logic [7:0] rec_type,
                                       input logic [15:0] campaign, input logic [63:0] user);
    item_t item;
    item = blank_item();
    item.data = pack(version, rec_type, 16'($urandom()), $urandom(), {16'($urandom()), $urandom()},
                     16'h0, $urandom(), campaign, 16'h0, user);
    if (version != 8'd2) item.data[255:160] = '0;
    return item;
  endfunction

  // Draw a record with a mix of every check and field
  function automatic item_t mixed_item();
    item_t item;
    logic [7:0] version;
    logic [7:0] rec_type;
    logic [7:0] odd_versions[3];
    odd_versions = '{8'd0, 8'd3, 8'd255};

    case ($urandom_range(19))
      0: version = odd_versions[$urandom_range(2)];
      1: version = 8'($urandom());
      2, 3, 4: version = 8'd1;
      default: version = 8'd2;
    endcase
    case ($urandom_range(19))
      0: rec_type = 8'($urandom_range(4) == 0 ? 0 : 4);
      1: rec_type = 8'($urandom());
      2, 3: rec_type = 8'd3;
      4, 5, 6, 7, 8, 9, 10: rec_type = 8'd2;
      default: rec_type = 8'd1;
    endcase
    item = event_item(version, rec_type, random_campaign(), random_user());
    if ($urandom_range(19) == 0) item.keep_err = 1'b1;

    // Spoil one reserved byte now and then
    if ($urandom_range(9) == 0) begin
      int unsigned b;
      b = ($urandom_range(3) == 0) ? $urandom_range(14, 15) : $urandom_range(20, 31);
      item.data[8*b+:8] = 8'($urandom_range(255, 1));
    end
    return item;
  endfunction

  // Record of a distribution set, counted by construction
  function automatic item_t set_item(input dist_set_e set, input logic [63:0] user);
    item_t item;
    item = event_item(8'd2, 8'($urandom_range(1, 2)), 16'($urandom_range(CAMPAIGNS - 1)), user);
    item.dist_set = set;
    return item;
  endfunction

  // Drive every input between clock edges
  task automatic drive_inputs();
    bit want_push;

    if (stall_left != 0) begin
      stall_left--;
      out_ready = 1'b0;
    end else if ($urandom_range(99) < stall_pct) begin
      stall_left = $urandom_range(1, 12);
      out_ready = 1'b0;
    end else begin
      out_ready = ($urandom_range(99) < ready_pct);
    end
    #1;

    rec_push = 1'b0;
    want_push = ($urandom_range(99) < push_pct);
    if (want_push && rec_ready) begin
      case (generator)
        GEN_SEQUENTIAL: staged = set_item(SET_SEQUENTIAL, id_counter);
        GEN_STRIDE: staged = set_item(SET_STRIDE, id_counter << 12);
        GEN_RANDOM_ID: staged = set_item(SET_RANDOM, random_user());
        default: staged = (directed.size() != 0) ? directed.pop_front() : mixed_item();
      endcase
      if (generator != GEN_MIXED) id_counter++;
      staged.type_sel = type_sel;
      staged.tight = (ready_pct == 100) && (stall_pct == 0);
      rec_data = staged.data;
      rec_keep_err = staged.keep_err;
      rec_push = 1'b1;
    end else begin
      rec_data = {8{$urandom()}};
      rec_keep_err = 1'($urandom_range(1));
    end
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) begin
      drive_inputs();
      @(negedge clk);
    end
  endtask

  task automatic set_knobs(input int unsigned push, input int unsigned ready,
                           input int unsigned stall);
    push_pct = push;
    ready_pct = ready;
    stall_pct = stall;
  endtask

  // Let every record leave and check that the unit empties
  task automatic drain();
    set_knobs(0, 100, 0);
    stall_left = 0;
    run_cycles(LATENCY + 4);
    if (busy || pending.size() != 0) fail("unit did not drain");
  endtask

  // Change the type select while the unit is idle
  task automatic select_types(input logic [1:0] select);
    drain();
    type_sel = select;
    type_sel_seen[select]++;
  endtask

  // Push every queued directed record
  task automatic run_directed(input int unsigned push, input int unsigned ready,
                              input int unsigned stall);
    generator = GEN_MIXED;
    set_knobs(push, ready, stall);
    while (directed.size() != 0) run_cycles(1);
    drain();
  endtask

  // Queue the versions, types, campaigns, reserved bytes and TKEEP cases
  task automatic queue_directed();
    logic [7:0] versions[5];
    logic [15:0] campaigns[5];
    item_t item;
    versions = '{8'd0, 8'd1, 8'd2, 8'd3, 8'd255};
    campaigns = '{16'd0, 16'(CAMPAIGNS - 1), 16'(CAMPAIGNS), 16'(CAMPAIGNS + 1), 16'hFFFF};

    // Every version and type, with and without a TKEEP error
    foreach (versions[v]) begin
      for (int unsigned t = 0; t <= 4; t++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          item = event_item(versions[v], 8'(t), 16'($urandom_range(CAMPAIGNS - 1)),
                            random_user());
          item.keep_err = (k == 1);
          directed.push_back(item);
        end
      end
    end

    // Campaign numbers on both sides of the limit
    foreach (campaigns[c]) begin
      for (int unsigned t = 1; t <= 3; t++) begin
        directed.push_back(event_item(8'd2, 8'(t), campaigns[c], random_user()));
      end
    end

    // One nonzero reserved byte at a time, on every version
    foreach (versions[v]) begin
      for (int unsigned b = 14; b < 32; b++) begin
        if (b >= 16 && b < 20) continue;
        item = event_item(versions[v], 8'($urandom_range(1, 3)),
                          16'($urandom_range(CAMPAIGNS - 1)), random_user());
        item.data[8*b+:8] = 8'($urandom_range(255, 1));
        directed.push_back(item);
      end
    end

    // A failed reserved check behind a TKEEP error
    item = event_item(8'd2, 8'd1, 16'd0, random_user());
    item.keep_err = 1'b1;
    item.data[183:176] = 8'h5A;
    directed.push_back(item);

    // Worked examples
    foreach (EXAMPLE_USER[e]) begin
      item = event_item(8'd2, 8'(1 + e), 16'(CAMPAIGNS - 1), EXAMPLE_USER[e]);
      item.example = e;
      directed.push_back(item);
    end

    // Every rank, aimed through the inverse hash
    for (int unsigned r = 1; r <= RANK_MAX; r++) begin
      logic [63:0] h;
      h = random_user();
      if (r < RANK_MAX) begin
        h[REST_W-r] = 1'b1;
        for (int unsigned b = REST_W - r + 1; b < REST_W; b++) h[b] = 1'b0;
      end else begin
        h[REST_W-1:0] = '0;
      end
      directed.push_back(event_item(8'd2, 8'd1, 16'($urandom_range(CAMPAIGNS - 1)),
                                    user_for_hash(h)));
    end

    // Every index
    for (int unsigned j = 0; j < INDEXES; j++) begin
      logic [63:0] h;
      h = random_user();
      h = (h & ((64'd1 << REST_W) - 1)) | (64'(j) << REST_W);
      directed.push_back(event_item(8'd2, 8'd2, 16'($urandom_range(CAMPAIGNS - 1)),
                                    user_for_hash(h)));
    end
  endtask

  // Tally the cases that each pushed record covers
  always @(posedge clk) begin
    if (rst_n && rec_push && rec_ready) begin
      item_t item;
      item = expect_item(staged);
      if (item.data[7:0] != 8'd1 && item.data[7:0] != 8'd2) bad_version_seen++;
      if (item.data[15:8] == 8'd0 || item.data[15:8] > 8'd3) bad_type_seen++;
      if (item.keep_err) keep_err_seen++;
      if (item.data[15:8] == 8'd3) watermarks_seen++;
      if (!item.keep_err && !item.out_reserved_free) begin
        if (item.out_reserved_bad) reserved_bad_seen[item.data[7:0] == 8'd2]++;
      end
      for (int unsigned e = 0; e < EXCLUDE_W; e++) begin
        if (item.out_exclude[e]) exclusion_seen[e][item.data[15:8]-1]++;
      end
      if (item.counted || item.out_exclude[EXCLUDE_CAMPAIGN]) begin
        if (32'(item.data[175:160]) == CAMPAIGNS - 1) campaign_edge_seen[0]++;
        if (32'(item.data[175:160]) == CAMPAIGNS) campaign_edge_seen[1]++;
        if (item.data[175:160] == 16'hFFFF) campaign_edge_seen[2]++;
      end
    end
  end

  // Chi-square of one set against the expected shares
  task automatic check_distribution(input dist_set_e set, input string label);
    real statistic;
    real expected;
    real difference;
    int unsigned total;

    total = set_records[set];
    if (total != DIST_IDS) begin
      fail($sformatf("%s: %0d records counted of %0d", label, total, DIST_IDS));
      return;
    end

    statistic = 0.0;
    expected = real'(total) / 256.0;
    for (int unsigned j = 0; j < 256; j++) begin
      difference = real'(index_bins[set][j]) - expected;
      statistic += difference * difference / expected;
    end
    $display("MEASURED %s_index_chi2_%s %0.2f critical %0.2f", NAME, label, statistic,
             CRITICAL_INDEX);
    if (statistic > CRITICAL_INDEX) fail($sformatf("%s: index chi-square %0.2f", label, statistic));

    statistic = 0.0;
    for (int unsigned k = 0; k < RANK_BINS; k++) begin
      expected = real'(total) / real'(2 ** ((k < RANK_BINS - 1) ? k + 1 : k));
      difference = real'(rank_bins[set][k]) - expected;
      statistic += difference * difference / expected;
    end
    $display("MEASURED %s_rank_chi2_%s %0.2f critical %0.2f", NAME, label, statistic,
             CRITICAL_RANK);
    if (statistic > CRITICAL_RANK) fail($sformatf("%s: rank chi-square %0.2f", label, statistic));
  endtask

  // Push one distribution set under light back-pressure
  task automatic run_set(input generator_e gen, input dist_set_e set, input string label);
    $display("%s: distribution set %s", NAME, label);
    select_types(2'b11);
    generator = gen;
    id_counter = '0;
    set_knobs(100, 95, 1);
    while (id_counter < 64'(DIST_IDS)) begin
      drive_inputs();
      @(negedge clk);
    end
    generator = GEN_MIXED;
    drain();
    check_distribution(set, label);
  endtask

  task automatic apply_reset(input int unsigned length);
    rst_n = 1'b0;
    rec_push = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    cycle = 0;
    pushed = 0;
    popped = 0;
    dropped_by_reset = 0;
    records_checked = 0;
    counted_seen = 0;
    tight_checked = 0;
    full_stalls = 0;
    resets_under_traffic = 0;
    bad_version_seen = 0;
    bad_type_seen = 0;
    keep_err_seen = 0;
    watermarks_seen = 0;
    foreach (examples_checked[e]) examples_checked[e] = 0;
    stall_left = 0;
    generator = GEN_MIXED;
    id_counter = '0;
    foreach (exclusion_seen[e, t]) exclusion_seen[e][t] = 0;
    foreach (reserved_bad_seen[v]) reserved_bad_seen[v] = 0;
    foreach (campaign_edge_seen[i]) campaign_edge_seen[i] = 0;
    foreach (rank_seen[r]) rank_seen[r] = 1'b0;
    foreach (index_seen[j]) index_seen[j] = 1'b0;
    foreach (type_sel_seen[s]) type_sel_seen[s] = 0;
    foreach (index_bins[s, j]) index_bins[s][j] = 0;
    foreach (rank_bins[s, k]) rank_bins[s][k] = 0;
    foreach (set_records[s]) set_records[s] = 0;
    staged = blank_item();
    rst_n = 1'b0;
    type_sel = 2'b11;
    rec_push = 1'b0;
    rec_data = '0;
    rec_keep_err = 1'b0;
    out_ready = 1'b1;
    set_knobs(0, 100, 0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Check the model against the worked examples and its own inverse
    $display("%s: hash model against the worked examples", NAME);
    foreach (EXAMPLE_USER[e]) begin
      if (spec_hash(EXAMPLE_USER[e]) != EXAMPLE_HASH[e]) begin
        fail($sformatf("model hash of example %0d is %h", e, spec_hash(EXAMPLE_USER[e])));
      end
      if (spec_index(EXAMPLE_HASH[e]) != EXAMPLE_INDEX[e] && INDEX_BITS == 8) begin
        fail($sformatf("model index of example %0d", e));
      end
      if (spec_rank(EXAMPLE_HASH[e]) != EXAMPLE_RANK[e] && INDEX_BITS == 8) begin
        fail($sformatf("model rank of example %0d", e));
      end
    end
    for (int unsigned i = 0; i < 1000; i++) begin
      logic [63:0] h;
      h = random_user();
      if (spec_hash(user_for_hash(h)) != h) fail($sformatf("inverse hash of %h", h));
    end

    $display("%s: full rate, no back-pressure", NAME);
    set_knobs(100, 100, 0);
    run_cycles(2000);
    drain();
    if (tight_checked < 1900) fail($sformatf("only %0d records at full rate", tight_checked));

    for (int unsigned s = 0; s < 4; s++) begin
      logic [1:0] select;
      select = 2'(3 - s);
      $display("%s: directed records, type select %b", NAME, select);
      select_types(select);
      queue_directed();
      run_directed(70, 60, 3);
    end

    $display("%s: directed records under heavy back-pressure", NAME);
    select_types(2'b11);
    queue_directed();
    run_directed(100, 20, 10);

    for (int unsigned s = 0; s < 8; s++) begin
      logic [1:0] select;
      select = 2'($urandom_range(3));
      $display("%s: random records, type select %b", NAME, select);
      select_types(select);
      case (s % 4)
        0: set_knobs(100, 100, 0);
        1: set_knobs(90, 50, 2);
        2: set_knobs(30, 90, 1);
        default: set_knobs(100, 10, 20);
      endcase
      run_cycles(2500);
    end
    drain();

    $display("%s: resets in mid-traffic", NAME);
    for (int unsigned i = 0; i < 20; i++) begin
      set_knobs(90, 40, 3);
      run_cycles($urandom_range(3, 60));
      apply_reset($urandom_range(1, 3));
      // Push in the first cycle after reset
      set_knobs(100, 70, 0);
      run_cycles($urandom_range(1, 20));
    end
    drain();

    if (DISTRIBUTION) begin
      run_set(GEN_SEQUENTIAL, SET_SEQUENTIAL, "sequential");
      run_set(GEN_STRIDE, SET_STRIDE, "stride");
      run_set(GEN_RANDOM_ID, SET_RANDOM, "random");
    end

    $display("%s: %0d records pushed, %0d checked, %0d counted, %0d dropped by reset", NAME,
             pushed, records_checked, counted_seen, dropped_by_reset);
    $display("MEASURED %s_records_checked %0d", NAME, records_checked);
    $display("%s: scenarios stalled %0d tight %0d resets %0d examples %0d %0d", NAME, full_stalls,
             tight_checked, resets_under_traffic, examples_checked[0], examples_checked[1]);
    $display("%s: scenarios bad version %0d bad type %0d keep %0d watermark %0d", NAME,
             bad_version_seen, bad_type_seen, keep_err_seen, watermarks_seen);
    $display("%s: scenarios reserved v1 %0d v2 %0d campaign edges %0d %0d %0d", NAME,
             reserved_bad_seen[0], reserved_bad_seen[1], campaign_edge_seen[0],
             campaign_edge_seen[1], campaign_edge_seen[2]);

    // Check that every scenario was reached
    if (pushed != popped + dropped_by_reset) begin
      fail($sformatf("%0d pushed, %0d out, %0d dropped by reset", pushed, popped,
                     dropped_by_reset));
    end
    if (records_checked != popped) fail("not every record was checked");
    if (full_stalls == 0) fail("the unit never filled");
    if (resets_under_traffic == 0) fail("no reset under traffic");
    foreach (examples_checked[e]) begin
      if (examples_checked[e] == 0) fail($sformatf("worked example %0d never counted", e));
    end
    if (bad_version_seen == 0) fail("no bad version");
    if (bad_type_seen == 0) fail("no bad type");
    if (keep_err_seen == 0) fail("no TKEEP error");
    if (watermarks_seen == 0) fail("no watermark");
    if (reserved_bad_seen[0] == 0 || reserved_bad_seen[1] == 0) begin
      fail("reserved check not failed on both versions");
    end
    foreach (campaign_edge_seen[i]) begin
      if (campaign_edge_seen[i] == 0) fail($sformatf("campaign edge %0d never seen", i));
    end
    foreach (exclusion_seen[e, t]) begin
      if (exclusion_seen[e][t] == 0) begin
        fail($sformatf("exclusion %0d never given to type %0d", e, t + 1));
      end
    end
    foreach (type_sel_seen[s]) begin
      if (type_sel_seen[s] == 0) fail($sformatf("type select %0d never used", s));
    end
    for (int unsigned r = 1; r <= RANK_MAX; r++) begin
      if (!rank_seen[r]) fail($sformatf("rank %0d never seen", r));
    end
    foreach (index_seen[j]) begin
      if (!index_seen[j]) fail($sformatf("index %0d never seen", j));
    end
    done = 1'b1;
  end

endmodule

module tb_du_user_hash;

  localparam int unsigned NUM_ENVS = 2;

  logic                       clk;
  bit          [NUM_ENVS-1:0] done;
  int unsigned                errors[NUM_ENVS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Full size with the distribution sets, and the formal size
  tb_du_user_hash_env #(
    .NAME        ("full"),
    .SEED        (1),
    .CAMPAIGNS   (1024),
    .INDEX_BITS  (8),
    .DISTRIBUTION(1'b1)
  ) u_full (
    .clk   (clk),
    .done  (done[0]),
    .errors(errors[0])
  );

  tb_du_user_hash_env #(
    .NAME        ("formal"),
    .SEED        (2),
    .CAMPAIGNS   (2),
    .INDEX_BITS  (4),
    .DISTRIBUTION(1'b0)
  ) u_formal (
    .clk   (clk),
    .done  (done[1]),
    .errors(errors[1])
  );

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
