// Basic, user pattern, estimator range, record check and reset tests

// A few campaigns and users in one window, with export off and then on
task automatic test_basic();
  du_config cfg;
  gtw_script_traffic script = new();
  int unsigned campaigns[6] = '{0, 1, 5, 517, 1022, 1023};
  int unsigned sizes[6] = '{1, 2, 10, 100, 700, 3000};
  bit [63:0] users[6][$];
  deadline = cycle + 200_000;

  // Identification and sizes
  expect_read(REG_ID, DU_ID_VALUE, "ID");
  expect_read(REG_VERSION, DU_VERSION_VALUE, "VERSION");
  expect_read(REG_PARAMS, DU_PARAMS_VALUE, "PARAMS");
  expect_read(REG_PARAMS_1, DU_PARAMS_1_VALUE, "PARAMS_1");
  expect_read(REG_TYPE_SEL, 3, "TYPE_SEL after reset");
  expect_read(REG_EXPORT, 0, "EXPORT after reset");
  foreach (users[index]) make_users(sizes[index], NUM_BANKS, users[index]);
  wait_init();

  for (int unsigned round = 0; round < 2; round++) begin
    longint unsigned expected_exports = round * DU_CAMPAIGNS * DU_EXPORT_BEATS;
    cfg = du_steps::default_config();
    cfg.export_on = round;
    $display("basic: export %0d, %0d campaigns in window 0", round, $size(campaigns));
    start_run(cfg);
    foreach (campaigns[index]) push_users(script, campaigns[index], users[index], cfg.start_of(0), 5_000, 2);
    run_traffic(script, 20_000);
    close_window(cfg, 0, 0, 3);
    expect_read(REG_CUR_WINDOW, 1, "CUR_WINDOW after the close");
    expect_read(REG_CUR_START_LO, 32'(cfg.start_of(1)), "CUR_START_LO after the close");
    expect_read(REG_EFF_WM_LO, 32'(cfg.start_of(1) + cfg.lateness), "EFF_WM_LO after the close");
    finish_run();
    print_measured($sformatf("basic_export%0d", round));
    expect_exact($sformatf("basic export %0d", round), $size(campaigns));
    expect_counter(DU_CNT_RESULT_RECORDS, $size(campaigns));
    expect_counter(DU_CNT_EXPORT_BEATS, expected_exports);
    expect_counter(DU_CNT_WINDOW_END_RECORDS, 1);
    expect_counter(DU_CNT_EVENTS_COUNTED, 2 * 3813);
    expect_counter(DU_CNT_EVENTS_LATE, 0);
  end
  run_groupby();
endtask

// Sequential, strided and random user IDs in several campaigns, exact against the model
task automatic test_user_patterns();
  du_config cfg = du_steps::default_config();
  gtw_script_traffic script = new();
  bit [63:0] strides[5] = '{64'h1, 64'h100, 64'h1_0000, 64'h1_0000_0000, 64'h0100_0000_0000_0000};
  int unsigned sizes[3] = '{64, 700, 4000};
  int unsigned campaign = 0;
  deadline = cycle + 300_000;
  cfg.export_on = 1;
  wait_init();
  start_run(cfg);

  // Strided users from zero and from a random base, at three sizes
  foreach (strides[stride_index]) begin
    foreach (sizes[size_index]) begin
      bit [63:0] users[$];
      bit [63:0] base = (size_index == 1) ? {$urandom, $urandom} : 64'h0;
      for (int unsigned index = 0; index < sizes[size_index]; index++) users.push_back(base + strides[stride_index] * index);
      push_users(script, campaign, users, cfg.start_of(0), cfg.window_len - 1_000);
      campaign += 37;
    end
  end

  // Random users, and users that differ in one bit only
  foreach (sizes[size_index]) begin
    bit [63:0] users[$];
    make_users(sizes[size_index], NUM_BANKS, users);
    push_users(script, campaign, users, cfg.start_of(0), cfg.window_len - 1_000);
    campaign += 37;
  end
  begin
    bit [63:0] users[$];
    bit [63:0] base = {$urandom, $urandom};
    for (int unsigned bit_index = 0; bit_index < 64; bit_index++) users.push_back(base ^ (64'h1 << bit_index));
    users.push_back(base);
    users.push_back('0);
    users.push_back('1);
    push_users(script, campaign, users, cfg.start_of(0), cfg.window_len - 1_000, 3);
  end
  $display("user_patterns: %0d campaigns with sequential, strided and random users", campaign / 37 + 1);
  source_probability = '{1.0, 1.0};
  run_traffic(script, 100_000);
  source_probability = '{0.5, 0.5};
  close_window(cfg, 0, 0, 3);
  finish_run();
  print_measured("user_patterns");
  expect_exact("user_patterns", campaign / 37 + 1);
  run_groupby();
endtask

// Campaigns near the switch to linear counting, registers set through chosen users, and saturated estimates
task automatic test_linear_counting();
  localparam int unsigned NEAR_FIRST = 560;
  localparam int unsigned NEAR_LAST = 760;
  localparam int unsigned NEAR_STEP = 8;
  localparam int unsigned SHAPED = 96;
  du_config cfg = du_steps::default_config();
  gtw_script_traffic script = new();
  int unsigned campaign = 0;
  int unsigned campaigns_used = 0;
  int unsigned expected_linear = 0;
  int unsigned expected_saturated = 0;
  bit [RECORD_W-1:0] records[$];
  deadline = cycle + 300_000;
  cfg.export_on = 1;
  wait_init();
  start_run(cfg);

  // Distinct users around 5m/2
  for (int unsigned count = NEAR_FIRST; count <= NEAR_LAST; count += NEAR_STEP) begin
    bit [63:0] users[$];
    make_users(count, NUM_BANKS, users);
    push_users(script, campaign, users, cfg.start_of(0), cfg.window_len - 1_000);
    campaign++;
  end
  for (int unsigned count = 1; count <= 4; count++) begin
    bit [63:0] users[$];
    make_users(count, NUM_BANKS, users);
    push_users(script, campaign, users, cfg.start_of(0), cfg.window_len - 1_000, 5);
    campaign++;
  end

  // Registers chosen one by one: V zero registers and low ranks elsewhere put E near the switch. Their
  // users are few and chosen, so they stay out of the error figures.
  for (int unsigned shaped = 0; shaped < SHAPED; shaped++) begin
    du_registers_t registers;
    int unsigned zeros;
    bit [127:0] z;
    longint unsigned estimate;
    int unsigned flags;
    int unsigned empty = $urandom_range(40, 2);
    int unsigned rank_top = $urandom_range(5, 2);
    foreach (registers[index]) registers[index] = 6'($urandom_range(rank_top, 1));
    for (int unsigned index = 0; index < empty; index++) registers[$urandom_range(DU_M - 1)] = 0;
    du_summary(registers, zeros, z);
    du_estimate(zeros, z, estimate, flags);
    model.error_excluded[campaign] = 1;
    if (flags & FLAG_DU_LINEAR) expected_linear++;
    foreach (registers[index])
      if (registers[index] != 0)
        records.push_back(make_du_event(TYPE_IMPRESSION, 1, 16'(campaign), du_user_for(index, registers[index]),
                                        cfg.start_of(0) + $urandom_range(10_000)));
    campaign++;
  end

  // Uniform high registers for estimates near and above 2^32, and the largest rank
  begin
    int unsigned ranks[5] = '{23, 24, 25, 40, DU_RANK_MAX};
    foreach (ranks[position]) begin
      du_registers_t registers;
      int unsigned zeros;
      bit [127:0] z;
      longint unsigned estimate;
      int unsigned flags;
      foreach (registers[index]) registers[index] = 6'(ranks[position] - ((position == 1 && index % 2 == 0) ? 1 : 0));
      du_summary(registers, zeros, z);
      du_estimate(zeros, z, estimate, flags);
      model.error_excluded[campaign] = 1;
      if (flags & FLAG_DU_SATURATED) expected_saturated++;
      $display("linear_counting: campaign %0d with registers near %0d gives %0d (flags %0h)", campaign,
               ranks[position], estimate, flags);
      foreach (registers[index])
        records.push_back(make_du_event(TYPE_CLICK, 2, 16'(campaign), du_user_for(index, registers[index]),
                                        cfg.start_of(0) + $urandom_range(10_000)));
      campaign++;
    end
  end
  push_records(script, records);
  campaigns_used = campaign;
  $display("linear_counting: %0d campaigns, %0d shaped ones expected in linear counting", campaigns_used,
           expected_linear);
  source_probability = '{1.0, 1.0};
  run_traffic(script, 100_000);
  source_probability = '{0.5, 0.5};
  close_window(cfg, 0, 0, 3);
  finish_run();
  print_measured("linear_counting");
  expect_exact("linear_counting", campaigns_used);
  expect_counter(DU_CNT_SATURATIONS, expected_saturated);
  if (expected_saturated == 0) tb_error("linear_counting: no saturated estimate was planned");
  if (model.out_linear == 0 || model.out_linear + model.out_saturated >= campaigns_used)
    tb_error($sformatf("linear_counting: %0d of %0d results in linear counting, both sides of the switch are needed",
                       model.out_linear, campaigns_used));
  $display("MEASURED linear_counting shaped_linear=%0d results_linear=%0d results_hll=%0d results_saturated=%0d",
           expected_linear, model.out_linear, campaigns_used - model.out_linear - model.out_saturated,
           model.out_saturated);
  run_groupby();
endtask

// Version 1 events, campaigns out of range, filtered types and rejects mixed into counted traffic
task automatic test_mixed_checks();
  du_config cfg;
  gtw_reject_set rejects;
  du_stream_traffic stream;
  gtw_script_traffic script = new();
  bit [1:0] response;
  bit [31:0] status;
  deadline = cycle + 400_000;
  wait_init();

  // An enable with no type selected is refused
  cfg = du_steps::default_config();
  cfg.type_sel = 0;
  write_config(cfg);
  reg_write_strobe(REG_CTRL, CTRL_ENABLE, 4'hF, response);
  if (response != RESP_SLVERR) tb_error($sformatf("enable with TYPE_SEL zero got response %0d", response));
  read_status(status);
  if (status[10:8] != REFUSE_TYPE_SEL || status[1])
    tb_error($sformatf("STATUS reads %h after the enable with TYPE_SEL zero", status));

  for (int unsigned type_sel = 1; type_sel <= 3; type_sel++) begin
    cfg = du_steps::default_config();
    cfg.type_sel = type_sel;
    cfg.export_on = type_sel == 2;
    $display("mixed_checks: TYPE_SEL %0d", type_sel);
    start_run(cfg);

    // Every reject reason, then a stream with version 1 events, campaigns out of range and faults
    rejects = new();
    rejects.build(cfg.start_of(0) + 700, cfg.start_of(1) + cfg.lateness + 5, 4);
    script.push_shuffled(rejects.records, rejects.keeps);
    run_traffic(script, 20_000);
    stream = new();
    stream.events_left = 12_000;
    stream.time_base = cfg.start_of(0) + 1_000;
    stream.cycle_base = cycle + 1;
    stream.rate = 0;
    stream.time_spread = 15_000;
    stream.click_ppm = 400_000;
    stream.version1_ppm = 50_000;
    stream.range_ppm = 50_000;
    stream.keep_fault_ppm = 10_000;
    stream.version_fault_ppm = 10_000;
    stream.reserved_fault_ppm = 10_000;
    stream.absent_ppm = 100_000;
    for (int unsigned index = 0; index < 40; index++) stream.campaigns.push_back(16'($urandom_range(DU_CAMPAIGNS - 1)));
    stream.campaigns.push_back(16'(DU_CAMPAIGNS - 1));
    stream.user_mode = USERS_POOL;
    make_users(3_000, NUM_BANKS, stream.users);
    source_probability = '{0.8, 0.8};
    run_traffic(stream, 100_000);
    source_probability = '{0.5, 0.5};
    close_window(cfg, 0, 0, 3);
    finish_run();
    print_measured($sformatf("mixed_checks_sel%0d", type_sel));
    if (last_counters[DU_CNT_NO_USER] == 0 || last_counters[DU_CNT_CAMPAIGN_RANGE] == 0 ||
        last_counters[DU_CNT_REJECT_RESERVED] == 0 || last_counters[DU_CNT_REJECT_VERSION] == 0 ||
        last_counters[DU_CNT_REJECT_KEEP] == 0 || last_counters[DU_CNT_REJECT_TYPE] == 0)
      tb_error($sformatf("mixed_checks: some reject reason was never exercised (%s)",
                         du_model::counters_text(last_counters)));
    if ((type_sel != 3) != (last_counters[DU_CNT_FILTERED] != 0))
      tb_error($sformatf("mixed_checks: FILTERED reads %0d with TYPE_SEL %0d", last_counters[DU_CNT_FILTERED],
                         type_sel));
    expect_counter(DU_CNT_EVENTS_LATE, 0);
    expect_exact($sformatf("mixed_checks TYPE_SEL %0d", type_sel), last_counters[DU_CNT_RESULT_RECORDS]);
    $display("MEASURED mixed_checks_sel%0d no_user=%0d campaign_range=%0d filtered=%0d reserved=%0d version=%0d %s",
             type_sel, last_counters[DU_CNT_NO_USER], last_counters[DU_CNT_CAMPAIGN_RANGE],
             last_counters[DU_CNT_FILTERED], last_counters[DU_CNT_REJECT_RESERVED],
             last_counters[DU_CNT_REJECT_VERSION],
             $sformatf("keep=%0d type=%0d", last_counters[DU_CNT_REJECT_KEEP], last_counters[DU_CNT_REJECT_TYPE]));
  end
  run_groupby();
endtask

// Reset under traffic and an access in the first cycle after it, then a clean run
task automatic test_reset_traffic();
  du_config cfg = du_steps::default_config();
  du_stream_traffic stream;
  gtw_script_traffic script = new();
  bit [63:0] users[$];
  bit [31:0] value;
  du_counters_t counter;
  int unsigned waited;
  bit read_taken;
  bit address_taken;
  bit data_taken;
  bit ingest_taken;
  deadline = cycle + 400_000;
  cfg.window_len = 12_000;
  cfg.export_on = 1;
  make_users(400, NUM_BANKS, users);
  wait_init();

  for (int unsigned round = 0; round < 2; round++) begin
    // Traffic cut by a reset, the second time while a flush waits for the output
    $display("reset_traffic: traffic before reset %0d", round);
    start_run(cfg);
    stream = new();
    stream.events_left = 1_000_000;
    stream.time_base = cfg.origin;
    stream.cycle_base = cycle + 1;
    stream.start_watermarks(4, 200, cycle + 1);
    stream.user_mode = USERS_POOL;
    stream.users = users;
    traffic = stream;
    source_run = 1;
    if (round == 1) begin
      wait_handover(0, 40_000);
      repeat (100) @(negedge clk);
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
    // then a configuration write that must be refused because the register clear has not finished
    foreach (source_pending[port]) begin
      s_tdata[port] = {make_du_event(TYPE_IMPRESSION, 0, 16'd3, users[0], 10),
                       make_du_event(TYPE_CLICK, 0, 16'd4, users[1], 10)};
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
      axil_awaddr = REG_WINDOW_LEN_LO;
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
        if (axil_rdata != DU_ID_VALUE || axil_rresp != RESP_OKAY)
          tb_error($sformatf("read of ID in the first cycle after reset returned %h response %0d", axil_rdata,
                             axil_rresp));
        break;
      end
      if (axil_bvalid) begin
        if (axil_bresp != RESP_SLVERR)
          tb_error($sformatf("configuration write before the register clear got response %0d", axil_bresp));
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
    $display("reset_traffic %0d: access in the first cycle after reset answered after %0d cycles", round, waited + 1);
    if (ingest_taken) tb_error("an ingest beat was taken before the register clear");
    read_status(value);
    if (value != 32'h0000_00F0)
      tb_error($sformatf("STATUS reads %h right after reset, expected its reset value F0", value));
    if (round == 1) expect_read(REG_WINDOW_LEN_LO, 0, "WINDOW_LEN_LO written before the register clear");

    // Everything is back to its reset value and the ports stay closed
    begin
      longint unsigned reset_cycle = cycle;
      wait_init();
      $display("MEASURED reset_traffic_%0d init_done_after=%0d cycles", round, cycle - reset_cycle);
    end
    foreach (source_pending[port]) source_pending[port] = 0;
    repeat (2) @(negedge clk);
    expect_read(REG_CTRL, 0, "CTRL after reset");
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_IDLE, "STATUS after the register clear");
    expect_read(REG_CUR_WINDOW, 0, "CUR_WINDOW after reset");
    expect_read(REG_TYPE_SEL, 3, "TYPE_SEL after reset");
    expect_read(REG_EXPORT, 0, "EXPORT after reset");
    read_counters(counter);
    foreach (counter[index]) begin
      longint unsigned expected = 0;
      if (index == DU_CNT_BACKPRESSURE_PORT0) expected = backpressure_cycles[0];
      if (index == DU_CNT_BACKPRESSURE_PORT1) expected = backpressure_cycles[1];
      if (counter[index] != expected)
        tb_error($sformatf("%s reads %0d after reset, expected %0d", du_counter_name(index), counter[index], expected));
    end
    if (backpressure_cycles[0] == 0) tb_error("the beat offered after reset was never held");
    repeat (100) @(negedge clk);
    expect_not_ready = 0;

    // A fresh run counts exactly, so no register kept data from before the reset
    $display("reset_traffic: fresh run after reset %0d", round);
    start_run(cfg);
    for (int unsigned campaign = 0; campaign < 8; campaign++) begin
      bit [63:0] some[$];
      for (int unsigned index = 0; index < 50 * (campaign + 1); index++) some.push_back(users[index % users.size()]);
      push_users(script, campaign * 100, some, cfg.start_of(0), 5_000);
    end
    run_traffic(script, 20_000);
    close_window(cfg, 0, 0, 3);
    finish_run();
    print_measured($sformatf("reset_traffic_%0d", round));
    expect_exact("reset_traffic", 8);
  end
  run_groupby();
endtask
