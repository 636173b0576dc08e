// Record version tests

localparam longint unsigned MIX_EVENTS = 40_000;
localparam int unsigned MIX_KEYS = 2_048;
localparam int unsigned MIX_SOURCES = 16;
localparam longint unsigned MIX_PANE_LEN = 6_000;
localparam longint unsigned MIX_LATENESS = 500;
localparam longint unsigned MIX_JITTER = 100;
localparam longint unsigned MIX_WM_INTERVAL = 512;

// Helpers, kept in a class so that each is compiled once
class version_steps;
  // Events of one key in a time range, of version 1 or 2 at random
  static function automatic void add_key_events(ref bit [RECORD_W-1:0] records[$],
                                                ref bit [RECORD_KEEP_W-1:0] keeps[$], input bit [31:0] key,
                                                input int unsigned count, input longint unsigned first_time,
                                                input longint unsigned span, ref longint unsigned version2_count);
    for (int unsigned index = 0; index < count; index++) begin
      bit [RECORD_W-1:0] record;
      record = make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15), key,
                          first_time + $urandom_range(32'(span - 1)), $urandom);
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

  static function automatic void expect_rejects(longint unsigned expected[NUM_REASONS]);
    int unsigned index[NUM_REASONS] = '{HH_CNT_REJECT_KEEP, HH_CNT_REJECT_VERSION, HH_CNT_REJECT_TYPE,
                                        HH_CNT_REJECT_RESERVED};
    foreach (index[reason])
      if (last_counters[index[reason]] != expected[reason])
        tb_error($sformatf("%s reads %0d, the test sent %0d such records", hh_counter_name(index[reason]),
                           last_counters[index[reason]], expected[reason]));
  endfunction
endclass

// Version 1 and 2 records mixed at line rate over Zipf keys, with P of 2. Event time advances 1 ms per
// cycle, so the stream fills four panes. A watermark trails the stream by at most the jitter and one
// interval, which leaves each report its whole bound before the events of two panes ahead arrive.
task automatic test_version_mix();
  hh_config cfg = new();
  gtw_stream_traffic stream = new();
  longint unsigned start;
  longint unsigned traffic_cycles;
  longint unsigned backpressure;
  longint unsigned offered;
  longint unsigned version2_records;
  longint unsigned records;
  real share;
  deadline = cycle + 400_000;
  cfg.origin = 1_000_000;
  cfg.window_len = MIX_PANE_LEN;
  cfg.lateness = MIX_LATENESS;
  cfg.idle_timeout = 0;
  cfg.source_enable = (64'h1 << MIX_SOURCES) - 1;
  cfg.panes = 2;
  cfg.threshold = 120;
  cfg.top_k = 16;
  if (MIX_PANE_LEN - MIX_LATENESS - MIX_JITTER - MIX_WM_INTERVAL < REPORT_LIMIT + CLOSE_LATENCY + HANDOVER_LATENCY)
    tb_error($sformatf("panes of %0d ms are too short for the report bound", MIX_PANE_LEN));
  make_hh_keys(MIX_KEYS, NUM_BANKS, stream.keys);
  stream.make_zipf(1.0);
  wait_init();
  model.log_records = 1;
  start_run(cfg);
  model.check_latency = 1;
  model.check_drain_count = 1;

  // Bernoulli beats at 0.5 per port, half of all records in version 2
  stream.events_left = MIX_EVENTS;
  stream.time_base = cfg.origin + 100;
  stream.cycle_base = cycle + 1;
  stream.jitter = MIX_JITTER;
  stream.start_watermarks(MIX_SOURCES, MIX_WM_INTERVAL, cycle + 1);
  stream.version2_ppm = 500_000;
  source_probability = '{0.5, 0.5};
  $display("version_mix: %0d events over %0d Zipf keys, half of the records in version 2, P %0d, T %0d", MIX_EVENTS,
           MIX_KEYS, cfg.panes, cfg.threshold);
  start = cycle;
  run_traffic(stream, 200_000);
  traffic_cycles = cycle - start;
  backpressure = backpressure_cycles[0] + backpressure_cycles[1];
  offered = valid_cycles[0] + valid_cycles[1];
  finish_run();

  // Counts of the run
  version2_records = stream.version2_made[0] + stream.version2_made[1];
  records = last_counters[HH_CNT_RECORDS_PORT0] + last_counters[HH_CNT_RECORDS_PORT1];
  share = real'(backpressure) / real'(offered);
  $display("MEASURED version_mix events=%0d records=%0d version2_records=%0d (port0 %0d, port1 %0d) cycles=%0d",
           last_counters[HH_CNT_EVENTS_IN], records, version2_records, stream.version2_made[0],
           stream.version2_made[1], traffic_cycles);
  $display("MEASURED version_mix backpressure_cycles=%0d share=%.5f", backpressure, share);
  print_measured("version_mix");
  expect_counter(HH_CNT_EVENTS_IN, MIX_EVENTS);
  version_steps::expect_rejects('{0, 0, 0, 0});
  if (last_counters[HH_CNT_REPORTS] < 4)
    tb_error($sformatf("%0d reports, the traffic spans four panes", last_counters[HH_CNT_REPORTS]));
  if (last_counters[HH_CNT_RESULT_RECORDS] == 0) tb_error("no result was written");
  if (stream.version2_made[0] == 0 || stream.version2_made[1] == 0)
    tb_error("a port carried no version 2 record");
  if (version2_records * 10 < records * 4 || version2_records * 10 > records * 6)
    tb_error($sformatf("%0d of %0d records were of version 2, planned about half", version2_records, records));
  if (share > 0.01) tb_error($sformatf("back-pressure share %.5f with Zipf keys is above 1%%", share));
  run_groupby();
endtask

// Rejects of every reason around heavy and light keys of both versions, over two panes with P of 2
task automatic test_version_reject();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  gtw_reject_set rejects;
  bit [RECORD_W-1:0] records[$];
  bit [RECORD_KEEP_W-1:0] keeps[$];
  bit [31:0] heavy[$];
  bit [31:0] light[$];
  int unsigned heavy_counts[6] = '{40, 32, 28, 25, 22, 21};
  longint unsigned valid_events = 0;
  longint unsigned version2_events = 0;
  longint unsigned expected[NUM_REASONS] = '{0, 0, 0, 0};
  deadline = cycle + 300_000;
  cfg.origin = 20_000;
  cfg.window_len = 2_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 20;
  cfg.top_k = 8;
  make_hh_keys(6, NUM_BANKS, heavy);
  make_hh_keys(30, NUM_BANKS, light);
  wait_init();
  model.log_records = 1;
  start_run(cfg);
  model.check_latency = 1;
  model.check_drain_count = 1;

  for (int pane = 0; pane < 2; pane++) begin
    $display("version_reject: pane %0d", pane);
    rejects = new();
    rejects.build(cfg.start_of(pane) + 7, cfg.start_of(3) + cfg.lateness, 4);
    records = rejects.records;
    keeps = rejects.keeps;
    foreach (heavy[index])
      version_steps::add_key_events(records, keeps, heavy[index], heavy_counts[index], cfg.start_of(pane),
                                    cfg.window_len, version2_events);
    foreach (light[index])
      version_steps::add_key_events(records, keeps, light[index], $urandom_range(5, 1), cfg.start_of(pane),
                                    cfg.window_len, version2_events);
    valid_events += records.size() - rejects.total();
    foreach (expected[reason]) expected[reason] += rejects.count[reason];
    script.push_shuffled(records, keeps);
    send_script(script);

    // No rejected watermark may move the pane
    repeat (CLOSE_LATENCY + 200) @(negedge clk);
    expect_cur_pane(pane, "after the rejected watermarks");
    expect_eff_wm((pane == 0) ? 0 : cfg.start_of(pane) + cfg.lateness, "after the rejected watermarks");

    // Close the pane with valid watermarks of version 2
    for (int unsigned source = 0; source < 4; source++)
      script.push_lane(source, random_version2(make_watermark(source, cfg.start_of(pane + 1) + cfg.lateness)));
    send_script(script);
    wait_report(pane, 20_000);
    expect_cur_pane(pane + 1, "after the watermarks of version 2");
  end
  finish_run();

  // Every counter against the records the test chose, and the heavy keys in both reports
  $display("MEASURED version_reject events=%0d version2_events=%0d rejects=%0d", valid_events, version2_events,
           expected.sum());
  $display("MEASURED version_reject keep=%0d version=%0d type=%0d reserved=%0d", expected[REASON_KEEP],
           expected[REASON_VERSION], expected[REASON_TYPE], expected[REASON_RESERVED]);
  print_measured("version_reject");
  version_steps::expect_rejects(expected);
  expect_counter(HH_CNT_EVENTS_IN, valid_events);
  expect_counter(HH_CNT_EVENTS_COUNTED, valid_events);
  expect_counter(HH_CNT_EVENTS_LATE, 0);
  expect_counter(HH_CNT_EVENTS_EARLY, 0);
  expect_counter(HH_CNT_WM_ACCEPTED, 8);
  expect_counter(HH_CNT_WM_IGNORED, 0);
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);
  if (last_counters[HH_CNT_RECORDS_PORT0] + last_counters[HH_CNT_RECORDS_PORT1] != valid_events + expected.sum() + 8)
    tb_error($sformatf("RECORDS_PORT0 + RECORDS_PORT1 read %0d, the test sent %0d records",
                       last_counters[HH_CNT_RECORDS_PORT0] + last_counters[HH_CNT_RECORDS_PORT1],
                       valid_events + expected.sum() + 8));
  foreach (heavy[index]) begin
    expect_listed(0, heavy[index], 1, "heavy key of pane 0");
    expect_listed(1, heavy[index], 1, "heavy key over panes 0 and 1");
  end
  expect_report(0, -1, 0, 20, "pane 0");
  expect_report(1, -1, 0, 20, "pane 1");
  run_groupby();
endtask
