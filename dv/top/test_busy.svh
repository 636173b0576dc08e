// IDLE and DRAIN_DONE with records inside the block

localparam int unsigned BUSY_KEYS = 40;
localparam int unsigned BUSY_MERGER_KEYS = 24;
localparam int unsigned BUSY_LATE_EVENTS = 40;
localparam longint unsigned BUSY_HOLD_CYCLES = 3_000;
localparam int unsigned BUSY_BEAT_GAP = 300;
localparam int unsigned BUSY_SLOW_GAP = 40;
localparam longint unsigned BUSY_BEFORE_CYCLES = 50;
localparam longint unsigned BUSY_AFTER_CYCLES = 600;
localparam longint unsigned BUSY_IDLE_LIMIT = 100;
localparam longint unsigned BUSY_WAIT_LIMIT = 20_000;
localparam longint unsigned BUSY_RELEASE_LIMIT = 100_000;
localparam int unsigned BUSY_WM_DELAYS[6] = '{0, 2, 8, 20, 40, 70};

// One STATUS read of a poll, with the cycles of its address and data handshakes
typedef struct {
  longint unsigned address_cycle;
  longint unsigned data_cycle;
  bit [31:0] status;
} busy_read_t;

bit busy_watch = 0;
bit busy_poll_run = 0;
bit busy_poll_busy = 0;
bit busy_release_hold = 0;
busy_read_t busy_reads[$];
longint unsigned busy_out_cycles[$];

// Note the cycle of every record the output takes
always @(negedge clk) begin
  #(SAMPLE_DELAY);
  if (busy_watch && rst_n && m_tvalid && m_tready) busy_out_cycles.push_back(cycle + 1);
end

// Helpers, kept in a class so that each is compiled once
class busy_steps;
  // Hold ARVALID on STATUS, so that a read is issued in every cycle the register port can take one, until
  // busy_poll_run falls. No other read may be issued meanwhile, because this drives the read address channel.
  static task automatic poll_status();
    longint unsigned address_cycles[$];
    longint covered[$];
    longint unsigned quiet = 0;
    busy_poll_busy = 1;
    @(negedge clk);
    axil_araddr = REG_STATUS;
    axil_arvalid = 1'b1;
    while (axil_arvalid || address_cycles.size() != 0) begin
      bit address_taken;
      bit data_taken = 0;
      busy_read_t read;
      longint read_covered = 0;
      #(SAMPLE_DELAY);

      // Data first, because it belongs to an address taken at an earlier edge
      if (axil_rvalid && axil_rready) begin
        if (address_cycles.size() == 0) begin
          tb_error($sformatf("cycle %0d: STATUS data without a read address", cycle + 1));
        end else begin
          read.address_cycle = address_cycles.pop_front();
          read_covered = covered.pop_front();
          read.data_cycle = cycle + 1;
          read.status = axil_rdata;
          data_taken = 1;
          if (axil_rresp != RESP_OKAY)
            tb_error($sformatf("cycle %0d: STATUS read got response %0d", cycle + 1, axil_rresp));
        end
      end
      address_taken = axil_arvalid && axil_arready;
      if (address_taken) begin
        address_cycles.push_back(cycle + 1);
        covered.push_back(model.covered_upto);
      end
      quiet = (address_taken || data_taken) ? 0 : quiet + 1;
      @(negedge clk);

      if (data_taken) begin
        busy_reads.push_back(read);
        if (model.active) model.note_status(read.data_cycle, read.status, read_covered);
      end
      if (address_taken && !busy_poll_run) axil_arvalid = 1'b0;
      if (quiet > 1000) begin
        tb_error("the register port stopped answering STATUS reads");
        axil_arvalid = 1'b0;
        break;
      end
    end
    busy_poll_busy = 0;
  endtask

  // Clear the record of reads and output cycles, and start the poll
  static task automatic start_watch();
    while (write_requests.size() != 0 || read_requests.size() != 0 || read_served != read_issued) @(negedge clk);
    busy_reads.delete();
    busy_out_cycles.delete();
    busy_watch = 1;
    busy_poll_run = 1;
    fork
      poll_status();
    join_none
    while (!busy_poll_busy) #(SAMPLE_DELAY);
  endtask

  // Stop the poll. The output cycles are still noted until end_watch.
  static task automatic stop_poll();
    busy_poll_run = 0;
    while (busy_poll_busy) @(negedge clk);
  endtask

  static function automatic void end_watch();
    busy_watch = 0;
  endfunction

  // Records the output took before a cycle. A record taken in the cycle of a read's data handshake counts as
  // after that read, because the read data was formed before that edge.
  static function automatic longint unsigned taken_before(longint unsigned limit);
    longint unsigned count = 0;
    foreach (busy_out_cycles[index])
      if (busy_out_cycles[index] < limit) count++;
    return count;
  endfunction

  // First read at or after a position whose STATUS has any bit of a mask set, or -1
  static function automatic int first_read_with(bit [31:0] mask, int from = 0);
    for (int index = from; index < busy_reads.size(); index++)
      if ((busy_reads[index].status & mask) != 0) return index;
    return -1;
  endfunction

  // TREADY high for exactly one cycle. The sink reads sink_probability at the falling edge, so the value is
  // changed just after one.
  static task automatic pulse_ready();
    @(negedge clk);
    #(2 * SAMPLE_DELAY);
    sink_probability = 1.0;
    @(negedge clk);
    #(2 * SAMPLE_DELAY);
    sink_probability = 0.0;
  endtask

  // Let the output take one record every gap cycles until it has taken total records
  static task automatic release_beats(int unsigned gap, longint unsigned total, string label);
    longint unsigned start = cycle;
    while (model.out_beats < total) begin
      repeat (gap - 1) @(negedge clk);
      while (busy_release_hold) @(negedge clk);
      pulse_ready();
      if (cycle - start > BUSY_RELEASE_LIMIT) begin
        tb_error($sformatf("%s: %0d of %0d records out after %0d cycles of release", label, model.out_beats, total,
                           cycle - start));
        break;
      end
    end
  endtask

  // One event of each key in a window
  static function automatic void push_keys(gtw_script_traffic script, gtw_config cfg, longint window,
                                           bit [31:0] keys[$]);
    for (int unsigned index = 0; index < keys.size(); index += 2)
      script.push_pair($urandom_range(1),
                       drain_end_steps::keyed_event(keys[index], cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1))),
                       drain_end_steps::keyed_event(keys[index + 1], cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1))));
  endfunction

  // Wait until a read with every bit of a mask set has been recorded
  static task automatic wait_read_all(bit [31:0] mask, longint unsigned limit, string label);
    longint unsigned start = cycle;
    int checked = 0;
    forever begin
      for (; checked < busy_reads.size(); checked++)
        if ((busy_reads[checked].status & mask) == mask) return;
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: no STATUS read with %h set within %0d cycles", label, mask, limit));
        return;
      end
      @(negedge clk);
    end
  endtask
endclass

// A window of a few dozen keys closed by the watermark with the output held, then let out one record every few
// hundred cycles. STATUS is read in every free cycle from the close to well after the last record.
task automatic test_idle_output_held();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  longint unsigned total = BUSY_KEYS + 1;
  longint unsigned last_out = 0;
  longint unsigned release_start;
  longint first_idle_delay = -1;
  int unsigned hold_reads;
  int unsigned outstanding_idle = 0;
  int unsigned after_reads = 0;
  int unsigned after_idle = 0;
  int unsigned after_busy = 0;
  bit [31:0] hold_status = 0;
  deadline = cycle + 500_000;
  cfg.origin = 30_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // Fill window 0
  $display("idle_output_held: %0d keys in window 0", BUSY_KEYS);
  make_keys(BUSY_KEYS, keys);
  busy_steps::push_keys(script, cfg, 0, keys);
  run_traffic(script, 5_000);

  // Hold the output, close window 0 and poll STATUS
  busy_steps::start_watch();
  sink_probability = 0.0;
  close_by_watermark(cfg, 0);
  repeat (BUSY_HOLD_CYCLES) @(negedge clk);
  hold_reads = busy_reads.size();
  if (hold_reads != 0) hold_status = busy_reads[hold_reads - 1].status;
  if (model.out_beats != 0) tb_error($sformatf("%0d records left the held output", model.out_beats));
  if (stall_steps::table_state(hold_status, 0) != TABLE_STATE_FLUSHING)
    tb_error($sformatf("STATUS reads %h after %0d cycles of held output, expected table 0 flushing", hold_status,
                       BUSY_HOLD_CYCLES));
  $display("idle_output_held: %0d STATUS reads while held, last STATUS %h", hold_reads, hold_status);

  // Let the records out one at a time
  $display("idle_output_held: one record every %0d cycles", BUSY_BEAT_GAP);
  release_start = cycle;
  busy_steps::release_beats(BUSY_BEAT_GAP, total, "idle_output_held");
  if (busy_out_cycles.size() != 0) last_out = busy_out_cycles[$];
  repeat (BUSY_AFTER_CYCLES) @(negedge clk);
  busy_steps::stop_poll();
  sink_probability = 1.0;
  if (busy_out_cycles.size() != total)
    tb_error($sformatf("%0d records out, expected %0d results and the window-end record", busy_out_cycles.size(),
                       total));

  // IDLE low in every read formed with a record left, then set soon after the last one and from then on
  foreach (busy_reads[index]) begin
    busy_read_t read = busy_reads[index];
    longint unsigned left = total - busy_steps::taken_before(read.data_cycle);
    bit idle = (read.status & STATUS_IDLE) != 0;
    if (left != 0) begin
      if (idle) begin
        outstanding_idle++;
        if (outstanding_idle <= 5)
          tb_error($sformatf("cycle %0d: STATUS reads %h with %0d records still to leave", read.data_cycle,
                             read.status, left));
      end
    end else begin
      after_reads++;
      if (idle) begin
        after_idle++;
        if (first_idle_delay < 0) first_idle_delay = longint'(read.data_cycle - last_out);
      end else if (after_idle != 0) begin
        after_busy++;
        if (after_busy <= 5)
          tb_error($sformatf("cycle %0d: STATUS reads %h, IDLE low again after the last record", read.data_cycle,
                             read.status));
      end
    end
  end
  if (after_idle == 0)
    tb_error($sformatf("IDLE not read set in %0d reads over %0d cycles after the last record", after_reads,
                       BUSY_AFTER_CYCLES));
  else if (first_idle_delay > longint'(BUSY_IDLE_LIMIT))
    tb_error($sformatf("IDLE first read set %0d cycles after the last record, limit %0d", first_idle_delay,
                       BUSY_IDLE_LIMIT));
  $display("idle_output_held: %0d reads, %0d with records left and IDLE set, %0d after the last record at cycle %0d",
           busy_reads.size(), outstanding_idle, after_reads, last_out);
  busy_steps::end_watch();

  finish_run();
  expect_counter(CNT_EVENTS_IN, BUSY_KEYS);
  expect_counter(CNT_EVENTS_COUNTED, BUSY_KEYS);
  expect_counter(CNT_RESULT_RECORDS, BUSY_KEYS);
  expect_counter(CNT_CORRECTION_RECORDS, 0);
  expect_counter(CNT_WINDOWS_CLOSED, 1);
  $display("MEASURED idle_output_held records=%0d reads=%0d held_reads=%0d release_cycles=%0d idle_with_records_left=%0d reads_after_last=%0d idle_after_last=%0d first_idle_after_last=%0d cycles",
           total, busy_reads.size(), hold_reads, last_out - release_start, outstanding_idle, after_reads, after_idle,
           first_idle_delay);
  run_groupby();
endtask

// No events, and watermarks of all four sources in one cycle that close the empty window 0. STATUS is read in
// every free cycle from before their beats until well after the window-end record, first with the block left
// enabled, then with a disable 0 to 70 cycles after the beats and a drain.
task automatic test_idle_watermark_in_flight();
  gtw_config cfg = new();
  int unsigned rounds = $size(BUSY_WM_DELAYS) + 1;
  int unsigned failed_rounds = 0;
  int unsigned total_reads = 0;
  int unsigned total_early = 0;
  int unsigned total_after = 0;
  longint delay_max = -1;
  deadline = cycle + 1_000_000;
  cfg.origin = 20_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  wait_init();

  for (int unsigned round = 0; round < rounds; round++) begin
    gtw_script_traffic script = new();
    drain_timing_t timing;
    bit drain = round != 0;
    int unsigned delay = drain ? BUSY_WM_DELAYS[round - 1] : 0;
    int unsigned errors_before = error_count;
    longint unsigned beat_first = '1;
    longint unsigned beat_last = 0;
    longint unsigned end_cycle = 0;
    longint unsigned first_done = 0;
    longint unsigned done_after = 0;
    longint first_set_delay = -1;
    int unsigned before_idle = 0;
    int unsigned early = 0;
    int unsigned after_reads = 0;
    int unsigned after_idle = 0;
    bit done_seen = 0;
    string label = drain ? $sformatf("disable +%0d", delay) : "enabled";

    // Enable from idle and poll STATUS before the beats
    start_run(cfg);
    repeat (100) @(negedge clk);
    $display("idle_watermark_in_flight: %s, watermarks of sources 0 to 3 at %0d", label, cfg.start_of(1) + 10);
    busy_steps::start_watch();
    repeat (BUSY_BEFORE_CYCLES) @(negedge clk);

    // Two beats in one cycle carry the four watermarks
    script.push_pair(0, make_watermark(0, cfg.start_of(1) + 10), make_watermark(1, cfg.start_of(1) + 10));
    script.push_pair(1, make_watermark(2, cfg.start_of(1) + 10), make_watermark(3, cfg.start_of(1) + 10));
    if (drain) begin
      drain_steps::beat_then_drain(script, 2'b11, delay, delay, timing, delay + DRAIN_WRITE_LIMIT);
      expect_response(timing.disable_response, RESP_OKAY, $sformatf("%s: disable", label));
      expect_response(timing.drain_response, RESP_OKAY, $sformatf("%s: drain", label));
      busy_steps::wait_read_all(STATUS_DRAIN_DONE | STATUS_IDLE, BUSY_WAIT_LIMIT, label);
    end else begin
      random_drain_steps::wait_ready();
      source_probability = '{1.0, 1.0};
      run_traffic(script, 1_000);
      wait_window_end(0, BUSY_WAIT_LIMIT);
    end
    repeat (BUSY_AFTER_CYCLES) @(negedge clk);
    busy_steps::stop_poll();

    // Cycles of the beats and of the window-end record
    for (int unsigned source = 0; source < 4; source++) begin
      if (model.wm_cycle[source] < beat_first) beat_first = model.wm_cycle[source];
      if (model.wm_cycle[source] > beat_last) beat_last = model.wm_cycle[source];
    end
    if (model.wm_accepted != 4 || beat_first != beat_last)
      tb_error($sformatf("%s: %0d watermarks stored at cycles %0d to %0d, expected four in one cycle", label,
                         model.wm_accepted, beat_first, beat_last));
    if (!model.window_end_cycle.exists(0)) tb_error($sformatf("%s: no window-end record of window 0", label));
    else end_cycle = model.window_end_cycle[0];
    if (model.out_window_ends != 1 || model.out_beats != 1)
      tb_error($sformatf("%s: %0d records and %0d window-end records out, expected the window-end of window 0",
                         label, model.out_beats, model.out_window_ends));

    // Judge every read: IDLE set before the beats, IDLE and DRAIN_DONE low from a read issued after them to the
    // window-end record, then set, and nothing out after the first read with DRAIN_DONE
    foreach (busy_reads[index]) begin
      busy_read_t read = busy_reads[index];
      bit idle = (read.status & STATUS_IDLE) != 0;
      bit done = (read.status & STATUS_DRAIN_DONE) != 0;
      if (read.data_cycle <= beat_first) begin
        if (idle) before_idle++;
      end else if (read.address_cycle > beat_last && read.data_cycle <= end_cycle) begin
        if (idle || done) begin
          early++;
          if (early <= 5)
            tb_error($sformatf("%s: STATUS read issued at cycle %0d reads %h, watermark beats taken at %0d, window-end record out at %0d",
                               label, read.address_cycle, read.status, beat_last, end_cycle));
        end
      end else if (read.data_cycle > end_cycle) begin
        after_reads++;
        if (idle) begin
          after_idle++;
          if (first_set_delay < 0) first_set_delay = longint'(read.data_cycle - end_cycle);
        end
      end
      if (done && !idle)
        tb_error($sformatf("%s: cycle %0d: STATUS reads %h, DRAIN_DONE without IDLE", label, read.data_cycle,
                           read.status));
      if (done_seen && !done)
        tb_error($sformatf("%s: cycle %0d: STATUS reads %h after DRAIN_DONE was read set", label, read.data_cycle,
                           read.status));
      if (done && !done_seen) begin
        done_seen = 1;
        first_done = read.data_cycle;
      end
    end
    if (before_idle == 0) tb_error($sformatf("%s: IDLE not read set before the watermark beats", label));
    if (after_idle == 0) tb_error($sformatf("%s: IDLE not read set after the window-end record", label));
    else if ((busy_reads[busy_reads.size() - 1].status & STATUS_IDLE) == 0)
      tb_error($sformatf("%s: the last STATUS read shows %h, IDLE low", label, busy_reads[busy_reads.size() - 1].status));
    if (drain && !done_seen) tb_error($sformatf("%s: DRAIN_DONE not read set", label));

    // Drained or still enabled, the block ends idle with window 1 current and nothing out after DRAIN_DONE
    if (drain) begin
      drain_end_steps::expect_drained(1, label);
      read_counters(last_counters);
      model.final_check(last_counters);
      if (done_seen) done_after = busy_out_cycles.size() - busy_steps::taken_before(first_done);
      if (done_after != 0)
        tb_error($sformatf("%s: %0d records out at or after the read at cycle %0d with DRAIN_DONE set", label,
                           done_after, first_done));
    end else begin
      finish_run();
      expect_cur_window(1, "after the drain of the enabled round");
    end
    busy_steps::end_watch();
    total_reads += busy_reads.size();
    total_early += early;
    total_after += done_after;
    if (first_set_delay > delay_max) delay_max = first_set_delay;
    expect_counter(CNT_WM_ACCEPTED, 4);
    expect_counter(CNT_WINDOWS_CLOSED, 1);
    expect_counter(CNT_SKIP_AHEADS, 0);

    $display("idle_watermark_in_flight: %s, beats at cycle %0d, window-end out at +%0d, %0d reads (%0d IDLE before, %0d set too early, %0d after), IDLE set +%0d after the window-end, %s: %s",
             label, beat_last, end_cycle - beat_last, busy_reads.size(), before_idle, early, after_reads,
             first_set_delay, done_seen ? $sformatf("DRAIN_DONE at +%0d, %0d records after it", first_done - beat_last,
                                                    done_after) : "no drain polled",
             error_count == errors_before ? "passed" : "FAILED");

    // End a failed round by a reset
    if (error_count != errors_before) begin
      failed_rounds++;
      model.abort_run();
      reset_dut();
      wait_init();
    end
  end

  source_probability = '{0.5, 0.5};
  $display("MEASURED idle_watermark_in_flight rounds=%0d failed=%0d reads=%0d set_before_window_end=%0d records_after_drain_done=%0d idle_after_window_end_max=%0d cycles",
           rounds, failed_rounds, total_reads, total_early, total_after, delay_max);
  run_groupby();
endtask

// Results of window 0 and late corrections of it waiting together with the output held, a disable and a drain,
// then the output let out one record every few dozen cycles while STATUS is read in every free cycle
task automatic test_drain_corrections_merger();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] late_keys[$];
  longint unsigned total = BUSY_MERGER_KEYS + 1 + BUSY_LATE_EVENTS;
  longint unsigned conserved[6];
  longint unsigned last_out = 0;
  longint unsigned left = 0;
  longint unsigned after = 0;
  longint window = 0;
  longint unsigned release_start;
  int first_set;
  int checked = 0;
  int unsigned hold_reads;
  busy_read_t read;
  string label = "drain_corrections_merger";
  deadline = cycle + 500_000;
  cfg.origin = 40_000;
  cfg.window_len = 1_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // Fill window 0 and close it with the output held
  $display("%s: %0d keys in window 0, closed with the output held", label, BUSY_MERGER_KEYS);
  make_keys(BUSY_MERGER_KEYS, keys);
  busy_steps::push_keys(script, cfg, 0, keys);
  run_traffic(script, 5_000);
  sink_probability = 0.0;
  close_by_watermark(cfg, 0);
  for (int unsigned tries = 0; tries < 200 && window == 0; tries++) read_cur_window(window);
  if (window != 1) tb_error($sformatf("CUR_WINDOW reads %0d after the watermark close, expected 1", window));

  // Late events of window 0 wait in the correction ring behind the held flush
  $display("%s: %0d late events of window 0", label, BUSY_LATE_EVENTS);
  make_keys(8, late_keys);
  push_events(script, BUSY_LATE_EVENTS, cfg.start_of(0), cfg.window_len, late_keys);
  run_traffic(script, 5_000);
  repeat (100) @(negedge clk);

  // Disable and drain with everything held
  busy_steps::start_watch();
  reg_write_ok(REG_CTRL, 0);
  model.note_drain(cycle);
  reg_write_ok(REG_CTRL, CTRL_DRAIN);
  repeat (BUSY_HOLD_CYCLES) @(negedge clk);
  hold_reads = busy_reads.size();
  if (model.out_beats != 0) tb_error($sformatf("%0d records left the held output", model.out_beats));

  // Let the records out slowly, and stop the output while the counters are read at the first read that shows
  // DRAIN_DONE or IDLE, so that a record still inside cannot reach the counters first
  $display("%s: one record every %0d cycles", label, BUSY_SLOW_GAP);
  fork
    busy_steps::release_beats(BUSY_SLOW_GAP, total, label);
  join_none
  release_start = cycle;
  forever begin
    first_set = busy_steps::first_read_with(STATUS_DRAIN_DONE | STATUS_IDLE, checked);
    checked = busy_reads.size();
    if (first_set >= 0 || cycle - release_start > BUSY_RELEASE_LIMIT + BUSY_WAIT_LIMIT) break;
    @(negedge clk);
  end
  busy_release_hold = 1;
  busy_steps::stop_poll();
  foreach (CONSERVED_COUNTERS[index]) reg_read_wide(REG_COUNTER + 12'(8 * CONSERVED_COUNTERS[index]), conserved[index]);
  busy_release_hold = 0;
  wait fork;
  sink_probability = 1.0;
  wait_output_quiet(300, BUSY_WAIT_LIMIT);

  // The first read with DRAIN_DONE or IDLE comes after the last record, with the corrections balanced
  if (busy_out_cycles.size() != 0) last_out = busy_out_cycles[$];
  if (first_set < 0) begin
    tb_error($sformatf("%s: DRAIN_DONE and IDLE not read set within %0d cycles of the release", label,
                       BUSY_RELEASE_LIMIT + BUSY_WAIT_LIMIT));
  end else begin
    read = busy_reads[first_set];
    left = total - busy_steps::taken_before(read.data_cycle);
    after = busy_out_cycles.size() - busy_steps::taken_before(read.data_cycle);
    if (left != 0 || after != 0)
      tb_error($sformatf("%s: STATUS reads %h at cycle %0d with %0d records still to leave, %0d records out at or after it, the last at cycle %0d",
                         label, read.status, read.data_cycle, left, after, last_out));
    if (conserved[3] + conserved[4] != conserved[0])
      tb_error($sformatf("%s: at the first read with DRAIN_DONE or IDLE, EVENTS_CORRECTED %0d + DROPPED_LATE %0d, EVENTS_LATE %0d",
                         label, conserved[3], conserved[4], conserved[0]));
  end
  if (busy_out_cycles.size() != total)
    tb_error($sformatf("%s: %0d records out, expected %0d results, the window-end record and %0d corrections", label,
                       busy_out_cycles.size(), BUSY_MERGER_KEYS, BUSY_LATE_EVENTS));
  $display("%s: %0d STATUS reads, %0d while held, first with DRAIN_DONE or IDLE at cycle %0d (STATUS %h), last record at cycle %0d",
           label, busy_reads.size(), hold_reads, read.data_cycle, read.status, last_out);
  busy_steps::end_watch();

  // Drained with window 1 current, every count against the model
  drain_end_steps::expect_drained(1, label);
  read_counters(last_counters);
  model.final_check(last_counters);
  expect_counter(CNT_EVENTS_IN, BUSY_MERGER_KEYS + BUSY_LATE_EVENTS);
  expect_counter(CNT_EVENTS_COUNTED, BUSY_MERGER_KEYS);
  expect_counter(CNT_EVENTS_LATE, BUSY_LATE_EVENTS);
  expect_counter(CNT_EVENTS_CORRECTED, BUSY_LATE_EVENTS);
  expect_counter(CNT_DROPPED_LATE, 0);
  expect_counter(CNT_RESULT_RECORDS, BUSY_MERGER_KEYS);
  expect_counter(CNT_CORRECTION_RECORDS, BUSY_LATE_EVENTS);
  expect_counter(CNT_WINDOWS_CLOSED, 1);
  $display("MEASURED drain_corrections_merger records=%0d reads=%0d first_set_after_last=%0d cycles left_at_first_set=%0d out_after_first_set=%0d corrected=%0d dropped_late=%0d late=%0d",
           total, busy_reads.size(), first_set < 0 ? -1 : longint'(read.data_cycle) - longint'(last_out), left,
           after, conserved[3], conserved[4], conserved[0]);
  run_groupby();
endtask
