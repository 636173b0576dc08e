// Watermark tests

// Helpers, kept in a class so that each is compiled once
class watermark_steps;
  static task automatic hold_watermarks(int unsigned first_source, int unsigned last_source, longint unsigned watermark,
                                        longint unsigned cycles);
    gtw_script_traffic script = new();
    longint unsigned start = cycle;
    while (cycle - start < cycles) begin
      push_watermarks(script, first_source, last_source, watermark);
      send_script(script);
      repeat (150) @(negedge clk);
    end
  endtask
endclass

// Keep sources reporting a watermark so that none of them idles out
task automatic hold_watermarks(int unsigned first_source, int unsigned last_source, longint unsigned watermark,
                               longint unsigned cycles);
  watermark_steps::hold_watermarks(first_source, last_source, watermark, cycles);
endtask

task automatic test_watermarks();
  gtw_config cfg = new();
  gtw_script_traffic script = new();
  deadline = cycle + 200_000;
  cfg.origin = 0;
  cfg.window_len = 10_000;
  cfg.lateness = 1_000;
  cfg.tick_period = 64;
  cfg.idle_timeout = 16;
  cfg.source_enable = 64'hFF;
  wait_init();
  start_run(cfg);
  expect_read(REG_SOURCE_ACTIVE_0, 32'hFF, "SOURCE_ACTIVE_0 after enable");
  expect_read(REG_SOURCE_ACTIVE_1, 0, "SOURCE_ACTIVE_1 after enable");
  expect_eff_wm(0, "after enable");

  // Source 7 never reports, so the windows wait for it
  $display("watermarks: source 7 silent");
  hold_watermarks(0, 6, 15_000, 500);
  expect_eff_wm(0, "while source 7 is active at zero");
  expect_cur_window(0, "while source 7 is active at zero");

  // Until it idles out
  hold_watermarks(0, 6, 15_000, 1_400);
  expect_read(REG_SOURCE_ACTIVE_0, 32'h7F, "SOURCE_ACTIVE_0 after source 7 idled");
  expect_eff_wm(15_000, "after source 7 idled");
  expect_cur_window(1, "after source 7 idled");

  // It rejoins below the effective watermark, which does not fall
  $display("watermarks: source 7 rejoins");
  script.push_lane(3, make_watermark(7, 3_000));
  send_script(script);
  hold_watermarks(0, 6, 25_000, 400);
  expect_read(REG_SOURCE_ACTIVE_0, 32'hFF, "SOURCE_ACTIVE_0 after source 7 rejoined");
  expect_eff_wm(15_000, "after source 7 rejoined low");
  expect_cur_window(1, "after source 7 rejoined low");

  // And catches up, which closes window 1
  script.push_lane(3, make_watermark(7, 22_000));
  send_script(script);
  hold_watermarks(0, 6, 25_000, 400);
  expect_eff_wm(22_000, "after source 7 caught up");
  expect_cur_window(2, "after source 7 caught up");

  // Regressed, disabled and out-of-range watermarks change nothing
  $display("watermarks: ignored watermarks");
  script.push_lane(0, make_watermark(0, 20_000));
  script.push_lane(0, make_watermark(20, 90_000));
  script.push_lane(1, make_watermark(100, 90_000));
  send_script(script);
  hold_watermarks(1, 7, 30_000, 300);
  expect_eff_wm(25_000, "after the ignored watermarks");

  // Every source jumps ahead past both open windows, which are empty
  $display("watermarks: skip-ahead");
  hold_watermarks(0, 7, 95_000, 400);
  expect_eff_wm(95_000, "after the jump");
  expect_cur_window(9, "after the skip-ahead");
  finish_run();

  expect_counter(CNT_WM_REGRESSED, 1);
  expect_counter(CNT_WM_IGNORED, 2);
  expect_counter(CNT_SKIP_AHEADS, 1);
  expect_counter(CNT_FORCE_CLOSES, 0);
  run_groupby();
endtask

// Skewed watermarks from 64 sources, four of which stall for a while and rejoin. CUR_WINDOW is
// polled all along, and every read is checked against the close rule from both sides.
task automatic test_watermark_skew();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  longint unsigned start;
  longint unsigned stop_cycle;
  longint unsigned resume_cycle;
  longint unsigned idle_span;
  longint unsigned idle_from;
  longint unsigned idle_to;
  longint window;
  int unsigned reads = 0;
  deadline = cycle + 400_000;
  cfg.origin = 0;
  cfg.window_len = 5_000;
  cfg.lateness = 300;
  cfg.tick_period = 32;
  cfg.idle_timeout = 32;
  make_keys(2_000, stream.keys);
  wait_init();
  start_run(cfg);

  start = cycle;
  idle_span = longint'(cfg.tick_period) * cfg.idle_timeout;
  stop_cycle = start + 12_000;
  resume_cycle = start + 24_000;

  // The silent sources idle out at a time known only to a tick and a watermark interval, so closes
  // that the rule allows inside that span are not judged for lateness
  idle_from = stop_cycle - 600 + idle_span - 2 * cfg.tick_period;
  idle_to = stop_cycle + idle_span + 4 * cfg.tick_period + 300;
  stream.events_left = 80_000;
  stream.time_base = cfg.origin + 200;
  stream.cycle_base = start;
  stream.jitter = 100;
  stream.late_ppm = 5_000;
  stream.late_offset = 7_000;
  stream.start_watermarks(NUM_SOURCES, 512, start);
  foreach (stream.wm_skew[source]) stream.wm_skew[source] = (source % 16) * 25;
  for (int unsigned source = 60; source < NUM_SOURCES; source++) begin
    stream.wm_stop[source] = stop_cycle;
    stream.wm_resume[source] = resume_cycle;
  end
  $display("watermark skew: 64 sources, sources 60 to 63 silent from cycle %0d to %0d", stop_cycle, resume_cycle);

  // Poll the current window while the traffic runs
  traffic = stream;
  source_run = 1;
  while (!stream.finished() || source_pending[0] || source_pending[1]) begin
    read_cur_window(window);
    reads++;
    model.check_close_due(cycle, window, idle_from, idle_to, 96);
    if (cycle - start > 200_000) begin
      tb_error("traffic did not finish");
      break;
    end
  end
  source_run = 0;
  repeat (4) @(negedge clk);
  finish_run();
  $display("MEASURED watermark_skew windows_closed=%0d cur_window_reads=%0d late=%0d wm_accepted=%0d",
           last_counters[CNT_WINDOWS_CLOSED], reads, last_counters[CNT_EVENTS_LATE],
           last_counters[CNT_WM_ACCEPTED]);
  $display("MEASURED watermark_skew close_latency_max=%0d cycles (bound %0d, read every few cycles)",
           model.close_latency_max, CLOSE_LATENCY);
  if (last_counters[CNT_WINDOWS_CLOSED] < 7) tb_error("fewer windows closed than the traffic spans");
  run_groupby();
endtask

// The idle age must not advance while the block holds a port not ready. The output is stalled during
// a flush, so events for the next window wait in their lanes and stop both ports for much longer than
// the idle timeout.
task automatic test_idle_stall();
  gtw_config cfg = new();
  gtw_stream_traffic stream = new();
  gtw_script_traffic script = new();
  bit [31:0] keys[$];
  longint unsigned stall_start;
  longint unsigned stall_cycles;
  deadline = cycle + 300_000;
  cfg.origin = 0;
  cfg.window_len = 100_000;
  cfg.lateness = 0;
  cfg.tick_period = 16;
  cfg.idle_timeout = 32;
  cfg.source_enable = 64'hF;
  make_keys(4_000, keys);
  wait_init();
  start_run(cfg);

  // Fill window 0 while the sources report
  stream.keys = keys;
  stream.key_mode = KEYS_SEQUENCE;
  stream.events_left = 4_000;
  stream.rate = 0;
  stream.time_base = 10;
  stream.time_spread = 90_000;
  source_probability = '{1.0, 1.0};
  run_traffic(stream, 50_000);
  source_probability = '{0.5, 0.5};
  hold_watermarks(0, 3, 1_000, 200);

  // Stall the output, close window 0 and send events for window 2 on both ports
  $display("idle stall: output stalled during the flush of window 0");
  sink_probability = 0.0;
  push_watermarks(script, 0, 3, cfg.start_of(1));
  send_script(script);
  push_events(script, 40, cfg.start_of(1), 1_000, keys);
  for (int unsigned index = 0; index < 40; index++)
    script.push_pair(index % NUM_PORTS, make_event(TYPE_IMPRESSION, 0, keys[index], cfg.start_of(2) + index, index),
                     make_event(TYPE_CLICK, 0, keys[index + 40], cfg.start_of(2) + index, index));
  traffic = script;
  source_run = 1;
  stall_start = cycle;
  repeat (4 * cfg.tick_period * cfg.idle_timeout) @(negedge clk);
  stall_cycles = model.stall_count[0][$] + model.stall_count[1][$];
  #(SAMPLE_DELAY);
  if (s_tready !== '0 || !source_pending[0] || !source_pending[1]) tb_error("the ports were not held by the flush");
  expect_read(REG_SOURCE_ACTIVE_0, 32'hF, "SOURCE_ACTIVE_0 while the block holds the ports");

  // Release the output; the sources are still active when the ports open again
  sink_probability = 1.0;
  while (!script.finished() || source_pending[0] || source_pending[1]) @(negedge clk);
  source_run = 0;
  expect_read(REG_SOURCE_ACTIVE_0, 32'hF, "SOURCE_ACTIVE_0 after the ports opened");
  $display("MEASURED idle_stall stalled_port_cycles=%0d idle_timeout_cycles=%0d", stall_cycles,
           cfg.tick_period * cfg.idle_timeout);
  hold_watermarks(0, 3, cfg.start_of(2), 300);
  wait_window_end(1, 50_000);
  finish_run();
  run_groupby();
endtask
