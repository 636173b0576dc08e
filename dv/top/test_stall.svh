// Flush and correction ring tests with the output stalled

localparam longint unsigned STALL_WINDOW_LEN = 10_000;
localparam int unsigned STALL_FLUSH_KEYS = 300;
localparam longint unsigned STALL_HOLD_CYCLES = 2_000;
localparam longint unsigned STALL_SETTLE_CYCLES = 200;
localparam real STALL_SLOW_OUTPUT = 0.05;
localparam int unsigned STALL_LATE_FIRST = 1_000;
localparam int unsigned STALL_LATE_SECOND = 600;

// Helpers, kept in a class so that each is compiled once
class stall_steps;
  static function automatic void hold_output(bit hold);
    sink_probability = hold ? 0.0 : 1.0;
    sink_stall_ppm = 0;
  endfunction

  static function automatic int unsigned table_state(bit [31:0] status, int unsigned parity);
    return status[STATUS_TABLE0_LSB + 2 * parity +: 2];
  endfunction

  static function automatic void push_config(gtw_config cfg);
    cfg.origin = 0;
    cfg.window_len = STALL_WINDOW_LEN;
    cfg.lateness = 0;
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'h1;
  endfunction

  // One impression of each key, two records per beat on alternate ports
  static function automatic void push_keys(gtw_script_traffic script, bit [31:0] keys[$], longint unsigned first_time,
                                           longint unsigned span);
    for (int unsigned index = 0; index < keys.size(); index += 2) begin
      bit [RECORD_W-1:0] record[2];
      foreach (record[half]) begin
        bit [31:0] key = keys[(index + half) % keys.size()];
        record[half] = make_event(TYPE_IMPRESSION, $urandom_range(15), key,
                                  first_time + $urandom_range(32'(span - 1)), $urandom);
      end
      script.push_pair((index / 2) % NUM_PORTS, record[0], record[1]);
    end
  endfunction

  static task automatic read_counter(int unsigned index, output longint unsigned value);
    reg_read_wide(REG_COUNTER + 12'(8 * index), value);
  endtask

  static task automatic expect_count(int unsigned index, longint unsigned expected, string when);
    longint unsigned value;
    read_counter(index, value);
    if (value != expected)
      tb_error($sformatf("%s reads %0d %s, expected %0d", counter_name(index), value, when, expected));
  endtask

  // Poll STATUS until the table of a parity reads a state
  static task automatic wait_table(int unsigned parity, int unsigned state, longint unsigned limit,
                                   output bit [31:0] status);
    longint unsigned start = cycle;
    forever begin
      read_status(status);
      if (table_state(status, parity) == state) return;
      if (cycle - start > limit) begin
        tb_error($sformatf("table %0d did not read state %0d within %0d cycles (STATUS %h)", parity, state, limit,
                           status));
        return;
      end
    end
  endtask

  // Let the output take records at a rate, wait for the table of the window to read open, and check that
  // its window-end record was then in the output stage or already out. A slow output keeps the last records
  // of the flush waiting while STATUS is polled.
  static task automatic release_flush(longint window, real rate, string label);
    bit [31:0] status;
    longint unsigned beats_at_open;
    sink_probability = rate;
    wait_table(int'(window % 2), TABLE_STATE_OPEN, 50_000, status);
    beats_at_open = model.out_beats;
    wait_window_end(window, 50_000);
    hold_output(0);
    $display("%s: table open after %0d output records, window-end record of window %0d is record %0d", label,
             beats_at_open, window, model.window_end_beat[window]);
    if (model.window_end_beat[window] > beats_at_open + OUTPUT_STAGE)
      tb_error($sformatf("%s: table of window %0d read open %0d records before its window-end record", label, window,
                         model.window_end_beat[window] - beats_at_open));
  endtask

  // Send late events of window 0 at four per cycle
  static task automatic send_late(int unsigned count);
    gtw_script_traffic script = new();
    bit [31:0] keys[$];
    make_keys(count, keys);
    push_keys(script, keys, 0, STALL_WINDOW_LEN);
    run_traffic(script, 10 * count);
    repeat (STALL_SETTLE_CYCLES) @(negedge clk);
  endtask
endclass

task automatic test_flush_status();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] status;
  longint window;
  longint unsigned results;
  longint unsigned beats_before;
  deadline = cycle + 300_000;
  stall_steps::push_config(cfg);
  wait_init();
  start_run(cfg);
  source_probability = '{1.0, 1.0};

  // Fill window 0 and close it with the output stalled
  $display("flush status: %0d keys in window 0, output stalled", STALL_FLUSH_KEYS);
  make_keys(STALL_FLUSH_KEYS, keys);
  stall_steps::push_keys(script, keys, cfg.start_of(0), cfg.window_len);
  run_traffic(script, 10_000);
  stall_steps::hold_output(1);
  close_by_watermark(cfg, 0);
  stall_steps::wait_table(0, TABLE_STATE_FLUSHING, 5_000, status);
  read_cur_window(window);
  if (window != 1) tb_error($sformatf("CUR_WINDOW reads %0d while window 0 flushes, expected 1", window));
  stall_steps::expect_count(CNT_WINDOWS_CLOSED, 1, "while window 0 flushes");

  // The flush cannot end while its records wait for the output
  repeat (STALL_HOLD_CYCLES) @(negedge clk);
  read_status(status);
  if (stall_steps::table_state(status, 0) != TABLE_STATE_FLUSHING)
    tb_error($sformatf("table 0 reads %0d after %0d cycles of stalled output, expected flushing (STATUS %h)",
                       stall_steps::table_state(status, 0), STALL_HOLD_CYCLES, status));
  if (model.out_beats != 0) tb_error($sformatf("%0d records left a stalled output", model.out_beats));
  stall_steps::read_counter(CNT_RESULT_RECORDS, results);
  $display("flush status: RESULT_RECORDS reads %0d with the output stalled", results);
  if (results > OUTPUT_STAGE)
    tb_error($sformatf("RESULT_RECORDS reads %0d with no record out, more than the %0d of the output stage", results,
                       OUTPUT_STAGE));
  stall_steps::release_flush(0, STALL_SLOW_OUTPUT, "flush status");
  wait_output_quiet(100, 20_000);

  // A window without keys ends its flush as soon as its window-end record enters the output stage
  $display("flush status: empty window 1, output stalled");
  stall_steps::hold_output(1);
  beats_before = model.out_beats;
  close_by_watermark(cfg, 1);
  do read_cur_window(window); while (window != 2 && cycle < deadline);
  stall_steps::wait_table(1, TABLE_STATE_OPEN, 5_000, status);
  repeat (100) @(negedge clk);
  read_status(status);
  if (stall_steps::table_state(status, 1) != TABLE_STATE_OPEN)
    tb_error($sformatf("table 1 reads %0d after its empty flush, expected open (STATUS %h)",
                       stall_steps::table_state(status, 1), status));
  if (model.out_beats != beats_before || model.covered_upto != 1)
    tb_error($sformatf("%0d records and window-ends up to %0d out of a stalled output", model.out_beats - beats_before,
                       model.covered_upto));
  stall_steps::release_flush(1, 1.0, "flush status");
  if (model.window_end_beat[1] != beats_before + 1)
    tb_error($sformatf("window-end of the empty window 1 is record %0d, expected %0d", model.window_end_beat[1],
                       beats_before + 1));

  finish_run();
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  expect_counter(CNT_RESULT_RECORDS, STALL_FLUSH_KEYS);
  source_probability = '{0.5, 0.5};
  run_groupby();
endtask

task automatic test_late_drop();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  longint unsigned records;
  int unsigned sent;
  int unsigned kept;
  deadline = cycle + 300_000;
  stall_steps::push_config(cfg);
  wait_init();
  start_run(cfg);
  source_probability = '{1.0, 1.0};

  // Close window 0, so that its event times are late from then on
  $display("late drop: window 0");
  make_keys(100, keys);
  stall_steps::push_keys(script, keys, cfg.start_of(0), cfg.window_len);
  run_traffic(script, 10_000);
  close_by_watermark(cfg, 0);
  wait_window_end(0, 20_000);
  wait_output_quiet(100, 20_000);

  // With four free entries left the ring takes all four lanes every cycle, so nothing drops
  $display("late drop: %0d late events with the output stalled", STALL_LATE_FIRST);
  stall_steps::hold_output(1);
  stall_steps::send_late(STALL_LATE_FIRST);
  stall_steps::expect_count(CNT_EVENTS_LATE, STALL_LATE_FIRST, "after the first burst");
  stall_steps::expect_count(CNT_DROPPED_LATE, 0, "with room left in the ring");
  stall_steps::read_counter(CNT_CORRECTION_RECORDS, records);
  if (records > OUTPUT_STAGE)
    tb_error($sformatf("CORRECTION_RECORDS reads %0d with no record out, more than the %0d of the output stage",
                       records, OUTPUT_STAGE));

  // The ring, the lanes' staging buffers and the way to the output fill, and the rest drops
  $display("late drop: %0d more late events", STALL_LATE_SECOND);
  stall_steps::send_late(STALL_LATE_SECOND);
  sent = STALL_LATE_FIRST + STALL_LATE_SECOND;
  kept = RING_ENTRIES + NUM_LANES * STAGE_ENTRIES + RING_TO_OUTPUT + OUTPUT_STAGE;
  stall_steps::expect_count(CNT_EVENTS_LATE, sent, "after the second burst");
  stall_steps::expect_count(CNT_DROPPED_LATE, sent - kept, "with the ring full");
  stall_steps::hold_output(0);
  wait_output_quiet(300, 50_000);

  finish_run();
  $display("MEASURED late_drop sent=%0d corrected=%0d dropped_late=%0d", sent, last_counters[CNT_EVENTS_CORRECTED],
           last_counters[CNT_DROPPED_LATE]);
  expect_counter(CNT_EVENTS_CORRECTED, kept);
  expect_counter(CNT_DROPPED_SPILL, 0);
  source_probability = '{0.5, 0.5};
  run_groupby();
endtask
