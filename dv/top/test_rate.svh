// Line-rate tests

localparam int unsigned RATE_KEYS = 12_288;
localparam longint unsigned RATE_EVENTS = 200_000;

// Event time advances 1 ms per cycle, so a window of 17,500 ms lasts about 17,500 cycles and holds
// about 35,000 events, and 200,000 events fill six windows. WINDOW_LEN - LATENESS leaves 17,000 cycles
// for the flush of up to 12,288 keys (at most 14,107 cycles) and the close latency.
task automatic line_rate(string label, bit zipf, bit datagram);
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  int unsigned peak[NUM_LANES][NUM_BANKS];
  int unsigned peak_max = 0;
  longint unsigned start;
  longint unsigned traffic_cycles;
  longint unsigned backpressure;
  longint unsigned offered;
  real backpressure_share;
  deadline = cycle + 600_000;
  cfg.origin = 1_000_000;
  cfg.window_len = 17_500;
  cfg.lateness = 500;
  cfg.idle_timeout = 0;
  make_keys(RATE_KEYS, stream.keys);
  if (zipf) stream.make_zipf(1.0);
  wait_init();
  start_run(cfg);

  // Bernoulli beats at 0.5 per port, or datagrams of 23 beats with a mean of 0.5
  stream.events_left = RATE_EVENTS;
  stream.time_base = cfg.origin + 100;
  stream.cycle_base = cycle + 1;
  stream.jitter = 100;
  stream.start_watermarks(NUM_SOURCES, 1024, cycle + 1);
  stream.keep_fault_ppm = 500;
  source_probability = '{0.5, 0.5};
  source_datagram = datagram;
  $display("%s: %0d events over %0d keys", label, RATE_EVENTS, RATE_KEYS);
  start = cycle;
  report_backpressure = 1;
  run_traffic(stream, 500_000);
  report_backpressure = 0;
  traffic_cycles = cycle - start;
  backpressure = backpressure_cycles[0] + backpressure_cycles[1];
  offered = valid_cycles[0] + valid_cycles[1];
  source_datagram = 0;

  // Peak queue occupancy, from the registers and from the observation points
  read_queue_peak(peak);
  foreach (peak[lane, bank]) begin
    if (peak[lane][bank] > peak_max) peak_max = peak[lane][bank];
    if (peak[lane][bank] != occupancy_peak[lane][bank])
      tb_error($sformatf("QUEUE_PEAK of lane %0d bank %0d reads %0d, the queue reached %0d", lane, bank,
                         peak[lane][bank], occupancy_peak[lane][bank]));
  end
  finish_run(300_000);

  backpressure_share = real'(backpressure) / real'(offered);
  $display("MEASURED %s events=%0d cycles=%0d backpressure_cycles=%0d offered_cycles=%0d share=%.5f", label,
           last_counters[CNT_EVENTS_IN], traffic_cycles, backpressure, offered, backpressure_share);
  $display("MEASURED %s queue_peak=%0d (depth %0d) windows_closed=%0d results=%0d late=%0d", label, peak_max,
           QUEUE_DEPTH, last_counters[CNT_WINDOWS_CLOSED], last_counters[CNT_RESULT_RECORDS],
           last_counters[CNT_EVENTS_LATE]);
  for (int unsigned lane = 0; lane < NUM_LANES; lane++)
    $display("MEASURED %s queue_peak_lane%0d=%0d,%0d,%0d,%0d", label, lane, peak[lane][0], peak[lane][1],
             peak[lane][2], peak[lane][3]);
  if (last_counters[CNT_EVENTS_IN] < RATE_EVENTS) tb_error("fewer events than planned were accepted");
  if (last_counters[CNT_WINDOWS_CLOSED] != 6)
    tb_error($sformatf("%0d windows closed, the traffic spans six", last_counters[CNT_WINDOWS_CLOSED]));
  if (!datagram) begin
    if (!zipf && backpressure != 0) tb_error($sformatf("%0d back-pressure cycles with uniform keys", backpressure));
    if (zipf && backpressure_share > 0.01)
      tb_error($sformatf("back-pressure share %.5f with Zipf keys is above 1%%", backpressure_share));
  end
  run_groupby();
endtask

task automatic test_line_rate_uniform();
  line_rate("line_rate_uniform", 0, 0);
endtask

task automatic test_line_rate_zipf();
  line_rate("line_rate_zipf", 1, 0);
endtask

task automatic test_line_rate_datagram();
  line_rate("line_rate_datagram", 0, 1);
endtask
