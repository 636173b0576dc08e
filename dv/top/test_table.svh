// Table pressure tests

localparam int unsigned PRESSURE_KEYS = 12_288;
localparam int unsigned OVERFLOW_KEYS = 20_000;

// Close a window with a watermark from source 0
task automatic close_by_watermark(gtw_config cfg, longint window);
  gtw_script_traffic script = new();
  script.push_lane(0, make_watermark(0, cfg.start_of(window + 1) + cfg.lateness));
  run_traffic(script, 1_000);
endtask

task automatic test_table_pressure();
  gtw_config cfg = new();
  gtw_stream_traffic stream;
  longint unsigned spilled[3];
  longint unsigned spilled_total;
  string pattern_name[3] = '{"random", "consecutive", "strided"};
  deadline = cycle + 800_000;
  cfg.origin = 0;
  cfg.window_len = 1_000_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);
  source_probability = '{1.0, 1.0};

  // One window each of random, consecutive and strided ad IDs, each key sent once
  for (int unsigned pattern = 0; pattern < 3; pattern++) begin
    bit [31:0] base = $urandom;
    stream = new();
    case (pattern)
      0: make_keys(PRESSURE_KEYS, stream.keys);
      1: for (int unsigned index = 0; index < PRESSURE_KEYS; index++) stream.keys.push_back(base + index);
      default: for (int unsigned index = 0; index < PRESSURE_KEYS; index++) stream.keys.push_back(base + 4096 * index);
    endcase
    stream.key_mode = KEYS_SEQUENCE;
    stream.events_left = PRESSURE_KEYS;
    stream.rate = 0;
    stream.time_base = cfg.start_of(pattern) + 10;
    stream.time_spread = cfg.window_len - 20;
    $display("table pressure: %0d %s keys in window %0d", PRESSURE_KEYS, pattern_name[pattern], pattern);
    run_traffic(stream, 200_000);
    close_by_watermark(cfg, pattern);
  end
  wait_window_end(2, 200_000);
  finish_run();

  // Spilled keys per window
  spilled_total = 0;
  foreach (spilled[pattern]) spilled[pattern] = 0;
  foreach (model.spilled_keys[key]) begin
    bit [63:0] key_bits = key;
    spilled[key_bits[63:32]]++;
  end
  foreach (spilled[pattern]) begin
    spilled_total += spilled[pattern];
    $display("MEASURED table_pressure %s keys=%0d spilled_keys=%0d", pattern_name[pattern], PRESSURE_KEYS,
             spilled[pattern]);
  end
  $display("MEASURED table_pressure spill_rate=%.6f (%0d of %0d keys, target below 0.0001)",
           real'(spilled_total) / real'(3 * PRESSURE_KEYS), spilled_total, 3 * PRESSURE_KEYS);
  if (real'(spilled_total) / real'(3 * PRESSURE_KEYS) >= 1.0e-4)
    tb_error($sformatf("%0d of %0d keys spilled", spilled_total, 3 * PRESSURE_KEYS));
  if (last_counters[CNT_RESULT_RECORDS] + spilled_total != 3 * PRESSURE_KEYS)
    tb_error($sformatf("%0d results and %0d spilled keys for %0d keys", last_counters[CNT_RESULT_RECORDS],
                       spilled_total, 3 * PRESSURE_KEYS));
  source_probability = '{0.5, 0.5};
  run_groupby();
endtask

task automatic test_table_overflow();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  longint unsigned spilled_keys;
  deadline = cycle + 600_000;
  cfg.origin = 0;
  cfg.window_len = 1_000_000;
  cfg.lateness = 0;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h1;
  wait_init();
  start_run(cfg);

  // Every key twice, so a spilled key spills again; the offered rate stays below the output rate so
  // that the ring drops nothing
  make_keys(OVERFLOW_KEYS, stream.keys);
  stream.key_mode = KEYS_SEQUENCE;
  stream.events_left = 2 * OVERFLOW_KEYS;
  stream.rate = 0;
  stream.time_base = 10;
  stream.time_spread = cfg.window_len - 20;
  source_probability = '{0.2, 0.2};
  $display("table overflow: %0d keys twice in one window", OVERFLOW_KEYS);
  run_traffic(stream, 300_000);
  source_probability = '{0.5, 0.5};
  finish_run();

  spilled_keys = model.spilled_keys.size();
  $display("MEASURED table_overflow keys=%0d results=%0d spilled_keys=%0d spilled_events=%0d dropped_spill=%0d",
           OVERFLOW_KEYS, last_counters[CNT_RESULT_RECORDS], spilled_keys, last_counters[CNT_EVENTS_SPILLED],
           last_counters[CNT_DROPPED_SPILL]);
  if (last_counters[CNT_RESULT_RECORDS] > TABLE_KEYS)
    tb_error($sformatf("%0d results from a table of %0d keys", last_counters[CNT_RESULT_RECORDS], TABLE_KEYS));
  if (last_counters[CNT_DROPPED_SPILL] == 0 && spilled_keys < OVERFLOW_KEYS - TABLE_KEYS)
    tb_error($sformatf("only %0d keys spilled", spilled_keys));
  if (last_counters[CNT_DROPPED_SPILL] == 0 && last_counters[CNT_RESULT_RECORDS] + spilled_keys != OVERFLOW_KEYS)
    tb_error($sformatf("%0d results and %0d spilled keys for %0d keys", last_counters[CNT_RESULT_RECORDS],
                       spilled_keys, OVERFLOW_KEYS));
  if (last_counters[CNT_DROPPED_SPILL] == 0 && last_counters[CNT_EVENTS_SPILLED] != 2 * spilled_keys)
    tb_error($sformatf("%0d spilled events for %0d spilled keys sent twice", last_counters[CNT_EVENTS_SPILLED],
                       spilled_keys));
  run_groupby();
endtask
