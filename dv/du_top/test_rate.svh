// Line-rate and storm tests

localparam longint unsigned RATE_EVENTS = 200_000;
localparam longint unsigned RATE_WINDOW_LEN = 12_000;
localparam longint unsigned RATE_LATENESS = 500;
localparam longint unsigned RATE_JITTER = 100;
localparam longint unsigned RATE_WM_INTERVAL = 512;
localparam int unsigned RATE_ZIPF_USERS = 65_536;
localparam int unsigned RATE_MIN_WINDOWS = 8;
localparam int unsigned FEW_CAMPAIGNS = 16;
localparam longint unsigned FEW_WINDOW_LEN = 18_000;
localparam int unsigned FEW_MIN_WINDOWS = 6;
localparam longint unsigned STORM_HOT_CYCLES = 10_000;
localparam longint unsigned STORM_BANK_CYCLES = 10_000;
localparam int unsigned STORM_BANK_USERS = 4_096;

// Helpers, kept in a class so that each is compiled once
class rate_steps;
  static task automatic check_queue_peak(string label, output int unsigned peak_max);
    bit [31:0] value;
    peak_max = 0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      reg_read_ok(REG_QUEUE_PEAK + 12'(4 * lane), value);
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (value[8*bank+:8] > peak_max) peak_max = value[8*bank+:8];
        if (value[8*bank+:8] != occupancy_peak[lane][bank])
          tb_error($sformatf("%s: QUEUE_PEAK of lane %0d bank %0d reads %0d, the queue reached %0d", label, lane, bank,
                             value[8*bank+:8], occupancy_peak[lane][bank]));
      end
      $display("MEASURED %s peak_lane%0d=%0d,%0d,%0d,%0d", label, lane, value[7:0], value[15:8], value[23:16],
               value[31:24]);
    end
  endtask

  // Largest queue peak over the runs of a test
  static int unsigned queue_peak_all = 0;

  // One run of 200,000 events at line rate. Campaigns and users are uniform or Zipf, over all campaigns or the
  // first few of a shuffled list.
  static task automatic run(string label, bit zipf_campaigns, bit zipf_users, bit export_on,
                            int unsigned campaigns = DU_CAMPAIGNS, longint unsigned window_len = RATE_WINDOW_LEN,
                            int unsigned min_windows = RATE_MIN_WINDOWS);
    du_config cfg = new();
    du_stream_traffic stream = new();
    longint unsigned start;
    longint unsigned backpressure;
    longint unsigned offered;
    int unsigned peak_max;
    real share;
    string name = $sformatf("%s_export%0d", label, export_on);
    cfg.origin = 1_000_000;
    cfg.window_len = window_len;
    cfg.lateness = RATE_LATENESS;
    cfg.idle_timeout = 0;
    cfg.export_on = export_on;

    // Watermarks trail the stream by the jitter and one interval at most, so a window closes within
    // that much of its lateness. The rest of the window must hold the flush and the close latency.
    if (window_len - RATE_LATENESS - RATE_JITTER - RATE_WM_INTERVAL < DU_FLUSH_MARGIN)
      tb_error($sformatf("%s: windows of %0d ms are too short for the flush", name, window_len));

    // Bernoulli beats at 0.5 per port, 1 ms of event time per cycle, watermarks from 64 sources
    for (int unsigned campaign = 0; campaign < DU_CAMPAIGNS; campaign++) stream.campaigns.push_back(16'(campaign));
    stream.campaigns.shuffle();
    while (stream.campaigns.size() > campaigns) void'(stream.campaigns.pop_back());
    if (zipf_campaigns) stream.campaign_zipf = new(campaigns, 1.0);
    if (zipf_users) begin
      make_users(RATE_ZIPF_USERS, NUM_BANKS, stream.users);
      stream.user_zipf = new(RATE_ZIPF_USERS, 1.0);
      stream.user_mode = USERS_ZIPF;
    end
    start_run(cfg);
    stream.events_left = RATE_EVENTS;
    stream.time_base = cfg.origin + 100;
    stream.cycle_base = cycle + 1;
    stream.jitter = RATE_JITTER;
    stream.start_watermarks(NUM_SOURCES, RATE_WM_INTERVAL, cycle + 1);
    source_probability = '{0.5, 0.5};
    $display("%s: %0d events, %0d %s campaigns, %s users, windows of %0d ms, export %0d", name, RATE_EVENTS,
             campaigns, zipf_campaigns ? "Zipf" : "uniform", zipf_users ? "Zipf" : "uniform", window_len, export_on);
    start = cycle;
    fairness_clear();
    fairness_on = 1;
    run_traffic(stream, 600_000);
    fairness_on = 0;
    backpressure = backpressure_cycles[0] + backpressure_cycles[1];
    offered = valid_cycles[0] + valid_cycles[1];
    share = real'(backpressure) / real'(offered);
    check_queue_peak(name, peak_max);
    if (peak_max > queue_peak_all) queue_peak_all = peak_max;
    finish_run(300_000);

    // Figures and checks of the run
    $display("MEASURED %s events=%0d cycles=%0d backpressure_cycles=%0d offered_cycles=%0d share=%.5f peak=%0d", name,
             last_counters[DU_CNT_EVENTS_IN], cycle - start, backpressure, offered, share, peak_max);
    $display("MEASURED %s spread=%0d head_wait=%0d late=%0d early=%0d", name, fair_spread_max, head_wait_max,
             last_counters[DU_CNT_EVENTS_LATE], last_counters[DU_CNT_EVENTS_EARLY]);
    print_measured(name);
    expect_counter(DU_CNT_EVENTS_IN, RATE_EVENTS);
    if (last_counters[DU_CNT_WINDOW_END_RECORDS] < min_windows)
      tb_error($sformatf("%s: %0d window-end records, the traffic spans at least %0d windows", name,
                         last_counters[DU_CNT_WINDOW_END_RECORDS], min_windows));
    if (model.flushes_held != 0)
      tb_error($sformatf("%s: %0d flushes saw the output held, which is always ready here", name,
                         model.flushes_held));
    if (fair_spread_max > FAIR_SPREAD_LIMIT || head_wait_max > HEAD_WAIT_LIMIT)
      tb_error($sformatf("%s: spread %0d and head wait %0d, above the fairness bounds", name, fair_spread_max,
                         head_wait_max));
    if (!zipf_users && backpressure != 0)
      tb_error($sformatf("%s: %0d back-pressure cycles with uniform users", name, backpressure));
    if (zipf_users && share > 0.01)
      tb_error($sformatf("%s: back-pressure share %.5f with Zipf users is above 1%%", name, share));
  endtask
endclass

// Uniform campaigns and users, export off and on
task automatic test_line_rate_uniform();
  deadline = cycle + 2_000_000;
  wait_init();
  rate_steps::run("line_rate_uniform", 0, 0, 0);
  rate_steps::run("line_rate_uniform", 0, 0, 1);
  $display("MEASURED line_rate_uniform queue_peak=%0d depth=%0d", rate_steps::queue_peak_all, QUEUE_DEPTH);
  run_groupby();
endtask

// Sixteen uniform campaigns over six windows, so that every estimate has a few thousand users
task automatic test_line_rate_few_campaigns();
  string name = "line_rate_few_campaigns_export0";
  real raw_mean;
  real raw_rms;
  real raw_share;
  deadline = cycle + 1_000_000;
  wait_init();
  rate_steps::run("line_rate_few_campaigns", 0, 0, 0, FEW_CAMPAIGNS, FEW_WINDOW_LEN, FEW_MIN_WINDOWS);
  expect_exact(name, last_counters[DU_CNT_RESULT_RECORDS]);

  // Relative error of the estimates in the raw HyperLogLog range against the true distinct counts
  raw_mean = (model.raw_error_count == 0) ? 0.0 : model.raw_error_sum / real'(model.raw_error_count);
  raw_rms = (model.raw_error_count == 0) ? 0.0 : $sqrt(model.raw_error_square_sum / real'(model.raw_error_count));
  raw_share = real'(model.raw_error_count) / real'(last_counters[DU_CNT_RESULT_RECORDS]);
  $display("MEASURED %s raw_error_mean=%.5f raw_error_rms=%.5f over %0d raw results of %0d (share %.3f)", name,
           raw_mean, raw_rms, model.raw_error_count, last_counters[DU_CNT_RESULT_RECORDS], raw_share);
  if (last_counters[DU_CNT_RESULT_RECORDS] < FEW_CAMPAIGNS * (FEW_MIN_WINDOWS - 1) || raw_share < 0.75)
    tb_error($sformatf("%s: %0d of %0d results in the raw range, most windows must hold a few thousand users", name,
                       model.raw_error_count, last_counters[DU_CNT_RESULT_RECORDS]));
  run_groupby();
endtask

// Zipf campaigns with uniform users and export off, then Zipf campaigns and users with export on
task automatic test_line_rate_zipf();
  deadline = cycle + 2_000_000;
  wait_init();
  rate_steps::run("line_rate_zipf_campaigns", 1, 0, 0);
  rate_steps::run("line_rate_zipf_users", 1, 1, 1);
  $display("MEASURED line_rate_zipf queue_peak=%0d depth=%0d", rate_steps::queue_peak_all, QUEUE_DEPTH);
  run_groupby();
endtask

// One user on all four lanes, then users that all land in one bank
task automatic test_storm();
  du_config cfg = du_steps::default_config();
  du_stream_traffic stream = new();
  bit [63:0] hot_user;
  int unsigned storm_bank;
  longint unsigned accepted[NUM_LANES][NUM_BANKS];
  longint unsigned total = 0;
  int unsigned hot_spread;
  int unsigned hot_wait;
  deadline = cycle + 300_000;
  cfg.window_len = 1_000_000;
  cfg.export_on = 1;
  hot_user = {$urandom, $urandom};
  storm_bank = (du_bank_of(hot_user) + 1) % NUM_BANKS;
  wait_init();
  start_run(cfg);
  stream.time_base = cfg.start_of(0) + 1_000;
  stream.cycle_base = cycle + 1;
  stream.events_left = 64'd1_000_000_000;
  source_probability = '{1.0, 1.0};
  fairness_clear();
  fairness_on = 1;

  // Every lane sends the hot user, in random campaigns
  $display("storm: user %h of bank %0d on all lanes for %0d cycles", hot_user, du_bank_of(hot_user),
           STORM_HOT_CYCLES);
  stream.users.push_back(hot_user);
  stream.user_mode = USERS_POOL;
  run_traffic_for(stream, STORM_HOT_CYCLES);
  hot_spread = fair_spread_max;
  hot_wait = head_wait_max;
  $display("MEASURED storm_hot spread=%0d head_wait=%0d backpressure=%0d/%0d", hot_spread, hot_wait,
           backpressure_cycles[0], backpressure_cycles[1]);

  // Then users whose register index has its bank bits fixed, with the hash of the model
  $display("storm: %0d users of bank %0d for %0d cycles", STORM_BANK_USERS, storm_bank, STORM_BANK_CYCLES);
  stream.users.delete();
  make_users(STORM_BANK_USERS, storm_bank, stream.users);
  run_traffic_for(stream, STORM_BANK_CYCLES);
  stream.events_left = 0;
  source_probability = '{0.5, 0.5};
  finish_run();
  fairness_on = 0;

  // Records served at the observation points against the events accepted, lane by lane and bank by bank
  foreach (accepted[lane, bank]) accepted[lane][bank] = 0;
  foreach (model.ingest.du_events[index])
    accepted[model.ingest.du_events[index].lane][du_bank_of(model.ingest.du_events[index].user)]++;
  foreach (accepted[lane, bank]) begin
    total += served_records[lane][bank];
    if (served_records[lane][bank] != accepted[lane][bank])
      tb_error($sformatf("storm: lane %0d bank %0d served %0d records at the observation points, %0d were accepted",
                         lane, bank, served_records[lane][bank], accepted[lane][bank]));
  end
  if (total != last_counters[DU_CNT_EVENTS_COUNTED])
    tb_error($sformatf("storm: %0d records served, EVENTS_COUNTED reads %0d", total,
                       last_counters[DU_CNT_EVENTS_COUNTED]));
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++)
    if (bank != du_bank_of(hot_user) && bank != storm_bank && busy_cycles[bank] != 0)
      tb_error($sformatf("storm: bank %0d served records, although no user of the storm maps to it", bank));
  $display("MEASURED storm spread=%0d (limit %0d) head_wait=%0d (limit %0d) events=%0d backpressure=%0d/%0d",
           fair_spread_max, FAIR_SPREAD_LIMIT, head_wait_max, HEAD_WAIT_LIMIT, last_counters[DU_CNT_EVENTS_IN],
           last_counters[DU_CNT_BACKPRESSURE_PORT0], last_counters[DU_CNT_BACKPRESSURE_PORT1]);
  $display("MEASURED storm busy_cycles=%0d,%0d,%0d,%0d backlog_cycles=%0d,%0d,%0d,%0d", busy_cycles[0],
           busy_cycles[1], busy_cycles[2], busy_cycles[3], backlog_cycles[0], backlog_cycles[1], backlog_cycles[2],
           backlog_cycles[3]);
  print_measured("storm");
  expect_exact("storm", last_counters[DU_CNT_RESULT_RECORDS]);
  if (fair_spread_max > FAIR_SPREAD_LIMIT || head_wait_max > HEAD_WAIT_LIMIT)
    tb_error($sformatf("storm: spread %0d and head wait %0d, above the bounds %0d and %0d", fair_spread_max,
                       head_wait_max, FAIR_SPREAD_LIMIT, HEAD_WAIT_LIMIT));
  run_groupby();
endtask
