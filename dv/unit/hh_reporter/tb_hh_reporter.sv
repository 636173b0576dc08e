// Heavy-hitter reporter unit test

module tb_hh_reporter;
  import gtw_pkg::*;
  import gtw_hh_pkg::*;

  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF;
  parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF;
  parameter int unsigned TOPK_MAX = HH_TOPK_MAX_DEF;
  // Cycles from a probe go to its result
  parameter int unsigned LATENCY = 6;
  parameter int unsigned RANDOM_REPORTS = 600;

  localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1;
  localparam int unsigned PROBES = NUM_BANKS * CANDIDATES;
  localparam int unsigned REPORT_LIMIT = 4096;
  localparam int unsigned EMPTY_LIMIT = 64;
  localparam int unsigned CLEAR_LIMIT = 2048;
  localparam int unsigned INIT_CLEAR_CYCLES = 520;
  // Cycles the reporter may take to act on a finished clear or an accepted report end
  localparam int unsigned DONE_LAG = 2;
  localparam int unsigned INIT_LAG = 2;
  localparam int unsigned REQUEST_GAP = 3;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned MAX_ERRORS = 20;

  typedef struct {
    logic [KEY_W-1:0]      key;
    logic [ESTIMATE_W-1:0] estimate;
    logic                  saturated;
  } candidate_t;

  typedef struct {
    int unsigned   due;
    int unsigned   bank;
    probe_result_t result;
  } pending_t;

  logic                                            clk;
  logic                                            rst_n;
  logic                                            start;
  logic                                            scan;
  logic          [   WINDOW_W-1:0]                 pane;
  logic          [     TIME_W-1:0]                 pane_start;
  logic          [           31:0]                 panes_covered;
  logic                                            done;
  logic                                            init_done;
  logic                                            restart;
  logic          [    PANES_W-1:0]                 panes;
  logic          [THRESHOLD_W-1:0]                 threshold;
  logic          [     TOPK_W-1:0]                 topk;
  logic                                            threshold_lowered;
  logic          [   WINDOW_W-1:0]                 oldest_pane;
  logic          [   WINDOW_W-1:0]                 cur_pane;
  logic          [  NUM_BANKS-1:0][CANDIDATES-1:0] cand_valid;
  logic          [  NUM_BANKS-1:0]                 probe_req;
  logic          [  NUM_BANKS-1:0][    CAND_W-1:0] probe_entry;
  logic          [  NUM_BANKS-1:0]                 probe_go;
  logic          [  NUM_BANKS-1:0]                 probe_ready;
  logic          [      SLOTS-1:0]                 report_mask;
  logic          [      SLOTS-1:0]                 keep_mask;
  logic          [THRESHOLD_W-1:0]                 report_threshold;
  logic          [  NUM_BANKS-1:0]                 probe_valid;
  probe_result_t [  NUM_BANKS-1:0]                 probe_result;
  logic                                            clear_start;
  logic          [      SLOTS-1:0]                 clear_slots;
  logic          [  NUM_BANKS-1:0]                 clear_done;
  logic          [  NUM_BANKS-1:0][     SLOTS-1:0] slot_written;
  logic          [  NUM_BANKS-1:0]                 refuse_valid;
  logic          [  NUM_BANKS-1:0][  WINDOW_W-1:0] refuse_pane;
  logic          [      SLOTS-1:0]                 has_data;
  logic                                            active;
  logic          [      OUT_W-1:0]                 tdata;
  logic                                            tvalid;
  logic                                            tready;
  logic                                            cnt_reports;
  logic                                            cnt_results;
  logic                                            cnt_incomplete;

  gtw_hh_reporter #(
      .NUM_BANKS (NUM_BANKS),
      .CANDIDATES(CANDIDATES),
      .TOPK_MAX  (TOPK_MAX)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_scan             (scan),
      .i_pane             (pane),
      .i_pane_start       (pane_start),
      .i_panes_covered    (panes_covered),
      .o_done             (done),
      .o_init_done        (init_done),
      .i_restart          (restart),
      .i_panes            (panes),
      .i_threshold        (threshold),
      .i_topk             (topk),
      .i_threshold_lowered(threshold_lowered),
      .i_oldest_pane      (oldest_pane),
      .i_cur_pane         (cur_pane),
      .i_cand_valid       (cand_valid),
      .o_probe_req        (probe_req),
      .o_probe_entry      (probe_entry),
      .o_probe_go         (probe_go),
      .i_probe_ready      (probe_ready),
      .o_report_mask      (report_mask),
      .o_keep_mask        (keep_mask),
      .o_report_threshold (report_threshold),
      .i_probe_valid      (probe_valid),
      .i_probe_result     (probe_result),
      .o_clear_start      (clear_start),
      .o_clear_slots      (clear_slots),
      .i_clear_done       (clear_done),
      .i_slot_written     (slot_written),
      .i_refuse_valid     (refuse_valid),
      .i_refuse_pane      (refuse_pane),
      .o_has_data         (has_data),
      .o_active           (active),
      .o_tdata            (tdata),
      .o_tvalid           (tvalid),
      .i_tready           (tready),
      .o_cnt_reports      (cnt_reports),
      .o_cnt_results      (cnt_results),
      .o_cnt_incomplete   (cnt_incomplete)
  );

  // Stimulus settings, changed by the test sequence between reports
  int unsigned ready_mode;  // 0 random, 1 one cycle in four, 2 always
  int unsigned ready_pct;
  int unsigned tready_pct;
  int unsigned write_pct;
  int unsigned mark_pct;
  int unsigned mark_kind;  // 0 refusals and lowered T, 1 refusals only, 2 lowered T only
  int unsigned late_refusal_pct;
  int unsigned churn_pct;
  int unsigned clear_min;
  int unsigned clear_max;
  int unsigned init_clear_max;
  int unsigned ready_phase[NUM_BANKS];

  // Candidate tables and the estimate of every key
  logic [KEY_W-1:0] key_table[NUM_BANKS][CANDIDATES];
  logic [ESTIMATE_W-1:0] estimate_of[logic [KEY_W-1:0]];
  logic saturated_of[logic [KEY_W-1:0]];

  // Window control model
  logic [WINDOW_W-1:0] next_pane;
  int protected_slot;

  // Reference state
  logic [CANDIDATES-1:0] left[NUM_BANKS];
  int turn_bank;
  pending_t pending[$];
  logic [OUT_W-1:0] expected[$];
  logic [SLOTS-1:0] has_model;
  logic [MARKS-1:0] marks_model;
  logic [SLOTS-1:0] exp_report_mask;
  logic [SLOTS-1:0] exp_keep_mask;
  logic [THRESHOLD_W-1:0] exp_threshold;
  int unsigned clear_slot;
  bit report_open;
  bit report_scan;
  bit expect_clear;
  bit clear_seen;
  bit clear_open;
  bit clear_is_init;
  bit init_clear_seen;
  bit init_clear_finished;
  bit init_seen;
  bit records_done;
  bit active_expect;
  bit out_always_ready;
  logic [SLOTS-1:0] clear_slots_model;
  logic [NUM_BANKS-1:0] clear_bank_done;
  int unsigned clear_due[NUM_BANKS];
  int unsigned snapshot_size;

  // Checker state
  int unsigned errors;
  int unsigned cycle;
  int unsigned start_cycle;
  int unsigned first_go_cycle;
  int unsigned last_result_cycle;
  int unsigned first_record_cycle;
  int unsigned end_accept_cycle;
  int unsigned clear_finish_cycle;
  int unsigned init_finish_cycle;
  int unsigned request_gap;
  bit got_first_go;
  bit got_first_record;
  bit prev_hold;
  logic [OUT_W-1:0] prev_data;
  logic [NUM_BANKS-1:0] prev_req;
  logic [NUM_BANKS-1:0][CAND_W-1:0] prev_entry;
  bit prev_req_waiting;
  int unsigned reports_done;
  int unsigned last_elapsed;

  // Measurements
  int unsigned results_written;
  int unsigned reports_written;
  int unsigned incomplete_written;
  int unsigned clears_run;
  int unsigned max_elapsed_ready;
  int unsigned max_empty_elapsed;
  int unsigned max_start_to_go;
  int unsigned min_start_to_go;
  int unsigned max_result_to_record;
  int unsigned min_result_to_record;
  int unsigned max_done_lag;
  int unsigned min_done_lag;
  int unsigned pulses_results;
  int unsigned pulses_reports;
  int unsigned pulses_incomplete;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic int lowest_bit(input logic [CANDIDATES-1:0] bits);
    for (int e = 0; e < CANDIDATES; e++) begin
      if (bits[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic int first_bank_from(input int first);
    for (int k = 0; k < NUM_BANKS; k++) begin
      int b;
      b = (first + k) % NUM_BANKS;
      if (left[b] != '0) begin
        return b;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned left_total();
    int unsigned n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      n += $countones(left[b]);
    end
    return n;
  endfunction

  // Slots of panes FIRST to FIRST+COUNT-1
  function automatic logic [SLOTS-1:0] slots_of(input logic [WINDOW_W-1:0] first,
                                                input int unsigned count);
    logic [SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < count; i++) begin
      mask[(first+i)%SLOTS] = 1'b1;
    end
    return mask;
  endfunction

  // Rank order: larger estimate first, then smaller ad ID
  function automatic bit ranks_before(input candidate_t a, input candidate_t b);
    if (a.estimate != b.estimate) begin
      return a.estimate > b.estimate;
    end
    return a.key < b.key;
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Models and checks, sampled before each edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      reset_model();
    end else begin
      check_init();
      check_has_data();
      check_clears();
      for (int b = 0; b < NUM_BANKS; b++) begin
        has_model |= slot_written[b];
      end
      check_probes();
      drive_results();
      check_output();
      check_done();
      update_marks();
      take_command();
    end
  end

  task automatic reset_model();
    pending.delete();
    expected.delete();
    has_model = '0;
    marks_model = '0;
    report_open = 1'b0;
    clear_open = 1'b0;
    clear_seen = 1'b0;
    init_clear_seen = 1'b0;
    init_clear_finished = 1'b0;
    init_seen = 1'b0;
    active_expect = 1'b0;
    prev_hold = 1'b0;
    prev_req_waiting = 1'b0;
    turn_bank = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      left[b] = '0;
    end
    probe_valid <= '0;
    clear_done  <= '0;
  endtask

  // Init clear and init done
  task automatic check_init();
    if (!init_seen) begin
      if (init_done) begin
        if (!init_clear_finished) begin
          fail("init done before every bank finished the init clear");
        end
        init_seen = 1'b1;
      end else if (init_clear_finished && (cycle > init_finish_cycle + INIT_LAG)) begin
        fail("init done late");
      end
      if (active || tvalid || (probe_req !== '0) || done) begin
        fail("reporter busy during the init clear");
      end
    end else if (!init_done) begin
      fail("init done fell");
    end
  endtask

  // Bank clear model: every bank finishes after its own delay
  task automatic check_clears();
    bit finished;
    finished = 1'b0;
    if (clear_open) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (clear_done[b]) begin
          if (clear_bank_done[b]) begin
            fail($sformatf("bank %0d finished a clear twice", b));
          end
          clear_bank_done[b] = 1'b1;
        end
      end
      if (clear_bank_done == '1) begin
        finished = 1'b1;
        clear_open = 1'b0;
        clear_finish_cycle = cycle;
        if (clear_is_init) begin
          init_clear_finished = 1'b1;
          init_finish_cycle   = cycle;
        end
      end
    end else if (clear_done !== '0) begin
      fail("clear done without a clear");
    end

    // Flags drop in the edge after the last bank has finished
    has_model = has_model & ~(finished ? clear_slots_model : '0);

    if (clear_start) begin
      if (clear_open) begin
        fail("clear started while one runs");
      end
      if (!init_clear_seen) begin
        init_clear_seen = 1'b1;
        clear_is_init   = 1'b1;
        if (clear_slots !== '1) begin
          fail($sformatf("init clear of slots %b", clear_slots));
        end
      end else begin
        clear_is_init = 1'b0;
        if (!report_open || !report_scan) begin
          fail("clear outside a report");
        end else if (left_total() !== 0) begin
          fail("clear started before the last probe went");
        end else if (!expect_clear) begin
          fail($sformatf("clear of slot %0d, which holds no data", clear_slot));
        end else if (clear_seen) begin
          fail("second clear in one report");
        end else if (clear_slots !== SLOTS'(1 << clear_slot)) begin
          fail($sformatf("clear of slots %b, expected slot %0d", clear_slots, clear_slot));
        end
        clear_seen = 1'b1;
        clears_run++;
      end
      clear_open = 1'b1;
      clear_bank_done = '0;
      clear_slots_model = clear_slots;
      for (int b = 0; b < NUM_BANKS; b++) begin
        int unsigned delay;
        delay = clear_is_init ? $urandom_range(init_clear_max, 2) :
            $urandom_range(clear_max, clear_min);
        clear_due[b] = cycle + delay;
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      clear_done[b] <= clear_open && !clear_bank_done[b] && (clear_due[b] == cycle);
    end
  endtask

  // Has-data flags: set by a write in any bank, cleared by a finished clear
  task automatic check_has_data();
    if (has_data !== has_model) begin
      fail($sformatf("has-data %b, expected %b", has_data, has_model));
    end
  endtask

  // Probe requests, entries and goes
  task automatic check_probes();
    if (probe_go !== (probe_req & probe_ready)) begin
      fail("go differs from request and ready");
    end
    if (!$onehot0(probe_req)) begin
      fail($sformatf("requests to several banks: %b", probe_req));
    end
    if (prev_req_waiting && ((probe_req !== prev_req) || (probe_entry !== prev_entry))) begin
      fail("request or entry changed before its go");
    end

    if (probe_req !== '0) begin
      if (!report_open || !report_scan) begin
        fail("probe request outside a report");
      end else if ((turn_bank < 0) || (probe_req !== NUM_BANKS'(1 << turn_bank))) begin
        fail($sformatf("request %b, expected bank %0d in turn", probe_req, turn_bank));
      end else if (32'(probe_entry[turn_bank]) !== lowest_bit(left[turn_bank])) begin
        fail($sformatf(
             "bank %0d entry %0d, expected the lowest left %0d",
             turn_bank,
             probe_entry[turn_bank],
             lowest_bit(
                 left[turn_bank]
             )
             ));
      end
      if ((report_mask !== exp_report_mask) || (keep_mask !== exp_keep_mask)
          || (report_threshold != exp_threshold)) begin
        fail($sformatf(
             "masks %b %b threshold %0d, expected %b %b %0d",
             report_mask,
             keep_mask,
             report_threshold,
             exp_report_mask,
             exp_keep_mask,
             exp_threshold
             ));
      end
      request_gap = 0;
    end else if (report_open && report_scan && (left_total() != 0)) begin
      request_gap++;
      if (request_gap > REQUEST_GAP) begin
        fail("no request while entries are left");
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (probe_go[b]) begin
        int e;
        pending_t p;
        e = int'(probe_entry[b]);
        if (!report_open || !report_scan || !left[b][e]) begin
          fail($sformatf("go for bank %0d entry %0d outside the copy", b, e));
        end else begin
          left[b][e] = 1'b0;
          p.due = cycle + LATENCY - 1;
          p.bank = b;
          p.result.key = key_table[b][e];
          p.result.estimate = estimate_of[key_table[b][e]];
          p.result.saturated = saturated_of[key_table[b][e]];
          pending.push_back(p);
          turn_bank = first_bank_from(b + 1);
          if (!got_first_go) begin
            got_first_go   = 1'b1;
            first_go_cycle = cycle;
          end
        end
      end
    end

    prev_req = probe_req;
    prev_entry = probe_entry;
    prev_req_waiting = (probe_req != '0) && (probe_go == '0);
  endtask

  // Return each result a fixed latency after its go
  task automatic drive_results();
    probe_valid <= '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      probe_result[b] <= probe_result_t'({$urandom(), $urandom(), $urandom()});
    end
    if ((pending.size() != 0) && (pending[0].due == cycle)) begin
      pending_t p;
      p = pending.pop_front();
      probe_valid[p.bank]  <= 1'b1;
      probe_result[p.bank] <= p.result;
      last_result_cycle = cycle + 1;
    end
  endtask

  // Output stream
  task automatic check_output();
    bit accept;
    if (prev_hold && (!tvalid || (tdata !== prev_data))) begin
      fail("record changed or dropped before it was taken");
    end
    prev_hold = tvalid && !tready;
    prev_data = tdata;
    accept = tvalid && tready;

    if (tvalid && !report_open) begin
      fail("record outside a report");
    end
    if (tvalid && report_open && !got_first_record) begin
      got_first_record   = 1'b1;
      first_record_cycle = cycle;
    end

    if (cnt_results !== (accept && (tdata[7:0] == HH_KIND_RESULT))) begin
      fail("result count pulse wrong");
    end
    if (cnt_reports !== (accept && (tdata[7:0] == HH_KIND_REPORT_END))) begin
      fail("report count pulse wrong");
    end
    if (cnt_incomplete !== (accept && (tdata[7:0] == HH_KIND_REPORT_END)
                           && tdata[8+HH_FLAG_INCOMPLETE])) begin
      fail("incomplete count pulse wrong");
    end
    pulses_results += 32'(cnt_results);
    pulses_reports += 32'(cnt_reports);
    pulses_incomplete += 32'(cnt_incomplete);

    if (accept && report_open) begin
      logic [OUT_W-1:0] want;
      if (records_done) begin
        fail("record after the report end");
      end else if (expected.size() == 0) begin
        fail("more records than expected");
      end else begin
        want = expected.pop_front();
        if (tdata !== want) begin
          fail($sformatf("record\n  got      %h\n  expected %h", tdata, want));
        end
        if (tdata[7:0] == HH_KIND_REPORT_END) begin
          records_done = 1'b1;
          end_accept_cycle = cycle;
          reports_written++;
          incomplete_written += 32'(tdata[8+HH_FLAG_INCOMPLETE]);
        end else begin
          results_written++;
        end
      end
    end
  endtask

  // Done, active and report timing
  task automatic check_done();
    if (active !== active_expect) begin
      fail($sformatf("active %0b, expected %0b", active, active_expect));
    end
    if (done) begin
      int unsigned complete_cycle;
      int unsigned lag;
      if (!report_open) begin
        fail("done without a report");
      end else if (!records_done) begin
        fail("done before the report end was taken");
      end else if (clear_open || (expect_clear && !clear_seen)) begin
        fail("done before the slot clear finished");
      end else begin
        complete_cycle = end_accept_cycle;
        if (expect_clear && (clear_finish_cycle > complete_cycle)) begin
          complete_cycle = clear_finish_cycle;
        end
        lag = cycle - complete_cycle;
        if ((lag < 1) || (lag > DONE_LAG)) begin
          fail($sformatf("done %0d cycles after the report completed", lag));
        end
        if (lag > max_done_lag) max_done_lag = lag;
        if (lag < min_done_lag) min_done_lag = lag;
        last_elapsed = cycle - start_cycle;
        if (report_scan && out_always_ready) begin
          if (last_elapsed > max_elapsed_ready) max_elapsed_ready = last_elapsed;
          if (last_elapsed >= REPORT_LIMIT) begin
            fail($sformatf("report took %0d cycles", last_elapsed));
          end
          if ((snapshot_size == 0) && !expect_clear) begin
            if (last_elapsed > max_empty_elapsed) max_empty_elapsed = last_elapsed;
            if (last_elapsed >= EMPTY_LIMIT) begin
              fail($sformatf("empty report took %0d cycles", last_elapsed));
            end
          end
        end
        if (report_scan && got_first_go) begin
          if (first_go_cycle - start_cycle > max_start_to_go) begin
            max_start_to_go = first_go_cycle - start_cycle;
          end
          if (first_go_cycle - start_cycle < min_start_to_go) begin
            min_start_to_go = first_go_cycle - start_cycle;
          end
        end
        if (report_scan && (snapshot_size != 0) && got_first_record) begin
          if (first_record_cycle - last_result_cycle > max_result_to_record) begin
            max_result_to_record = first_record_cycle - last_result_cycle;
          end
          if (first_record_cycle - last_result_cycle < min_result_to_record) begin
            min_result_to_record = first_record_cycle - last_result_cycle;
          end
        end
      end
      if (expected.size() !== 0) begin
        fail($sformatf("done with %0d records missing", expected.size()));
      end
      if (pending.size() !== 0) begin
        fail("done with probe results outstanding");
      end
      report_open   = 1'b0;
      active_expect = 1'b0;
      reports_done++;
    end
  endtask

  // Incomplete marks from refusals and lowered thresholds
  task automatic update_marks();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (refuse_valid[b]) begin
        for (int unsigned i = 0; i <= 32'(panes); i++) begin
          marks_model[(refuse_pane[b]+i)%MARKS] = 1'b1;
        end
      end
    end
    if (threshold_lowered) begin
      for (logic [WINDOW_W-1:0] q = oldest_pane; q != cur_pane + panes + 1; q++) begin
        marks_model[q%MARKS] = 1'b1;
      end
    end
    if (restart) begin
      marks_model = '0;
    end
  endtask

  // Take a hand-over or skip and build its expected records
  task automatic take_command();
    candidate_t ranked[$];
    hh_result_t res;
    hh_report_end_t fin;
    int unsigned count;
    int unsigned written;
    logic incomplete;
    if (!start) begin
      return;
    end
    if (report_open) begin
      fail("testbench issued a command during a report");
    end
    report_open = 1'b1;
    report_scan = scan;
    records_done = 1'b0;
    clear_seen = 1'b0;
    got_first_go = 1'b0;
    got_first_record = 1'b0;
    request_gap = 0;
    start_cycle = cycle;
    active_expect = 1'b1;
    out_always_ready = (tready_pct == 100);
    expected.delete();

    fin = '0;
    fin.kind = HH_KIND_REPORT_END;
    fin.panes = 8'(panes);
    fin.pane = pane;
    fin.threshold = threshold;
    fin.pane_start = pane_start;

    if (scan) begin
      incomplete = marks_model[pane%MARKS];
      marks_model[pane%MARKS] = 1'b0;
      snapshot_size = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        left[b] = cand_valid[b];
        snapshot_size += $countones(cand_valid[b]);
        for (int e = 0; e < CANDIDATES; e++) begin
          if (cand_valid[b][e] && (estimate_of[key_table[b][e]] >= ESTIMATE_W'(threshold))) begin
            candidate_t c;
            int pos;
            c.key = key_table[b][e];
            c.estimate = estimate_of[c.key];
            c.saturated = saturated_of[c.key];
            pos = 0;
            while ((pos < ranked.size()) && ranks_before(
                ranked[pos], c
            )) begin
              pos++;
            end
            ranked.insert(pos, c);
          end
        end
      end
      turn_bank = first_bank_from(0);
      count = ranked.size();
      written = (32'(topk) < count) ? 32'(topk) : count;
      for (int unsigned r = 0; r < written; r++) begin
        res = '0;
        res.kind = HH_KIND_RESULT;
        res.flags[HH_FLAG_SATURATED] = ranked[r].saturated;
        res.rank = 8'(r + 1);
        res.panes = 8'(panes);
        res.pane = pane;
        res.key = ranked[r].key;
        res.estimate = ranked[r].estimate;
        expected.push_back(OUT_W'(res));
      end
      fin.flags[HH_FLAG_INCOMPLETE] = incomplete;
      fin.results = 8'(written);
      fin.above_threshold = count;
      fin.panes_covered = 1;
      exp_report_mask = slots_of(pane - panes + 1, panes);
      exp_keep_mask = slots_of(pane - panes + 2, panes + 1);
      exp_threshold = threshold;
      clear_slot = (pane - panes + 1) % SLOTS;
      expect_clear = has_model[clear_slot];
    end else begin
      marks_model = '0;
      snapshot_size = 0;
      expect_clear = 1'b0;
      fin.flags[HH_FLAG_SKIP] = 1'b1;
      fin.panes_covered = panes_covered;
    end
    expected.push_back(OUT_W'(fin));
  endtask

  // Background stimulus, driven after each falling edge
  task automatic step();
    @(negedge clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      case (ready_mode)
        0: probe_ready[b] = ($urandom_range(99) < ready_pct);
        1: probe_ready[b] = ((cycle + ready_phase[b]) % 4 == 0);
        default: probe_ready[b] = 1'b1;
      endcase
    end
    tready = ($urandom_range(99) < tready_pct);

    slot_written = '0;
    if (init_seen && ($urandom_range(99) < write_pct)) begin
      int unsigned s;
      s = $urandom_range(SLOTS - 1);
      if (int'(s) != protected_slot) begin
        slot_written[$urandom_range(NUM_BANKS-1)][s] = 1'b1;
      end
    end

    drive_marks();

    if (report_open && ($urandom_range(99) < churn_pct)) begin
      cand_valid[$urandom_range(NUM_BANKS-1)][$urandom_range(CANDIDATES-1)] ^= 1'b1;
    end
  endtask

  // Refusals of panes from the oldest open to c+1, and lowered thresholds
  task automatic drive_marks();
    refuse_valid = '0;
    threshold_lowered = 1'b0;
    if ($urandom_range(999) < mark_pct) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if ((mark_kind != 2) && ($urandom_range(2) == 0)) begin
          refuse_valid[b] = 1'b1;
          refuse_pane[b]  = oldest_pane + $urandom_range(cur_pane + 1 - oldest_pane);
        end
      end
      threshold_lowered = (mark_kind == 2) || ((mark_kind == 0) && ($urandom_range(3) == 0));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!refuse_valid[b]) begin
        refuse_pane[b] = $urandom();
      end
    end
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) step();
  endtask

  // Make an estimate near T, at a shared tie value, large, or anywhere
  function automatic logic [ESTIMATE_W-1:0] draw_estimate(input logic [THRESHOLD_W-1:0] t,
                                                          input int unsigned mode,
                                                          input logic [ESTIMATE_W-1:0] ties[3]);
    logic [ESTIMATE_W-1:0] value;
    int unsigned pick;
    pick = $urandom_range(9);
    if (mode == 1) begin
      return ties[$urandom_range(2)];
    end
    if (mode == 2) begin
      return ESTIMATE_W'(t) + $urandom_range(1000);
    end
    case (pick)
      0: value = '0;
      1, 2: value = ESTIMATE_W'(t) + $urandom_range(4) - 2;
      3: value = ESTIMATE_W'(t);
      4: value = {$urandom(), $urandom()};
      5, 6: value = ties[$urandom_range(2)];
      7: value = ESTIMATE_W'(t) - ((t == 0) ? 0 : $urandom_range(t - 1));
      default: value = ESTIMATE_W'(t) + $urandom();
    endcase
    return value;
  endfunction

  // Fill the candidate tables and key estimates for the next report
  task automatic fill_tables(input int unsigned density, input int unsigned estimate_mode,
                             input bit narrow_keys);
    bit used[logic [KEY_W-1:0]];
    logic [ESTIMATE_W-1:0] ties[3];
    estimate_of.delete();
    saturated_of.delete();
    for (int i = 0; i < 3; i++) begin
      ties[i] = ESTIMATE_W'(threshold) + $urandom_range(3) - 1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < CANDIDATES; e++) begin
        logic [KEY_W-1:0] key;
        forever begin
          key = narrow_keys ? $urandom_range(4 * PROBES) : $urandom();
          if (!used.exists(key)) begin
            break;
          end
        end
        used[key] = 1'b1;
        key_table[b][e] = key;
        estimate_of[key] = draw_estimate(threshold, estimate_mode, ties);
        saturated_of[key] = ($urandom_range(7) == 0);
        cand_valid[b][e] = ($urandom_range(99) < density);
      end
    end
  endtask

  // Close the current pane and hand its report over. Write mode 0 leaves the slot that the
  // report clears as it stands, 1 writes it first, 2 leaves it alone.
  task automatic begin_scan(input int unsigned density, input int unsigned estimate_mode,
                            input bit narrow_keys, input int unsigned gap,
                            input int unsigned write_mode);
    logic [WINDOW_W-1:0] c;
    c = next_pane;
    cur_pane = c + 1;
    oldest_pane = c;
    topk = TOPK_W'($urandom_range(TOPK_MAX, 1));
    if ($urandom_range(3) == 0) begin
      threshold = THRESHOLD_W'($urandom_range(8, 1));
    end else if ($urandom_range(5) == 0) begin
      threshold = '1 - $urandom_range(3);
    end else begin
      threshold = $urandom_range(32'h00FF_FFFF, 1);
    end
    fill_tables(density, estimate_mode, narrow_keys);
    if ((write_mode == 1) || ((write_mode == 0) && ($urandom_range(1) == 0))) begin
      step();
      slot_written[$urandom_range(NUM_BANKS-1)][(c-panes+1)%SLOTS] = 1'b1;
    end
    wait_cycles(gap);
    // Refuse an update of pane c in the last cycle before its hand-over
    if ($urandom_range(99) < late_refusal_pct) begin
      step();
      refuse_valid[$urandom_range(NUM_BANKS-1)] = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (refuse_valid[b]) begin
          refuse_pane[b] = c;
        end
      end
    end

    step();
    start = 1'b1;
    scan = 1'b1;
    pane = c;
    pane_start = {$urandom(), $urandom()};
    panes_covered = 1;
    oldest_pane = c + 1;
    drive_marks();
    protected_slot = int'((c - panes + 1) % SLOTS);
    for (int b = 0; b < NUM_BANKS; b++) begin
      slot_written[b][protected_slot] = 1'b0;
    end
    step();
    start = 1'b0;
    pane = $urandom();
    pane_start = {$urandom(), $urandom()};
    panes_covered = $urandom();
    if ($urandom_range(1) == 0) begin
      threshold = $urandom_range(32'h00FF_FFFF, 1);
      topk = TOPK_W'($urandom_range(TOPK_MAX, 1));
    end
    next_pane = c + 1;
  endtask

  task automatic finish_report();
    int unsigned limit;
    limit = 0;
    while (report_open && (limit < 4 * REPORT_LIMIT + 20000)) begin
      step();
      limit++;
    end
    if (report_open) begin
      fail("report did not finish");
    end
    protected_slot = -1;
  endtask

  task automatic run_scan(input int unsigned density, input int unsigned estimate_mode,
                          input bit narrow_keys, input int unsigned gap,
                          input int unsigned write_mode = 0);
    begin_scan(density, estimate_mode, narrow_keys, gap, write_mode);
    finish_report();
  endtask

  // Skip panes that hold no data
  task automatic run_skip(input int unsigned gap);
    int unsigned count;
    wait_cycles(gap);
    count = $urandom_range(1000, 2);
    step();
    start = 1'b1;
    scan = 1'b0;
    pane = next_pane;
    pane_start = {$urandom(), $urandom()};
    panes_covered = count;
    threshold = $urandom_range(32'h00FF_FFFF, 1);
    refuse_valid = '0;
    threshold_lowered = 1'b0;
    next_pane = next_pane + count;
    cur_pane = next_pane;
    oldest_pane = next_pane;
    step();
    start = 1'b0;
    finish_report();
  endtask

  // Load a new run: new P, every mark removed
  task automatic run_restart(input bit pick_first = 1'b0, input logic [WINDOW_W-1:0] first = '0);
    step();
    panes = PANES_W'($urandom_range(PANES_MAX, 1));
    refuse_valid = '0;
    threshold_lowered = 1'b0;
    step();
    restart = 1'b1;
    refuse_valid = '0;
    threshold_lowered = 1'b0;
    next_pane = pick_first ? first : ($urandom_range(3) == 0) ? '0 : $urandom();
    cur_pane = next_pane;
    oldest_pane = next_pane;
    step();
    restart = 1'b0;
  endtask

  task automatic set_random_mode();
    ready_mode = $urandom_range(2);
    ready_pct = $urandom_range(100, 10);
    tready_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(100, 20);
    write_pct = $urandom_range(30);
    mark_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(80);
    mark_kind = $urandom_range(2);
    late_refusal_pct = ($urandom_range(1) == 0) ? 0 : 30;
    churn_pct = ($urandom_range(1) == 0) ? 0 : $urandom_range(50);
    clear_min = 1;
    clear_max = ($urandom_range(9) == 0) ? CLEAR_LIMIT : 60;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ready_phase[b] = $urandom_range(3);
    end
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    start = 1'b0;
    restart = 1'b0;
    protected_slot = -1;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int unsigned limit;
    limit = 0;
    while (!init_seen && (limit < 4 * INIT_CLEAR_CYCLES)) begin
      step();
      limit++;
    end
    if (!init_seen) begin
      fail("init clear did not finish");
    end
  endtask

  initial begin
    int unsigned full_elapsed;
    int unsigned empty_elapsed;
    void'($urandom(32'h5EED_00A7));
    errors = 0;
    cycle = 0;
    max_elapsed_ready = 0;
    max_empty_elapsed = 0;
    max_start_to_go = 0;
    min_start_to_go = '1;
    max_result_to_record = 0;
    min_result_to_record = '1;
    max_done_lag = 0;
    min_done_lag = '1;
    ready_mode = 2;
    ready_pct = 100;
    tready_pct = 100;
    write_pct = 0;
    mark_pct = 0;
    mark_kind = 0;
    late_refusal_pct = 0;
    churn_pct = 0;
    clear_min = 1;
    clear_max = 40;
    init_clear_max = INIT_CLEAR_CYCLES;
    panes = 3;
    threshold = 16;
    topk = TOPK_W'(TOPK_MAX);
    pane = '0;
    pane_start = '0;
    panes_covered = '0;
    scan = 1'b0;
    next_pane = 32'd100;
    cur_pane = next_pane;
    oldest_pane = next_pane;
    cand_valid = '0;
    probe_ready = '0;
    slot_written = '0;
    refuse_valid = '0;
    refuse_pane = '0;
    threshold_lowered = 1'b0;
    tready = 1'b0;
    restart = 1'b0;
    start = 1'b0;
    protected_slot = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ready_phase[b] = b;
    end

    $display("reset and init clear, banks finishing apart");
    apply_reset(5);
    wait_init();
    run_restart();

    $display("directed: empty copy, no clear, output ready");
    ready_mode = 2;
    tready_pct = 100;
    run_scan(0, 0, 1'b0, 4, 2);
    run_scan(0, 0, 1'b0, 2, 2);
    empty_elapsed = last_elapsed;
    $display("  empty report took %0d cycles", empty_elapsed);

    $display("directed: full copy, banks ready one cycle in four, clears of %0d cycles",
             CLEAR_LIMIT);
    // Every bank is ready in the same cycle of four, so each probe waits the full four cycles
    ready_mode = 1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ready_phase[b] = 0;
    end
    clear_min  = CLEAR_LIMIT;
    clear_max  = CLEAR_LIMIT;
    tready_pct = 100;
    run_scan(100, 2, 1'b0, 2, 1);
    full_elapsed = last_elapsed;
    $display("  full report took %0d cycles", full_elapsed);
    if (!clear_seen) begin
      fail("full report ran no clear");
    end

    $display("directed: every key above T at tied estimates, output stalling");
    ready_mode = 0;
    ready_pct  = 60;
    clear_min  = 1;
    clear_max  = 60;
    tready_pct = 35;
    run_scan(100, 1, 1'b1, 2);

    $display("directed: back-to-back reports and skips");
    tready_pct = 100;
    ready_mode = 2;
    for (int i = 0; i < 20; i++) begin
      if ($urandom_range(3) == 0) begin
        run_skip(0);
      end else begin
        run_scan($urandom_range(100), 0, 1'b0, 0, 2);
      end
    end

    $display("directed: refusals and lowered thresholds on every cycle");
    mark_pct  = 1000;
    write_pct = 20;
    for (int i = 0; i < 20; i++) begin
      run_scan($urandom_range(30), 0, 1'b0, $urandom_range(6));
    end
    mark_pct = 0;
    for (int i = 0; i < 3; i++) begin
      run_scan(10, 0, 1'b0, 2);
    end

    $display("directed: a lone refusal just before the hand-over, and lone lowered thresholds");
    write_pct = 0;
    late_refusal_pct = 100;
    for (int i = 0; i < 8; i++) begin
      run_scan(10, 0, 1'b0, 2);
    end
    late_refusal_pct = 0;
    // Start the run at every pane position modulo 16, so the marks wrap at every point
    for (int kind = 1; kind <= 2; kind++) begin
      mark_kind = kind;
      for (int i = 0; i < MARKS; i++) begin
        run_restart(1'b1, {$urandom(), 4'(i)});
        mark_pct = 1000;
        step();
        mark_pct = 0;
        for (int j = 0; j < PANES_MAX + 3; j++) begin
          run_scan(5, 0, 1'b0, 2);
        end
      end
    end
    mark_kind = 0;
    $display("random reports: %0d", RANDOM_REPORTS);
    for (int i = 0; i < RANDOM_REPORTS; i++) begin
      set_random_mode();
      case ($urandom_range(
          19
      ))
        0: run_skip($urandom_range(8));
        1: run_restart();
        2: run_scan(0, 0, 1'b0, $urandom_range(8));
        3: run_scan(100, $urandom_range(2), $urandom_range(1), $urandom_range(8));
        default:
        run_scan($urandom_range(100), $urandom_range(2), $urandom_range(1), $urandom_range(8));
      endcase
      if ((i % 100) == 99) begin
        $display("  %0d reports, %0d results, %0d incomplete, %0d clears", reports_written,
                 results_written, incomplete_written, clears_run);
      end
    end

    $display("reset during a report");
    set_random_mode();
    tready_pct = 30;
    begin_scan(100, 0, 1'b0, 2, 1);
    wait_cycles(40);
    apply_reset(3);
    next_pane = 32'd7;
    wait_init();
    run_restart();
    tready_pct = 100;
    ready_mode = 2;
    for (int i = 0; i < 5; i++) begin
      run_scan($urandom_range(100), 0, 1'b0, 2);
    end

    wait_cycles(10);
    if (pulses_results !== results_written || pulses_reports !== reports_written
        || pulses_incomplete != incomplete_written) begin
      fail("counter pulses differ from the records taken");
    end
    $display("MEASURED reports %0d results %0d incomplete %0d clears %0d", reports_written,
             results_written, incomplete_written, clears_run);
    $display("MEASURED empty_report_cycles %0d (limit %0d) full_report_cycles %0d (limit %0d)",
             empty_elapsed, EMPTY_LIMIT, full_elapsed, REPORT_LIMIT);
    $display("MEASURED max_report_cycles_output_ready %0d max_empty_cycles %0d", max_elapsed_ready,
             max_empty_elapsed);
    $display("MEASURED start_to_first_go %0d..%0d last_result_to_first_record %0d..%0d",
             min_start_to_go, max_start_to_go, min_result_to_record, max_result_to_record);
    $display("MEASURED completion_to_done %0d..%0d", min_done_lag, max_done_lag);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
