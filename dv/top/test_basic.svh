// Smoke, register, reset and output back-pressure tests

// Helpers, kept in a class so that each is compiled once
class basic_steps;
  static function automatic void make_keys(int unsigned count, ref bit [31:0] keys[$]);
    bit seen[bit [31:0]];
    keys.delete();
    while (keys.size() < count) begin
      bit [31:0] key = $urandom;
      if (seen.exists(key)) continue;
      seen[key] = 1;
      keys.push_back(key);
    end
  endfunction

  static function automatic void push_events(gtw_script_traffic script, int unsigned count, longint unsigned first_time,
                                             longint unsigned span, bit [31:0] keys[$]);
    for (int unsigned index = 0; index < count; index += 2) begin
      bit [RECORD_W-1:0] record[2];
      foreach (record[half])
        record[half] = make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                                  keys[$urandom_range(keys.size() - 1)], first_time + $urandom_range(32'(span - 1)),
                                  $urandom);
      script.push_pair($urandom_range(1), record[0], record[1]);
    end
  endfunction

  static function automatic void push_rejects(gtw_script_traffic script, longint unsigned time_ms);
    bit [RECORD_W-1:0] record;
    record = make_event(TYPE_IMPRESSION, 1, $urandom, time_ms, 5);
    script.push_pair(0, record, record, 32'h0000_FFFF, '0);
    record[7:0] = 8'd3;
    script.push_pair(1, record, record, '0, '1);
    record = make_event(TYPE_IMPRESSION, 1, $urandom, time_ms, 5);
    record[15:8] = 8'd7;
    script.push_pair(0, record, record, '1, '0);
    record = make_event(TYPE_CLICK, 1, $urandom, time_ms, 5);
    record[15*8 +: 8] = 8'h40;
    script.push_pair(1, record, record, '1, '0);
  endfunction

  static function automatic void push_watermarks(gtw_script_traffic script, int unsigned first_source,
                                                 int unsigned last_source, longint unsigned watermark);
    for (int unsigned source = first_source; source <= last_source; source++)
      script.push_lane(source % NUM_LANES, make_watermark(source, watermark));
  endfunction

  static task automatic expect_read(bit [ADDR_W-1:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    reg_read_ok(address, value);
    if (value != expected) tb_error($sformatf("%s reads %h, expected %h", what, value, expected));
  endtask

  static task automatic expect_response(bit [1:0] response, bit [1:0] expected, string what);
    if (response != expected) tb_error($sformatf("%s got response %0d, expected %0d", what, response, expected));
  endtask

  static task automatic expect_counter(int unsigned index, longint unsigned expected);
    if (last_counters[index] != expected)
      tb_error($sformatf("%s reads %0d, expected %0d", counter_name(index), last_counters[index], expected));
  endtask
endclass

bit expect_not_ready = 0;

always @(negedge clk) begin
  #(SAMPLE_DELAY);
  if (expect_not_ready && rst_n && s_tready !== '0)
    tb_error($sformatf("cycle %0d: TREADY high before the block was enabled", cycle));
end

// Distinct random ad IDs
function automatic void make_keys(int unsigned count, ref bit [31:0] keys[$]);
  basic_steps::make_keys(count, keys);
endfunction

// Random events in a time range, two per beat on a random port
function automatic void push_events(gtw_script_traffic script, int unsigned count, longint unsigned first_time,
                                    longint unsigned span, bit [31:0] keys[$]);
  basic_steps::push_events(script, count, first_time, span, keys);
endfunction

// One record of each reject reason and one absent half
function automatic void push_rejects(gtw_script_traffic script, longint unsigned time_ms);
  basic_steps::push_rejects(script, time_ms);
endfunction

function automatic void push_watermarks(gtw_script_traffic script, int unsigned first_source,
                                        int unsigned last_source, longint unsigned watermark);
  basic_steps::push_watermarks(script, first_source, last_source, watermark);
endfunction

task automatic expect_read(bit [ADDR_W-1:0] address, bit [31:0] expected, string what);
  basic_steps::expect_read(address, expected, what);
endtask

task automatic expect_response(bit [1:0] response, bit [1:0] expected, string what);
  basic_steps::expect_response(response, expected, what);
endtask

task automatic expect_counter(int unsigned index, longint unsigned expected);
  basic_steps::expect_counter(index, expected);
endtask

task automatic test_smoke();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  longint window;
  deadline = cycle + 300_000;
  cfg.origin = 50_000;
  cfg.window_len = 1_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(40, keys);
  wait_init();
  start_run(cfg);

  // Fill window 0 and send one reject of each reason
  $display("smoke: window 0");
  push_events(script, 200, cfg.start_of(0), cfg.window_len, keys);
  push_rejects(script, cfg.start_of(0) + 10);
  run_traffic(script, 10_000);

  // Close window 0 by the watermark rule; source 5 is disabled
  push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
  script.push_lane(1, make_watermark(5, cfg.start_of(5)));
  run_traffic(script, 1_000);
  wait_window_end(0, 20_000);

  // Fill window 1 with one late click for window 0, then close it
  $display("smoke: window 1");
  push_events(script, 200, cfg.start_of(1), cfg.window_len, keys);
  script.push_lane(2, make_event(TYPE_CLICK, 3, keys[0], cfg.start_of(1) - 1, 1234));
  run_traffic(script, 10_000);
  push_watermarks(script, 0, 3, cfg.start_of(2) + cfg.lateness);
  run_traffic(script, 1_000);
  wait_window_end(1, 20_000);
  read_cur_window(window);
  if (window != 2) tb_error($sformatf("CUR_WINDOW reads %0d after two closes, expected 2", window));

  finish_run();
  expect_counter(CNT_WINDOWS_CLOSED, 2);
  expect_counter(CNT_FORCE_CLOSES, 0);
  expect_counter(CNT_SKIP_AHEADS, 0);
  expect_counter(CNT_EVENTS_LATE, 1);
  expect_counter(CNT_EVENTS_IN, 401);
  expect_counter(CNT_REJECT_KEEP, 1);
  expect_counter(CNT_REJECT_VERSION, 1);
  expect_counter(CNT_REJECT_TYPE, 1);
  expect_counter(CNT_REJECT_RESERVED, 1);
  expect_counter(CNT_WM_IGNORED, 1);
  expect_counter(CNT_WM_ACCEPTED, 8);
  run_groupby();
endtask

task automatic test_registers();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] value;
  bit [31:0] read_value;
  bit [1:0] response;
  bit [1:0] read_response;
  longint unsigned wide;
  counters_t counter;
  int unsigned same_cycle = 0;
  bit [ADDR_W-1:0] unmapped[6] = '{12'h00C, 12'h048, 12'h070, 12'h090, 12'h7FC, 12'hFFC};
  deadline = cycle + 200_000;
  wait_init();

  // Identification and reset values
  $display("registers: reset values");
  expect_read(REG_ID, ID_VALUE, "ID");
  expect_read(REG_VERSION, VERSION_VALUE, "VERSION");
  expect_read(REG_PARAMS, PARAMS_VALUE, "PARAMS");
  expect_read(REG_ID | 12'h3, ID_VALUE, "ID at an unaligned address");
  expect_read(REG_CTRL, 0, "CTRL");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE, "STATUS after the table clear");
  expect_read(REG_WINDOW_LEN_LO, 0, "WINDOW_LEN_LO");
  expect_read(REG_WINDOW_LEN_HI, 0, "WINDOW_LEN_HI");
  expect_read(REG_ORIGIN_LO, 0, "ORIGIN_LO");
  expect_read(REG_LATENESS_LO, 0, "LATENESS_LO");
  expect_read(REG_TICK_PERIOD, 32'h1000, "TICK_PERIOD");
  expect_read(REG_IDLE_TIMEOUT, 32'h100, "IDLE_TIMEOUT");
  expect_read(REG_SOURCE_ENABLE_0, '1, "SOURCE_ENABLE_0");
  expect_read(REG_SOURCE_ENABLE_1, '1, "SOURCE_ENABLE_1");
  expect_read(REG_CUR_WINDOW, 0, "CUR_WINDOW");
  expect_read(REG_SOURCE_ACTIVE_0, '1, "SOURCE_ACTIVE_0");
  for (int unsigned lane = 0; lane < NUM_LANES; lane++)
    expect_read(REG_QUEUE_PEAK + 12'(4 * lane), 0, "QUEUE_PEAK");
  read_counters(counter);
  foreach (counter[index])
    if (counter[index] != 0) tb_error($sformatf("%s reads %0d after reset", counter_name(index), counter[index]));

  // Unmapped and read-only addresses
  $display("registers: errors");
  foreach (unmapped[index]) begin
    bit [ADDR_W-1:0] address = unmapped[index];
    reg_read(address, value, response);
    expect_response(response, RESP_SLVERR, $sformatf("read of unmapped %h", address));
    if (value != 0) tb_error($sformatf("read of unmapped %h returned %h", address, value));
    reg_write(address, 32'h1234_5678, response);
    expect_response(response, RESP_SLVERR, $sformatf("write of unmapped %h", address));
  end
  reg_write(REG_ID, 0, response);
  expect_response(response, RESP_SLVERR, "write of ID");
  expect_read(REG_ID, ID_VALUE, "ID after a write");
  reg_write(REG_STATUS, '1, response);
  expect_response(response, RESP_SLVERR, "write of STATUS");
  reg_write(REG_COUNTER, '1, response);
  expect_response(response, RESP_SLVERR, "write of a counter");
  reg_write(REG_CUR_WINDOW, '1, response);
  expect_response(response, RESP_SLVERR, "write of CUR_WINDOW");

  // Byte strobes and field widths
  $display("registers: strobes");
  reg_write_ok(REG_WINDOW_LEN_LO, 32'h1122_3344);
  reg_write_strobe(REG_WINDOW_LEN_LO, 32'hAABB_CCDD, 4'b0010, response);
  expect_response(response, RESP_OKAY, "strobed write");
  expect_read(REG_WINDOW_LEN_LO, 32'h1122_CC44, "WINDOW_LEN_LO after a strobed write");
  reg_write_strobe(REG_ORIGIN_LO, 32'hAABB_CCDD, 4'b0000, response);
  expect_read(REG_ORIGIN_LO, 0, "ORIGIN_LO after a write with no strobe");
  reg_write_ok(REG_WINDOW_LEN_HI, '1);
  expect_read(REG_WINDOW_LEN_HI, 32'h0000_FFFF, "WINDOW_LEN_HI");
  reg_write_ok(REG_TICK_PERIOD, '1);
  expect_read(REG_TICK_PERIOD, 32'h0000_FFFF, "TICK_PERIOD");
  reg_write_ok(REG_IDLE_TIMEOUT, '1);
  expect_read(REG_IDLE_TIMEOUT, 32'h0000_0FFF, "IDLE_TIMEOUT");

  // Refused enables
  $display("registers: refused enables");
  cfg.window_len = 0;
  cfg.lateness = 0;
  write_config(cfg);
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_SLVERR, "enable with length zero");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | (REFUSE_LENGTH_ZERO << STATUS_REFUSE_LSB),
              "STATUS after enable with length zero");
  expect_read(REG_CTRL, 0, "CTRL after a refused enable");
  cfg.window_len = 1000;
  cfg.lateness = 1000;
  write_config(cfg);
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_SLVERR, "enable with lateness equal to length");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | (REFUSE_LATENESS << STATUS_REFUSE_LSB),
              "STATUS after enable with lateness equal to length");
  cfg.lateness = 999;
  cfg.source_enable = '0;
  write_config(cfg);
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_SLVERR, "enable with no source");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | (REFUSE_NO_SOURCE << STATUS_REFUSE_LSB),
              "STATUS after enable with no source");
  cfg.source_enable = 64'h8000_0000_0000_0000;
  cfg.origin = MAX48 - 3 * cfg.window_len;
  write_config(cfg);
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_SLVERR, "enable with boundaries past 48 bits");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | (REFUSE_OVERFLOW << STATUS_REFUSE_LSB),
              "STATUS after enable with boundaries past 48 bits");

  // The largest origin that fits is accepted
  cfg.origin = MAX48 - 4 * cfg.window_len;
  write_config(cfg);
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_OKAY, "enable with origin + 4 * length at the 48-bit limit");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED, "STATUS after an accepted enable");
  expect_read(REG_SOURCE_ACTIVE_1, 32'h8000_0000, "SOURCE_ACTIVE_1");
  expect_read(REG_SOURCE_ACTIVE_0, 0, "SOURCE_ACTIVE_0");
  reg_read_wide(REG_CUR_START_LO, wide);
  if (wide != cfg.origin) tb_error($sformatf("CUR_START reads %h, expected %h", wide, cfg.origin));
  reg_write_ok(REG_CTRL, 0);

  // A 48-bit origin and the high-word latch
  $display("registers: enabled block");
  cfg.origin = 48'h1234_8765_4321;
  cfg.window_len = 48'h1_0000_0000;
  cfg.lateness = 10;
  cfg.source_enable = '1;
  write_config(cfg);
  reg_write_ok(REG_CTRL, CTRL_ENABLE);
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED, "STATUS of an enabled empty block");
  reg_read_ok(REG_CUR_START_LO, value);
  reg_read_ok(REG_ID, read_value);
  reg_read_ok(REG_CUR_START_HI, read_value);
  wide = {read_value[15:0], value};
  if (wide != cfg.origin) tb_error($sformatf("CUR_START reads %h, expected %h", wide, cfg.origin));
  expect_read(REG_SOURCE_ACTIVE_0, '1, "SOURCE_ACTIVE_0 after enable");
  expect_read(REG_SOURCE_ACTIVE_1, '1, "SOURCE_ACTIVE_1 after enable");
  reg_read_wide(REG_EFF_WM_LO, wide);
  if (wide != 0) tb_error($sformatf("EFF_WM reads %0d after enable", wide));

  // Configuration and drain are refused while enabled
  reg_write(REG_WINDOW_LEN_LO, 5, response);
  expect_response(response, RESP_SLVERR, "configuration write while enabled");
  expect_read(REG_WINDOW_LEN_LO, 0, "WINDOW_LEN_LO after a refused write");
  reg_write(REG_SOURCE_ENABLE_0, 0, response);
  expect_response(response, RESP_SLVERR, "SOURCE_ENABLE_0 write while enabled");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
  expect_response(response, RESP_SLVERR, "drain while enabled");

  // Counters move and clear
  $display("registers: counters");
  begin
    bit [RECORD_W-1:0] record = make_event(TYPE_IMPRESSION, 0, 1, 10, 1);
    record[7:0] = 8'd9;
    script.push_pair(0, record, record);
    script.push_pair(1, record, record, '1, '0);
  end
  traffic = script;
  source_run = 1;
  while (!script.finished() || source_pending[0] || source_pending[1]) @(negedge clk);
  source_run = 0;
  repeat (20) @(negedge clk);
  reg_read_wide(REG_COUNTER + 12'(8 * CNT_REJECT_VERSION), wide);
  if (wide != 3) tb_error($sformatf("REJECT_VERSION reads %0d, expected 3", wide));
  reg_read_wide(REG_COUNTER + 12'(8 * CNT_RECORDS_PORT0), wide);
  if (wide != 2) tb_error($sformatf("RECORDS_PORT0 reads %0d, expected 2", wide));
  reg_write_ok(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_COUNT);
  expect_read(REG_CTRL, CTRL_ENABLE, "CTRL after CLEAR_COUNT");
  reg_read_wide(REG_COUNTER + 12'(8 * CNT_REJECT_VERSION), wide);
  if (wide != 0) tb_error($sformatf("REJECT_VERSION reads %0d after CLEAR_COUNT", wide));

  // Disable, refuse drain with enable, then drain
  reg_write_ok(REG_CTRL, 0);
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE, "STATUS after disable");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
  expect_response(response, RESP_SLVERR, "drain with enable in the same write");
  expect_read(REG_CTRL, 0, "CTRL after a refused drain");
  reg_write_ok(REG_CTRL, CTRL_DRAIN);
  wait_status(STATUS_DRAIN_DONE, STATUS_DRAIN_DONE, 2_000, "drain of empty windows");
  expect_read(REG_CTRL, 0, "CTRL after a drain");

  // A read that completes in the same cycle as a write returns the value before the write; the read
  // is started later step by step until the two completions meet
  $display("registers: read beside write");
  for (int unsigned offset = 0; offset < 6; offset++) begin
    bit [31:0] old_value = 32'h1000 + offset;
    bit [31:0] new_value = 32'h2000 + offset;
    reg_write_ok(REG_LATENESS_LO, old_value);
    fork
      reg_write(REG_LATENESS_LO, new_value, response);
      begin
        repeat (offset) @(negedge clk);
        reg_read(REG_LATENESS_LO, read_value, read_response);
      end
    join
    expect_response(response, RESP_OKAY, "write beside a read");
    expect_response(read_response, RESP_OKAY, "read beside a write");
    if (read_value != old_value && read_value != new_value)
      tb_error($sformatf("read beside a write returned %h", read_value));
    if (read_done_cycle == write_done_cycle) begin
      same_cycle++;
      if (read_value != old_value)
        tb_error($sformatf("read completing with a write returned %h, expected the old value %h", read_value, old_value));
    end
    expect_read(REG_LATENESS_LO, new_value, "LATENESS_LO after the write");
  end
  $display("registers: %0d reads completed in the cycle of a write", same_cycle);
  if (same_cycle == 0) tb_error("no read completed in the cycle of a write");
endtask

task automatic test_reset_traffic();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  bit [31:0] value;
  counters_t counter;
  int unsigned waited;
  bit read_taken;
  bit address_taken;
  bit data_taken;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 2_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  make_keys(64, keys);
  wait_init();

  for (int unsigned round = 0; round < 2; round++) begin
    // Traffic that is cut by a reset, the second time while a flush runs
    $display("reset: traffic before reset %0d", round);
    start_run(cfg);
    stream = new();
    stream.keys = keys;
    stream.events_left = 1_000_000;
    stream.time_base = cfg.origin;
    stream.cycle_base = cycle + 1;
    stream.start_watermarks(4, 200, cycle + 1);
    traffic = stream;
    source_run = 1;
    repeat (round == 0 ? 3_000 : 4_300) @(negedge clk);
    model.abort_run();
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    source_run = 0;
    foreach (source_pending[port]) source_pending[port] = 0;
    s_tvalid = '0;

    // Release reset with an access in the first cycle after it: a read of ID, then a configuration
    // write that must be refused because the table clear has not finished
    rst_n = 1'b1;
    expect_not_ready = 1;
    clear_measurements();
    if (round == 0) begin
      axil_araddr = REG_ID;
      axil_arvalid = 1'b1;
    end else begin
      axil_awaddr = REG_WINDOW_LEN_LO;
      axil_awvalid = 1'b1;
      axil_wdata = 32'h55;
      axil_wstrb = 4'hF;
      axil_wvalid = 1'b1;
    end
    waited = 0;
    forever begin
      #(SAMPLE_DELAY);
      read_taken = axil_arvalid && axil_arready;
      address_taken = axil_awvalid && axil_awready;
      data_taken = axil_wvalid && axil_wready;
      if (read_taken || address_taken) $display("reset %0d: access taken %0d cycles after reset", round, waited + 1);
      if (axil_rvalid) begin
        if (axil_rdata != ID_VALUE || axil_rresp != RESP_OKAY)
          tb_error($sformatf("read of ID in the first cycle after reset returned %h response %0d", axil_rdata,
                             axil_rresp));
        break;
      end
      if (axil_bvalid) begin
        if (axil_bresp != RESP_SLVERR)
          tb_error($sformatf("configuration write before the table clear got response %0d", axil_bresp));
        break;
      end
      @(negedge clk);
      if (read_taken) axil_arvalid = 1'b0;
      if (address_taken) axil_awvalid = 1'b0;
      if (data_taken) axil_wvalid = 1'b0;
      if (++waited > 20) begin
        tb_error("access in the first cycle after reset got no response");
        break;
      end
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_awvalid = 1'b0;
    axil_wvalid = 1'b0;
    $display("reset %0d: access in the first cycle after reset answered after %0d cycles", round, waited + 1);
    if (round == 1) expect_read(REG_WINDOW_LEN_LO, 0, "WINDOW_LEN_LO written before the table clear");

    // Everything is back to its reset value and the ports stay closed
    read_status(value);
    if (value[0] && round == 0) $display("reset %0d: INIT_DONE already high at the first status read", round);
    wait_init();
    expect_read(REG_CTRL, 0, "CTRL after reset");
    expect_read(REG_CUR_WINDOW, 0, "CUR_WINDOW after reset");
    read_counters(counter);
    foreach (counter[index])
      if (counter[index] != 0) tb_error($sformatf("%s reads %0d after reset", counter_name(index), counter[index]));
    repeat (100) @(negedge clk);
    expect_not_ready = 0;

    // A fresh run over the same keys counts exactly
    $display("reset: fresh run after reset %0d", round);
    start_run(cfg);
    push_events(script, 300, cfg.start_of(0), cfg.window_len, keys);
    run_traffic(script, 10_000);
    push_watermarks(script, 0, 3, cfg.start_of(1) + cfg.lateness);
    push_events(script, 300, cfg.start_of(1), cfg.window_len, keys);
    run_traffic(script, 10_000);
    wait_window_end(0, 20_000);
    finish_run();
    expect_counter(CNT_EVENTS_IN, 600);
  end
  run_groupby();
endtask

task automatic test_output_backpressure();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  deadline = cycle + 1_500_000;
  cfg.origin = 0;
  cfg.window_len = 4_000;
  cfg.lateness = 200;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hFF;
  make_keys(2_000, stream.keys);
  wait_init();
  start_run(cfg);

  stream.events_left = 30_000;
  stream.time_base = cfg.origin;
  stream.cycle_base = cycle + 1;
  stream.jitter = 50;
  stream.start_watermarks(8, 128, cycle + 1);
  stream.late_ppm = 20_000;
  stream.late_offset = 6_000;
  stream.early_ppm = 5_000;
  stream.early_offset = 20_000;
  stream.absent_ppm = 20_000;
  stream.keep_fault_ppm = 1_000;
  stream.version_fault_ppm = 500;
  stream.type_fault_ppm = 500;
  stream.reserved_fault_ppm = 500;
  sink_probability = 0.7;
  sink_stall_ppm = 300;
  sink_stall_cycles = 1_500;
  $display("output back-pressure: 30000 events with a slow output");
  run_traffic(stream, 1_000_000);
  finish_run(1_000_000);
  sink_probability = 1.0;
  sink_stall_ppm = 0;
  $display("MEASURED output_backpressure dropped_late=%0d dropped_spill=%0d corrections=%0d backpressure=%0d/%0d",
           last_counters[CNT_DROPPED_LATE], last_counters[CNT_DROPPED_SPILL], last_counters[CNT_CORRECTION_RECORDS],
           last_counters[CNT_BACKPRESSURE_PORT0], last_counters[CNT_BACKPRESSURE_PORT1]);
  if (last_counters[CNT_EVENTS_LATE] == 0 || last_counters[CNT_EVENTS_EARLY] == 0)
    tb_error("the test made no late or no early event");
  run_groupby();
endtask
