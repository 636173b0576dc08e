// Distinct-user counter estimator unit test

module tb_du_estimator;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned ENVS = 4;

  logic                   clk;
  logic        [ENVS-1:0] done;
  int unsigned            errors [ENVS];
  int unsigned            cycles;

  // Full size: 1,024 campaigns of 256 registers, 8 registers per word, 4 banks
  tb_du_estimator_env #(
    .NAME         ("full"),
    .NUM_BANKS    (4),
    .CAMPAIGNS    (1024),
    .INDEX_BITS   (8),
    .REGS_PER_WORD(8),
    .SEED         (101),
    .FULL_PLAN    (1'b1),
    .FLUSHES      (0),
    .READ_LATENCY (1)
  ) u_full (
    .i_clk   (clk),
    .o_done  (done[0]),
    .o_errors(errors[0])
  );

  // Twenty campaigns of 256 registers, so the result slots wrap, and walk reads that take one
  // cycle more than the RAM wrapper
  tb_du_estimator_env #(
    .NAME         ("short"),
    .NUM_BANKS    (4),
    .CAMPAIGNS    (20),
    .INDEX_BITS   (8),
    .REGS_PER_WORD(8),
    .SEED         (202),
    .FULL_PLAN    (1'b0),
    .FLUSHES      (60),
    .READ_LATENCY (2)
  ) u_short (
    .i_clk   (clk),
    .o_done  (done[1]),
    .o_errors(errors[1])
  );

  // Formal size: 2 campaigns of 16 registers, 4 registers per word, 2 banks
  tb_du_estimator_env #(
    .NAME         ("formal"),
    .NUM_BANKS    (2),
    .CAMPAIGNS    (2),
    .INDEX_BITS   (4),
    .REGS_PER_WORD(4),
    .SEED         (303),
    .FULL_PLAN    (1'b0),
    .FLUSHES      (150),
    .READ_LATENCY (1)
  ) u_formal (
    .i_clk   (clk),
    .o_done  (done[2]),
    .o_errors(errors[2])
  );

  // Thirty campaigns of 16 registers, where the division sets the pace
  tb_du_estimator_env #(
    .NAME         ("small"),
    .NUM_BANKS    (2),
    .CAMPAIGNS    (30),
    .INDEX_BITS   (4),
    .REGS_PER_WORD(4),
    .SEED         (404),
    .FULL_PLAN    (1'b0),
    .FLUSHES      (60),
    .READ_LATENCY (1)
  ) u_small (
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
    while (cycles < WATCHDOG_CYCLES && done !== '1) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== '1) begin
      $error("watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
    end else begin
      int unsigned total;
      total = 0;
      for (int e = 0; e < ENVS; e++) begin
        total += errors[e];
      end
      $display("all environments finished after %0d cycles, %0d errors", cycles, total);
      if (total == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
      end
    end
    $finish;
  end

endmodule

module tb_du_estimator_env
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter string       NAME = "full",
  parameter int unsigned NUM_BANKS = 4,
  parameter int unsigned CAMPAIGNS = 1024,
  parameter int unsigned INDEX_BITS = 8,
  parameter int unsigned REGS_PER_WORD = 8,
  parameter int unsigned SEED = 1,
  parameter bit          FULL_PLAN = 1'b1,
  parameter int unsigned FLUSHES = 0,
  parameter int unsigned READ_LATENCY = 1
) (
  input  logic        i_clk,
  output logic        o_done,
  output int unsigned o_errors
);

  localparam int unsigned REGS = 2 ** INDEX_BITS;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W;
  localparam int unsigned WORD_REGS = NUM_BANKS * REGS_PER_WORD;
  localparam int unsigned CAMPAIGN_WORDS = REGS / WORD_REGS;
  localparam int unsigned WORDS = CAMPAIGNS * CAMPAIGN_WORDS;
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned BEATS = (REGS + 36) / 37;
  localparam int unsigned LAG = 8;
  localparam int unsigned LC_LIMIT = 5 * REGS / 2;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned FLUSH_LIMIT = 8320;
  localparam int unsigned EMPTY_LIMIT = 32;
  localparam int unsigned FLUSH_TIMEOUT = 400000;

  // Numerators of the raw estimate from the specification
  localparam logic [127:0] NUM_P8 = 128'h16FC16CE33D64D257D1;
  localparam logic [127:0] NUM_P4 = 128'h159F956BC7F6E91B05;
  localparam logic [127:0] NUM = (INDEX_BITS == 8) ? NUM_P8 : NUM_P4;
  localparam logic [127:0] EST_MAX = 128'hFFFF_FFFF;

  // Register contents of one campaign
  typedef enum int {
    K_EMPTY,
    K_HLL,
    K_DENSE,
    K_UNIFORM,
    K_V1,
    K_VM1,
    K_LC_AT,
    K_LC_ABOVE,
    K_SAT_AT,
    K_SAT_BELOW,
    K_FAR,
    K_TOP,
    K_KINDS
  } content_e;

  // Output ready patterns
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTS
  } ready_e;

  // Flush kinds
  typedef enum int {
    F_SCAN,
    F_EMPTY,
    F_SKIP
  } flush_e;

  // Coverage points
  typedef enum int {
    C_LINEAR,
    C_SATURATED,
    C_PLAIN,
    C_V0,
    C_V1,
    C_VM1,
    C_VM,
    C_LC_AT,
    C_LC_ABOVE,
    C_EST_MAX,
    C_E_2_32,
    C_FAR,
    C_EXPORT_ORDER,
    C_BACKPRESSURE,
    C_SKIP,
    C_EMPTY,
    C_POINTS
  } cover_e;

  localparam string COVER_NAMES[C_POINTS] = '{
    "linear counting",
    "saturated",
    "plain estimate",
    "V = 0",
    "V = 1",
    "V = m - 1",
    "V = m",
    "E at the linear-counting limit",
    "E one above the limit",
    "E of 2^32 - 1",
    "E of 2^32",
    "E far above 2^32",
    "export order with lag",
    "back-pressure",
    "skip",
    "empty parity"
  };

  // DUT ports
  logic                                       start;
  logic                                       parity;
  logic [WINDOW_W-1:0]                        window;
  logic [TIME_W-1:0]                          window_start;
  logic [31:0]                                windows_covered;
  logic                                       scan;
  logic [NUM_BANKS-1:0][1:0]                  has_data;
  logic [NUM_BANKS-1:0][1:0][DU_EVENTS_W-1:0] events;
  logic                                       export_en;
  logic                                       dut_done;
  logic                                       active;
  logic                                       walk_parity;
  logic                                       walk_rd_en;
  logic [ADDR_W-1:0]                          walk_rd_addr;
  logic [NUM_BANKS-1:0]                       walk_rd_valid;
  logic [NUM_BANKS-1:0][WORD_W-1:0]           walk_rd_data;
  logic                                       walk_clr_en;
  logic [ADDR_W-1:0]                          walk_clr_addr;
  logic [OUT_W-1:0]                           tdata;
  logic                                       tvalid;
  logic                                       tready;
  logic                                       cnt_results;
  logic                                       cnt_export;
  logic                                       cnt_saturated;
  logic                                       cnt_window_end;
  logic                                       rst_n;

  gtw_du_estimator #(
    .NUM_BANKS    (NUM_BANKS),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_start           (start),
    .i_parity          (parity),
    .i_window          (window),
    .i_window_start    (window_start),
    .i_windows_covered (windows_covered),
    .i_scan            (scan),
    .i_has_data        (has_data),
    .i_events          (events),
    .i_export          (export_en),
    .o_done            (dut_done),
    .o_active          (active),
    .o_walk_parity     (walk_parity),
    .o_walk_rd_en      (walk_rd_en),
    .o_walk_rd_addr    (walk_rd_addr),
    .i_walk_rd_valid   (walk_rd_valid),
    .i_walk_rd_data    (walk_rd_data),
    .o_walk_clr_en     (walk_clr_en),
    .o_walk_clr_addr   (walk_clr_addr),
    .o_tdata           (tdata),
    .o_tvalid          (tvalid),
    .i_tready          (tready),
    .o_cnt_results     (cnt_results),
    .o_cnt_export      (cnt_export),
    .o_cnt_saturated   (cnt_saturated),
    .o_cnt_window_end  (cnt_window_end)
  );

  // Bank model: one RAM per bank and parity
  logic [WORD_W-1:0] mem[NUM_BANKS][2][WORDS];
  logic [WORD_W-1:0] other_snapshot[NUM_BANKS][WORDS];
  logic read_valid_pipe[READ_LATENCY];
  logic [NUM_BANKS-1:0][WORD_W-1:0] read_data_pipe[READ_LATENCY];

  // Flush state seen by the monitors
  logic [OUT_W-1:0] expected[$];
  bit flush_open;
  bit flush_started;
  bit flush_walks;
  bit flush_parity;
  int unsigned next_read;
  bit read_seen[WORDS];
  bit clear_seen[WORDS];
  int unsigned reads;
  int unsigned clears;
  int unsigned done_pulses;
  int unsigned start_cycle;
  int unsigned flush_cycles;
  ready_e ready_mode;
  int unsigned burst_left;
  bit burst_level;
  bit prev_stall;
  logic [OUT_W-1:0] prev_data;

  // Checker state
  int unsigned errors;
  int unsigned cycle;
  int unsigned records_checked;
  int unsigned reached[C_POINTS];

  function automatic void fail(input string msg);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // Register placement: bank j[1:0], position next, word from the rest
  function automatic int unsigned reg_get(input bit p, input int unsigned c, input int unsigned j);
    int unsigned b;
    int unsigned pos;
    int unsigned addr;
    b = j % NUM_BANKS;
    pos = (j / NUM_BANKS) % REGS_PER_WORD;
    addr = c * CAMPAIGN_WORDS + j / WORD_REGS;
    return int'(mem[b][p][addr][pos*DU_REG_W+:DU_REG_W]);
  endfunction

  task automatic reg_set(input bit p, input int unsigned c, input int unsigned j,
                         input int unsigned value);
    int unsigned b;
    int unsigned pos;
    int unsigned addr;
    b = j % NUM_BANKS;
    pos = (j / NUM_BANKS) % REGS_PER_WORD;
    addr = c * CAMPAIGN_WORDS + j / WORD_REGS;
    mem[b][p][addr][pos*DU_REG_W+:DU_REG_W] = DU_REG_W'(value);
  endtask

  // Linear-counting estimate round(m ln(m / V)), halves up
  function automatic int unsigned lc_model(input int unsigned v);
    real exact;
    exact = real'(REGS) * $ln(real'(REGS) / real'(v));
    return int'($floor(exact + 0.5));
  endfunction

  // Random value in [lo, hi]
  function automatic int unsigned pick(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Registers whose sum of 2^(R - M) is the given Z, rounded to the nearest sum of m powers of
  // two in the given direction. Zero registers stay the larger terms, so V is floor(Z / 2^R).
  task automatic build_for_z(input logic [127:0] target, input bit round_up,
                             output int unsigned regs[REGS]);
    int unsigned terms[];
    int unsigned count[RANK_MAX+1];
    logic [127:0] rem;
    logic [127:0] kept;
    int unsigned budget;
    int unsigned total;
    int unsigned lowest;
    int unsigned n;
    bit dropped;
    rem = target & ((128'd1 << RANK_MAX) - 1);
    for (int k = 0; k <= RANK_MAX; k++) begin
      count[k] = 0;
    end
    count[RANK_MAX] = int'(target >> RANK_MAX);
    budget = REGS - count[RANK_MAX];
    kept = '0;
    dropped = 1'b0;
    lowest = 0;
    for (int k = RANK_MAX - 1; k >= 0; k--) begin
      if (rem[k]) begin
        if (budget > 0) begin
          kept[k] = 1'b1;
          budget--;
          lowest = k;
        end else begin
          dropped = 1'b1;
        end
      end
    end
    if (dropped && round_up) begin
      kept += 128'd1 << lowest;
    end
    count[RANK_MAX] += int'(kept >> RANK_MAX);
    kept &= (128'd1 << RANK_MAX) - 1;
    total = count[RANK_MAX];
    for (int k = 0; k < RANK_MAX; k++) begin
      count[k] = int'(kept[k]);
      total += count[k];
    end
    // Split the largest term below 2^R until there are m terms
    while (total < REGS) begin
      int split;
      split = -1;
      for (int k = RANK_MAX - 1; k >= 1; k--) begin
        if (split < 0 && count[k] > 0) begin
          split = k;
        end
      end
      if (split < 0) begin
        split = RANK_MAX;
      end
      count[split]--;
      count[split-1] += 2;
      total++;
    end
    if (total != REGS) begin
      fail($sformatf("cannot build Z 0x%0h from %0d registers", target, REGS));
    end
    terms = new[REGS];
    n = 0;
    for (int k = 0; k <= RANK_MAX; k++) begin
      for (int i = 0; i < count[k]; i++) begin
        if (n < REGS) begin
          terms[n] = RANK_MAX - k;
        end
        n++;
      end
    end
    terms.shuffle();
    for (int j = 0; j < REGS; j++) begin
      regs[j] = terms[j];
    end
  endtask

  // Fill one campaign of the parity
  task automatic fill_campaign(input bit p, input int unsigned c, input content_e kind);
    int unsigned regs[REGS];
    real hits;
    for (int j = 0; j < REGS; j++) begin
      regs[j] = 0;
    end
    case (kind)
      K_EMPTY: begin
      end
      K_HLL: begin
        // Registers after n users: the largest of about n / m geometric ranks
        hits = $pow(10.0, real'($urandom % 7000) / 1000.0) / real'(REGS);
        for (int j = 0; j < REGS; j++) begin
          int unsigned k;
          real u;
          k = int'($floor(hits * (0.5 + real'($urandom % 1000) / 1000.0)));
          u = real'(($urandom % 1000000) + 1) / 1000001.0;
          regs[j] = 0;
          if (k > 0) begin
            regs[j] = 1;
            while (regs[j] < RANK_MAX && $pow(1.0 - $pow(2.0, -real'(regs[j])), real'(k)) < u) begin
              regs[j]++;
            end
          end
        end
      end
      K_DENSE: begin
        for (int j = 0; j < REGS; j++) begin
          regs[j] = pick(1, 12);
        end
      end
      K_UNIFORM: begin
        for (int j = 0; j < REGS; j++) begin
          regs[j] = pick(0, RANK_MAX);
        end
      end
      K_V1: begin
        for (int j = 0; j < REGS; j++) begin
          regs[j] = pick(1, 6);
        end
        regs[pick(0, REGS - 1)] = 0;
      end
      K_VM1: begin
        regs[pick(0, REGS - 1)] = pick(1, RANK_MAX);
      end
      K_LC_AT: begin
        build_for_z(NUM / (LC_LIMIT + 1) + 1, 1'b1, regs);
      end
      K_LC_ABOVE: begin
        build_for_z(NUM / (LC_LIMIT + 1), 1'b0, regs);
      end
      K_SAT_AT: begin
        build_for_z(NUM >> 32, 1'b0, regs);
      end
      K_SAT_BELOW: begin
        build_for_z((NUM >> 32) + 1, 1'b1, regs);
      end
      K_FAR: begin
        for (int j = 0; j < REGS; j++) begin
          regs[j] = pick(RANK_MAX - 3, RANK_MAX);
        end
      end
      K_TOP: begin
        for (int j = 0; j < REGS; j++) begin
          regs[j] = RANK_MAX;
        end
      end
      default: begin
      end
    endcase
    for (int j = 0; j < REGS; j++) begin
      reg_set(p, c, j, regs[j]);
    end
  endtask

  // Estimate of one campaign from the specification
  task automatic estimate(input bit p, input int unsigned c, output int unsigned v,
                          output logic [127:0] z, output logic [127:0] e,
                          output logic [31:0] est, output bit linear, output bit saturated);
    v = 0;
    z = '0;
    for (int j = 0; j < REGS; j++) begin
      int unsigned m;
      m = reg_get(p, c, j);
      if (m == 0) begin
        v++;
      end
      z += 128'd1 << (RANK_MAX - m);
    end
    e = NUM / z;
    linear = (v >= 1) && (e <= LC_LIMIT);
    saturated = !linear && (e > EST_MAX);
    if (linear) begin
      est = 32'(lc_model(v));
    end else if (saturated) begin
      est = '1;
    end else begin
      est = e[31:0];
    end
  endtask

  // Records of the specification
  function automatic logic [OUT_W-1:0] result_record(input int unsigned c, input int unsigned v,
                                                      input logic [127:0] z, input logic [31:0] est,
                                                      input bit linear, input bit saturated);
    logic [OUT_W-1:0] r;
    r = '0;
    r[7:0] = 8'h21;
    r[8] = saturated;
    r[9] = linear;
    r[31:16] = 16'(c);
    r[63:32] = window;
    r[95:64] = est;
    r[104:96] = 9'(v);
    r[193:128] = z[65:0];
    r[255:208] = window_start;
    return r;
  endfunction

  function automatic logic [OUT_W-1:0] export_record(input bit p, input int unsigned c,
                                                      input int unsigned b);
    logic [OUT_W-1:0] r;
    r = '0;
    r[7:0] = 8'h23;
    r[15:8] = 8'(b);
    r[31:16] = 16'(c);
    for (int i = 0; i < 37; i++) begin
      if (37 * b + i < REGS) begin
        r[32+6*i+:6] = 6'(reg_get(p, c, 37 * b + i));
      end
    end
    return r;
  endfunction

  function automatic logic [OUT_W-1:0] end_record(input bit skip, input int unsigned results,
                                                   input logic [47:0] event_sum);
    logic [OUT_W-1:0] r;
    r = '0;
    r[7:0] = 8'h22;
    r[8] = skip;
    r[63:32] = window;
    r[95:64] = results;
    r[127:96] = windows_covered;
    r[175:128] = event_sum;
    r[255:208] = window_start;
    return r;
  endfunction

  // Build the expected records of the flush in the order of the specification
  task automatic expect_flush(input flush_e kind, input bit p, input bit exp);
    logic [OUT_W-1:0] x_recs[$];
    logic [OUT_W-1:0] y_recs[];
    bit y_present[];
    int unsigned results;
    logic [47:0] event_sum;
    expected.delete();
    results = 0;
    event_sum = '0;
    if (kind != F_SKIP) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        event_sum += events[b][p];
      end
    end
    if (kind == F_SCAN) begin
      y_recs = new[CAMPAIGNS];
      y_present = new[CAMPAIGNS];
      for (int c = 0; c < CAMPAIGNS; c++) begin
        int unsigned v;
        logic [127:0] z;
        logic [127:0] e;
        logic [31:0] est;
        bit linear;
        bit saturated;
        estimate(p, c, v, z, e, est, linear, saturated);
        y_present[c] = (v != REGS);
        y_recs[c] = result_record(c, v, z, est, linear, saturated);
        if (v == REGS) begin
          reached[C_VM]++;
        end else begin
          results++;
          reached[linear ? C_LINEAR : saturated ? C_SATURATED : C_PLAIN]++;
          reached[C_V0] += int'(v == 0);
          reached[C_V1] += int'(v == 1);
          reached[C_VM1] += int'(v == REGS - 1);
          reached[C_LC_AT] += int'(v >= 1 && e == LC_LIMIT);
          reached[C_LC_ABOVE] += int'(v >= 1 && e == LC_LIMIT + 1);
          reached[C_EST_MAX] += int'(e == EST_MAX);
          reached[C_E_2_32] += int'(e == EST_MAX + 1);
          reached[C_FAR] += int'(e > (128'd1 << 40));
        end
      end
      if (exp) begin
        reached[C_EXPORT_ORDER] += int'(CAMPAIGNS > LAG);
        for (int c = 0; c < CAMPAIGNS; c++) begin
          if (c >= LAG && y_present[c-LAG]) begin
            expected.push_back(y_recs[c-LAG]);
          end
          for (int b = 0; b < BEATS; b++) begin
            expected.push_back(export_record(p, c, b));
          end
        end
        for (int c = (CAMPAIGNS > LAG) ? CAMPAIGNS - LAG : 0; c < CAMPAIGNS; c++) begin
          if (y_present[c]) begin
            expected.push_back(y_recs[c]);
          end
        end
      end else begin
        for (int c = 0; c < CAMPAIGNS; c++) begin
          if (y_present[c]) begin
            expected.push_back(y_recs[c]);
          end
        end
      end
    end
    expected.push_back(end_record(kind == F_SKIP, results, event_sum));
  endtask

  // Clock count and output ready
  always @(posedge i_clk) begin
    cycle++;
    case (ready_mode)
      READY_ALWAYS: tready <= 1'b1;
      READY_RANDOM: tready <= ($urandom % 100) < 60;
      default: begin
        if (burst_left == 0) begin
          burst_level = !burst_level;
          burst_left = pick(1, burst_level ? 40 : 25);
        end
        burst_left--;
        tready <= burst_level;
      end
    endcase
  end

  // Bank model: reads answer after READ_LATENCY cycles, the RAM wrapper's one by default, and
  // clears land after them
  always @(posedge i_clk) begin
    for (int d = READ_LATENCY - 1; d > 0; d--) begin
      read_valid_pipe[d] = read_valid_pipe[d-1];
      read_data_pipe[d] = read_data_pipe[d-1];
    end
    read_valid_pipe[0] = rst_n && walk_rd_en;
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_data_pipe[0][b] = walk_rd_en ? mem[b][walk_parity][walk_rd_addr] : 'x;
    end
    walk_rd_valid <= {NUM_BANKS{read_valid_pipe[READ_LATENCY-1]}};
    walk_rd_data <= read_data_pipe[READ_LATENCY-1];
    if (rst_n && walk_rd_en) begin
      if (!flush_open || !flush_walks) begin
        fail("read outside a flush with data");
      end else if (walk_parity != flush_parity) begin
        fail("read of the wrong parity");
      end else if (32'(walk_rd_addr) != next_read) begin
        fail($sformatf("read of word %0d, expected %0d", walk_rd_addr, next_read));
      end else begin
        read_seen[walk_rd_addr] = 1'b1;
        reads++;
        next_read++;
      end
    end
    if (rst_n && walk_clr_en) begin
      if (!flush_open || !flush_walks || (walk_parity != flush_parity)) begin
        fail("clear outside a flush with data");
      end else if (!read_seen[walk_clr_addr] || clear_seen[walk_clr_addr]) begin
        fail($sformatf("clear of word %0d before its read or twice", walk_clr_addr));
      end else begin
        clear_seen[walk_clr_addr] = 1'b1;
        clears++;
        for (int b = 0; b < NUM_BANKS; b++) begin
          mem[b][walk_parity][walk_clr_addr] = '0;
        end
      end
    end
  end

  // Output monitor: order, contents, held data and counter pulses
  always @(posedge i_clk) begin
    if (rst_n) begin
      if (prev_stall && (!tvalid || (tdata != prev_data))) begin
        fail("record changed while held");
      end
      if (tvalid && !tready) begin
        reached[C_BACKPRESSURE]++;
      end
      prev_stall = tvalid && !tready;
      prev_data = tdata;
      if (tvalid && tready) begin
        logic [7:0] kind;
        kind = tdata[7:0];
        if (expected.size() == 0) begin
          fail($sformatf("unexpected record of kind 0x%0h", kind));
        end else begin
          logic [OUT_W-1:0] want;
          want = expected.pop_front();
          records_checked++;
          if (tdata !== want) begin
            fail($sformatf("record mismatch\n  seen     %h\n  expected %h", tdata, want));
          end
        end
        if (cnt_results != (kind == 8'h21) || cnt_export != (kind == 8'h23)
            || cnt_window_end != (kind == 8'h22) || cnt_saturated != ((kind == 8'h21) && tdata[8]))
        begin
          fail("counter pulses differ from the record leaving");
        end
      end else if (cnt_results || cnt_export || cnt_window_end || cnt_saturated) begin
        fail("counter pulse without a record leaving");
      end
      if (dut_done) begin
        done_pulses++;
        flush_cycles = cycle - start_cycle;
        if (expected.size() != 0) begin
          fail($sformatf("done with %0d records still expected", expected.size()));
        end
      end
      if (flush_started && !active && (done_pulses == 0)) begin
        fail("inactive during a flush");
      end
      if (start) begin
        start_cycle = cycle;
        flush_started = 1'b1;
      end
    end
  end

  // Run one flush and check its records, clears and duration
  task automatic run_flush(input flush_e kind, input bit exp, input ready_e ready,
                           input content_e mix[$], input int unsigned empty_pct,
                           input string label);
    bit p;
    int unsigned waited;
    p = $urandom % 2;
    ready_mode = ready;
    // Fill the parity and scramble the other, which must not change
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < WORDS; a++) begin
        mem[b][!p][a] = {$urandom, $urandom};
        other_snapshot[b][a] = mem[b][!p][a];
      end
    end
    // A parity without data holds zeros
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < WORDS; a++) begin
        mem[b][p][a] = '0;
      end
    end
    if (kind == F_SCAN) begin
      for (int c = 0; c < CAMPAIGNS; c++) begin
        if ($urandom % 100 < empty_pct) begin
          fill_campaign(p, c, K_EMPTY);
        end else begin
          fill_campaign(p, c, mix[$urandom%mix.size()]);
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      has_data[b] <= 2'($urandom);
      events[b][0] <= {8'h0, $urandom, 8'($urandom)};
      events[b][1] <= {8'h0, $urandom, 8'($urandom)};
    end
    @(posedge i_clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      has_data[b][p] <= (kind == F_SCAN) ? ((b == 0) || $urandom % 2) : 1'b0;
    end
    window <= $urandom;
    window_start <= {$urandom, 16'($urandom)};
    windows_covered <= (kind == F_SKIP) ? pick(1, 9) : 1;
    scan <= (kind != F_SKIP);
    parity <= p;
    export_en <= exp;
    @(posedge i_clk);
    expect_flush(kind, p, exp);
    flush_open = 1'b1;
    flush_walks = (kind == F_SCAN);
    flush_parity = p;
    next_read = 0;
    reads = 0;
    clears = 0;
    done_pulses = 0;
    flush_started = 1'b0;
    for (int a = 0; a < WORDS; a++) begin
      read_seen[a] = 1'b0;
      clear_seen[a] = 1'b0;
    end
    reached[C_SKIP] += int'(kind == F_SKIP);
    reached[C_EMPTY] += int'(kind == F_EMPTY);
    start <= 1'b1;
    @(posedge i_clk);
    start <= 1'b0;
    scan <= $urandom;
    parity <= $urandom;
    export_en <= $urandom;
    window <= $urandom;
    waited = 0;
    while (done_pulses == 0 && waited < FLUSH_TIMEOUT) begin
      @(posedge i_clk);
      waited++;
    end
    @(posedge i_clk);
    flush_open = 1'b0;
    if (done_pulses != 1) begin
      fail($sformatf("%s: %0d done pulses", label, done_pulses));
    end
    if (active) begin
      fail($sformatf("%s: still active after done", label));
    end
    // Every word of the parity read and cleared, the other parity untouched
    if (kind == F_SCAN && (reads != WORDS || clears != WORDS)) begin
      fail($sformatf("%s: %0d reads and %0d clears of %0d words", label, reads, clears, WORDS));
    end
    if (kind != F_SCAN && (reads != 0 || clears != 0)) begin
      fail($sformatf("%s: %0d reads without data", label, reads));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < WORDS; a++) begin
        if (mem[b][p][a] != '0) begin
          fail($sformatf("%s: bank %0d word %0d not cleared", label, b, a));
          break;
        end
        if (mem[b][!p][a] != other_snapshot[b][a]) begin
          fail($sformatf("%s: bank %0d word %0d of the other parity changed", label, b, a));
          break;
        end
      end
    end
    if (kind == F_EMPTY && flush_cycles >= EMPTY_LIMIT) begin
      fail($sformatf("%s: empty parity took %0d cycles", label, flush_cycles));
    end
    if (kind == F_SCAN && ready == READY_ALWAYS && CAMPAIGNS == 1024 && flush_cycles > FLUSH_LIMIT)
    begin
      fail($sformatf("%s: flush took %0d cycles", label, flush_cycles));
    end
    $display("%s: %s done in %0d cycles, %0d records checked, %0d errors", NAME, label,
             flush_cycles, records_checked, errors);
  endtask

  initial begin
    content_e mix_all[$];
    content_e mix_edges[$];
    content_e mix_random[$];
    int unsigned cycles_off;
    int unsigned cycles_on;
    int unsigned cycles_empty;
    o_done = 1'b0;
    o_errors = 0;
    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    records_checked = 0;
    for (int i = 0; i < C_POINTS; i++) begin
      reached[i] = 0;
    end
    ready_mode = READY_ALWAYS;
    burst_left = 0;
    burst_level = 1'b0;
    prev_stall = 1'b0;
    flush_open = 1'b0;
    flush_started = 1'b0;
    start = 1'b0;
    scan = 1'b0;
    parity = 1'b0;
    export_en = 1'b0;
    window = '0;
    window_start = '0;
    windows_covered = '0;
    has_data = '0;
    events = '0;
    tready = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int a = 0; a < WORDS; a++) begin
        mem[b][0][a] = '0;
        mem[b][1][a] = '0;
      end
    end
    mix_all = '{K_HLL, K_HLL, K_HLL, K_DENSE, K_UNIFORM, K_V1, K_VM1, K_LC_AT, K_LC_ABOVE, K_SAT_AT,
                K_SAT_BELOW, K_FAR, K_TOP};
    mix_edges = '{K_V1, K_VM1, K_LC_AT, K_LC_ABOVE, K_SAT_AT, K_SAT_BELOW, K_TOP};
    mix_random = '{K_HLL, K_UNIFORM};

    // Spot values of the linear-counting table
    if (INDEX_BITS == 8 && (lc_model(1) != 1420 || lc_model(255) != 1)) begin
      fail("linear-counting model misses LC[1] = 1420 or LC[255] = 1");
    end

    rst_n = 1'b0;
    repeat (5) @(posedge i_clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge i_clk);
    $display("%s: %0d campaigns of %0d registers, %0d banks of %0d registers per word", NAME,
             CAMPAIGNS, REGS, NUM_BANKS, REGS_PER_WORD);

    if (FULL_PLAN) begin
      run_flush(F_SCAN, 1'b0, READY_ALWAYS, mix_all, 0, "export off, ready");
      cycles_off = flush_cycles;
      run_flush(F_SCAN, 1'b1, READY_ALWAYS, mix_all, 0, "export on, ready");
      cycles_on = flush_cycles;
      run_flush(F_SCAN, 1'b1, READY_RANDOM, mix_edges, 30, "export on, random ready");
      run_flush(F_SCAN, 1'b0, READY_BURSTS, mix_random, 40, "export off, bursts");
      run_flush(F_SKIP, 1'b1, READY_RANDOM, mix_all, 0, "skip");
      run_flush(F_EMPTY, 1'b1, READY_ALWAYS, mix_all, 0, "empty parity");
      cycles_empty = flush_cycles;
      run_flush(F_SCAN, 1'b1, READY_BURSTS, mix_all, 90, "export on, sparse, bursts");
      $display("MEASURED %s_flush_cycles_export_off %0d", NAME, cycles_off);
      $display("MEASURED %s_flush_cycles_export_on %0d", NAME, cycles_on);
      $display("MEASURED %s_empty_parity_cycles %0d", NAME, cycles_empty);
    end else begin
      for (int f = 0; f < FLUSHES; f++) begin
        flush_e kind;
        content_e mix[$];
        int unsigned roll;
        roll = $urandom % 100;
        kind = (roll < 10) ? F_SKIP : (roll < 20) ? F_EMPTY : F_SCAN;
        if (f % 2 == 1) begin
          mix = mix_all;
        end else begin
          mix = mix_edges;
        end
        run_flush(kind, ($urandom % 2) == 1, ready_e'($urandom % 3), mix, pick(0, 60),
                  $sformatf("flush %0d", f));
      end
    end

    // Every coverage point must have been reached
    for (int i = 0; i < C_POINTS; i++) begin
      bit needed;
      needed = 1'b1;
      // Only m = 256 can build Z to the unit near 2^32, and a formal-size walk has no lag
      if ((i == C_EST_MAX || i == C_E_2_32) && INDEX_BITS != 8) begin
        needed = 1'b0;
      end
      if (i == C_EXPORT_ORDER && CAMPAIGNS <= LAG) begin
        needed = 1'b0;
      end
      $display("%s: reached %s %0d times", NAME, COVER_NAMES[i], reached[i]);
      if (needed && reached[i] == 0) begin
        fail($sformatf("coverage point %s not reached", COVER_NAMES[i]));
      end
    end
    $display("%s: finished, %0d records checked, %0d errors", NAME, records_checked, errors);
    o_errors = errors;
    o_done = 1'b1;
  end

endmodule
