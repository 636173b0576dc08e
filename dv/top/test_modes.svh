// Reset, enable, disable and drain tests

// Guard the ports
bit guard_ingest = 0;
bit guard_output = 0;
bit guard_closed = 0;
longint unsigned closed_from = 0;
longint unsigned last_ready_cycle = 0;
longint unsigned last_bresp_cycle = 0;

always @(negedge clk) begin
  #(SAMPLE_DELAY);
  if (rst_n) begin
    if (guard_ingest && (s_tvalid & s_tready) != '0)
      tb_error($sformatf("cycle %0d: ingest beat accepted before the block was enabled", cycle + 1));
    if (guard_output && m_tvalid !== 1'b0)
      tb_error($sformatf("cycle %0d: output TVALID high before any record", cycle + 1));
    if (s_tready !== '0) last_ready_cycle = cycle + 1;
    if (guard_closed && cycle + 1 >= closed_from && s_tready !== '0)
      tb_error($sformatf("cycle %0d: TREADY high while disabled, %0d cycles after the last write response", cycle + 1,
                         cycle + 1 - last_bresp_cycle));
    if (axil_bvalid && axil_bready) last_bresp_cycle = cycle + 1;
  end
end

// List the configuration registers
function automatic void config_values(gtw_config cfg, output bit [ADDR_W-1:0] address[10], output bit [31:0] value[10]);
  address = '{REG_WINDOW_LEN_LO, REG_WINDOW_LEN_HI, REG_ORIGIN_LO, REG_ORIGIN_HI, REG_LATENESS_LO, REG_LATENESS_HI,
              REG_TICK_PERIOD, REG_IDLE_TIMEOUT, REG_SOURCE_ENABLE_0, REG_SOURCE_ENABLE_1};
  value = '{cfg.window_len[31:0], 32'(cfg.window_len[47:32]), cfg.origin[31:0], 32'(cfg.origin[47:32]),
            cfg.lateness[31:0], 32'(cfg.lateness[47:32]), 32'(cfg.tick_period), 32'(cfg.idle_timeout),
            cfg.source_enable[31:0], cfg.source_enable[63:32]};
endfunction

// Check that configuration writes are refused
task automatic expect_config_locked(gtw_config cfg, string when);
  bit [ADDR_W-1:0] address[10];
  bit [31:0] value[10];
  bit [1:0] response;
  config_values(cfg, address, value);
  foreach (address[index]) begin
    reg_write(address[index], ~value[index], response);
    expect_response(response, RESP_SLVERR, $sformatf("configuration write to %h %s", address[index], when));
  end
  foreach (address[index]) begin
    bit [31:0] mask = (address[index] inside {REG_WINDOW_LEN_HI, REG_ORIGIN_HI, REG_LATENESS_HI, REG_TICK_PERIOD}) ?
                      32'h0000_FFFF : (address[index] == REG_IDLE_TIMEOUT) ? 32'h0000_0FFF : '1;
    expect_read(address[index], value[index] & mask, $sformatf("register %h after a refused write %s", address[index],
                                                               when));
  end
endtask

function automatic bit [31:0] status_with(bit [31:0] flags, int unsigned refuse);
  return flags | (refuse << STATUS_REFUSE_LSB);
endfunction

// Enable after reset. The counters are not cleared, so that the back-pressure counters and the
// monitor both count from the end of reset while a beat waits.
task automatic start_run_after_reset(gtw_config cfg);
  bit [1:0] response;
  write_config(cfg);
  if (model.file_handle == 0) model.open_log($sformatf("%s/events_%s.txt", out_dir, test_name));
  model.start_run(cfg, cycle);
  capture_clear();
  fairness_clear();
  guard_ingest = 0;
  guard_output = 0;
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_OKAY, "enable after reset");
endtask

// Reset and access every port in the first cycle after it
task automatic reset_and_probe(string label, int unsigned reset_cycles, bit [31:0] first_keys[4],
                               longint unsigned first_time);
  bit read_done = 0;
  bit write_done = 0;
  bit read_taken = 0;
  bit address_taken = 0;
  bit data_taken = 0;
  int unsigned waited = 0;
  longint unsigned release_cycle;
  longint unsigned init_cycle;
  bit [31:0] value;
  counters_t counter;

  @(negedge clk);
  rst_n = 1'b0;
  model.abort_run();
  source_run = 0;
  axil_arvalid = 1'b0;
  axil_awvalid = 1'b0;
  axil_wvalid = 1'b0;
  repeat (reset_cycles) @(negedge clk);

  // Release with accesses pending
  rst_n = 1'b1;
  release_cycle = cycle;
  clear_measurements();
  for (int unsigned port = 0; port < NUM_PORTS; port++) begin
    source_fire[port] = 0;
    source_pending[port] = 1;
    s_tdata[port] = {make_event(TYPE_CLICK, 1, first_keys[2 * port + 1], first_time + 2 * port + 1, 10 + port),
                     make_event(TYPE_IMPRESSION, 1, first_keys[2 * port], first_time + 2 * port, 20 + port)};
    s_tkeep[port] = '1;
    s_tvalid[port] = 1'b1;
  end
  axil_araddr = REG_ID;
  axil_arvalid = 1'b1;
  axil_awaddr = REG_CTRL;
  axil_awvalid = 1'b1;
  axil_wdata = CTRL_ENABLE;
  axil_wstrb = 4'hF;
  axil_wvalid = 1'b1;
  guard_ingest = 1;
  guard_output = 1;
  while (!(read_done && write_done)) begin
    #(SAMPLE_DELAY);
    read_taken = axil_arvalid && axil_arready;
    address_taken = axil_awvalid && axil_awready;
    data_taken = axil_wvalid && axil_wready;
    if (axil_rvalid && !read_done) begin
      read_done = 1;
      if (axil_rdata != ID_VALUE || axil_rresp != RESP_OKAY)
        tb_error($sformatf("%s: read of ID in the first cycle after reset returned %h response %0d", label,
                           axil_rdata, axil_rresp));
      $display("%s: first-cycle read answered %0d cycles after reset", label, waited + 1);
    end
    if (axil_bvalid && !write_done) begin
      write_done = 1;
      if (axil_bresp != RESP_SLVERR)
        tb_error($sformatf("%s: enable with length zero in the first cycle after reset got response %0d", label,
                           axil_bresp));
      $display("%s: first-cycle write answered %0d cycles after reset", label, waited + 1);
    end
    @(negedge clk);
    if (read_taken) axil_arvalid = 1'b0;
    if (address_taken) axil_awvalid = 1'b0;
    if (data_taken) axil_wvalid = 1'b0;
    if (++waited > 30) begin
      tb_error($sformatf("%s: access in the first cycle after reset got no response", label));
      break;
    end
  end
  axil_arvalid = 1'b0;
  axil_awvalid = 1'b0;
  axil_wvalid = 1'b0;

  // Check the reset values
  wait_init();
  init_cycle = cycle;
  $display("MEASURED reset_modes %s init_done_after=%0d cycles", label, init_cycle - release_cycle);
  read_status(value);
  if (value != status_with(STATUS_INIT_DONE | STATUS_IDLE, REFUSE_LENGTH_ZERO))
    tb_error($sformatf("%s: STATUS reads %h after the refused first-cycle enable", label, value));
  expect_read(REG_CTRL, 0, "CTRL after reset");
  expect_read(REG_WINDOW_LEN_LO, 0, "WINDOW_LEN_LO after reset");
  expect_read(REG_ORIGIN_LO, 0, "ORIGIN_LO after reset");
  expect_read(REG_LATENESS_LO, 0, "LATENESS_LO after reset");
  expect_read(REG_TICK_PERIOD, 32'h1000, "TICK_PERIOD after reset");
  expect_read(REG_IDLE_TIMEOUT, 32'h100, "IDLE_TIMEOUT after reset");
  expect_read(REG_SOURCE_ENABLE_0, '1, "SOURCE_ENABLE_0 after reset");
  expect_read(REG_SOURCE_ENABLE_1, '1, "SOURCE_ENABLE_1 after reset");
  expect_read(REG_CUR_WINDOW, 0, "CUR_WINDOW after reset");
  for (int unsigned lane = 0; lane < NUM_LANES; lane++)
    expect_read(REG_QUEUE_PEAK + 12'(4 * lane), 0, "QUEUE_PEAK after reset");
  read_counters(counter);
  foreach (counter[index]) begin
    if (index == CNT_BACKPRESSURE_PORT0 || index == CNT_BACKPRESSURE_PORT1) begin
      if (counter[index] > cycle - release_cycle)
        tb_error($sformatf("%s: %s reads %0d, %0d cycles after reset", label, counter_name(index), counter[index],
                           cycle - release_cycle));
    end else if (counter[index] != 0) begin
      tb_error($sformatf("%s: %s reads %0d after reset", label, counter_name(index), counter[index]));
    end
  end
  repeat (50) @(negedge clk);
endtask

// Run a short exact run after reset
task automatic run_after_reset(string label, bit [31:0] first_keys[4]);
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  cfg.origin = 0;
  cfg.window_len = 2_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(100, keys);
  $display("%s: run after reset", label);
  start_run_after_reset(cfg);
  push_events(script, 200, cfg.start_of(0), cfg.window_len, keys);
  push_events(script, 200, cfg.start_of(1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);
  expect_cur_window(1, "after the first close after reset");
  finish_run();
  expect_counter(CNT_EVENTS_IN, 404);
  expect_counter(CNT_EVENTS_COUNTED, 404);
  foreach (first_keys[index])
    expect_outcome(first_keys[index], STATUS_PENDING, $sformatf("%s: beat offered in the first cycle", label));
endtask

task automatic test_reset_modes();
  gtw_config cfg = new();
  gtw_stream_traffic stream;
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] first_keys[4];
  bit [31:0] status;
  longint unsigned held;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 2_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(3_000, keys);
  wait_init();

  // Reset alone
  $display("reset_modes: reset alone");
  write_config(cfg);
  foreach (first_keys[index]) first_keys[index] = $urandom;
  reset_and_probe("alone", 1, first_keys, 10);
  run_after_reset("alone", first_keys);

  // Reset in mid-traffic
  $display("reset_modes: reset in mid-traffic");
  start_run(cfg);
  stream = new();
  stream.keys = keys;
  stream.events_left = 1_000_000;
  stream.time_base = cfg.origin;
  stream.cycle_base = cycle + 1;
  stream.jitter = 50;
  stream.start_watermarks(4, 200, cycle + 1);
  traffic = stream;
  source_run = 1;
  repeat ($urandom_range(5_000, 2_000)) @(negedge clk);
  foreach (first_keys[index]) first_keys[index] = $urandom;
  reset_and_probe("mid-traffic", 3, first_keys, 20);
  run_after_reset("mid-traffic", first_keys);

  // Reset in mid-flush
  $display("reset_modes: reset in mid-flush");
  start_run(cfg);
  stream = new();
  stream.keys = keys;
  stream.key_mode = KEYS_SEQUENCE;
  stream.events_left = 3_000;
  stream.rate = 0;
  stream.time_base = cfg.start_of(0) + 1;
  stream.time_spread = cfg.window_len - 2;
  source_probability = '{1.0, 1.0};
  run_traffic(stream, 20_000);
  source_probability = '{0.5, 0.5};
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 1_000);
  wait_status(32'h30, 32'h20, 2_000, "flush of window 0");
  repeat (300) @(negedge clk);
  read_status(status);
  if (status[5:4] != 2) tb_error($sformatf("table 0 is not flushing before the reset (STATUS %h)", status));
  foreach (first_keys[index]) first_keys[index] = $urandom;
  reset_and_probe("mid-flush", 5, first_keys, 30);
  run_after_reset("mid-flush", first_keys);

  // Reset with the output stalled
  $display("reset_modes: reset with the output stalled");
  start_run(cfg);
  push_events(script, 600, cfg.start_of(0), cfg.window_len, keys);
  run_traffic(script, 10_000);
  sink_stall_left = 1_000_000;
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 1_000);
  held = 0;
  for (int unsigned waited = 0; waited < 5_000 && held < 200; waited++) begin
    @(negedge clk);
    #(SAMPLE_DELAY);
    if (m_tvalid === 1'b1 && m_tready === 1'b0) held++;
  end
  if (held < 200) tb_error("no output record waited on the stalled output");
  foreach (first_keys[index]) first_keys[index] = $urandom;
  reset_and_probe("output-stalled", 2, first_keys, 40);
  sink_stall_left = 0;
  run_after_reset("output-stalled", first_keys);
  run_groupby();
endtask

// Drain and check the run
task automatic drain_and_check(gtw_config cfg, string label, bit check_locked);
  bit [1:0] response;
  counters_t counter;
  bit [31:0] value;
  reg_write_ok(REG_CTRL, 0);
  model.note_drain(cycle);
  reg_write(REG_CTRL, CTRL_DRAIN, response);
  expect_response(response, RESP_OKAY, $sformatf("drain %s", label));
  if (check_locked) expect_config_locked(cfg, $sformatf("during the drain %s", label));
  wait_status(STATUS_DRAIN_DONE | STATUS_IDLE, STATUS_DRAIN_DONE | STATUS_IDLE, 100_000, $sformatf("drain %s", label));
  wait_output_quiet(300, 100_000);
  reg_read_ok(REG_CUR_WINDOW, value);
  model.check_drained(longint'(value), $sformatf("drain %s", label));
  read_counters(counter);
  if (counter[CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
      counter[CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
    tb_error($sformatf("BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d", counter[CNT_BACKPRESSURE_PORT0],
                       counter[CNT_BACKPRESSURE_PORT1], backpressure_cycles[0], backpressure_cycles[1]));
  model.final_check(counter);
  last_counters = counter;
  $display("run %0d drained %s at cycle %0d: %0d events in, %0d results, %0d windows closed", model.run_index, label,
           cycle, counter[CNT_EVENTS_IN], counter[CNT_RESULT_RECORDS], counter[CNT_WINDOWS_CLOSED]);
endtask

task automatic test_modes();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] status;
  bit [1:0] response;
  longint window;
  longint window_resume;
  longint unsigned value;
  longint unsigned start_time;
  longint unsigned disable_response;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 4_000;
  cfg.lateness = 200;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(3_000, keys);
  wait_init();
  start_run(cfg);
  capture_clear();
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED, "STATUS after the enable");

  // Start traffic
  $display("modes: traffic");
  stream.keys = keys;
  stream.events_left = 1_000_000;
  stream.time_base = cfg.origin;
  stream.cycle_base = cycle + 1;
  stream.jitter = 50;
  stream.late_ppm = 2_000;
  stream.late_offset = 3_000;
  stream.start_watermarks(4, 256, cycle + 1);
  traffic = stream;
  source_run = 1;
  repeat (9_000) @(negedge clk);

  // Disable under traffic
  $display("modes: disable under traffic");
  reg_write(REG_CTRL, 0, response);
  expect_response(response, RESP_OKAY, "disable");
  disable_response = last_bresp_cycle;
  closed_from = disable_response + 2;
  guard_closed = 1;
  repeat (1_500) @(negedge clk);
  $display("MEASURED modes last_ready_after_disable=%0d cycles",
           longint'(last_ready_cycle) - longint'(disable_response));
  read_status(status);
  if ((status & (STATUS_ENABLED | STATUS_IDLE)) != 0)
    tb_error($sformatf("STATUS reads %h while disabled with data in the tables", status));
  read_cur_window(window);
  reg_read_wide(REG_CUR_START_LO, start_time);
  read_eff_wm(value);
  if (window < 1 || value == 0)
    tb_error($sformatf("no close before the disable (window %0d, EFF_WM %0d)", window, value));
  expect_config_locked(cfg, "while disabled with data in the tables");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
  expect_response(response, RESP_SLVERR, "drain together with enable");

  // Resume
  $display("modes: resume");
  guard_closed = 0;
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_OKAY, "enable from disabled and not idle");
  read_status(status);
  if ((status & (STATUS_ENABLED | STATUS_DRAIN_DONE)) != STATUS_ENABLED || status[10:8] != 0)
    tb_error($sformatf("STATUS reads %h after the resume", status));
  read_cur_window(window_resume);
  if (window_resume != window)
    tb_error($sformatf("CUR_WINDOW reads %0d after the resume, %0d before it", window_resume, window));
  expect_cur_start(start_time, "after the resume");
  expect_eff_wm(value, "after the resume");
  expect_active(64'hF, "after the resume");
  expect_config_locked(cfg, "while enabled");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
  expect_response(response, RESP_SLVERR, "drain while enabled");
  repeat (6_000) @(negedge clk);

  // Fill the two open windows
  source_run = 0;
  while (source_pending[0] || source_pending[1]) @(negedge clk);
  repeat (4_000) @(negedge clk);
  read_cur_window(window);
  reg_read_wide(REG_CUR_START_LO, start_time);
  push_events(script, 40, start_time, cfg.window_len, keys);
  push_events(script, 40, start_time + cfg.window_len, cfg.window_len, keys);
  run_traffic(script, 10_000);

  // Drain both
  $display("modes: drain of windows %0d and %0d", window, window + 1);
  drain_and_check(cfg, "of two windows with data", 1);
  read_status(status);
  if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE))
    tb_error($sformatf("STATUS reads %h after the drain", status));
  expect_cur_window(window + 2, "after the drain of two windows");
  if (model.covered_upto != window + 2)
    tb_error($sformatf("window-end records cover up to %0d after the drain, expected %0d", model.covered_upto,
                       window + 2));

  // Drain with a close pending
  $display("modes: drain with a pending close");
  start_run(cfg);
  capture_clear();
  read_status(status);
  if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED))
    tb_error($sformatf("STATUS reads %h after an enable that follows a drain", status));
  expect_eff_wm(0, "after the enable from idle");
  expect_cur_window(0, "after the enable from idle");
  stream = new();
  stream.keys = keys;
  stream.key_mode = KEYS_SEQUENCE;
  stream.events_left = 3_000;
  stream.rate = 0;
  stream.time_base = cfg.start_of(0) + 1;
  stream.time_spread = cfg.window_len - 2;
  source_probability = '{1.0, 1.0};
  run_traffic(stream, 20_000);
  source_probability = '{0.5, 0.5};
  push_events(script, 100, cfg.start_of(1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  push_watermarks(script, 0, 3, cfg.start_of(2) + cfg.lateness);
  run_traffic(script, 1_000);
  window = 0;
  for (int unsigned tries = 0; tries < 100 && window == 0; tries++) read_cur_window(window);
  expect_cur_window(1, "after the close of window 0");
  read_status(status);
  if (status[5:4] != 2) tb_error($sformatf("table 0 is not flushing at the drain request (STATUS %h)", status));
  drain_and_check(cfg, "with a pending close", 0);
  expect_cur_window(2, "after the drain with a pending close");
  if (model.covered_upto != 2)
    tb_error($sformatf("window-end records cover up to %0d, expected 2", model.covered_upto));
  expect_counter(CNT_WINDOWS_CLOSED, 2);

  // Enable after the drain
  start_run(cfg);
  read_status(status);
  if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED))
    tb_error($sformatf("STATUS reads %h after the enable", status));
  finish_run();
  run_groupby();
endtask

task automatic test_enable_refusals();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] value;
  bit [31:0] active_before;
  bit [1:0] response;
  longint unsigned wide;
  deadline = cycle + 100_000;
  make_keys(50, keys);
  wait_init();
  guard_closed = 1;
  closed_from = 0;

  // Try each refusal
  for (int unsigned step = 0; step < 7; step++) begin
    int unsigned reason;
    string what;
    cfg = new();
    cfg.source_enable = 64'h1;
    case (step)
      0: begin
        cfg.window_len = 0;
        cfg.lateness = 0;
        reason = REFUSE_LENGTH_ZERO;
        what = "length zero";
      end
      1: begin
        cfg.window_len = 1_000;
        cfg.lateness = 5_000;
        reason = REFUSE_LATENESS;
        what = "lateness above length";
      end
      2: begin
        cfg.window_len = 64'h1_0000_0005;
        cfg.lateness = 64'h2_0000_0000;
        reason = REFUSE_LATENESS;
        what = "lateness above length in the high words";
      end
      3: begin
        cfg.window_len = 1_000;
        cfg.lateness = 10;
        cfg.source_enable = '0;
        reason = REFUSE_NO_SOURCE;
        what = "no source";
      end
      4: begin
        cfg.window_len = 64'h8000_0000_0000;
        cfg.lateness = 0;
        reason = REFUSE_OVERFLOW;
        what = "length of 2^47";
      end
      5: begin
        cfg.window_len = 1_000;
        cfg.lateness = 0;
        cfg.origin = (64'h1 << 48) - 3_000;
        reason = REFUSE_OVERFLOW;
        what = "origin + 3 * length of exactly 2^48";
      end
      default: begin
        cfg.window_len = 64'h1_0000_0005;
        cfg.lateness = 64'h1_0000_0005;
        reason = REFUSE_LATENESS;
        what = "lateness equal to a length above 32 bits";
      end
    endcase
    write_config(cfg);
    reg_read_ok(REG_SOURCE_ACTIVE_0, active_before);
    reg_write(REG_CTRL, CTRL_ENABLE, response);
    expect_response(response, RESP_SLVERR, $sformatf("enable with %s", what));
    read_status(value);
    if (value != status_with(STATUS_INIT_DONE | STATUS_IDLE, reason))
      tb_error($sformatf("STATUS reads %h after the enable with %s, expected reason %0d", value, what, reason));
    expect_read(REG_CTRL, 0, $sformatf("CTRL after the enable with %s", what));
    expect_read(REG_SOURCE_ACTIVE_0, active_before, $sformatf("SOURCE_ACTIVE_0 after the enable with %s", what));
    expect_read(REG_CUR_WINDOW, 0, $sformatf("CUR_WINDOW after the enable with %s", what));
    repeat (10) @(negedge clk);
  end
  guard_closed = 0;

  // Enable with lateness just below a long length
  $display("enable_refusals: accepted enable");
  cfg = new();
  cfg.window_len = 64'h1_0000_0005;
  cfg.lateness = 64'h1_0000_0004;
  cfg.origin = 64'h7FFF_0000_0000;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h3;
  start_run(cfg);
  read_status(value);
  if (value != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED))
    tb_error($sformatf("STATUS reads %h after the accepted enable", value));
  reg_read_wide(REG_CUR_START_LO, wide);
  if (wide != cfg.origin) tb_error($sformatf("CUR_START reads %h, expected %h", wide, cfg.origin));
  push_events(script, 100, cfg.start_of(0), 1_000_000, keys);
  push_events(script, 100, cfg.start_of(1), 1_000_000, keys);
  run_traffic(script, 10_000);
  push_watermarks(script, 0, 1, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);
  expect_cur_window(1, "after the close of a long window");
  finish_run();
  expect_counter(CNT_EVENTS_COUNTED, 200);
  run_groupby();
endtask

task automatic test_restart_origin();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] status;
  longint unsigned high_watermark = 40_000_000;
  deadline = cycle + 200_000;
  cfg.origin = high_watermark - 10_000;
  cfg.window_len = 5_000;
  cfg.lateness = 500;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(200, keys);
  wait_init();

  // End a run with a high watermark
  $display("restart_origin: first run, watermark to %0d", high_watermark);
  start_run(cfg);
  capture_clear();
  push_events(script, 200, cfg.start_of(0), cfg.window_len, keys);
  push_events(script, 100, cfg.start_of(1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  push_watermarks(script, 0, 3, high_watermark);
  run_traffic(script, 1_000);
  wait_window_end(0, 30_000);
  expect_cur_window(1, "after the watermark");
  expect_eff_wm(high_watermark, "at the end of the first run");
  finish_run();
  expect_counter(CNT_WINDOWS_CLOSED, 2);

  // Restart with an earlier origin
  $display("restart_origin: second run with an earlier origin");
  cfg = new();
  cfg.origin = 0;
  cfg.window_len = 5_000;
  cfg.lateness = 500;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  start_run(cfg);
  capture_clear();
  read_status(status);
  if (status != (STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED))
    tb_error($sformatf("STATUS reads %h after the second enable", status));
  expect_eff_wm(0, "after the enable from idle");
  expect_cur_window(0, "after the enable from idle");
  expect_cur_start(0, "after the enable from idle");
  expect_active(64'hF, "after the enable from idle");
  push_events(script, 300, cfg.start_of(0), cfg.window_len, keys);
  push_events(script, 300, cfg.start_of(1), cfg.window_len, keys);
  run_traffic(script, 10_000);
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);
  expect_cur_window(1, "after the first close of the second run");
  expect_eff_wm(cfg.start_of(1) + cfg.lateness, "after the first close of the second run");
  finish_run();
  expect_counter(CNT_EVENTS_LATE, 0);
  expect_counter(CNT_EVENTS_COUNTED, 600);
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  run_groupby();
endtask
