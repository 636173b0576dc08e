// Record version tests

localparam longint unsigned MIX_EVENTS = 24_000;
localparam int unsigned MIX_KEYS = 1_500;
localparam int unsigned MIX_SOURCES = 16;

// Helpers, kept in a class so that each is compiled once
class version_steps;
  // Valid events of random keys in a time range, of version 1 or 2 at random
  static function automatic void add_events(ref bit [RECORD_W-1:0] records[$], ref bit [RECORD_KEEP_W-1:0] keeps[$],
                                            input int unsigned count, input longint unsigned first_time,
                                            input longint unsigned span, input bit [31:0] keys[$],
                                            ref longint unsigned version2_count);
    for (int unsigned index = 0; index < count; index++) begin
      bit [RECORD_W-1:0] record;
      record = make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                          keys[$urandom_range(keys.size() - 1)], first_time + $urandom_range(32'(span - 1)), $urandom);
      case ($urandom_range(3))
        1: record = random_version2(record);
        2: record = with_version2(record, 16'hFFFF, '1);
        3: record = with_version2(record, 16'h0000, '0);
        default: ;
      endcase
      if (record[7:0] == RECORD_VERSION_2) version2_count++;
      records.push_back(record);
      keeps.push_back('1);
    end
  endfunction

  // Reject counters against the reasons the test chose
  static function automatic void expect_rejects(longint unsigned expected[NUM_REASONS]);
    int unsigned index[NUM_REASONS] = '{CNT_REJECT_KEEP, CNT_REJECT_VERSION, CNT_REJECT_TYPE, CNT_REJECT_RESERVED};
    foreach (index[reason])
      if (last_counters[index[reason]] != expected[reason])
        tb_error($sformatf("%s reads %0d, the test sent %0d such records", counter_name(index[reason]),
                           last_counters[index[reason]], expected[reason]));
  endfunction
endclass

// Version 1 and 2 records mixed at line rate. Event time advances 1 ms per cycle, so a window of 4,000 ms
// holds about 7,500 events and the stream fills four windows. Watermarks trail the stream by at most the
// jitter and one interval (356 ms), so WINDOW_LEN - LATENESS leaves more than 3,000 cycles for the close
// latency and the flush of 1,500 keys (at most 2,112 cycles).
task automatic test_version_mix();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  longint unsigned start;
  longint unsigned traffic_cycles;
  longint unsigned backpressure;
  longint unsigned version2_records;
  longint unsigned records;
  deadline = cycle + 300_000;
  cfg.origin = 2_000_000;
  cfg.window_len = 4_000;
  cfg.lateness = 300;
  cfg.idle_timeout = 0;
  cfg.source_enable = (64'h1 << MIX_SOURCES) - 1;
  make_keys(MIX_KEYS, stream.keys);
  wait_init();
  model.log_records = 1;
  start_run(cfg);

  // Bernoulli beats at 0.5 per port, half of all records in version 2
  stream.events_left = MIX_EVENTS;
  stream.time_base = cfg.origin + 100;
  stream.cycle_base = cycle + 1;
  stream.jitter = 100;
  stream.start_watermarks(MIX_SOURCES, 256, cycle + 1);
  stream.version2_ppm = 500_000;
  source_probability = '{0.5, 0.5};
  $display("version_mix: %0d events over %0d keys, half of the records in version 2", MIX_EVENTS, MIX_KEYS);
  start = cycle;
  run_traffic(stream, 100_000);
  traffic_cycles = cycle - start;
  backpressure = backpressure_cycles[0] + backpressure_cycles[1];
  finish_run();

  // Counts of the run
  version2_records = stream.version2_made[0] + stream.version2_made[1];
  records = last_counters[CNT_RECORDS_PORT0] + last_counters[CNT_RECORDS_PORT1];
  $display("MEASURED version_mix events=%0d records=%0d version2_records=%0d (port0 %0d, port1 %0d) cycles=%0d",
           last_counters[CNT_EVENTS_IN], records, version2_records, stream.version2_made[0],
           stream.version2_made[1], traffic_cycles);
  $display("MEASURED version_mix windows_closed=%0d results=%0d corrections=%0d backpressure_cycles=%0d",
           last_counters[CNT_WINDOWS_CLOSED], last_counters[CNT_RESULT_RECORDS],
           last_counters[CNT_CORRECTION_RECORDS], backpressure);
  expect_counter(CNT_EVENTS_IN, MIX_EVENTS);
  expect_counter(CNT_EVENTS_COUNTED, MIX_EVENTS - last_counters[CNT_EVENTS_CORRECTED]);
  version_steps::expect_rejects('{0, 0, 0, 0});
  expect_counter(CNT_WINDOWS_CLOSED, 4);
  expect_counter(CNT_SKIP_AHEADS, 0);
  if (stream.version2_made[0] == 0 || stream.version2_made[1] == 0)
    tb_error("a port carried no version 2 record");
  if (version2_records * 10 < records * 4 || version2_records * 10 > records * 6)
    tb_error($sformatf("%0d of %0d records were of version 2, planned about half", version2_records, records));
  if (backpressure != 0) tb_error($sformatf("%0d back-pressure cycles with uniform keys", backpressure));
  run_groupby();
endtask

// Rejects of every reason around valid events of both versions, over two windows
task automatic test_version_reject();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  gtw_reject_set rejects;
  bit [RECORD_W-1:0] records[$];
  bit [RECORD_KEEP_W-1:0] keeps[$];
  bit [31:0] keys[$];
  longint unsigned valid_events = 0;
  longint unsigned version2_events = 0;
  longint unsigned expected[NUM_REASONS] = '{0, 0, 0, 0};
  deadline = cycle + 200_000;
  cfg.origin = 50_000;
  cfg.window_len = 2_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(60, keys);
  wait_init();
  model.log_records = 1;
  start_run(cfg);

  for (int window = 0; window < 2; window++) begin
    $display("version_reject: window %0d", window);
    rejects = new();
    rejects.build(cfg.start_of(window) + 7, cfg.start_of(3) + cfg.lateness, 4);
    records = rejects.records;
    keeps = rejects.keeps;
    version_steps::add_events(records, keeps, 300, cfg.start_of(window), cfg.window_len, keys, version2_events);
    valid_events += 300;
    foreach (expected[reason]) expected[reason] += rejects.count[reason];
    script.push_shuffled(records, keeps);
    send_script(script);

    // No rejected watermark may move the window
    repeat (CLOSE_LATENCY + 200) @(negedge clk);
    expect_cur_window(window, "after the rejected watermarks");
    expect_eff_wm((window == 0) ? 0 : cfg.start_of(window) + cfg.lateness, "after the rejected watermarks");
    if (window == 1) break;

    // Close window 0 with valid watermarks of version 2
    for (int unsigned source = 0; source < 4; source++)
      script.push_lane(source, random_version2(make_watermark(source, cfg.start_of(1) + cfg.lateness)));
    send_script(script);
    wait_window_end(0, 20_000);
    expect_cur_window(1, "after the watermarks of version 2");
  end
  finish_run();

  // Every counter against the records the test chose
  $display("MEASURED version_reject events=%0d version2_events=%0d rejects=%0d", valid_events, version2_events,
           expected.sum());
  $display("MEASURED version_reject keep=%0d version=%0d type=%0d reserved=%0d", expected[REASON_KEEP],
           expected[REASON_VERSION], expected[REASON_TYPE], expected[REASON_RESERVED]);
  version_steps::expect_rejects(expected);
  expect_counter(CNT_EVENTS_IN, valid_events);
  expect_counter(CNT_EVENTS_COUNTED, valid_events);
  expect_counter(CNT_EVENTS_LATE, 0);
  expect_counter(CNT_EVENTS_EARLY, 0);
  expect_counter(CNT_CORRECTION_RECORDS, 0);
  expect_counter(CNT_WM_ACCEPTED, 4);
  expect_counter(CNT_WM_IGNORED, 0);
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  if (last_counters[CNT_RECORDS_PORT0] + last_counters[CNT_RECORDS_PORT1] != valid_events + expected.sum() + 4)
    tb_error($sformatf("RECORDS_PORT0 + RECORDS_PORT1 read %0d, the test sent %0d records",
                       last_counters[CNT_RECORDS_PORT0] + last_counters[CNT_RECORDS_PORT1],
                       valid_events + expected.sum() + 4));
  run_groupby();
endtask
