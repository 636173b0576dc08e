// Smoke, register, reset, back-pressure and pane-count tests

bit expect_not_ready = 0;

always @(negedge clk) begin
  #(SAMPLE_DELAY);
  if (expect_not_ready && rst_n && s_tready !== '0)
    tb_error($sformatf("cycle %0d: TREADY high before the engine was enabled", cycle));
end

// Zipf stream with watermarks from sources 0 to sources-1 and a few faults of every kind
function automatic gtw_stream_traffic make_stream(int unsigned key_count, real exponent, longint unsigned events,
                                                  int unsigned sources, longint unsigned origin);
  gtw_stream_traffic stream = new();
  make_hh_keys(key_count, NUM_BANKS, stream.keys);
  stream.make_zipf(exponent);
  stream.events_left = events;
  stream.time_base = origin;
  stream.cycle_base = cycle + 1;
  stream.jitter = 40;
  stream.start_watermarks(sources, 128, cycle + 1);
  return stream;
endfunction

task automatic test_smoke();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] heavy[$];
  bit [31:0] light[$];
  int unsigned heavy_counts[$] = '{80, 64, 50, 41, 33, 26, 21, 12};
  int unsigned light_counts[$];
  deadline = cycle + 400_000;
  cfg.origin = 10_000;
  cfg.window_len = 1_000;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 20;
  cfg.top_k = 6;
  make_hh_keys(8, NUM_BANKS, heavy);
  make_hh_keys(48, NUM_BANKS, light);
  foreach (light[index]) light_counts.push_back($urandom_range(5, 1));
  wait_init();
  start_run(cfg);
  model.check_latency = 1;
  model.check_drain_count = 1;

  // Pane 0 with heavy and light keys and one reject of each reason
  $display("smoke: pane 0");
  push_events(script, heavy, heavy_counts, cfg.start_of(0), cfg.window_len);
  push_events(script, light, light_counts, cfg.start_of(0), cfg.window_len);
  push_rejects(script, cfg.start_of(0) + 10);
  send_script(script);
  script.push_lane(1, make_watermark(5, cfg.start_of(4)));
  close_pane(cfg, 0, 0, 3);
  expect_cur_pane(1, "after the first close");

  // Pane 1 with the heavy keys in another order, and one late event for pane 0
  $display("smoke: pane 1");
  heavy_counts.reverse();
  push_events(script, heavy, heavy_counts, cfg.start_of(1), cfg.window_len);
  push_events(script, light, light_counts, cfg.start_of(1), cfg.window_len);
  script.push_lane(2, make_event(TYPE_CLICK, 3, heavy[0], cfg.start_of(1) - 1, 77));
  send_script(script);
  close_pane(cfg, 1, 0, 3);

  // Pane 2 is drained, with the empty pane 3 whose report clears its slot
  $display("smoke: pane 2");
  push_events(script, heavy, heavy_counts, cfg.start_of(2), cfg.window_len);
  send_script(script);
  finish_run();

  expect_listed(0, heavy[0], 1, "heaviest key of pane 0");
  expect_listed(1, heavy[0], 1, "heaviest key over panes 0 and 1");
  expect_report(0, 6, 0, 20, "pane 0");
  expect_report(1, 6, 0, 20, "pane 1");
  expect_report(3, -1, 0, 20, "drained pane 3");
  expect_counter(HH_CNT_PANES_CLOSED, 4);
  expect_counter(HH_CNT_FORCE_CLOSES, 0);
  expect_counter(HH_CNT_SKIP_AHEADS, 0);
  expect_counter(HH_CNT_EVENTS_LATE, 1);
  expect_counter(HH_CNT_EVENTS_EARLY, 0);
  expect_counter(HH_CNT_REJECT_KEEP, 1);
  expect_counter(HH_CNT_REJECT_VERSION, 1);
  expect_counter(HH_CNT_REJECT_TYPE, 1);
  expect_counter(HH_CNT_REJECT_RESERVED, 1);
  expect_counter(HH_CNT_WM_IGNORED, 1);
  expect_counter(HH_CNT_WM_ACCEPTED, 8);
  expect_counter(HH_CNT_REFUSALS, 0);
  expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);
  print_measured("smoke");
  run_groupby();
endtask

task automatic test_registers();
  hh_config cfg = new();
  gtw_script_traffic script = new();
  bit [31:0] value;
  bit [31:0] high;
  bit [1:0] response;
  longint unsigned wide;
  counters_t counter;
  bit [31:0] keys[$];
  int unsigned counts[$] = '{12, 9, 7};
  bit [ADDR_W-1:0] unmapped[10] = '{12'h018, 12'h01C, 12'h064, 12'h078, 12'h07C, 12'h090, 12'h0F0, 12'h1C0, 12'h7FC,
                                    12'hFFC};
  bit [ADDR_W-1:0] read_only[12] = '{REG_ID, REG_VERSION, REG_PARAMS, REG_PARAMS_1, REG_STATUS, REG_CUR_PANE,
                                     REG_CUR_START_LO, REG_EFF_WM_HI, REG_SOURCE_ACTIVE_0, REG_QUEUE_PEAK + 12'h4,
                                     REG_COUNTER, REG_COUNTER + 12'h0BC};
  bit [ADDR_W-1:0] config_regs[12] = '{REG_PANE_LEN_LO, REG_PANE_LEN_HI, REG_ORIGIN_LO, REG_ORIGIN_HI, REG_LATENESS_LO,
                                       REG_LATENESS_HI, REG_TICK_PERIOD, REG_IDLE_TIMEOUT, REG_SOURCE_ENABLE_0,
                                       REG_SOURCE_ENABLE_1, REG_PANES, REG_WEIGHT_SEL};
  deadline = cycle + 300_000;
  make_hh_keys(3, NUM_BANKS, keys);
  wait_init();

  // Identification and reset values
  $display("registers: reset values");
  expect_read(REG_ID, HH_ID_VALUE, "ID");
  expect_read(REG_VERSION, HH_VERSION_VALUE, "VERSION");
  expect_read(REG_PARAMS, HH_PARAMS_VALUE, "PARAMS");
  expect_read(REG_PARAMS_1, HH_PARAMS_1_VALUE, "PARAMS_1");
  expect_read(REG_ID | 12'h3, HH_ID_VALUE, "ID at an unaligned address");
  expect_read(REG_CTRL, 0, "CTRL");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE, "STATUS after the sketch clear");
  foreach (config_regs[index]) begin
    bit [31:0] expected = 0;
    case (config_regs[index])
      REG_TICK_PERIOD: expected = 32'h1000;
      REG_IDLE_TIMEOUT: expected = 32'h100;
      REG_SOURCE_ENABLE_0, REG_SOURCE_ENABLE_1: expected = '1;
      REG_PANES: expected = 1;
      REG_WEIGHT_SEL: expected = 3;
      default: expected = 0;
    endcase
    expect_read(config_regs[index], expected, $sformatf("register %h", config_regs[index]));
  end
  expect_read(REG_CUR_PANE, 0, "CUR_PANE");
  expect_read(REG_CUR_START_LO, 0, "CUR_START_LO");
  expect_read(REG_CUR_START_HI, 0, "CUR_START_HI");
  expect_read(REG_EFF_WM_LO, 0, "EFF_WM_LO");
  expect_read(REG_EFF_WM_HI, 0, "EFF_WM_HI");
  expect_read(REG_SOURCE_ACTIVE_0, '1, "SOURCE_ACTIVE_0");
  expect_read(REG_SOURCE_ACTIVE_1, '1, "SOURCE_ACTIVE_1");
  expect_read(REG_THRESHOLD, 32'h100, "THRESHOLD");
  expect_read(REG_TOP_K, 32, "TOP_K");
  for (int unsigned lane = 0; lane < NUM_LANES; lane++)
    expect_read(REG_QUEUE_PEAK + 12'(4 * lane), 0, $sformatf("QUEUE_PEAK_%0d", lane));
  read_counters(counter);
  foreach (counter[index])
    if (counter[index] != 0) tb_error($sformatf("%s reads %0d after reset", hh_counter_name(index), counter[index]));

  // Unmapped and read-only addresses
  $display("registers: errors");
  foreach (unmapped[index]) begin
    reg_read(unmapped[index], value, response);
    expect_response(response, RESP_SLVERR, $sformatf("read of unmapped %h", unmapped[index]));
    if (value != 0) tb_error($sformatf("read of unmapped %h returned %h", unmapped[index], value));
    reg_write(unmapped[index], 32'h1234_5678, response);
    expect_response(response, RESP_SLVERR, $sformatf("write of unmapped %h", unmapped[index]));
  end
  foreach (read_only[index]) begin
    reg_write(read_only[index], '1, response);
    expect_response(response, RESP_SLVERR, $sformatf("write of read-only %h", read_only[index]));
  end
  expect_read(REG_ID, HH_ID_VALUE, "ID after a write");
  expect_read(REG_CUR_PANE, 0, "CUR_PANE after a write");

  // Byte strobes and field widths
  $display("registers: strobes and widths");
  reg_write_ok(REG_PANE_LEN_LO, 32'h1122_3344);
  reg_write_strobe(REG_PANE_LEN_LO, 32'hAABB_CCDD, 4'b0010, response);
  expect_response(response, RESP_OKAY, "strobed write");
  expect_read(REG_PANE_LEN_LO, 32'h1122_CC44, "PANE_LEN_LO after a strobed write");
  reg_write_strobe(REG_ORIGIN_LO, 32'hAABB_CCDD, 4'b0000, response);
  expect_read(REG_ORIGIN_LO, 0, "ORIGIN_LO after a write with no strobe");
  reg_write_ok(REG_PANE_LEN_HI, '1);
  expect_read(REG_PANE_LEN_HI, 32'h0000_FFFF, "PANE_LEN_HI");
  reg_write_ok(REG_ORIGIN_HI, '1);
  expect_read(REG_ORIGIN_HI, 32'h0000_FFFF, "ORIGIN_HI");
  reg_write_ok(REG_LATENESS_HI, '1);
  expect_read(REG_LATENESS_HI, 32'h0000_FFFF, "LATENESS_HI");
  reg_write_ok(REG_TICK_PERIOD, '1);
  expect_read(REG_TICK_PERIOD, 32'h0000_FFFF, "TICK_PERIOD");
  reg_write_ok(REG_IDLE_TIMEOUT, '1);
  expect_read(REG_IDLE_TIMEOUT, 32'h0000_0FFF, "IDLE_TIMEOUT");
  reg_write_ok(REG_PANES, '1);
  expect_read(REG_PANES, 32'h7, "PANES");
  reg_write_ok(REG_WEIGHT_SEL, '1);
  expect_read(REG_WEIGHT_SEL, 32'h3, "WEIGHT_SEL");

  // THRESHOLD and TOP_K limits, with the byte merge
  reg_write(REG_THRESHOLD, 0, response);
  expect_read(REG_THRESHOLD, 32'h100, "THRESHOLD after a write of zero");
  reg_write_strobe(REG_THRESHOLD, 32'h0000_0000, 4'b0010, response);
  expect_read(REG_THRESHOLD, 32'h100, "THRESHOLD after a strobed write that leaves zero");
  reg_write_strobe(REG_THRESHOLD, 32'h5500_0000, 4'b1000, response);
  expect_read(REG_THRESHOLD, 32'h5500_0100, "THRESHOLD after a strobed write");
  reg_write_ok(REG_THRESHOLD, '1);
  expect_read(REG_THRESHOLD, '1, "THRESHOLD at its maximum");
  reg_write_ok(REG_THRESHOLD, 1);
  expect_read(REG_THRESHOLD, 1, "THRESHOLD at one");
  reg_write(REG_TOP_K, 0, response);
  reg_write(REG_TOP_K, 33, response);
  expect_read(REG_TOP_K, 32, "TOP_K after refused writes");
  reg_write_ok(REG_TOP_K, 1);
  expect_read(REG_TOP_K, 1, "TOP_K at one");
  reg_write_ok(REG_TOP_K, 32);
  expect_read(REG_TOP_K, 32, "TOP_K at 32");

  // Refused enables, one reason at a time in the order of the table
  $display("registers: refused enables");
  cfg.window_len = 0;
  cfg.lateness = 0;
  cfg.panes = 0;
  cfg.weight_sel = 0;
  cfg.source_enable = '0;
  write_config(cfg);
  for (int unsigned reason = REFUSE_LENGTH_ZERO; reason <= REFUSE_WEIGHT; reason++) begin
    reg_write(REG_CTRL, CTRL_ENABLE, response);
    expect_response(response, RESP_SLVERR, $sformatf("enable with refusal reason %0d", reason));
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | (reason << STATUS_REFUSE_LSB),
                $sformatf("STATUS after an enable refused for reason %0d", reason));
    expect_read(REG_CTRL, 0, "CTRL after a refused enable");
    case (reason)
      REFUSE_LENGTH_ZERO: begin
        cfg.window_len = 1000;
        cfg.lateness = 1000;
      end
      REFUSE_LATENESS: cfg.lateness = 999;
      REFUSE_NO_SOURCE: begin
        cfg.source_enable = 64'h8000_0000_0000_0000;
        cfg.origin = MAX48 - 3 * cfg.window_len;
      end
      REFUSE_OVERFLOW: cfg.origin = MAX48 - 4 * cfg.window_len;
      REFUSE_PANES: begin
        cfg.panes = 7;
        write_config(cfg);
        reg_write(REG_CTRL, CTRL_ENABLE, response);
        expect_response(response, RESP_SLVERR, "enable with P of 7");
        expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | (REFUSE_PANES << STATUS_REFUSE_LSB),
                    "STATUS after an enable with P of 7");
        cfg.panes = 6;
      end
      default: cfg.weight_sel = 1;
    endcase
    write_config(cfg);
  end

  // The largest origin that fits is accepted and clears REFUSE
  reg_write(REG_CTRL, CTRL_ENABLE, response);
  expect_response(response, RESP_OKAY, "enable with origin + 4 * length at the 48-bit limit");
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED, "STATUS after an accepted enable");
  expect_read(REG_SOURCE_ACTIVE_1, 32'h8000_0000, "SOURCE_ACTIVE_1");
  expect_read(REG_SOURCE_ACTIVE_0, 0, "SOURCE_ACTIVE_0");
  reg_read_wide(REG_CUR_START_LO, wide);
  if (wide != cfg.origin) tb_error($sformatf("CUR_START reads %h, expected %h", wide, cfg.origin));
  reg_write_ok(REG_CTRL, 0);
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE, "STATUS after disable");

  // A run with a 48-bit origin
  $display("registers: enabled engine");
  cfg = new();
  cfg.origin = 48'h1234_8765_4321;
  cfg.window_len = 48'h1_0000_0000;
  cfg.lateness = 10;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'h3;
  cfg.panes = 2;
  cfg.threshold = 5;
  cfg.top_k = 4;
  start_run(cfg);
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_ENABLED, "STATUS of an enabled empty engine");
  reg_read_ok(REG_CUR_START_LO, value);
  reg_read_ok(REG_ID, high);
  reg_read_ok(REG_CUR_START_HI, high);
  wide = {high[15:0], value};
  if (wide != cfg.origin) tb_error($sformatf("CUR_START reads %h with a read between its halves, expected %h", wide,
                                             cfg.origin));
  expect_read(REG_SOURCE_ACTIVE_0, 32'h3, "SOURCE_ACTIVE_0 after enable");
  expect_read(REG_SOURCE_ACTIVE_1, 0, "SOURCE_ACTIVE_1 after enable");
  expect_eff_wm(0, "after enable");

  // Configuration and drain are refused while enabled, THRESHOLD and TOP_K are not
  foreach (config_regs[index]) begin
    reg_read_ok(config_regs[index], value);
    reg_write(config_regs[index], value ^ 32'h1, response);
    expect_response(response, RESP_SLVERR, $sformatf("configuration write of %h while enabled", config_regs[index]));
    expect_read(config_regs[index], value, $sformatf("register %h after a refused write", config_regs[index]));
  end
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
  expect_response(response, RESP_SLVERR, "drain while enabled");
  reg_write_ok(REG_THRESHOLD, 6);
  reg_write(REG_THRESHOLD, 0, response);
  expect_read(REG_THRESHOLD, 6, "THRESHOLD while enabled");
  reg_write_ok(REG_TOP_K, 5);
  reg_write(REG_TOP_K, 33, response);
  expect_read(REG_TOP_K, 5, "TOP_K while enabled");

  // Watermarks above 2^32 and events of pane 0
  push_events(script, keys, counts, cfg.start_of(0), 1000);
  push_watermarks(script, 0, 1, cfg.origin + 48'h8000_0000);
  send_script(script);
  repeat (200) @(negedge clk);
  reg_read_ok(REG_EFF_WM_LO, value);
  reg_read_ok(REG_STATUS, high);
  reg_read_ok(REG_EFF_WM_HI, high);
  wide = {high[15:0], value};
  if (wide != cfg.origin + 48'h8000_0000) tb_error($sformatf("EFF_WM reads %h, expected %h", wide,
                                                             cfg.origin + 48'h8000_0000));
  reg_read_ok(REG_COUNTER + 12'(8 * HH_CNT_EVENTS_IN), value);
  if (value != 28) tb_error($sformatf("EVENTS_IN_LO reads %0d, expected 28", value));
  read_status(value);
  if ((value & (STATUS_DATA | STATUS_IDLE)) != STATUS_DATA)
    tb_error($sformatf("STATUS reads %h with data in pane 0", value));

  // Disabled but holding data: not idle, so configuration writes are still refused
  reg_write_ok(REG_CTRL, 0);
  ingest_on = 0;
  repeat (SETTLE_CYCLES) @(negedge clk);
  read_status(value);
  if ((value & (STATUS_ENABLED | STATUS_IDLE | STATUS_DATA)) != STATUS_DATA)
    tb_error($sformatf("STATUS reads %h on a disabled engine with data", value));
  reg_write(REG_PANE_LEN_LO, 500, response);
  expect_response(response, RESP_SLVERR, "configuration write while disabled with data");
  reg_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, response);
  expect_response(response, RESP_SLVERR, "drain with enable in the same write");
  expect_read(REG_CTRL, 0, "CTRL after a refused drain");
  finish_run();
  expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE | STATUS_DRAIN_DONE, "STATUS after the drain");
  expect_read(REG_CTRL, 0, "CTRL after the drain");
  expect_counter(HH_CNT_EVENTS_IN, 28);
  expect_counter(HH_CNT_WM_ACCEPTED, 2);
  expect_counter(HH_CNT_REPORTS, 2);

  // Configuration writes are taken again once idle, and counters and peaks clear
  reg_write_ok(REG_PANE_LEN_LO, 500);
  expect_read(REG_PANE_LEN_LO, 500, "PANE_LEN_LO after the drain");
  for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
    reg_read_ok(REG_QUEUE_PEAK + 12'(4 * lane), value);
    $display("registers: QUEUE_PEAK_%0d reads %h before CLEAR_PEAK", lane, value);
  end
  reg_write_ok(REG_CTRL, CTRL_CLEAR_COUNT | CTRL_CLEAR_PEAK);
  expect_read(REG_CTRL, 0, "CTRL after CLEAR_COUNT and CLEAR_PEAK");
  read_counters(counter);
  foreach (counter[index])
    if (counter[index] != 0)
      tb_error($sformatf("%s reads %0d after CLEAR_COUNT", hh_counter_name(index), counter[index]));
  for (int unsigned lane = 0; lane < NUM_LANES; lane++)
    expect_read(REG_QUEUE_PEAK + 12'(4 * lane), 0, $sformatf("QUEUE_PEAK_%0d after CLEAR_PEAK", lane));
  run_groupby();
endtask

// Traffic cut by a reset, an access and an ingest attempt in the first cycle after it, and a clean
// run that must not see any count from before the reset
task automatic test_reset_traffic();
  hh_config cfg = new();
  gtw_stream_traffic stream;
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  int unsigned counts[$];
  bit [31:0] value;
  counters_t counter;
  int unsigned waited;
  bit read_taken;
  bit address_taken;
  bit data_taken;
  bit ingest_taken;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 1_500;
  cfg.lateness = 100;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hF;
  cfg.panes = 2;
  cfg.threshold = 8;
  cfg.top_k = 32;
  make_hh_keys(24, NUM_BANKS, keys);
  foreach (keys[index]) counts.push_back($urandom_range(20, 1));
  wait_init();

  for (int unsigned round = 0; round < 2; round++) begin
    // Traffic that is cut by a reset, the second time while a report waits for the output
    $display("reset: traffic before reset %0d", round);
    start_run(cfg);
    stream = new();
    stream.keys = keys;
    stream.make_zipf(1.0);
    stream.events_left = 1_000_000;
    stream.time_base = cfg.origin;
    stream.cycle_base = cycle + 1;
    stream.start_watermarks(4, 200, cycle + 1);
    traffic = stream;
    source_run = 1;
    if (round == 1) begin
      wait_handover(1, 20_000);
      sink_hold = 1;
    end
    repeat (round == 0 ? 3_000 : 300) @(negedge clk);
    rst_n = 1'b0;
    model.note_reset(cycle);
    ingest_on = 0;
    repeat (6) @(negedge clk);
    source_run = 0;
    sink_hold = 0;
    foreach (source_pending[port]) source_pending[port] = 0;

    // Release reset with a register access and an offered beat in its first cycle: a read of ID,
    // then a configuration write that must be refused because the sketch clear has not finished
    foreach (source_pending[port]) begin
      s_tdata[port] = {make_event(TYPE_IMPRESSION, 0, keys[0], 10, 1), make_event(TYPE_CLICK, 0, keys[1], 10, 1)};
      s_tkeep[port] = '1;
      s_tvalid[port] = 1'b1;
      source_pending[port] = 1;
    end
    rst_n = 1'b1;
    expect_not_ready = 1;
    clear_measurements();
    if (round == 0) begin
      axil_araddr = REG_ID;
      axil_arvalid = 1'b1;
    end else begin
      axil_awaddr = REG_PANE_LEN_LO;
      axil_awvalid = 1'b1;
      axil_wdata = 32'h55;
      axil_wstrb = 4'hF;
      axil_wvalid = 1'b1;
    end
    waited = 0;
    ingest_taken = 0;
    forever begin
      #(SAMPLE_DELAY);
      read_taken = axil_arvalid && axil_arready;
      address_taken = axil_awvalid && axil_awready;
      data_taken = axil_wvalid && axil_wready;
      if (s_tready !== '0) ingest_taken = 1;
      if (axil_rvalid) begin
        if (axil_rdata != HH_ID_VALUE || axil_rresp != RESP_OKAY)
          tb_error($sformatf("read of ID in the first cycle after reset returned %h response %0d", axil_rdata,
                             axil_rresp));
        break;
      end
      if (axil_bvalid) begin
        if (axil_bresp != RESP_SLVERR)
          tb_error($sformatf("configuration write before the sketch clear got response %0d", axil_bresp));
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
    if (ingest_taken) tb_error("an ingest beat was taken before the sketch clear");
    read_status(value);
    if (value != 32'h0000_00F0)
      tb_error($sformatf("STATUS reads %h right after reset, expected its reset value F0", value));
    if (round == 1) expect_read(REG_PANE_LEN_LO, 0, "PANE_LEN_LO written before the sketch clear");

    // Everything is back to its reset value and the ports stay closed
    wait_init();
    foreach (source_pending[port]) source_pending[port] = 0;
    repeat (2) @(negedge clk);
    expect_read(REG_CTRL, 0, "CTRL after reset");
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE, "STATUS after the sketch clear");
    expect_read(REG_CUR_PANE, 0, "CUR_PANE after reset");
    expect_read(REG_THRESHOLD, 32'h100, "THRESHOLD after reset");
    expect_read(REG_TOP_K, 32, "TOP_K after reset");
    // The offered beat counts as back-pressure while the ports are not ready
    read_counters(counter);
    foreach (counter[index]) begin
      longint unsigned expected = 0;
      if (index == HH_CNT_BACKPRESSURE_PORT0) expected = backpressure_cycles[0];
      if (index == HH_CNT_BACKPRESSURE_PORT1) expected = backpressure_cycles[1];
      if (counter[index] != expected)
        tb_error($sformatf("%s reads %0d after reset, expected %0d", hh_counter_name(index), counter[index], expected));
    end
    if (backpressure_cycles[0] == 0) tb_error("the beat offered after reset was never held");
    repeat (100) @(negedge clk);
    expect_not_ready = 0;

    // A fresh run over the same keys counts exactly
    $display("reset: fresh run after reset %0d", round);
    start_run(cfg);
    push_events(script, keys, counts, cfg.start_of(0), cfg.window_len);
    send_script(script);
    close_pane(cfg, 0, 0, 3);
    push_events(script, keys, counts, cfg.start_of(1), cfg.window_len);
    send_script(script);
    close_pane(cfg, 1, 0, 3);
    finish_run();
    expect_counter(HH_CNT_EVENTS_IN, 2 * counts.sum());
    expect_counter(HH_CNT_EVENTS_LATE, 0);
    foreach (keys[index]) if (2 * counts[index] >= cfg.threshold) expect_listed(1, keys[index], 1, "after reset");
  end
  run_groupby();
endtask

// Random TREADY and long stalls of the report stream under a Zipf stream with faults
task automatic test_output_backpressure();
  hh_config cfg = new();
  gtw_stream_traffic stream;
  deadline = cycle + 1_500_000;
  cfg.origin = 48'h0000_8000_0000_1234;
  cfg.window_len = 1_500;
  cfg.lateness = 200;
  cfg.idle_timeout = 0;
  cfg.source_enable = 64'hFF;
  cfg.panes = 3;
  cfg.threshold = 20;
  cfg.top_k = 10;
  wait_init();
  start_run(cfg);
  stream = make_stream(1_000, 1.2, 30_000, 8, cfg.origin);
  stream.late_ppm = 20_000;
  stream.late_offset = 4_000;
  stream.early_ppm = 5_000;
  stream.early_offset = 20_000;
  stream.absent_ppm = 20_000;
  stream.keep_fault_ppm = 1_000;
  stream.version_fault_ppm = 500;
  stream.type_fault_ppm = 500;
  stream.reserved_fault_ppm = 500;
  sink_probability = 0.6;
  sink_stall_ppm = 300;
  sink_stall_cycles = 1_500;
  $display("output back-pressure: 30000 events with a slow report stream, K rewritten at random and T raised");
  fork
    run_traffic(stream, 1_000_000);
    while (!stream.finished()) begin
      repeat ($urandom_range(900, 300)) @(negedge clk);
      if (stream.finished()) break;
      if ($urandom_range(7) == 0)
        reg_write_ok(REG_THRESHOLD, 32'(model.threshold_log.current() + $urandom_range(4, 1)));
      else
        reg_write_ok(REG_TOP_K, $urandom_range(HH_TOPK_MAX, 4));
    end
  join
  finish_run(1_000_000);
  sink_probability = 1.0;
  sink_stall_ppm = 0;
  if (last_counters[HH_CNT_EVENTS_LATE] == 0 || last_counters[HH_CNT_EVENTS_EARLY] == 0)
    tb_error("the test made no late or no early event");
  if (last_counters[HH_CNT_RESULT_RECORDS] < 50) tb_error("the test wrote fewer than 50 results");
  $display("MEASURED output_backpressure records=%0d backpressure=%0d/%0d", output_records,
           last_counters[HH_CNT_BACKPRESSURE_PORT0], last_counters[HH_CNT_BACKPRESSURE_PORT1]);
  print_measured("output_backpressure");
  run_groupby();
endtask

// P of 1, 3 and 6 over many panes, with each weight select
task automatic test_p_sweep();
  int unsigned panes[3] = '{1, 3, 6};
  int unsigned weights[3] = '{3, 1, 2};
  deadline = cycle + 1_500_000;
  wait_init();
  foreach (panes[index]) begin
    hh_config cfg = new();
    gtw_stream_traffic stream;
    cfg.origin = 1_000 * index;
    cfg.window_len = 1_500;
    cfg.lateness = 150;
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'hF;
    cfg.panes = panes[index];
    cfg.weight_sel = weights[index];
    cfg.threshold = 12 * panes[index];
    cfg.top_k = 16;
    $display("p_sweep: P %0d, weight select %0d", cfg.panes, cfg.weight_sel);
    start_run(cfg);
    model.check_latency = 1;
    model.check_drain_count = 1;
    stream = make_stream(600, 1.1, 36_000, 4, cfg.origin);
    stream.click_ppm = (cfg.weight_sel == 2) ? 400_000 : 100_000;
    stream.late_ppm = 2_000;
    stream.late_offset = 4_000;
    run_traffic(stream, 400_000);
    finish_run();
    if (last_counters[HH_CNT_REPORTS] < 12) tb_error($sformatf("P %0d run wrote only %0d reports", cfg.panes,
                                                               last_counters[HH_CNT_REPORTS]));
    if (last_counters[HH_CNT_RESULT_RECORDS] == 0) tb_error($sformatf("P %0d run wrote no result", cfg.panes));
    expect_counter(HH_CNT_INCOMPLETE_REPORTS, 0);
    print_measured($sformatf("p_sweep_p%0d", cfg.panes));
  end
  run_groupby();
endtask
