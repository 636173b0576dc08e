// Enable under traffic

localparam longint unsigned ENABLE_READY_LIMIT = 8;
localparam longint unsigned ENABLE_STEADY_CYCLES = 8;
localparam longint unsigned ENABLE_WATCH_CYCLES = 40;

// TREADY, TVALID and the register handshakes in each cycle around an enable
typedef struct {
  longint unsigned cycle;
  bit [NUM_PORTS-1:0] ready;
  bit [NUM_PORTS-1:0] valid;
  bit write_address;
  bit write_data;
  bit write_response;
} enable_sample_t;

bit enable_watch = 0;
enable_sample_t enable_samples[$];

always @(negedge clk) begin
  #(SAMPLE_DELAY);
  if (enable_watch && rst_n)
    enable_samples.push_back('{cycle + 1, s_tready, s_tvalid, axil_awvalid && axil_awready, axil_wvalid && axil_wready,
                               axil_bvalid && axil_bready});
end

// Helpers, kept in a class so that each is compiled once
class enable_steps;
  // TREADY stays low up to the response of the enable write, then rises within the limit and holds.
  // A rise that falls again within a few cycles is the mark of a port opened before the new boundaries.
  static function automatic void check_enable(string label);
    longint unsigned address_cycle = 0;
    longint unsigned data_cycle = 0;
    longint unsigned accepted = 0;
    longint unsigned response = 0;
    longint unsigned rise[NUM_PORTS] = '{0, 0};
    longint unsigned fall[NUM_PORTS] = '{0, 0};
    int unsigned early_beats = 0;  // beats taken before TREADY rose for good
    foreach (enable_samples[index]) begin
      enable_sample_t sample = enable_samples[index];
      if (sample.write_address) address_cycle = sample.cycle;
      if (sample.write_data) data_cycle = sample.cycle;
      if (sample.write_response && response == 0) response = sample.cycle;
    end
    accepted = (address_cycle > data_cycle) ? address_cycle : data_cycle;
    if (accepted == 0 || response == 0) begin
      tb_error($sformatf("%s: the enable write was not seen on the register port", label));
      return;
    end

    foreach (enable_samples[index]) begin
      enable_sample_t sample = enable_samples[index];
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (rise[port] == 0 && !sample.valid[port])
          tb_error($sformatf("%s: port %0d TVALID low at cycle %0d, before TREADY rose", label, port, sample.cycle));
        if (sample.cycle <= response) begin
          if (sample.ready[port])
            tb_error($sformatf("%s: port %0d TREADY high at cycle %0d, enable write taken at cycle %0d, answered at %0d",
                               label, port, sample.cycle, accepted, response));
        end else if (rise[port] == 0) begin
          if (sample.ready[port]) rise[port] = sample.cycle;
        end else if (fall[port] == 0 && !sample.ready[port] && sample.cycle < rise[port] + ENABLE_STEADY_CYCLES) begin
          fall[port] = sample.cycle;
        end
      end
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (rise[port] == 0)
        tb_error($sformatf("%s: port %0d TREADY did not rise after the enable", label, port));
      else if (rise[port] - response > ENABLE_READY_LIMIT)
        tb_error($sformatf("%s: port %0d TREADY rose %0d cycles after the enable response", label, port,
                           rise[port] - response));
      foreach (enable_samples[index])
        if (enable_samples[index].ready[port] && enable_samples[index].valid[port] &&
            (enable_samples[index].cycle <= response || (fall[port] != 0 && enable_samples[index].cycle < fall[port])))
          early_beats++;
      if (fall[port] != 0)
        tb_error($sformatf("%s: port %0d TREADY rose at cycle %0d, %0d after the enable response, and fell at %0d",
                           label, port, rise[port], rise[port] - response, fall[port]));
    end
    $display("MEASURED enable_stream %s write_taken=%0d response=%0d ready_after_response=%0d,%0d early_beats=%0d",
             label, accepted, response, rise[0] - response, rise[1] - response, early_beats);
  endfunction
endclass

// Configure and clear while disabled, then hold TVALID on both ports with records of the new run and
// enable. The model's run starts before the enable, because a beat taken in the cycle of the enable
// would belong to the new run.
task automatic enable_under_traffic(gtw_config cfg, gtw_stream_traffic stream, string label);
  bit [1:0] response;
  write_config(cfg);
  reg_write_ok(REG_CTRL, CTRL_CLEAR_COUNT | CTRL_CLEAR_PEAK);
  clear_measurements();
  if (model.file_handle == 0) model.open_log($sformatf("%s/events_%s.txt", out_dir, test_name));
  model.start_run(cfg, cycle);
  fairness_clear();

  // Offer beats to the disabled block
  source_probability = '{1.0, 1.0};
  stream.cycle_base = cycle + 1;
  traffic = stream;
  source_run = 1;
  repeat (20) @(negedge clk);
  enable_samples.delete();
  enable_watch = 1;

  // Enable with TVALID held
  $display("enable_stream: enable %s with TVALID held on both ports", label);
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  if (response != RESP_OKAY) tb_error($sformatf("%s: enable refused with response %0d", label, response));
  repeat (ENABLE_WATCH_CYCLES) @(negedge clk);
  enable_watch = 0;
  enable_steps::check_enable(label);
endtask

// Let the held stream finish, close window 0 by watermark, add events of window 1 and drain
task automatic finish_stream_run(gtw_config cfg, gtw_stream_traffic stream, bit [31:0] keys[$], string label);
  gtw_script_traffic script = new();
  run_traffic(stream, 50_000);
  source_probability = '{0.5, 0.5};
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 1_000);
  wait_window_end(0, 30_000);
  push_events(script, 200, cfg.start_of(1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  finish_run();

  // Every event of the run in window 0 or 1 of the new boundaries
  $display("enable_stream: %s run counted %0d of %0d events", label, last_counters[CNT_EVENTS_COUNTED],
           last_counters[CNT_EVENTS_IN]);
  expect_counter(CNT_EVENTS_IN, stream.events_made + 200);
  expect_counter(CNT_EVENTS_COUNTED, stream.events_made + 200);
  expect_counter(CNT_EVENTS_LATE, 0);
  expect_counter(CNT_EVENTS_EARLY, 0);
  expect_counter(CNT_CORRECTION_RECORDS, 0);
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  expect_counter(CNT_FORCE_CLOSES, 0);
endtask

function automatic gtw_stream_traffic enable_stream_traffic(gtw_config cfg, bit [31:0] keys[$]);
  gtw_stream_traffic stream = new();
  stream.keys = keys;
  stream.events_left = 4_000;
  stream.time_base = cfg.origin + 50;
  stream.event_sources = 16;
  return stream;
endfunction

// Enables with TVALID held across them: from reset, and after drains that change the boundaries. The old
// boundaries would make the first events early (origin 0 after reset), late (origin moved down) or count
// them in the old current window (origin moved into that window, shorter windows).
task automatic test_enable_stream();
  gtw_config cfg;
  gtw_stream_traffic stream;
  bit [31:0] keys[$];
  longint window;
  longint unsigned start_time;
  deadline = cycle + 300_000;
  make_keys(400, keys);
  wait_init();

  // Enable from reset
  cfg = new();
  cfg.origin = 3_000_000;
  cfg.window_len = 20_000;
  cfg.lateness = 1_000;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  stream = enable_stream_traffic(cfg, keys);
  enable_under_traffic(cfg, stream, "from reset");
  finish_stream_run(cfg, stream, keys, "first");
  read_cur_window(window);
  reg_read_wide(REG_CUR_START_LO, start_time);
  $display("enable_stream: drained at window %0d, start %0d", window, start_time);

  // Enable after a drain with the origin moved below the old current window
  cfg = new();
  cfg.origin = 1_000_000;
  cfg.window_len = 20_000;
  cfg.lateness = 1_000;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  if (cfg.start_of(1) >= start_time) tb_error("the new windows do not lie below the old current window");
  stream = enable_stream_traffic(cfg, keys);
  enable_under_traffic(cfg, stream, "with a lower origin");
  finish_stream_run(cfg, stream, keys, "second");
  read_cur_window(window);
  reg_read_wide(REG_CUR_START_LO, start_time);
  $display("enable_stream: drained at window %0d, start %0d", window, start_time);

  // Enable after a drain with the origin moved inside the old current window and shorter windows
  cfg = new();
  cfg.origin = start_time + 1_000;
  cfg.window_len = 4_000;
  cfg.lateness = 500;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  stream = enable_stream_traffic(cfg, keys);
  enable_under_traffic(cfg, stream, "with shorter windows");
  finish_stream_run(cfg, stream, keys, "third");
  run_groupby();
endtask
