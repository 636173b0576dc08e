// IDLE and DRAIN_DONE against records still inside

localparam int unsigned BUSY_DISABLE_DELAYS[7] = '{0, 2, 8, 20, 40, 70, 100};
localparam longint unsigned BUSY_LEAD_IN = 64;
localparam longint unsigned BUSY_WAIT_LIMIT = 20_000;
localparam longint unsigned BUSY_QUIET = 2_000;
localparam longint unsigned BUSY_SETTLE = 100;
localparam longint unsigned BUSY_HOLD = 3_000;
localparam longint unsigned BUSY_RELEASE_GAP = 300;
localparam int unsigned BUSY_RELEASES_MAX = 200;
localparam int unsigned BUSY_RELEASES_AFTER = 8;
localparam int unsigned BUSY_ERRORS_SHOWN = 5;
localparam int unsigned BUSY_KEYS = 6;

// A read may show the state of any cycle from two before its address was taken to one after its data,
// the same window that the counter's model gives its STATUS reads
localparam longint unsigned BUSY_STATUS_LEAD = 2;
localparam longint unsigned BUSY_STATUS_LAG = 1;

localparam bit [31:0] BUSY_ENABLED_IDLE = STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE;
localparam bit [31:0] BUSY_DRAINED = STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE;

typedef struct {
  longint unsigned first;
  longint unsigned last;
  bit [31:0] value;
} busy_read_t;

// Helpers, kept in a class so that each is compiled once
class busy_steps;
  static bit sampling = 0;
  static bit running = 0;
  static busy_read_t reads[$];
  static longint unsigned beats[$];
  static longint unsigned leaves[$];
  static bit [RECORD_W-1:0] records[$];

  // Read STATUS back to back and note every beat taken and record out, until sampling is cleared. The
  // read channel is driven here, so no other read may be queued meanwhile, and ARVALID stays high until
  // its address is taken.
  static task automatic watch();
    longint unsigned taken[$];
    int unsigned waited = 0;
    bit address_held = 0;
    running = 1;
    @(negedge clk);
    axil_araddr = REG_STATUS;
    axil_arvalid = 1'b1;
    while ((sampling || address_held || taken.size() != 0) && waited <= 1000) begin
      #(SAMPLE_DELAY);
      for (int unsigned port = 0; port < NUM_PORTS; port++)
        if (s_tvalid[port] === 1'b1 && s_tready[port] === 1'b1) beats.push_back(cycle + 1);
      if (m_tvalid === 1'b1 && m_tready === 1'b1) begin
        leaves.push_back(cycle + 1);
        records.push_back(m_tdata);
      end
      address_held = axil_arvalid === 1'b1 && axil_arready !== 1'b1;
      if (axil_arvalid === 1'b1 && axil_arready === 1'b1) taken.push_back(cycle + 1);
      waited++;
      if (axil_rvalid === 1'b1 && axil_rready === 1'b1) begin
        if (taken.size() == 0) tb_error($sformatf("cycle %0d: STATUS data without a read address", cycle + 1));
        else reads.push_back('{taken.pop_front(), cycle + 1, axil_rdata});
        if (axil_rresp != RESP_OKAY) tb_error($sformatf("cycle %0d: STATUS read got response %0d", cycle + 1,
                                                        axil_rresp));
        waited = 0;
      end
      @(negedge clk);
      axil_arvalid = sampling || address_held;
    end
    axil_arvalid = 1'b0;
    if (waited > 1000) tb_error("STATUS reads were no longer answered");
    running = 0;
  endtask

  static task automatic start();
    reads.delete();
    beats.delete();
    leaves.delete();
    records.delete();
    if (read_requests.size() != 0 || read_served != read_issued) tb_error("STATUS watch started beside a queued read");
    sampling = 1;
    fork
      watch();
    join_none
    repeat (BUSY_LEAD_IN) @(negedge clk);
  endtask

  static task automatic stop();
    sampling = 0;
    while (running) @(negedge clk);
    @(negedge clk);
  endtask

  // One cycle of output TREADY, set on a rising edge so that the sink sees it at the next falling edge
  static task automatic pulse_ready();
    @(posedge clk);
    sink_hold = 0;
    @(posedge clk);
    sink_hold = 1;
  endtask

  static function automatic int first_set(bit [31:0] mask);
    foreach (reads[index]) if ((reads[index].value & mask) == mask) return index;
    return -1;
  endfunction

  static function automatic longint unsigned read_period();
    if (reads.size() < 2) return 0;
    return (reads[$].last - reads[0].last) / (reads.size() - 1);
  endfunction

  // Judge every read of a round. From busy_from to the edge at which the last record left (busy_to) IDLE and
  // DRAIN_DONE must read low. Once a read shows the settled bits, every later read must be settled_value,
  // and that must happen within settle cycles of the later of busy_to and settle_from.
  static function automatic void judge(string what, longint unsigned busy_from, longint unsigned busy_to,
                                       longint unsigned settle_from, longint unsigned settle,
                                       bit [31:0] before_value, bit [31:0] settled_mask, bit [31:0] settled_value,
                                       bit drained, output int unsigned inside_reads, output longint last_busy,
                                       output longint first_settled);
    longint unsigned settle_edge = ((busy_to > settle_from) ? busy_to : settle_from) + settle;
    int settled_at = -1;
    int unsigned problems = 0;
    inside_reads = 0;
    last_busy = 0;
    first_settled = -1;
    foreach (reads[index]) begin
      busy_read_t read = reads[index];
      longint unsigned earliest = read.first - BUSY_STATUS_LEAD;
      longint unsigned latest = read.last + BUSY_STATUS_LAG;
      bit settled = (read.value & settled_mask) == settled_mask;
      string problem = "";
      if (latest < busy_from) begin
        if (read.value != before_value) problem = $sformatf("before the first beat, expected %h", before_value);
      end else if (latest <= busy_to) begin
        if (earliest >= busy_from) begin
          inside_reads++;
          if ((read.value & STATUS_IDLE) != 0) problem = "with IDLE set while a record is inside";
        end
        if ((read.value & STATUS_DRAIN_DONE) != 0) problem = "with DRAIN_DONE set before the last record left";
      end else begin
        if (settled_at < 0 && settled) begin
          settled_at = index;
          first_settled = longint'(read.last) - longint'(busy_to);
        end
        if (settled_at >= 0) begin
          if (read.value != settled_value)
            problem = $sformatf("after STATUS read %h, expected %h from then on", reads[settled_at].value,
                                settled_value);
        end else begin
          last_busy = longint'(read.last) - longint'(busy_to);
          if (earliest > settle_edge)
            problem = $sformatf("%0d cycles after the last record left, expected %h", earliest - busy_to,
                                settled_value);
        end
      end
      if (!drained && (read.value & STATUS_DRAIN_DONE) != 0) problem = "with DRAIN_DONE set and no drain";
      if (problem != "") begin
        problems++;
        if (problems <= BUSY_ERRORS_SHOWN)
          tb_error($sformatf("%s: STATUS %h read in cycles %0d to %0d %s", what, read.value, read.first, read.last,
                             problem));
      end
    end
    if (problems > BUSY_ERRORS_SHOWN) tb_error($sformatf("%s: %0d STATUS reads wrong in all", what, problems));
    if (settled_at < 0) tb_error($sformatf("%s: STATUS never read %h after the last record left", what, settled_value));
    if (inside_reads == 0) tb_error($sformatf("%s: no STATUS read fell while a record was inside", what));
  endfunction

  // Nothing may leave the port after the first read with DRAIN_DONE set
  static function automatic longint unsigned expect_nothing_after_done(string what);
    int index = first_set(STATUS_DRAIN_DONE);
    int unsigned after = 0;
    if (index < 0) begin
      tb_error($sformatf("%s: DRAIN_DONE never read set", what));
      return NEVER;
    end
    foreach (leaves[position]) if (leaves[position] > reads[index].last) after++;
    if (after != 0)
      tb_error($sformatf("%s: %0d records left after STATUS first read DRAIN_DONE at cycle %0d, the last at cycle %0d",
                         what, after, reads[index].last, leaves[$]));
    return reads[index].last;
  endfunction
endclass

// Watermarks from every source close the empty pane 0, with no drain and then with a drain behind them
task automatic test_idle_watermark_in_flight();
  hh_config cfg = new();
  int unsigned failed_rounds = 0;
  int unsigned inside_min = 0;
  longint settled_max = -1;
  longint unsigned period_max = 0;
  deadline = cycle + 1_000_000;
  cfg.origin = 20_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 1;
  wait_init();

  for (int round = -1; round < int'($size(BUSY_DISABLE_DELAYS)); round++) begin
    bit drained = round >= 0;
    int unsigned delay = drained ? BUSY_DISABLE_DELAYS[round] : 0;
    string what = drained ? $sformatf("disable %0d cycles after the watermarks", delay) : "no disable";
    gtw_script_traffic script = new();
    int unsigned errors_before = error_count;
    longint unsigned drain_edge = 0;
    longint unsigned leave_edge = NEVER;
    longint unsigned done_edge = NEVER;
    longint unsigned start;
    int unsigned inside_reads = 0;
    longint last_busy = 0;
    longint first_settled = -1;
    hh_report_end_t report;
    $display("idle_watermark_in_flight: %s", what);
    start_run(cfg);
    busy_steps::start();

    // Close pane 0 by watermarks from all four sources, then disable and drain
    push_watermarks(script, 0, 3, cfg.start_of(1) + 10);
    send_script(script, 1_000);
    if (drained) begin
      repeat (delay) @(negedge clk);
      reg_write_ok(REG_CTRL, 0);
      ingest_on = 0;
      drain_run();
      drain_edge = cycle;
    end

    // Wait for the report-end of pane 0 and, with a drain, for DRAIN_DONE
    start = cycle;
    while ((busy_steps::leaves.size() == 0 || (drained && busy_steps::first_set(STATUS_DRAIN_DONE) < 0)) &&
           cycle - start < BUSY_WAIT_LIMIT)
      @(negedge clk);
    repeat (BUSY_QUIET) @(negedge clk);
    busy_steps::stop();

    // Check that the one record is pane 0's empty report-end
    if (busy_steps::beats.size() != 4)
      tb_error($sformatf("%s: %0d beats taken, expected the 4 watermark beats", what, busy_steps::beats.size()));
    if (busy_steps::leaves.size() != 1)
      tb_error($sformatf("%s: %0d records left, expected the report-end of pane 0 alone", what,
                         busy_steps::leaves.size()));
    if (busy_steps::leaves.size() != 0) begin
      report = decode_report_end(busy_steps::records[0]);
      leave_edge = busy_steps::leaves[0];
      if (report.kind != KIND_REPORT_END || report.pane != 0 || report.results != 0 || report.flags != 0)
        tb_error($sformatf("%s: the first record is of kind %0h, pane %0d, %0d results, flags %0h, %s", what,
                           report.kind, report.pane, report.results, report.flags,
                           "expected the report-end of pane 0"));
    end

    // Judge IDLE from the first watermark beat until the record has left, and DRAIN_DONE before and after it
    if (busy_steps::beats.size() != 0 && leave_edge != NEVER)
      busy_steps::judge(what, busy_steps::beats[0] + 1, leave_edge, drain_edge, BUSY_SETTLE, BUSY_ENABLED_IDLE,
                        drained ? (STATUS_IDLE | STATUS_DRAIN_DONE) : STATUS_IDLE,
                        drained ? BUSY_DRAINED : BUSY_ENABLED_IDLE, drained, inside_reads, last_busy, first_settled);
    if (drained) done_edge = busy_steps::expect_nothing_after_done(what);
    $display("idle_watermark_in_flight: %s: first beat at cycle %0d, record out at %0d, %s, %s", what,
             busy_steps::beats.size() != 0 ? busy_steps::beats[0] : 0, leave_edge,
             $sformatf("%0d reads inside, last busy read %0d and first settled read %0d cycles after it",
                       inside_reads, last_busy, first_settled),
             drained ? $sformatf("DRAIN_DONE first read at %0d", done_edge) : "enabled throughout");
    if (round == -1 || inside_reads < inside_min) inside_min = inside_reads;
    if (first_settled > settled_max) settled_max = first_settled;
    if (busy_steps::read_period() > period_max) period_max = busy_steps::read_period();

    // Check pane 1 and the run, with a drain of no data when the round had none
    expect_cur_pane(1, {"after ", what});
    if (!drained) begin
      stop_run();
      drain_run();
    end
    check_run();
    if (model.out_reports != 1)
      tb_error($sformatf("%s: %0d report-end records, expected the one of pane 0", what, model.out_reports));
    expect_report(0, 0, 0, -1, what);
    if (error_count != errors_before) failed_rounds++;
  end
  $display("MEASURED idle_watermark_in_flight rounds=%0d failed=%0d inside_reads_min=%0d settled_read_max=%0d %s",
           $size(BUSY_DISABLE_DELAYS) + 1, failed_rounds, inside_min, settled_max,
           $sformatf("read_period_max=%0d", period_max));
  run_groupby();
endtask

// Data in pane 0 and a drain of two reports while the output is held, then released one record at a time
task automatic test_drain_output_held();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit taken[int unsigned];
  bit [31:0] keys[$];
  int unsigned counts[$];
  string what = "drain_output_held";
  longint unsigned drain_edge;
  longint unsigned hold_end;
  longint unsigned done_edge;
  longint unsigned leave_last = NEVER;
  int unsigned held_records;
  int unsigned releases = 0;
  int unsigned inside_reads = 0;
  longint last_busy = 0;
  longint first_settled = -1;
  deadline = cycle + 400_000;
  cfg.origin = 50_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h3;
  cfg.panes = 2;
  cfg.threshold = 3;
  cfg.top_k = 32;
  review_keys(BUSY_KEYS, NUM_BANKS, taken, keys);
  wait_init();
  $display("drain_output_held: %0d keys in pane 0, P %0d, T %0d", keys.size(), cfg.panes, cfg.threshold);
  start_run(cfg);
  model.check_drain_count = 1;

  // Send events of every key in pane 0, out of the close latency before the drain
  foreach (keys[index]) begin
    counts.push_back(cfg.threshold + $urandom_range(5));
    push_key(script, keys[index], counts[index], cfg.start_of(0), cfg.window_len);
  end
  send_script(script);
  repeat (CLOSE_LATENCY + 16) @(negedge clk);
  busy_steps::start();

  // Hold the output through the disable, the drain and a long wait
  sink_hold = 1;
  reg_write_ok(REG_CTRL, 0);
  ingest_on = 0;
  drain_run();
  drain_edge = cycle;
  repeat (BUSY_HOLD) @(negedge clk);
  hold_end = cycle;
  held_records = busy_steps::leaves.size();
  $display("drain_output_held: output held for %0d cycles from the drain, %0d records out", hold_end - drain_edge,
           held_records);

  // Let one record go every few hundred cycles until DRAIN_DONE reads set, and a few times more
  while (releases < BUSY_RELEASES_MAX && busy_steps::first_set(STATUS_DRAIN_DONE) < 0) begin
    repeat (BUSY_RELEASE_GAP - 1) @(negedge clk);
    busy_steps::pulse_ready();
    releases++;
  end
  $display("drain_output_held: DRAIN_DONE %sread after %0d single ready cycles, %0d records out",
           busy_steps::first_set(STATUS_DRAIN_DONE) < 0 ? "not " : "", releases, busy_steps::leaves.size());
  repeat (BUSY_RELEASES_AFTER) begin
    repeat (BUSY_RELEASE_GAP - 1) @(negedge clk);
    busy_steps::pulse_ready();
  end
  sink_hold = 0;
  repeat (BUSY_QUIET) @(negedge clk);
  busy_steps::stop();

  // Check both reports out, and IDLE and DRAIN_DONE low until the last record had left
  if (held_records != 0) tb_error($sformatf("%0d records left while TREADY was held low", held_records));
  if (busy_steps::leaves.size() != 2 * (keys.size() + 1))
    tb_error($sformatf("%0d records left, expected %0d for two reports of %0d results", busy_steps::leaves.size(),
                       2 * (keys.size() + 1), keys.size()));
  if (busy_steps::leaves.size() != 0) begin
    hh_report_end_t report = decode_report_end(busy_steps::records[$]);
    leave_last = busy_steps::leaves[$];
    if (report.kind != KIND_REPORT_END || report.pane != 1)
      tb_error($sformatf("the last record is of kind %0h and pane %0d, expected the report-end of pane 1",
                         report.kind, report.pane));
    busy_steps::judge(what, 0, leave_last, drain_edge, REPORT_LIMIT, '0, STATUS_IDLE | STATUS_DRAIN_DONE,
                      BUSY_DRAINED, 1, inside_reads, last_busy, first_settled);
  end
  done_edge = busy_steps::expect_nothing_after_done(what);

  // Check the drain's two reports, each with every key
  check_run();
  expect_cur_pane(2, "after the drain");
  if (model.out_drain_reports != 2)
    tb_error($sformatf("the drain from pane 0 wrote %0d reports, expected 2", model.out_drain_reports));
  for (longint pane = 0; pane <= 1; pane++) begin
    expect_report(pane, keys.size(), 0, cfg.threshold, "drain with the output held");
    foreach (keys[index]) review_expect_estimate(pane, keys[index], counts[index], "drain with the output held");
  end
  expect_counter(HH_CNT_PANES_CLOSED, 2);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  $display("MEASURED drain_output_held records=%0d releases=%0d hold=%0d reads=%0d inside_reads=%0d %s",
           busy_steps::leaves.size(), releases, hold_end - drain_edge, busy_steps::reads.size(), inside_reads,
           $sformatf("read_period=%0d last_record_after_drain=%0d last_busy_read=%0d settled_read=%0d done_read=%0d",
                     busy_steps::read_period(), longint'(leave_last) - longint'(drain_edge), last_busy,
                     first_settled, longint'(done_edge) - longint'(leave_last)));
  print_measured("drain_output_held");
  run_groupby();
endtask
