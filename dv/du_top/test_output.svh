// Output back-pressure and flush duration tests

// Random TREADY and long stalls while windows with export records flush
task automatic test_export_backpressure();
  du_config cfg = du_steps::default_config();
  gtw_script_traffic script = new();
  du_zipf campaign_zipf = new(DU_CAMPAIGNS, 1.0);
  bit [63:0] users[$];
  bit [RECORD_W-1:0] records[$];
  deadline = cycle + 600_000;
  cfg.export_on = 1;
  make_users(5_000, NUM_BANKS, users);
  wait_init();
  start_run(cfg);
  sink_probability = 0.5;
  sink_stall_ppm = 300;
  sink_stall_cycles = 1_500;

  // Zipf campaigns in windows 0 and 1, window 0 closed while the output stalls
  for (int unsigned window = 0; window < 2; window++) begin
    records.delete();
    for (int unsigned index = 0; index < 8_000; index++)
      records.push_back(make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                                      16'(campaign_zipf.draw()), users[$urandom_range(users.size() - 1)],
                                      cfg.start_of(window) + $urandom_range(32'(cfg.window_len - 1))));
    push_records(script, records);
  end
  $display("export_backpressure: 16,000 events over windows 0 and 1, output ready half the time with long stalls");
  run_traffic(script, 100_000);
  begin
    gtw_script_traffic closing = new();
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
    push_watermarks(closing, 0, 3, cfg.start_of(1) + cfg.lateness);
    run_traffic(closing, 5_000);
  end
  wait_handover(0, 20_000);
  repeat (3_000) @(negedge clk);
  $display("export_backpressure: output held for 20,000 cycles during the flush");
  sink_hold = 1;
  repeat (20_000) @(negedge clk);
  sink_hold = 0;
  wait_window_end(0, 200_000);
  finish_run(400_000);
  sink_probability = 1.0;
  sink_stall_ppm = 0;
  print_measured("export_backpressure");
  expect_exact("export_backpressure", last_counters[DU_CNT_RESULT_RECORDS]);
  expect_counter(DU_CNT_EXPORT_BEATS, 2 * DU_CAMPAIGNS * DU_EXPORT_BEATS);
  expect_counter(DU_CNT_WINDOW_END_RECORDS, 2);
  if (model.flushes_held != 2) tb_error($sformatf("export_backpressure: %0d flushes saw the output held, expected 2",
                                                  model.flushes_held));
  $display("MEASURED export_backpressure output_records=%0d sink_low_cycles=%0d", output_records, sink_low_cycles);
  run_groupby();
endtask

// Flush duration under full ingest load with the output always ready, and a window without data
task automatic test_flush_duration();
  deadline = cycle + 800_000;
  wait_init();
  for (int unsigned export_on = 0; export_on < 2; export_on++) begin
    du_config cfg = du_steps::default_config();
    du_stream_traffic stream = new();
    string name = $sformatf("flush_duration_export%0d", export_on);
    cfg.window_len = 12_000;
    cfg.lateness = 300;
    cfg.source_enable = '1;
    cfg.export_on = export_on;
    start_run(cfg);

    // Window 0 stays empty, so its close is a flush without data; windows 1 to 3 flush under load
    stream.events_left = 70_000;
    stream.time_base = cfg.start_of(1) + 100;
    stream.cycle_base = cycle + 1;
    stream.jitter = 50;
    stream.start_watermarks(NUM_SOURCES, 256, cycle + 1);
    source_probability = '{0.5, 0.5};
    $display("%s: 70,000 events at line rate from window 1 on", name);
    run_traffic(stream, 200_000);
    finish_run(100_000);
    print_measured(name);
    if (model.flushes_held != 0) tb_error($sformatf("%s: %0d flushes saw the output held", name, model.flushes_held));
    if (model.flushes_timed < 3) tb_error($sformatf("%s: %0d flushes timed, expected at least 3", name,
                                                    model.flushes_timed));
    if (model.flush_cycles_max == 0) tb_error($sformatf("%s: no flush with data was timed", name));
    if (!model.results_of_window.exists(0) || model.events_of_window[0] != 0)
      tb_error($sformatf("%s: window 0 had no window-end record of a flush without data", name));
    $display("MEASURED %s flush_cycles_max=%0d (limit %0d) empty_flush_cycles=%0d (limit %0d) backpressure=%0d/%0d", name,
             model.flush_cycles_max, DU_FLUSH_LIMIT, model.empty_flush_cycles_max, DU_EMPTY_FLUSH_LIMIT - 1,
             last_counters[DU_CNT_BACKPRESSURE_PORT0], last_counters[DU_CNT_BACKPRESSURE_PORT1]);
  end
  run_groupby();
endtask
