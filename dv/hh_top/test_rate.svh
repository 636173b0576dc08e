// Line-rate tests

localparam longint unsigned RATE_EVENTS = 200_000;
localparam int unsigned RATE_UNIFORM_KEYS = 1_024;
localparam int unsigned RATE_ZIPF_KEYS = 12_288;
localparam longint unsigned RATE_PANE_LEN = 6_000;
localparam longint unsigned RATE_LATENESS = 500;
localparam longint unsigned RATE_JITTER = 100;
localparam longint unsigned RATE_WM_INTERVAL = 512;

// Helpers, kept in a class so that each is compiled once
class rate_steps;
  static task automatic read_queue_peak(output int unsigned peak[NUM_LANES][NUM_BANKS]);
    bit [31:0] value;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      reg_read_ok(REG_QUEUE_PEAK + 12'(4 * lane), value);
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) peak[lane][bank] = value[8*bank+:8];
    end
  endtask

  // QUEUE_PEAK against the occupancy seen at the observation points, and the largest of all
  static task automatic check_queue_peak(string label, output int unsigned peak_max);
    int unsigned peak[NUM_LANES][NUM_BANKS];
    read_queue_peak(peak);
    peak_max = 0;
    foreach (peak[lane, bank]) begin
      if (peak[lane][bank] > peak_max) peak_max = peak[lane][bank];
      if (peak[lane][bank] != occupancy_peak[lane][bank])
        tb_error($sformatf("%s: QUEUE_PEAK of lane %0d bank %0d reads %0d, the queue reached %0d", label, lane, bank,
                           peak[lane][bank], occupancy_peak[lane][bank]));
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++)
      $display("MEASURED %s peak_lane%0d=%0d,%0d,%0d,%0d", label, lane, peak[lane][0], peak[lane][1], peak[lane][2],
               peak[lane][3]);
  endtask

  // Threshold a little above the mean count of a uniform key over the window, or 60 events per
  // pane of the window for Zipf keys
  static function automatic longint unsigned rate_threshold(bit zipf, int unsigned panes);
    real per_pane = real'(RATE_PANE_LEN) * (2.0 - real'(NUM_SOURCES) / real'(RATE_WM_INTERVAL));
    real mean = per_pane * real'(panes) / real'(RATE_UNIFORM_KEYS);
    if (zipf) return longint'(60 * panes);
    return longint'(mean + 2.4 * $sqrt(mean) + 0.5);
  endfunction

  // One run of line-rate traffic with P panes per window
  static task automatic run(string label, bit zipf, int unsigned panes, output int unsigned peak_max,
                            output real share);
    hh_config cfg = new();
    gtw_stream_traffic stream = new();
    longint unsigned start;
    longint unsigned backpressure;
    longint unsigned settled = 0;
    longint unsigned offered;
    string name = $sformatf("%s_p%0d", label, panes);
    cfg.origin = 1_000_000;
    cfg.window_len = RATE_PANE_LEN;
    cfg.lateness = RATE_LATENESS;
    cfg.idle_timeout = 0;
    cfg.panes = panes;
    cfg.threshold = rate_threshold(zipf, panes);
    cfg.top_k = HH_TOPK_MAX;

    // Every watermark trails the stream by the jitter and at most one interval, so a pane closes
    // within that much of its lateness. The pane length leaves the report its whole bound after it.
    if ((RATE_PANE_LEN - RATE_LATENESS - RATE_JITTER - RATE_WM_INTERVAL) < REPORT_LIMIT + CLOSE_LATENCY +
                                                                          HANDOVER_LATENCY)
      tb_error($sformatf("%s: panes of %0d ms are too short for the report bound", name, RATE_PANE_LEN));

    // Bernoulli beats at 0.5 per port, events 1 ms apart per cycle with watermarks from 64 sources
    make_hh_keys(zipf ? RATE_ZIPF_KEYS : RATE_UNIFORM_KEYS, NUM_BANKS, stream.keys);
    if (zipf) stream.make_zipf(1.0);
    start_run(cfg);
    model.check_latency = 1;
    model.check_drain_count = 1;
    stream.events_left = RATE_EVENTS;
    stream.time_base = cfg.origin + 100;
    stream.cycle_base = cycle + 1;
    stream.jitter = RATE_JITTER;
    stream.start_watermarks(NUM_SOURCES, RATE_WM_INTERVAL, cycle + 1);
    stream.keep_fault_ppm = 500;
    source_probability = '{0.5, 0.5};
    $display("%s: %0d events over %0d keys, P %0d, T %0d", name, RATE_EVENTS, stream.keys.size(), panes,
             cfg.threshold);
    start = cycle;
    fairness_clear();
    head_checked = 1;
    fairness_on = 1;

    // Back-pressure in the first cycles after the enable is also shown apart from the rest
    fork
      begin
        repeat (ENABLE_READY_LIMIT + 8) @(negedge clk);
        settled = backpressure_cycles[0] + backpressure_cycles[1];
      end
    join_none
    run_traffic(stream, 400_000);
    fairness_on = 0;
    backpressure = backpressure_cycles[0] + backpressure_cycles[1];
    offered = valid_cycles[0] + valid_cycles[1];
    share = real'(backpressure) / real'(offered);
    check_queue_peak(name, peak_max);
    finish_run(300_000);

    // Figures and checks of the run
    $display("MEASURED %s events=%0d cycles=%0d backpressure_cycles=%0d offered_cycles=%0d share=%.5f peak=%0d", name,
             last_counters[HH_CNT_EVENTS_IN], cycle - start, backpressure, offered, share, peak_max);
    $display("MEASURED %s backpressure_first_%0d_cycles=%0d backpressure_after=%0d", name, ENABLE_READY_LIMIT + 8,
             settled, backpressure - settled);
    $display("MEASURED %s spread=%0d head_wait=%0d head_wait_total=%0d held_cycles=%0d,%0d,%0d,%0d", name,
             fair_spread_max, head_wait_max, head_total_max, held_cycles[0], held_cycles[1], held_cycles[2],
             held_cycles[3]);
    $display("MEASURED %s reports=%0d results=%0d incomplete=%0d admissions=%0d refusals=%0d late=%0d early=%0d", name,
             last_counters[HH_CNT_REPORTS], last_counters[HH_CNT_RESULT_RECORDS],
             last_counters[HH_CNT_INCOMPLETE_REPORTS], last_counters[HH_CNT_ADMISSIONS],
             last_counters[HH_CNT_REFUSALS], last_counters[HH_CNT_EVENTS_LATE], last_counters[HH_CNT_EVENTS_EARLY]);
    $display("MEASURED %s report_cycles_max=%0d ready_reports=%0d held_reports=%0d close_latency_max=%0d", name,
             model.ready_report_cycles_max, model.reports_timed, model.reports_held, model.close_latency_max);
    expect_counter(HH_CNT_EVENTS_IN, RATE_EVENTS);
    if (last_counters[HH_CNT_REPORTS] < 15)
      tb_error($sformatf("%s: %0d reports, the traffic spans at least 15 panes", name, last_counters[HH_CNT_REPORTS]));
    if (last_counters[HH_CNT_RESULT_RECORDS] == 0) tb_error($sformatf("%s: no result was written", name));
    if (model.reports_held != 0)
      tb_error($sformatf("%s: %0d reports saw the output held, which is always ready here", name,
                         model.reports_held));
    if (fair_spread_max > FAIR_SPREAD_LIMIT || head_wait_max > HEAD_WAIT_LIMIT ||
        head_total_max > HEAD_WAIT_TOTAL_LIMIT)
      tb_error($sformatf("%s: spread %0d, head wait %0d unheld and %0d in all, above the fairness bounds", name,
                         fair_spread_max, head_wait_max, head_total_max));
    if (!zipf && backpressure != 0)
      tb_error($sformatf("%s: %0d back-pressure cycles with uniform keys", name, backpressure));
    if (zipf && share > 0.01)
      tb_error($sformatf("%s: back-pressure share %.5f with Zipf keys is above 1%%", name, share));
  endtask

  // P of 1, 3 and 6, one run each, with one group-by check over the three runs
  static task automatic line_rate(string label, bit zipf);
    int unsigned panes[3] = '{1, 3, 6};
    int unsigned peak_max = 0;
    real share_max = 0.0;
    deadline = cycle + 1_500_000;
    wait_init();
    foreach (panes[index]) begin
      int unsigned peak;
      real share;
      run(label, zipf, panes[index], peak, share);
      if (peak > peak_max) peak_max = peak;
      if (share > share_max) share_max = share;
    end
    $display("MEASURED %s queue_peak=%0d depth=%0d backpressure_share_max=%.5f", label, peak_max, QUEUE_DEPTH,
             share_max);
    run_groupby();
  endtask
endclass

task automatic test_line_rate_uniform();
  rate_steps::line_rate("line_rate_uniform", 0);
endtask

task automatic test_line_rate_zipf();
  rate_steps::line_rate("line_rate_zipf", 1);
endtask
