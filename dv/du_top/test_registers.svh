// Register map test

localparam bit [11:0] REG_MAP_END = 12'h200;
localparam longint unsigned LATCH_ORIGIN = 48'h0001_FFFF_FC00;
localparam longint unsigned LATCH_WINDOW_LEN = 48'h800;
localparam longint unsigned LATCH_WATERMARK = 48'h0001_FFFF_FE00;
localparam int unsigned PEAK_USERS = 600;

// Helpers, kept in a class so that each is compiled once
class register_steps;
  static du_reg_model regs = new();

  // Compare one read with the register model
  static task automatic check_read(bit [ADDR_W-1:0] address, string what);
    bit [31:0] value;
    bit [31:0] expected;
    bit [1:0] response;
    bit [1:0] expected_response = regs.read(address, expected);
    reg_read(address, value, response);
    if (response != expected_response || value != expected)
      tb_error($sformatf("%s: read of %h returned %h response %0d, expected %h response %0d", what, address, value,
                         response, expected, expected_response));
  endtask

  // Compare the response of one write with the register model, which takes its effect
  static task automatic check_write(bit [ADDR_W-1:0] address, bit [31:0] data, bit [3:0] strobe, string what);
    bit [1:0] response;
    bit [1:0] expected = regs.write(address, data, strobe);
    reg_write_strobe(address, data, strobe, response);
    if (response != expected)
      tb_error($sformatf("%s: write of %h with strobes %b to %h got response %0d, expected %0d", what, data, strobe,
                         address, response, expected));
  endtask

  // Read every mapped register in address order, or every word address when all is set
  static task automatic check_map(string what, bit all = 0);
    for (int unsigned address = 0; address < (all ? 4096 : REG_MAP_END); address += 4)
      if (all || du_reg_model::is_mapped(12'(address))) check_read(12'(address), what);
  endtask

  static task automatic check_config(string what);
    for (bit [ADDR_W-1:0] address = REG_WINDOW_LEN_LO; address <= REG_EXPORT; address += 4) check_read(address, what);
  endtask

  // Try every configuration register with random data, as the model decides
  static task automatic try_config(string what);
    for (bit [ADDR_W-1:0] address = REG_WINDOW_LEN_LO; address <= REG_EXPORT; address += 4)
      check_write(address, $urandom, 4'hF, what);
    check_config(what);
  endtask

  // Enable with the configuration as it stands and check the refusal or the start
  static task automatic try_enable(int unsigned reason, string what);
    check_write(REG_CTRL, CTRL_ENABLE, 4'hF, what);
    if (regs.refuse != reason || regs.enabled != (reason == REFUSE_NONE))
      tb_error($sformatf("%s: the register model gives reason %0d, the test expects %0d", what, regs.refuse, reason));
    check_read(REG_STATUS, what);
    check_read(REG_CTRL, what);
  endtask

  // Wait until a watermark or close has passed the close latency with a margin
  static task automatic settle();
    repeat (DU_CLOSE_LATENCY + HANDOVER_LATENCY) @(negedge clk);
  endtask
endclass

// Every register of the map after reset and after an enable, errors, refusals, strobes, the 48-bit latch and
// the queue peaks
task automatic test_registers();
  du_reg_model regs = register_steps::regs;
  du_config cfg;
  du_lane_traffic lanes;
  gtw_script_traffic script = new();
  bit [63:0] users[$];
  int unsigned peak_max = 0;
  deadline = cycle + 400_000;

  // Reset values while the banks clear, and a configuration write that must wait for the clear
  $display("registers: map during the register clear");
  regs.reset();
  register_steps::check_map("during the clear");
  register_steps::check_write(REG_WINDOW_LEN_LO, 32'h1234, 4'hF, "configuration write during the clear");
  register_steps::check_read(REG_WINDOW_LEN_LO, "WINDOW_LEN_LO after a write during the clear");
  wait_init();
  regs.init_done = 1;

  // Every word address after the clear, mapped or not
  $display("registers: every address after the clear");
  register_steps::check_map("after the clear", 1);
  register_steps::check_read(REG_ID | 12'h3, "ID at an unaligned address");
  register_steps::check_read(REG_PARAMS_1 | 12'h1, "PARAMS_1 at an unaligned address");

  // Writes to read-only and unmapped addresses change nothing
  $display("registers: writes to read-only and unmapped addresses");
  for (int unsigned address = 0; address < 4096; address += 4) begin
    if (du_reg_model::is_config(12'(address)) || address == REG_CTRL) continue;
    register_steps::check_write(12'(address), $urandom, 4'(1 + $urandom_range(14)), "read-only or unmapped");
  end
  register_steps::check_write(REG_ID | 12'h2, 32'h0, 4'hF, "write of ID at an unaligned address");
  register_steps::check_map("after the refused writes");

  // Byte strobes, with aging stopped so that the random timeouts cannot retire a source
  $display("registers: byte strobes");
  register_steps::check_write(REG_IDLE_TIMEOUT, 0, 4'hF, "IDLE_TIMEOUT off");
  for (bit [ADDR_W-1:0] address = REG_WINDOW_LEN_LO; address <= REG_EXPORT; address += 4) begin
    if (address == REG_IDLE_TIMEOUT) register_steps::check_write(REG_TICK_PERIOD, 0, 4'hF, "TICK_PERIOD off");
    register_steps::check_write(address, '1, 4'hF, "all ones");
    register_steps::check_read(address, "all ones");
    register_steps::check_write(address, $urandom, 4'hF, "random value");
    register_steps::check_read(address, "random value");
    for (int unsigned strobe = 0; strobe < 16; strobe++) begin
      register_steps::check_write(address, $urandom, 4'(strobe), "strobed write");
      register_steps::check_read(address, "strobed write");
    end
  end
  register_steps::check_write(REG_EXPORT, 1, 4'hF, "EXPORT set");
  register_steps::check_write(REG_EXPORT, 0, 4'hE, "EXPORT cleared without byte 0");
  register_steps::check_read(REG_EXPORT, "EXPORT written without byte 0");
  register_steps::check_write(REG_EXPORT, 32'hFFFF_FF00, 4'hF, "EXPORT cleared in byte 0");
  register_steps::check_write(REG_EXPORT, 32'hFFFF_FFFF, 4'hE, "EXPORT set without byte 0");
  register_steps::check_read(REG_EXPORT, "EXPORT written without byte 0");
  if (regs.config_value[REG_EXPORT] != 0) tb_error("registers: the model changed EXPORT without byte 0");
  register_steps::check_write(REG_IDLE_TIMEOUT, 32'h100, 4'hF, "IDLE_TIMEOUT back");
  register_steps::check_write(REG_TICK_PERIOD, 32'h1000, 4'hF, "TICK_PERIOD back");
  register_steps::check_map("after the strobes");

  // Refusals in the order of the REFUSE table: every later reason stays present until its turn
  $display("registers: refused enables");
  register_steps::check_write(REG_WINDOW_LEN_LO, 0, 4'hF, "length zero");
  register_steps::check_write(REG_WINDOW_LEN_HI, 0, 4'hF, "length zero");
  register_steps::check_write(REG_LATENESS_LO, 5, 4'hF, "lateness");
  register_steps::check_write(REG_LATENESS_HI, 0, 4'hF, "lateness");
  register_steps::check_write(REG_SOURCE_ENABLE_0, 0, 4'hF, "no source");
  register_steps::check_write(REG_SOURCE_ENABLE_1, 0, 4'hF, "no source");
  register_steps::check_write(REG_ORIGIN_LO, '1, 4'hF, "origin at the top");
  register_steps::check_write(REG_ORIGIN_HI, 32'hFFFF, 4'hF, "origin at the top");
  register_steps::check_write(REG_TYPE_SEL, 0, 4'hF, "no type");
  register_steps::try_enable(REFUSE_LENGTH_ZERO, "enable with every reason");
  register_steps::check_write(REG_WINDOW_LEN_LO, 5, 4'hF, "length of 5 ms");
  register_steps::try_enable(REFUSE_LATENESS, "enable with lateness equal to the length");
  register_steps::check_write(REG_LATENESS_LO, 4, 4'hF, "lateness below the length");
  register_steps::try_enable(REFUSE_NO_SOURCE, "enable with no source");
  register_steps::check_write(REG_SOURCE_ENABLE_1, 32'h8000_0000, 4'hF, "source 63");
  register_steps::try_enable(REFUSE_OVERFLOW, "enable with the origin at the top");
  register_steps::check_write(REG_ORIGIN_LO, 32'(MAX48 - 4 * 5 + 1), 4'hF, "origin one past the limit");
  register_steps::try_enable(REFUSE_OVERFLOW, "enable with origin + 4 * length one past 48 bits");
  register_steps::check_write(REG_ORIGIN_LO, 32'(MAX48 - 4 * 5), 4'hF, "origin at the limit");
  register_steps::try_enable(REFUSE_TYPE_SEL, "enable with TYPE_SEL zero");
  register_steps::check_write(REG_TYPE_SEL, 2, 4'hF, "clicks only");
  register_steps::try_enable(REFUSE_NONE, "enable with origin + 4 * length at the 48-bit limit");
  if (regs.cur_start != MAX48 - 4 * 5) tb_error("registers: the model does not start at the origin");

  // Every register of the enabled counter, then writes it must refuse
  $display("registers: map after the enable");
  register_steps::check_map("after the enable");
  register_steps::try_config("configuration write while enabled");
  register_steps::check_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 4'hF, "drain while enabled");
  register_steps::check_write(REG_CTRL, CTRL_ENABLE, 4'hF, "enable while enabled");
  register_steps::check_map("after the refused writes while enabled");

  // Disable and drain the empty counter, which sets DRAIN_DONE alone
  register_steps::check_write(REG_CTRL, 0, 4'hF, "disable");
  register_steps::check_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 4'hF, "drain with enable");
  register_steps::check_read(REG_CTRL, "after the drain with enable");
  register_steps::check_write(REG_CTRL, CTRL_DRAIN, 4'hF, "drain of an empty counter");
  repeat (DRAIN_DONE_LIMIT + 16) @(negedge clk);
  regs.drain_done = 1;
  register_steps::check_map("after the drain");

  // The 48-bit latch: a high word read after its value moved returns the high word of the low read
  $display("registers: 48-bit latch of EFF_WM and CUR_START");
  cfg = du_steps::default_config();
  cfg.origin = LATCH_ORIGIN;
  cfg.window_len = LATCH_WINDOW_LEN;
  cfg.lateness = 16;
  cfg.source_enable = 64'h1;
  start_run(cfg);
  regs.start_run(cfg);
  register_steps::check_map("after the enable of a run");
  register_steps::check_read(REG_EFF_WM_LO, "EFF_WM_LO before the watermark");
  script.push_lane(0, make_du_watermark(0, LATCH_WATERMARK));
  run_traffic(script, 2_000);
  register_steps::settle();
  regs.eff_wm = LATCH_WATERMARK;
  register_steps::check_read(REG_ID, "ID between the halves");
  register_steps::check_read(REG_EFF_WM_HI, "EFF_WM_HI latched before the watermark");
  register_steps::check_read(REG_EFF_WM_LO, "EFF_WM_LO after the watermark");
  register_steps::check_read(REG_EFF_WM_HI, "EFF_WM_HI after the watermark");
  register_steps::check_read(REG_CUR_START_LO, "CUR_START_LO before the close");
  script.push_lane(0, make_du_watermark(0, cfg.start_of(1) + cfg.lateness));
  run_traffic(script, 2_000);
  wait_window_end(0, 5_000);
  register_steps::settle();
  regs.eff_wm = cfg.start_of(1) + cfg.lateness;
  regs.cur_window = 1;
  regs.cur_start = cfg.start_of(1);
  if (regs.cur_start[47:32] == LATCH_ORIGIN[47:32]) tb_error("registers: the close does not move CUR_START_HI");
  register_steps::check_read(REG_CUR_START_HI, "CUR_START_HI latched before the close");
  register_steps::check_read(REG_CUR_START_LO, "CUR_START_LO after the close");
  register_steps::check_read(REG_CUR_START_HI, "CUR_START_HI after the close");
  register_steps::check_read(REG_CUR_WINDOW, "CUR_WINDOW after the close");
  register_steps::check_read(REG_EFF_WM_LO, "EFF_WM_LO after the close");
  register_steps::check_read(REG_EFF_WM_HI, "EFF_WM_HI after the close");

  // Users of one bank on every lane fill its queues, then CLEAR_PEAK clears every peak
  $display("registers: queue peaks and CLEAR_PEAK");
  lanes = new();
  make_users(PEAK_USERS, $urandom_range(NUM_BANKS - 1), users);
  foreach (users[index])
    lanes.push(index % NUM_LANES, make_du_event(TYPE_IMPRESSION, 0, 16'($urandom_range(DU_CAMPAIGNS - 1)), users[index],
                                                cfg.start_of(1) + $urandom_range(32'(cfg.window_len - 1))));
  source_probability = '{1.0, 1.0};
  run_traffic(lanes, 20_000);
  source_probability = '{0.5, 0.5};
  register_steps::settle();
  foreach (regs.queue_peak[lane]) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      regs.queue_peak[lane][8*bank +: 8] = 8'(occupancy_peak[lane][bank]);
      if (occupancy_peak[lane][bank] > peak_max) peak_max = occupancy_peak[lane][bank];
    end
    register_steps::check_read(REG_QUEUE_PEAK + 12'(4 * lane), $sformatf("QUEUE_PEAK_%0d after the burst", lane));
  end
  $display("MEASURED registers queue_peak=%0d", peak_max);
  if (peak_max < 2) tb_error($sformatf("registers: the burst reached a queue peak of only %0d", peak_max));
  register_steps::check_write(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_PEAK, 4'hF, "CLEAR_PEAK");
  for (int unsigned lane = 0; lane < NUM_LANES; lane++)
    register_steps::check_read(REG_QUEUE_PEAK + 12'(4 * lane), $sformatf("QUEUE_PEAK_%0d after CLEAR_PEAK", lane));
  register_steps::check_read(REG_CTRL, "CTRL after CLEAR_PEAK");

  // Configuration writes while enabled, and while disabled with data in a parity
  $display("registers: configuration writes of a counter that is not idle");
  regs.holds_data = 1;
  register_steps::try_config("configuration write while enabled with data");
  stop_run();
  void'(regs.write(REG_CTRL, 0, 4'hF));
  register_steps::check_read(REG_STATUS, "STATUS after the disable with data");
  register_steps::try_config("configuration write while disabled and not idle");
  register_steps::check_write(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 4'hF, "drain with enable while not idle");
  drain_run();
  check_run();
  regs.holds_data = 0;
  regs.drain_done = 1;
  regs.cur_window = 2;
  regs.cur_start = cfg.start_of(2);
  register_steps::check_read(REG_STATUS, "STATUS after the drain");
  register_steps::check_read(REG_CUR_WINDOW, "CUR_WINDOW after the drain");
  register_steps::check_read(REG_CUR_START_LO, "CUR_START_LO after the drain");
  register_steps::check_read(REG_CUR_START_HI, "CUR_START_HI after the drain");
  expect_counter(DU_CNT_EVENTS_COUNTED, PEAK_USERS);
  expect_counter(DU_CNT_WM_ACCEPTED, 2);
  expect_counter(DU_CNT_WINDOW_END_RECORDS, 2);
  expect_exact("registers", last_counters[DU_CNT_RESULT_RECORDS]);
  register_steps::check_write(REG_EXPORT, 1, 4'hF, "configuration write once idle again");
  register_steps::check_config("after the drain");
  run_groupby();
endtask

localparam int unsigned CLEAR_READ_PHASES = 6;
localparam longint unsigned CLEAR_EDGE_SPAN = 16;
localparam int unsigned CLEAR_READS_AFTER = 24;
localparam longint unsigned CLEAR_WORDS = 8_192;
localparam bit [31:0] STATUS_CLEARING = 32'h0000_00F0;

// STATUS read back to back through the register clear after reset, starting one cycle later after each
// reset, so that the reads together fall in every cycle around the end of the clear
task automatic test_status_after_clear();
  bit [31:0] ready = STATUS_INIT_DONE | STATUS_IDLE;
  bit read_low[longint unsigned];
  bit read_high[longint unsigned];
  longint unsigned last_low = 0;
  longint unsigned first_high = NEVER;
  int unsigned reads_total = 0;
  int unsigned missing = 0;
  deadline = cycle + 200_000;
  expect_not_ready = 1;
  for (int unsigned phase = 0; phase < CLEAR_READ_PHASES; phase++) begin
    longint unsigned release_cycle;
    longint unsigned rise = NEVER;
    longint unsigned low_last = 0;
    int unsigned after = 0;
    reset_dut();
    release_cycle = cycle;
    repeat (phase) @(negedge clk);
    while (after < CLEAR_READS_AFTER) begin
      reg_answer_t answer;
      longint unsigned offset;
      bit [31:0] value;
      string what;
      reg_read_raw(REG_STATUS, answer);
      offset = answer.accept_cycle - release_cycle;
      value = answer.data;
      what = $sformatf("status_after_clear: reset %0d, STATUS read %0d cycles after the reset", phase, offset);
      reads_total++;
      if (answer.response != RESP_OKAY) tb_error($sformatf("%s got response %0d", what, answer.response));

      // Before the end of the clear
      if (!value[0]) begin
        read_low[offset] = 1;
        low_last = offset;
        if (rise != NEVER) tb_error($sformatf("%s shows %h, INIT_DONE fell after it was read set", what, value));
        else if (value != STATUS_CLEARING) tb_error($sformatf("%s shows %h during the clear, expected %h", what, value,
                                                              STATUS_CLEARING));
        if (offset > DU_INIT_LIMIT) begin
          tb_error($sformatf("%s: INIT_DONE still low", what));
          break;
        end
        continue;
      end

      // After it, with every field of an idle counter that was never enabled
      read_high[offset] = 1;
      if (rise == NEVER) begin
        rise = offset;
        if (answer.done_cycle + STATUS_LAG - release_cycle < CLEAR_WORDS)
          tb_error($sformatf("%s shows INIT_DONE before %0d words can have been cleared", what, CLEAR_WORDS));
      end
      for (int unsigned parity = 0; parity < 2; parity++)
        if (value[STATUS_PARITY0_LSB + 2 * parity +: 2] == TABLE_STATE_CLEARING)
          tb_error($sformatf("%s shows %h, INIT_DONE with parity %0d clearing", what, value, parity));
      if (!value[2]) tb_error($sformatf("%s shows %h, INIT_DONE high with IDLE low", what, value));
      if (value != ready) tb_error($sformatf("%s shows %h after the clear, expected %h", what, value, ready));
      after++;
    end
    $display("status_after_clear: reset %0d, last read clearing %0d and first read with INIT_DONE %0d cycles after it",
             phase, low_last, rise);
    if (low_last > last_low) last_low = low_last;
    if (rise < first_high) first_high = rise;
  end

  // The clear ends in the same cycle after every reset, and some read fell in each cycle around it
  if (last_low >= first_high)
    tb_error($sformatf("status_after_clear: INIT_DONE read low %0d cycles after a reset and high %0d cycles after another",
                       last_low, first_high));
  for (longint unsigned offset = first_high - CLEAR_EDGE_SPAN; offset <= first_high + CLEAR_EDGE_SPAN; offset++)
    if (!read_low.exists(offset) && !read_high.exists(offset)) missing++;
  if (missing != 0)
    tb_error($sformatf("status_after_clear: %0d cycles within %0d of the end of the clear had no read", missing,
                       CLEAR_EDGE_SPAN));
  expect_not_ready = 0;
  $display("MEASURED status_after_clear reads=%0d resets=%0d last_clearing_read=%0d first_init_done_read=%0d %s",
           reads_total, CLEAR_READ_PHASES, last_low, first_high, $sformatf("unread_cycles_near_edge=%0d", missing));
endtask
