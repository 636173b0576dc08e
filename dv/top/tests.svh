// Top-level tests

`include "test_basic.svh"
`include "test_rate.svh"
`include "test_storm.svh"
`include "test_table.svh"
`include "test_corner.svh"
`include "test_watermark.svh"
`include "test_windows.svh"
`include "test_modes.svh"
`include "test_packing.svh"
`include "test_stall.svh"
`include "test_version.svh"
`include "test_enable.svh"
`include "test_drain.svh"
`include "test_status.svh"
`include "test_drain_random.svh"
`include "test_busy.svh"

// Run the task test_<name>
task automatic run_named_test(string name);
  case (name)
    "smoke": test_smoke();
    "registers": test_registers();
    "reset_traffic": test_reset_traffic();
    "output_backpressure": test_output_backpressure();
    "line_rate_uniform": test_line_rate_uniform();
    "line_rate_zipf": test_line_rate_zipf();
    "line_rate_datagram": test_line_rate_datagram();
    "storm": test_storm();
    "table_pressure": test_table_pressure();
    "table_overflow": test_table_overflow();
    "cost_saturation": test_cost_saturation();
    "same_bucket": test_same_bucket();
    "window_boundary": test_window_boundary();
    "force_close_flush": test_force_close_flush();
    "watermarks": test_watermarks();
    "watermark_skew": test_watermark_skew();
    "idle_stall": test_idle_stall();
    "wm_rounds": test_wm_rounds();
    "wm_timeout": test_wm_timeout();
    "skip_gap": test_skip_gap();
    "skip_race": test_skip_race();
    "spill_flush": test_spill_flush();
    "reset_modes": test_reset_modes();
    "modes": test_modes();
    "enable_refusals": test_enable_refusals();
    "restart_origin": test_restart_origin();
    "flush_duration": test_flush_duration();
    "bucket_fill": test_bucket_fill();
    "zero_cost": test_zero_cost();
    "flush_status": test_flush_status();
    "late_drop": test_late_drop();
    "version_mix": test_version_mix();
    "version_reject": test_version_reject();
    "enable_stream": test_enable_stream();
    "drain_in_flight": test_drain_in_flight();
    "drain_pending_close": test_drain_pending_close();
    "status_after_clear": test_status_after_clear();
    "drain_top_of_range": test_drain_top_of_range();
    "drain_output_held": test_drain_output_held();
    "drain_corrections_held": test_drain_corrections_held();
    "drain_random": test_drain_random();
    "drain_watermark_in_flight": test_drain_watermark_in_flight();
    "idle_output_held": test_idle_output_held();
    "idle_watermark_in_flight": test_idle_watermark_in_flight();
    "drain_corrections_merger": test_drain_corrections_merger();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
