// Heavy-hitter engine top-level tests

// Helpers, kept in a class so that each is compiled once
class hh_steps;
  // Events of each key, in random order on random lanes, two records per beat
  static function automatic void push_events(gtw_script_traffic script, bit [31:0] keys[$], int unsigned counts[$],
                                             longint unsigned first_time, longint unsigned span,
                                             int unsigned record_type = 0);
    bit [RECORD_W-1:0] records[$];
    foreach (keys[index]) begin
      for (int unsigned count = 0; count < counts[index]; count++) begin
        int unsigned kind = (record_type != 0) ? record_type : $urandom_range(TYPE_CLICK, TYPE_IMPRESSION);
        records.push_back(make_event(kind, $urandom_range(15), keys[index], first_time + $urandom_range(32'(span - 1)),
                                     $urandom));
      end
    end
    records.shuffle();
    while (records.size() >= 2) begin
      bit [RECORD_W-1:0] first = records.pop_front();
      script.push_pair($urandom_range(1), first, records.pop_front());
    end
    if (records.size() == 1) script.push_lane($urandom_range(3), records.pop_front());
  endfunction

  static function automatic void push_key(gtw_script_traffic script, bit [31:0] key, int unsigned count,
                                          longint unsigned first_time, longint unsigned span,
                                          int unsigned record_type = 0);
    bit [31:0] keys[$];
    int unsigned counts[$];
    keys.push_back(key);
    counts.push_back(count);
    push_events(script, keys, counts, first_time, span, record_type);
  endfunction

  static function automatic void push_watermarks(gtw_script_traffic script, int unsigned first_source,
                                                 int unsigned last_source, longint unsigned watermark);
    for (int unsigned source = first_source; source <= last_source; source++)
      script.push_lane(source % NUM_LANES, make_watermark(source, watermark));
  endfunction

  // One record of each reject reason and one absent half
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

  static task automatic send_script(gtw_script_traffic script, longint unsigned limit = 20_000);
    run_traffic(script, limit);
  endtask

  // Move every source to the close point of a pane and wait for its report. The wait before it
  // puts the events already sent out of the close latency, so that the model counts them as sure.
  static task automatic close_pane(hh_config cfg, longint pane, int unsigned first_source, int unsigned last_source,
                                   longint unsigned limit = 20_000);
    gtw_script_traffic script = new();
    repeat (CLOSE_LATENCY + 16) @(negedge clk);
    push_watermarks(script, first_source, last_source, cfg.start_of(pane + 1) + cfg.lateness);
    send_script(script);
    wait_report(pane, limit);
  endtask

  static task automatic expect_read(bit [ADDR_W-1:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    reg_read_ok(address, value);
    if (value != expected) tb_error($sformatf("%s reads %h, expected %h", what, value, expected));
  endtask

  static task automatic expect_response(bit [1:0] response, bit [1:0] expected, string what);
    if (response != expected) tb_error($sformatf("%s got response %0d, expected %0d", what, response, expected));
  endtask

  static task automatic expect_cur_pane(longint expected, string what);
    longint pane;
    longint unsigned start;
    read_cur_pane(pane);
    if (pane != expected) tb_error($sformatf("CUR_PANE reads %0d %s, expected %0d", pane, what, expected));
    reg_read_wide(REG_CUR_START_LO, start);
    if (start != model.cfg.start_of(expected))
      tb_error($sformatf("CUR_START reads %0d %s, expected %0d", start, what, model.cfg.start_of(expected)));
  endtask

  static task automatic expect_eff_wm(longint unsigned expected, string what);
    longint unsigned value;
    reg_read_wide(REG_EFF_WM_LO, value);
    if (model.ingest.active) model.ingest.note_eff_wm(cycle, value);
    if (value != expected) tb_error($sformatf("EFF_WM reads %0d %s, expected %0d", value, what, expected));
  endtask

  static function automatic void expect_counter(int unsigned index, longint unsigned expected);
    if (last_counters[index] != expected)
      tb_error($sformatf("%s reads %0d, expected %0d", hh_counter_name(index), last_counters[index], expected));
  endfunction

  // Results of a checked report, by key
  static function automatic bit find_result(longint pane, bit [31:0] key, output hh_result_t found);
    hh_result_t results[$];
    found = '{default: 0};
    if (!model.results_of.exists(pane)) return 0;
    results = model.results_of[pane];
    foreach (results[index]) begin
      if (results[index].ad == key) begin
        found = results[index];
        return 1;
      end
    end
    return 0;
  endfunction

  static function automatic bit find_report_end(longint pane, output hh_report_end_t found);
    found = '{default: 0};
    foreach (model.report_ends[index]) begin
      if (model.report_ends[index].pane == pane) begin
        found = model.report_ends[index];
        return 1;
      end
    end
    return 0;
  endfunction

  static function automatic void expect_listed(longint pane, bit [31:0] key, bit listed, string what);
    hh_result_t found;
    if (find_result(pane, key, found) != listed)
      tb_error($sformatf("report of pane %0d %s ad %0d (%s)", pane, listed ? "does not list" : "lists", key, what));
  endfunction

  static function automatic void expect_report(longint pane, int results, int incomplete, longint threshold,
                                               string what);
    hh_report_end_t found;
    if (!find_report_end(pane, found)) begin
      tb_error($sformatf("no report-end of pane %0d (%s)", pane, what));
      return;
    end
    if (results >= 0 && found.results != results)
      tb_error($sformatf("report of pane %0d has %0d results, expected %0d (%s)", pane, found.results, results, what));
    if (incomplete >= 0 && ((found.flags & FLAG_INCOMPLETE) != 0) != (incomplete != 0))
      tb_error($sformatf("report of pane %0d has incomplete flag %0d, expected %0d (%s)", pane,
                         (found.flags & FLAG_INCOMPLETE) != 0, incomplete, what));
    if (threshold >= 0 && found.threshold != threshold)
      tb_error($sformatf("report of pane %0d has T %0d, expected %0d (%s)", pane, found.threshold, threshold, what));
  endfunction

  static function automatic void print_measured(string name);
    $display("%s", {$sformatf("MEASURED %s reports=%0d results=%0d incomplete=%0d ", name,
                              last_counters[HH_CNT_REPORTS], last_counters[HH_CNT_RESULT_RECORDS],
                              last_counters[HH_CNT_INCOMPLETE_REPORTS]),
                    $sformatf("report_cycles_max=%0d close_latency_max=%0d handover_latency_max=%0d ",
                              model.report_cycles_max, model.close_latency_max, model.handover_latency_max),
                    $sformatf("candidates_peak=%0d ready_cycles_max=%0d", valid_peak, ready_cycles_max)});
  endfunction
endclass

function automatic void push_events(gtw_script_traffic script, bit [31:0] keys[$], int unsigned counts[$],
                                    longint unsigned first_time, longint unsigned span, int unsigned record_type = 0);
  hh_steps::push_events(script, keys, counts, first_time, span, record_type);
endfunction

function automatic void push_key(gtw_script_traffic script, bit [31:0] key, int unsigned count,
                                 longint unsigned first_time, longint unsigned span, int unsigned record_type = 0);
  hh_steps::push_key(script, key, count, first_time, span, record_type);
endfunction

function automatic void push_watermarks(gtw_script_traffic script, int unsigned first_source, int unsigned last_source,
                                        longint unsigned watermark);
  hh_steps::push_watermarks(script, first_source, last_source, watermark);
endfunction

function automatic void push_rejects(gtw_script_traffic script, longint unsigned time_ms);
  hh_steps::push_rejects(script, time_ms);
endfunction

task automatic send_script(gtw_script_traffic script, longint unsigned limit = 20_000);
  hh_steps::send_script(script, limit);
endtask

task automatic close_pane(hh_config cfg, longint pane, int unsigned first_source, int unsigned last_source,
                          longint unsigned limit = 20_000);
  hh_steps::close_pane(cfg, pane, first_source, last_source, limit);
endtask

task automatic expect_read(bit [ADDR_W-1:0] address, bit [31:0] expected, string what);
  hh_steps::expect_read(address, expected, what);
endtask

task automatic expect_response(bit [1:0] response, bit [1:0] expected, string what);
  hh_steps::expect_response(response, expected, what);
endtask

task automatic expect_cur_pane(longint expected, string what);
  hh_steps::expect_cur_pane(expected, what);
endtask

task automatic expect_eff_wm(longint unsigned expected, string what);
  hh_steps::expect_eff_wm(expected, what);
endtask

function automatic void expect_counter(int unsigned index, longint unsigned expected);
  hh_steps::expect_counter(index, expected);
endfunction

function automatic void expect_listed(longint pane, bit [31:0] key, bit listed, string what);
  hh_steps::expect_listed(pane, key, listed, what);
endfunction

function automatic void expect_report(longint pane, int results, int incomplete, longint threshold, string what);
  hh_steps::expect_report(pane, results, incomplete, threshold, what);
endfunction

function automatic void print_measured(string name);
  hh_steps::print_measured(name);
endfunction

`include "test_basic.svh"
`include "test_panes.svh"
`include "test_reports.svh"
`include "test_rate.svh"
`include "test_storm.svh"
`include "test_review.svh"
`include "test_soak.svh"
`include "test_version.svh"
`include "test_corners.svh"
`include "test_drain_random.svh"
`include "test_busy.svh"

// Run the task test_<name>
task automatic run_named_test(string name);
  case (name)
    "smoke": test_smoke();
    "registers": test_registers();
    "reset_traffic": test_reset_traffic();
    "window_rules": test_window_rules();
    "watermarks": test_watermarks();
    "force_close_report": test_force_close_report();
    "skip": test_skip();
    "drain": test_drain();
    "short_panes": test_short_panes();
    "threshold_change": test_threshold_change();
    "topk_change": test_topk_change();
    "full_table": test_full_table();
    "saturation": test_saturation();
    "output_backpressure": test_output_backpressure();
    "p_sweep": test_p_sweep();
    "line_rate_uniform": test_line_rate_uniform();
    "line_rate_zipf": test_line_rate_zipf();
    "storm": test_storm();
    "report_duration": test_report_duration();
    "review_own_pane_admission": test_review_own_pane_admission();
    "review_skip_slots": test_review_skip_slots();
    "review_refusal_marks": test_review_refusal_marks();
    "review_evict_readmit": test_review_evict_readmit();
    "review_threshold_lowered": test_review_threshold_lowered();
    "review_drain_enable": test_review_drain_enable();
    "random_soak": test_random_soak();
    "version_mix": test_version_mix();
    "version_reject": test_version_reject();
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
