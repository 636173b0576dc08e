// Distinct-user counter top-level tests

// Helpers, kept in a class so that each is compiled once
class du_steps;
  // Events of one campaign for each user, in random order on random lanes, two records per beat
  static function automatic void push_users(gtw_script_traffic script, int unsigned campaign, bit [63:0] users[$],
                                            longint unsigned first_time, longint unsigned span,
                                            int unsigned repeats = 1);
    bit [RECORD_W-1:0] records[$];
    foreach (users[index])
      for (int unsigned count = 0; count < repeats; count++)
        records.push_back(make_du_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15),
                                        16'(campaign), users[index], first_time + $urandom_range(32'(span - 1))));
    push_records(script, records);
  endfunction

  static function automatic void push_records(gtw_script_traffic script, bit [RECORD_W-1:0] records[$]);
    records.shuffle();
    while (records.size() >= 2) begin
      bit [RECORD_W-1:0] first = records.pop_front();
      script.push_pair($urandom_range(1), first, records.pop_front());
    end
    if (records.size() == 1) script.push_lane($urandom_range(3), records.pop_front());
  endfunction

  static function automatic void push_watermarks(gtw_script_traffic script, int unsigned first_source,
                                                 int unsigned last_source, longint unsigned watermark);
    for (int unsigned source = first_source; source <= last_source; source++)
      script.push_lane(source % NUM_LANES, make_du_watermark(source, watermark));
  endfunction

  // Move every source to the close point of a window and wait for its window-end record. The wait
  // before it puts the events already sent out of the close latency, so that the model counts them as sure.
  static task automatic close_window(du_config cfg, longint window, int unsigned first_source,
                                     int unsigned last_source, longint unsigned limit = 30_000);
    gtw_script_traffic script = new();
    repeat (DU_CLOSE_LATENCY + 16) @(negedge clk);
    push_watermarks(script, first_source, last_source, cfg.start_of(window + 1) + cfg.lateness);
    run_traffic(script, 20_000);
    wait_window_end(window, limit);
  endtask

  static task automatic expect_read(bit [ADDR_W-1:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    reg_read_ok(address, value);
    if (value != expected) tb_error($sformatf("%s reads %h, expected %h", what, value, expected));
  endtask

  static function automatic void expect_counter(int unsigned index, longint unsigned expected);
    if (last_counters[index] != expected)
      tb_error($sformatf("%s reads %0d, expected %0d", du_counter_name(index), last_counters[index], expected));
  endfunction

  // Every result of the run matched the model exactly
  static function automatic void expect_exact(string label, longint unsigned results);
    if (model.bounded_records != 0)
      tb_error($sformatf("%s: %0d results were only bounded, every event here is sure", label,
                         model.bounded_records));
    if (model.exact_records != results)
      tb_error($sformatf("%s: %0d results checked exactly, expected %0d", label, model.exact_records, results));
  endfunction

  static function automatic void print_measured(string name);
    real mean = (model.error_count == 0) ? 0.0 : model.error_sum / real'(model.error_count);
    real rms = (model.error_count == 0) ? 0.0 : $sqrt(model.error_square_sum / real'(model.error_count));
    $display("MEASURED %s window_ends=%0d results=%0d exports=%0d linear=%0d saturated=%0d exact=%0d bounded=%0d",
             name, last_counters[DU_CNT_WINDOW_END_RECORDS], last_counters[DU_CNT_RESULT_RECORDS],
             last_counters[DU_CNT_EXPORT_BEATS], model.out_linear, model.out_saturated, model.exact_records,
             model.bounded_records);
    $display("MEASURED %s flush_cycles_max=%0d empty_flush_cycles_max=%0d flushes_timed=%0d flushes_held=%0d %s",
             name, model.flush_cycles_max, model.empty_flush_cycles_max, model.flushes_timed, model.flushes_held,
             $sformatf("handover_latency_max=%0d", model.handover_latency_max));
    $display("MEASURED %s estimate_error_mean=%.5f estimate_error_rms=%.5f over %0d results", name, mean, rms,
             model.error_count);
  endfunction

  static function automatic du_config default_config();
    du_config cfg = new();
    cfg.origin = 0;
    cfg.window_len = 20_000;
    cfg.lateness = 100;
    cfg.idle_timeout = 0;
    cfg.source_enable = 64'hF;
    return cfg;
  endfunction
endclass

function automatic void push_users(gtw_script_traffic script, int unsigned campaign, bit [63:0] users[$],
                                   longint unsigned first_time, longint unsigned span, int unsigned repeats = 1);
  du_steps::push_users(script, campaign, users, first_time, span, repeats);
endfunction

function automatic void push_records(gtw_script_traffic script, bit [RECORD_W-1:0] records[$]);
  du_steps::push_records(script, records);
endfunction

function automatic void push_watermarks(gtw_script_traffic script, int unsigned first_source, int unsigned last_source,
                                        longint unsigned watermark);
  du_steps::push_watermarks(script, first_source, last_source, watermark);
endfunction

task automatic close_window(du_config cfg, longint window, int unsigned first_source, int unsigned last_source,
                            longint unsigned limit = 30_000);
  du_steps::close_window(cfg, window, first_source, last_source, limit);
endtask

task automatic expect_read(bit [ADDR_W-1:0] address, bit [31:0] expected, string what);
  du_steps::expect_read(address, expected, what);
endtask

function automatic void expect_counter(int unsigned index, longint unsigned expected);
  du_steps::expect_counter(index, expected);
endfunction

function automatic void expect_exact(string label, longint unsigned results);
  du_steps::expect_exact(label, results);
endfunction

function automatic void print_measured(string name);
  du_steps::print_measured(name);
endfunction

`include "test_basic.svh"
`include "test_rate.svh"
`include "test_windows.svh"
`include "test_output.svh"
`include "test_review.svh"
`include "test_drain.svh"
`include "test_registers.svh"
`include "test_drain_random.svh"
`include "test_busy.svh"

// Run the task test_<name>
task automatic run_named_test(string name);
  case (name)
    "basic": test_basic();
    "line_rate_uniform": test_line_rate_uniform();
    "line_rate_zipf": test_line_rate_zipf();
    "line_rate_few_campaigns": test_line_rate_few_campaigns();
    "registers": test_registers();
    "storm": test_storm();
    "user_patterns": test_user_patterns();
    "linear_counting": test_linear_counting();
    "watermarks": test_watermarks();
    "mixed_checks": test_mixed_checks();
    "export_backpressure": test_export_backpressure();
    "flush_duration": test_flush_duration();
    "reset_traffic": test_reset_traffic();
    "review_skip_during_flush": test_review_skip_during_flush();
    "review_drain_in_flight": test_review_drain_in_flight();
    "review_drain_next_only": test_review_drain_next_only();
    "review_release_stall": test_review_release_stall();
    "review_clear_count": test_review_clear_count();
    "drain_pending_close": test_drain_pending_close();
    "status_after_clear": test_status_after_clear();
    "drain_top_of_range": test_drain_top_of_range();
    "drain_random": test_drain_random();
    "drain_watermark_in_flight": test_drain_watermark_in_flight();
    "idle_watermark_in_flight": test_idle_watermark_in_flight();
    "drain_output_held": test_drain_output_held();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
