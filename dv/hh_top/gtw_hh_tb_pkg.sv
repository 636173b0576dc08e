// Heavy-hitter engine testbench classes

package gtw_hh_tb_pkg;

  import gtw_tb_pkg::*;

  // Sizes of the full-size engine
  localparam int unsigned HH_ROWS = 4;
  localparam int unsigned HH_CELLS = 512;
  localparam int unsigned HH_INDEX_BITS = 9;
  localparam int unsigned HH_SLOTS = 8;
  localparam int unsigned HH_CANDIDATES = 32;
  localparam int unsigned HH_TOPK_MAX = 32;
  localparam int unsigned HH_PANES_MAX = 6;

  // Limits stated by the specification
  localparam longint unsigned HH_INIT_LIMIT = 2_000;
  localparam longint unsigned HANDOVER_SLACK = 2;
  localparam longint unsigned HANDOVER_LATENCY = 80;
  localparam longint unsigned CLOSE_DONE_SLACK = 2;
  localparam longint unsigned QUEUE_DRAIN_SLACK = 100;
  localparam longint unsigned REPORT_LIMIT = 4_096;
  localparam longint unsigned EMPTY_REPORT_LIMIT = 64;
  localparam int unsigned HEAD_WAIT_TOTAL_LIMIT = 11;
  localparam longint RUNAWAY_PANES = 64;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Row hash matrix
  localparam bit [31:0] ROW_MASK[HH_ROWS][HH_INDEX_BITS] = '{
    '{32'h428A2F98, 32'h71374491, 32'hB5C0FBCF, 32'hE9B5DBA5, 32'h3956C25B,
      32'h59F111F1, 32'h923F82A4, 32'hAB1C5ED5, 32'hD807AA98},
    '{32'h12835B01, 32'h243185BE, 32'h550C7DC3, 32'h72BE5D74, 32'h80DEB1FE,
      32'h9BDC06A7, 32'hC19BF174, 32'hE49B69C1, 32'hEFBE4786},
    '{32'h0FC19DC6, 32'h240CA1CC, 32'h2DE92C6F, 32'h4A7484AA, 32'h5CB0A9DC,
      32'h76F988DA, 32'h983E5152, 32'hA831C66D, 32'hB00327C8},
    '{32'hBF597FC7, 32'hC6E00BF3, 32'hD5A79147, 32'h06CA6351, 32'h14292967,
      32'h27B70A85, 32'h2E1B2138, 32'h4D2C6DFC, 32'h53380D13}
  };

  // Register map, where it differs from Gigha-TWA
  localparam bit [11:0] REG_PARAMS_1 = 12'h00C;
  localparam bit [11:0] REG_PANE_LEN_LO = 12'h020;
  localparam bit [11:0] REG_PANE_LEN_HI = 12'h024;
  localparam bit [11:0] REG_PANES = 12'h048;
  localparam bit [11:0] REG_WEIGHT_SEL = 12'h04C;
  localparam bit [11:0] REG_CUR_PANE = 12'h050;
  localparam bit [11:0] REG_THRESHOLD = 12'h070;
  localparam bit [11:0] REG_TOP_K = 12'h074;

  localparam bit [31:0] HH_ID_VALUE = 32'h4754_4848;
  localparam bit [31:0] HH_VERSION_VALUE = 32'h0001_0001;
  localparam bit [31:0] HH_PARAMS_VALUE = {8'(HH_ROWS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS),
                                           4'(NUM_PORTS)};
  localparam bit [31:0] HH_PARAMS_1_VALUE = {8'(HH_TOPK_MAX), 8'(HH_CANDIDATES), 16'(HH_CELLS)};
  localparam longint unsigned HH_THRESHOLD_RESET = 'h100;
  localparam longint unsigned HH_TOP_K_RESET = HH_TOPK_MAX;

  localparam bit [31:0] STATUS_REPORTING = 32'h800;
  localparam bit [31:0] STATUS_DATA = 32'h1000;
  localparam int unsigned REFUSE_PANES = 5;
  localparam int unsigned REFUSE_WEIGHT = 6;

  // Counter indices
  localparam int unsigned HH_CNT_RECORDS_PORT0 = 0;
  localparam int unsigned HH_CNT_RECORDS_PORT1 = 1;
  localparam int unsigned HH_CNT_EVENTS_IN = 2;
  localparam int unsigned HH_CNT_EVENTS_COUNTED = 3;
  localparam int unsigned HH_CNT_EVENTS_LATE = 4;
  localparam int unsigned HH_CNT_EVENTS_EARLY = 5;
  localparam int unsigned HH_CNT_REJECT_VERSION = 6;
  localparam int unsigned HH_CNT_REJECT_TYPE = 7;
  localparam int unsigned HH_CNT_REJECT_RESERVED = 8;
  localparam int unsigned HH_CNT_REJECT_KEEP = 9;
  localparam int unsigned HH_CNT_WM_IGNORED = 10;
  localparam int unsigned HH_CNT_WM_REGRESSED = 11;
  localparam int unsigned HH_CNT_WM_ACCEPTED = 12;
  localparam int unsigned HH_CNT_PANES_CLOSED = 13;
  localparam int unsigned HH_CNT_FORCE_CLOSES = 14;
  localparam int unsigned HH_CNT_SKIP_AHEADS = 15;
  localparam int unsigned HH_CNT_BACKPRESSURE_PORT0 = 16;
  localparam int unsigned HH_CNT_BACKPRESSURE_PORT1 = 17;
  localparam int unsigned HH_CNT_ADMISSIONS = 18;
  localparam int unsigned HH_CNT_REFUSALS = 19;
  localparam int unsigned HH_CNT_EVICTIONS = 20;
  localparam int unsigned HH_CNT_REPORTS = 21;
  localparam int unsigned HH_CNT_RESULT_RECORDS = 22;
  localparam int unsigned HH_CNT_INCOMPLETE_REPORTS = 23;

  // Output record kinds and flags
  localparam int unsigned KIND_TOP_RESULT = 'h11;
  localparam int unsigned KIND_REPORT_END = 'h12;
  localparam int unsigned FLAG_SATURATED = 1;
  localparam int unsigned FLAG_REPORT_SKIP = 1;
  localparam int unsigned FLAG_INCOMPLETE = 2;

  function automatic string hh_counter_name(int unsigned index);
    case (index)
      HH_CNT_RECORDS_PORT0: return "RECORDS_PORT0";
      HH_CNT_RECORDS_PORT1: return "RECORDS_PORT1";
      HH_CNT_EVENTS_IN: return "EVENTS_IN";
      HH_CNT_EVENTS_COUNTED: return "EVENTS_COUNTED";
      HH_CNT_EVENTS_LATE: return "EVENTS_LATE";
      HH_CNT_EVENTS_EARLY: return "EVENTS_EARLY";
      HH_CNT_REJECT_VERSION: return "REJECT_VERSION";
      HH_CNT_REJECT_TYPE: return "REJECT_TYPE";
      HH_CNT_REJECT_RESERVED: return "REJECT_RESERVED";
      HH_CNT_REJECT_KEEP: return "REJECT_KEEP";
      HH_CNT_WM_IGNORED: return "WM_IGNORED";
      HH_CNT_WM_REGRESSED: return "WM_REGRESSED";
      HH_CNT_WM_ACCEPTED: return "WM_ACCEPTED";
      HH_CNT_PANES_CLOSED: return "PANES_CLOSED";
      HH_CNT_FORCE_CLOSES: return "FORCE_CLOSES";
      HH_CNT_SKIP_AHEADS: return "SKIP_AHEADS";
      HH_CNT_BACKPRESSURE_PORT0: return "BACKPRESSURE_PORT0";
      HH_CNT_BACKPRESSURE_PORT1: return "BACKPRESSURE_PORT1";
      HH_CNT_ADMISSIONS: return "ADMISSIONS";
      HH_CNT_REFUSALS: return "REFUSALS";
      HH_CNT_EVICTIONS: return "EVICTIONS";
      HH_CNT_REPORTS: return "REPORTS";
      HH_CNT_RESULT_RECORDS: return "RESULT_RECORDS";
      HH_CNT_INCOMPLETE_REPORTS: return "INCOMPLETE_REPORTS";
      default: return "UNKNOWN";
    endcase
  endfunction

  // Sketch cell of a key in one row
  function automatic int unsigned cell_of(int unsigned row, bit [31:0] key);
    bit [HH_INDEX_BITS-1:0] index;
    for (int unsigned bit_index = 0; bit_index < HH_INDEX_BITS; bit_index++)
      index[bit_index] = ^(key & ROW_MASK[row][bit_index]);
    return index;
  endfunction

  // Flat index of a cell over banks and rows
  function automatic int unsigned cell_id(int unsigned bank, int unsigned row, int unsigned cell_index);
    return (bank * HH_ROWS + row) * HH_CELLS + cell_index;
  endfunction

  function automatic longint unsigned saturating_add(longint unsigned value, longint unsigned increment);
    return (value + increment > MAX32) ? MAX32 : value + increment;
  endfunction

  // Distinct random keys, all in one bank when bank is below NUM_BANKS
  function automatic void make_hh_keys(int unsigned count, int unsigned bank, ref bit [31:0] keys[$]);
    bit seen[bit [31:0]];
    foreach (keys[index]) seen[keys[index]] = 1;
    while (keys.size() < count) begin
      bit [31:0] key = $urandom;
      if (seen.exists(key)) continue;
      if (bank < NUM_BANKS && bank_of(key) != bank) continue;
      seen[key] = 1;
      keys.push_back(key);
    end
  endfunction

  // Output records
  typedef struct {
    int unsigned kind;
    int unsigned flags;
    int unsigned rank;
    int unsigned panes;
    longint pane;
    bit [31:0] ad;
    longint unsigned estimate;
    bit unused_clear;
  } hh_result_t;

  typedef struct {
    int unsigned kind;
    int unsigned flags;
    int unsigned results;
    int unsigned panes;
    longint pane;
    longint unsigned above;
    longint unsigned covered;
    longint unsigned threshold;
    longint unsigned start_time;
    bit unused_clear;
  } hh_report_end_t;

  function automatic hh_result_t decode_result(bit [RECORD_W-1:0] data);
    hh_result_t record;
    record.kind = data[7:0];
    record.flags = data[15:8];
    record.rank = data[23:16];
    record.panes = data[31:24];
    record.pane = longint'(data[63:32]);
    record.ad = data[95:64];
    record.estimate = data[130:96];
    record.unused_clear = data[255:131] == '0;
    return record;
  endfunction

  function automatic hh_report_end_t decode_report_end(bit [RECORD_W-1:0] data);
    hh_report_end_t record;
    record.kind = data[7:0];
    record.flags = data[15:8];
    record.results = data[23:16];
    record.panes = data[31:24];
    record.pane = longint'(data[63:32]);
    record.above = data[95:64];
    record.covered = data[127:96];
    record.threshold = data[159:128];
    record.start_time = data[255:208];
    record.unused_clear = data[207:160] == '0;
    return record;
  endfunction

  // Configuration as software writes it, with the pane length as the window length
  class hh_config extends gtw_config;
    int unsigned panes = 1;
    int unsigned weight_sel = 3;
    longint unsigned threshold = HH_THRESHOLD_RESET;
    longint unsigned top_k = HH_TOP_K_RESET;

    function longint unsigned weight_of(int unsigned record_type);
      if (record_type == TYPE_IMPRESSION) return weight_sel & 1;
      if (record_type == TYPE_CLICK) return (weight_sel >> 1) & 1;
      return 0;
    endfunction
  endclass

  // One register value over time: each write may take effect anywhere between its handshake and
  // its response
  class hh_register_log;
    longint unsigned first_cycle[$];
    longint unsigned last_cycle[$];
    longint unsigned value[$];

    function void restart(longint unsigned cycle, longint unsigned initial_value);
      first_cycle.delete();
      last_cycle.delete();
      value.delete();
      add(cycle, cycle, initial_value);
    endfunction

    function void add(longint unsigned first, longint unsigned last, longint unsigned new_value);
      first_cycle.push_back(first);
      last_cycle.push_back(last);
      value.push_back(new_value);
    endfunction

    function longint unsigned current();
      return value[$];
    endfunction

    // A write in flight may take effect from its request on, and its response fixes its last cycle
    function int begin_write(longint unsigned cycle, longint unsigned new_value);
      add(cycle, NEVER, new_value);
      return value.size() - 1;
    endfunction

    function void end_write(int index, longint unsigned accepted, longint unsigned done);
      first_cycle[index] = accepted;
      last_cycle[index] = done;
    endfunction

    function void cancel_write(int index);
      first_cycle.delete(index);
      last_cycle.delete(index);
      value.delete(index);
    endfunction

    // Values that may have been in force at some cycle of [first, last]
    function void values_between(longint unsigned first, longint unsigned last, ref longint unsigned found[$]);
      found.delete();
      for (int index = 0; index < value.size(); index++) begin
        bit started = first_cycle[index] <= last;
        bit still = (index == value.size() - 1) || last_cycle[index + 1] >= first;
        if (started && still) found.push_back(value[index]);
      end
    endfunction
  endclass

  // A hand-over seen at the observation points
  class hh_handover;
    longint pane;
    bit scan;
    longint unsigned cycle;
    longint unsigned done_cycle = NEVER;
    bit held = 0;
    longint unsigned thresholds[$];
    longint unsigned top_ks[$];
    int copy_bound = -1;
  endclass

  // Reference model and checker of the engine at transaction level
  class hh_model;
    hh_config cfg;
    gtw_model ingest;
    int file_handle = 0;
    bit log_records = 0;
    int unsigned run_index = 0;
    bit active = 0;
    longint unsigned run_cycle = 0;
    longint unsigned now = 0;

    // Register values that persist across runs
    hh_register_log threshold_log;
    hh_register_log top_k_log;

    // Current pane at the observation point
    longint cur = 0;
    bit cur_synced = 0;
    bit stopped = 0;
    longint unsigned cur_edge[$];
    longint cur_value[$];
    longint unsigned close_edge[longint];

    // Drain and close latency
    bit draining = 0;
    longint drain_pane = 0;
    bit check_latency = 0;
    bit check_drain_count = 0;
    longint unsigned close_latency_max = 0;
    longint unsigned latency_error_pane = NEVER;
    longint wm_cur_hi = 0;
    longint unsigned wm_hi_time[$];

    // Events by pane, classified when their pane is handed over
    int unsigned events_seen = 0;
    int unsigned pane_events[longint][$];
    bit pane_final[longint];
    longint unsigned cell_lo[longint][int unsigned];
    longint unsigned cell_hi[longint][int unsigned];
    longint unsigned key_lo[longint][bit [31:0]];
    longint unsigned key_hi[longint][bit [31:0]];
    bit data_sure[longint];
    bit data_maybe[longint];
    bit run_keys[bit [31:0]];
    longint unsigned late_sure;
    longint unsigned late_maybe;
    longint unsigned early_sure;
    longint unsigned early_maybe;
    longint unsigned dropped_maybe;
    longint unsigned future_maybe;

    // Hand-overs and reports
    hh_handover handovers[$];
    int unsigned ends_matched = 0;
    int unsigned dones_matched = 0;
    longint next_pane = 0;
    bit [RECORD_W-1:0] pending_results[$];
    longint unsigned out_reports;
    longint unsigned out_results;
    longint unsigned out_incomplete;
    longint unsigned out_skips;
    longint unsigned out_drain_reports;
    longint unsigned report_cycles_max;
    longint unsigned ready_report_cycles_max;
    int unsigned reports_timed;
    int unsigned reports_held;
    longint unsigned last_not_ready;
    bit held_logged;
    longint unsigned handover_latency_max;
    bit listed_keys[bit [31:0]];
    bit must_marks[longint];
    bit may_marks[longint];
    bit table_full_seen = 0;
    longint last_full_pane = -100;

    // How much the checks had to work with
    longint unsigned checked_estimates;
    longint unsigned checked_guarantee;
    longint unsigned checked_ranked_out;
    longint unsigned checked_copies;

    // Report-end records of the run, for the tests
    hh_report_end_t report_ends[$];
    hh_result_t results_of[longint][$];

    function new();
      cfg = new();
      ingest = new();
      threshold_log = new();
      top_k_log = new();
      threshold_log.restart(0, HH_THRESHOLD_RESET);
      top_k_log.restart(0, HH_TOP_K_RESET);
    endfunction

    // The event file of the group-by check has one item per line, each with the cycle of its
    // observation: run ORIGIN PANE_LEN LATENESS P WEIGHT_SEL, threshold CYCLE T, topk CYCLE K,
    // event CYCLE TYPE AD TIME, preload CYCLE BANK ROW CELL SLOT VALUE, close CYCLE PANE,
    // handover CYCLE PANE SCAN, done CYCLE, held CYCLE, record CYCLE HEX, counters C0 ... C23,
    // and end or abort. A held line is the first cycle with report TREADY low after a hand-over.
    // With log_records set, every accepted record half that is not absent also gives a line
    // input CYCLE PORT KEEP HEX, for the group-by to judge on its own.
    function void open_log(string path);
      file_handle = $fopen(path, "w");
      if (file_handle == 0) tb_error($sformatf("cannot open the event file %s", path));
    endfunction

    function void close_log();
      if (file_handle != 0) $fclose(file_handle);
      file_handle = 0;
    endfunction

    function void log_line(string line);
      if (file_handle != 0) $fdisplay(file_handle, "%s", line);
    endfunction

    // A reset puts THRESHOLD and TOP_K back to their reset values and cuts a run
    function void note_reset(longint unsigned cycle);
      if (active) begin
        log_line("abort");
        active = 0;
      end
      ingest.active = 0;
      threshold_log.restart(cycle, HH_THRESHOLD_RESET);
      top_k_log.restart(cycle, HH_TOP_K_RESET);
    endfunction

    // An enable from idle starts a new run at pane 0
    function void start_run(hh_config config_in, longint unsigned cycle);
      cfg = config_in;
      ingest.start_run(cfg, cycle);
      active = 1;
      run_index++;
      run_cycle = cycle;
      now = cycle;
      cur = 0;
      cur_synced = 0;
      cur_edge.delete();
      cur_value.delete();
      cur_edge.push_back(cycle);
      cur_value.push_back(0);
      close_edge.delete();
      draining = 0;
      drain_pane = 0;
      close_latency_max = 0;
      latency_error_pane = NEVER;
      wm_cur_hi = 0;
      wm_hi_time.delete();
      wm_hi_time.push_back(cycle);
      events_seen = 0;
      pane_events.delete();
      pane_final.delete();
      cell_lo.delete();
      cell_hi.delete();
      key_lo.delete();
      key_hi.delete();
      data_sure.delete();
      data_maybe.delete();
      run_keys.delete();
      late_sure = 0;
      late_maybe = 0;
      early_sure = 0;
      early_maybe = 0;
      dropped_maybe = 0;
      future_maybe = 0;
      handovers.delete();
      ends_matched = 0;
      dones_matched = 0;
      next_pane = 0;
      pending_results.delete();
      out_reports = 0;
      out_results = 0;
      out_incomplete = 0;
      out_skips = 0;
      out_drain_reports = 0;
      report_cycles_max = 0;
      ready_report_cycles_max = 0;
      reports_timed = 0;
      reports_held = 0;
      last_not_ready = NEVER;
      held_logged = 0;
      handover_latency_max = 0;
      listed_keys.delete();
      must_marks.delete();
      may_marks.delete();
      table_full_seen = 0;
      last_full_pane = -100;
      report_ends.delete();
      results_of.delete();
      checked_estimates = 0;
      checked_guarantee = 0;
      checked_ranked_out = 0;
      checked_copies = 0;
      log_line($sformatf("run %0d %0d %0d %0d %0d", cfg.origin, cfg.window_len, cfg.lateness, cfg.panes,
                         cfg.weight_sel));
      log_line($sformatf("threshold %0d %0d", cycle, threshold_log.current()));
      log_line($sformatf("topk %0d %0d", cycle, top_k_log.current()));
    endfunction

    // Register writes that took effect, already in their logs
    function void note_threshold(int index);
      longint unsigned first = threshold_log.first_cycle[index];
      longint unsigned last = threshold_log.last_cycle[index];
      longint unsigned value = threshold_log.value[index];
      longint unsigned old_value = threshold_log.value[index - 1];
      if (!active) return;
      log_line($sformatf("threshold %0d %0d", last, value));

      // A lower value marks the reports from the oldest pane not handed over up to c+P. The pane
      // closed before the write is left out when its hand-over came first.
      if (value < old_value) begin
        longint cur_first = cur_at(first > 2 ? first - 2 : 0);
        longint cur_last = cur_at(last);
        longint oldest = cur_first;
        hh_handover handed = null;
        foreach (handovers[position]) if (handovers[position].cycle + 2 <= first) handed = handovers[position];
        if (cur_first > 0 && (handed == null || last_handed(handed) < cur_first - 1)) oldest = cur_first - 1;
        for (longint pane = oldest; pane <= cur_last + cfg.panes; pane++) may_marks[pane] = 1;
        for (longint pane = cur_last; pane <= cur_first + cfg.panes; pane++) must_marks[pane] = 1;
      end
    endfunction

    // Last pane that a hand-over covers, where a skip covers every pane up to the one it opens
    function longint last_handed(hh_handover item);
      return item.scan ? item.pane : cur_at(item.cycle) - 1;
    endfunction

    function void note_top_k(int index);
      if (active) log_line($sformatf("topk %0d %0d", top_k_log.last_cycle[index], top_k_log.value[index]));
    endfunction

    // A test that forces refusals of updates of pane q names the reports they must mark
    function void expect_marks(longint first_pane, longint last_pane);
      for (longint pane = first_pane; pane <= last_pane; pane++) begin
        must_marks[pane] = 1;
        may_marks[pane] = 1;
      end
    endfunction

    // Current pane after a cycle
    function longint cur_at(longint unsigned change_cycle);
      int low = 0;
      int high = cur_edge.size() - 1;
      if (cur_edge.size() == 0 || cur_edge[0] > change_cycle) return cur_value.size() == 0 ? 0 : cur_value[0];
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (cur_edge[middle] <= change_cycle) low = middle;
        else high = middle - 1;
      end
      return cur_value[low];
    endfunction

    // Accepted beat of one port, whose events go to the event file and to their pane
    function void accept_beat(longint unsigned cycle, int unsigned port, bit [BEAT_W-1:0] data,
                              bit [KEEP_W-1:0] keep);
      if (!active) return;
      if (log_records) begin
        for (int unsigned half = 0; half < 2; half++) begin
          if (keep[RECORD_KEEP_W*half +: RECORD_KEEP_W] == '0) continue;
          log_line($sformatf("input %0d %0d %h %h", cycle, port, keep[RECORD_KEEP_W*half +: RECORD_KEEP_W],
                             data[RECORD_W*half +: RECORD_W]));
        end
      end
      ingest.accept_beat(cycle, port, data, keep);
      while (events_seen < ingest.events.size()) begin
        event_t item = ingest.events[events_seen];
        log_line($sformatf("event %0d %0d %0d %0d", item.cycle, item.record_type, item.ad, item.time_ms));
        if (cfg.weight_of(item.record_type) != 0) run_keys[item.ad] = 1;
        if (pane_final.exists(item.window)) classify(events_seen);
        else pane_events[item.window].push_back(events_seen);
        events_seen++;
      end
    endfunction

    // Once per cycle, with the port stalls that count for the close rule
    function void note_cycle(longint unsigned cycle, bit stall0, bit stall1);
      now = cycle;
      if (!active) return;
      ingest.note_cycle(cycle, stall0, stall1);
      note_watermark_bound(cycle);
      check_close_latency(cycle);
    endfunction

    // The latency bound holds for closes by the watermark rule. The bound of the ingest model also
    // counts force-closes by events that may turn out early, so the watermark panes are kept apart.
    function void note_watermark_bound(longint unsigned cycle);
      longint reached;
      if (ingest.eff_hi < cfg.origin + cfg.lateness) return;
      reached = cfg.window_of(ingest.eff_hi - cfg.lateness);
      while (wm_cur_hi < reached) begin
        wm_cur_hi++;
        wm_hi_time.push_back(cycle);
      end
    endfunction

    // Cycle at which the watermark rule let the current pane close, once the report before it has
    // finished. A skip that opened the pane holds back no close, so only the skip itself counts.
    function longint unsigned close_due();
      longint unsigned due;
      if (draining || cur + 1 > wm_cur_hi) return NEVER;
      due = wm_hi_time[cur + 1];
      if (cur >= 1) begin
        if (handovers.size() == 0) return NEVER;
        if (!handovers[$].scan && last_handed(handovers[$]) == cur - 1) begin
          if (cur_edge[$] > due) due = cur_edge[$];
          return due;
        end
        if (handovers[$].pane != cur - 1 || handovers[$].done_cycle == NEVER) return NEVER;
        if (handovers[$].done_cycle > due) due = handovers[$].done_cycle;
      end
      return due;
    endfunction

    function void check_close_latency(longint unsigned cycle);
      longint unsigned due;
      if (!check_latency || !cur_synced) return;
      due = close_due();
      if (due == NEVER || cycle <= due + CLOSE_LATENCY + 8) return;
      if (ingest.stalled_between(0, due, cycle) || ingest.stalled_between(1, due, cycle)) return;
      if (latency_error_pane == longint'(cur)) return;
      latency_error_pane = cur;
      tb_error($sformatf("cycle %0d: pane %0d is still current, although the rule let it close at cycle %0d", cycle,
                         cur, due));
    endfunction

    // Current pane at the observation point, which a close moves by one and a skip by several
    function void note_cur(longint unsigned cycle, longint value);
      longint unsigned change_cycle = cycle - 1;
      if (!active) return;
      if (!cur_synced) begin
        if (value == 0) cur_synced = 1;
        else if (cycle == run_cycle + 16)
          tb_error($sformatf("cycle %0d: current pane %0d after an enable from idle", cycle, value));
        return;
      end
      if (value == cur) return;
      if (value < cur) begin
        tb_error($sformatf("cycle %0d: current pane moved back from %0d to %0d", cycle, cur, value));
        cur = value;
        return;
      end
      if (value > ingest.cur_hi)
        tb_error($sformatf("cycle %0d: pane %0d is current before the close rule allowed it (bound %0d)", cycle, value,
                           ingest.cur_hi));

      // Stop the test on a runaway pane index, which would log a close for every pane it passed
      if (value > ingest.cur_hi + RUNAWAY_PANES) begin
        stopped = 1;
        active = 0;
        return;
      end
      if (check_latency && value == cur + 1) begin
        longint unsigned due = close_due();
        if (due != NEVER && change_cycle >= due && change_cycle - due > close_latency_max)
          close_latency_max = change_cycle - due;
      end
      for (longint pane = cur; pane < value; pane++) begin
        close_edge[pane] = change_cycle;
        log_line($sformatf("close %0d %0d", change_cycle, pane));
      end
      cur = value;
      cur_edge.push_back(change_cycle);
      cur_value.push_back(value);
    endfunction

    // Classify one event against the observed closes. The event is classified when it leaves its
    // lane, which is within the close latency of its acceptance unless its port stalled meanwhile,
    // so it can end up counted, late or early, or in more than one of these.
    function void classify(int unsigned index);
      event_t item = ingest.events[index];
      longint pane = item.window;
      longint unsigned accepted = item.cycle;
      longint unsigned weight = cfg.weight_of(item.record_type);
      longint unsigned closed = close_edge.exists(pane) ? close_edge[pane] : NEVER;
      longint unsigned horizon = accepted + CLOSE_LATENCY;
      longint cur_first = cur_at(accepted);
      longint cur_last;
      bit can_late;
      bit can_early;
      if (ingest.stalled_between(item.port, accepted, horizon) || horizon > now) horizon = now;
      cur_last = cur_at(horizon);
      if (cur_last < cur_first) cur_last = cur_first;

      if (accepted >= closed || pane < cur_first) begin
        late_sure++;
        return;
      end
      if (pane >= cur_last + 3) begin
        early_sure++;
        return;
      end
      can_early = pane >= cur_first + 3;
      can_late = closed != NEVER && (closed - accepted <= CLOSE_LATENCY ||
                                     ingest.stalled_between(item.port, accepted, closed));
      if (can_early) early_maybe++;
      if (can_late) late_maybe++;
      if (can_early || can_late) dropped_maybe++;
      if (pane >= cur_first + 2) future_maybe++;
      if (weight == 0) return;
      add_weight(pane, item.ad, weight, !can_early && !can_late);
    endfunction

    function void add_weight(longint pane, bit [31:0] key, longint unsigned weight, bit sure);
      int unsigned bank = bank_of(key);
      for (int unsigned row = 0; row < HH_ROWS; row++) begin
        int unsigned id = cell_id(bank, row, cell_of(row, key));
        longint unsigned value;
        value = (cell_hi.exists(pane) && cell_hi[pane].exists(id)) ? cell_hi[pane][id] : 0;
        cell_hi[pane][id] = saturating_add(value, weight);
        if (sure) begin
          value = (cell_lo.exists(pane) && cell_lo[pane].exists(id)) ? cell_lo[pane][id] : 0;
          cell_lo[pane][id] = saturating_add(value, weight);
        end
      end
      value_add(key_hi, pane, key, weight);
      if (sure) value_add(key_lo, pane, key, weight);
      data_maybe[pane] = 1;
      if (sure) data_sure[pane] = 1;
    endfunction

    static function void value_add(ref longint unsigned table_in[longint][bit [31:0]], input longint pane,
                                   input bit [31:0] key, input longint unsigned weight);
      if (table_in.exists(pane) && table_in[pane].exists(key)) table_in[pane][key] += weight;
      else table_in[pane][key] = weight;
    endfunction

    // Classify every event of the panes up to one
    function void finalize_upto(longint last_pane);
      longint panes[$];
      foreach (pane_events[pane]) if (pane <= last_pane && !pane_final.exists(pane)) panes.push_back(pane);
      foreach (panes[index]) begin
        longint pane = panes[index];
        int unsigned members[$] = pane_events[pane];
        pane_final[pane] = 1;
        foreach (members[position]) classify(members[position]);
        pane_events.delete(pane);
      end
    endfunction

    // A slot value written straight into the sketch RAM of an open pane before its events
    function void preload(longint unsigned cycle, longint pane, int unsigned bank, int unsigned row,
                          int unsigned cell_index, longint unsigned value);
      int unsigned id = cell_id(bank, row, cell_index);
      longint slot = pane % longint'(HH_SLOTS);
      if (slot < 0) slot += longint'(HH_SLOTS);
      log_line($sformatf("preload %0d %0d %0d %0d %0d %0d", cycle, bank, row, cell_index, slot, value));
      cell_lo[pane][id] = value;
      cell_hi[pane][id] = value;
      if (value != 0) begin
        data_sure[pane] = 1;
        data_maybe[pane] = 1;
      end
    endfunction

    // Estimate range of a key over panes first..last
    function void estimate(bit [31:0] key, longint first, longint last, output longint unsigned low,
                           output longint unsigned high, output bit saturated_sure, output bit saturated_maybe);
      int unsigned bank = bank_of(key);
      low = NEVER;
      high = NEVER;
      saturated_sure = 0;
      saturated_maybe = 0;
      for (int unsigned row = 0; row < HH_ROWS; row++) begin
        int unsigned id = cell_id(bank, row, cell_of(row, key));
        longint unsigned sum_low = 0;
        longint unsigned sum_high = 0;
        for (longint pane = first; pane <= last; pane++) begin
          if (cell_lo.exists(pane) && cell_lo[pane].exists(id)) begin
            sum_low += cell_lo[pane][id];
            if (cell_lo[pane][id] == MAX32) saturated_sure = 1;
          end
          if (cell_hi.exists(pane) && cell_hi[pane].exists(id)) begin
            sum_high += cell_hi[pane][id];
            if (cell_hi[pane][id] == MAX32) saturated_maybe = 1;
          end
        end
        if (sum_low < low) low = sum_low;
        if (sum_high < high) high = sum_high;
      end
    endfunction

    // True weighted count of a key over panes first..last, counting only events surely counted
    function longint unsigned true_low(bit [31:0] key, longint first, longint last);
      longint unsigned total = 0;
      for (longint pane = first; pane <= last; pane++)
        if (key_lo.exists(pane) && key_lo[pane].exists(key)) total += key_lo[pane][key];
      return total;
    endfunction

    // A hand-over seen at the observation points
    function void note_handover(longint unsigned cycle, longint pane, bit scan);
      hh_handover item = new();
      if (!active) return;
      log_line($sformatf("handover %0d %0d %0d", cycle, pane, scan));
      held_logged = 0;
      if (handovers.size() > dones_matched)
        tb_error($sformatf("cycle %0d: hand-over of pane %0d while the report of pane %0d runs", cycle, pane,
                           handovers[dones_matched].pane));
      if (scan && pane >= cur)
        tb_error($sformatf("cycle %0d: hand-over of pane %0d, which has not closed (current pane %0d)", cycle, pane,
                           cur));

      // The hand-over follows the close once the queued events of the pane are counted and the skip
      // before it, if any, has finished. A skip holds no slot, so the pane may have closed while the
      // output still held the skip's record.
      if (scan && close_edge.exists(pane)) begin
        longint unsigned closed = close_edge[pane];
        longint unsigned quiet_from = (closed > QUEUE_DRAIN_SLACK) ? closed - QUEUE_DRAIN_SLACK : 0;
        longint unsigned skip_done = 0;
        longint unsigned start;
        longint unsigned deadline;
        if (handovers.size() > 0 && !handovers[$].scan)
          skip_done = (handovers[$].done_cycle == NEVER) ? cycle : handovers[$].done_cycle;
        start = (skip_done > closed) ? skip_done : closed;
        deadline = (skip_done > closed + QUEUE_DRAIN_SLACK) ? skip_done : closed + QUEUE_DRAIN_SLACK;
        deadline += HANDOVER_LATENCY;
        if (cycle - start > handover_latency_max) handover_latency_max = cycle - start;
        if (cycle > deadline && !ingest.stalled_between(0, quiet_from, cycle) &&
            !ingest.stalled_between(1, quiet_from, cycle)) begin
          if (skip_done > closed + QUEUE_DRAIN_SLACK)
            tb_error($sformatf("cycle %0d: hand-over of pane %0d comes %0d cycles after the skip before it ended",
                               cycle, pane, cycle - skip_done));
          else
            tb_error($sformatf("cycle %0d: hand-over of pane %0d comes %0d cycles after its close", cycle, pane,
                               cycle - closed));
        end
      end
      item.pane = pane;
      item.scan = scan;
      item.cycle = cycle;
      threshold_log.values_between(cycle - HANDOVER_SLACK, cycle + HANDOVER_SLACK, item.thresholds);
      top_k_log.values_between(cycle - HANDOVER_SLACK, cycle + HANDOVER_SLACK, item.top_ks);
      handovers.push_back(item);
      if (scan) finalize_upto(pane);

      // A skip-ahead removes every mark
      if (!scan) begin
        longint marked[$];
        foreach (may_marks[held]) if (held >= pane) marked.push_back(held);
        foreach (marked[index]) begin
          may_marks.delete(marked[index]);
          must_marks.delete(marked[index]);
        end
      end
    endfunction

    // Upper bound of the candidate copy at a hand-over
    function void note_copy_bound(int count);
      if (!active || handovers.size() == 0) return;
      handovers[$].copy_bound = count;
    endfunction

    function void note_report_done(longint unsigned cycle);
      hh_handover item;
      longint unsigned since;
      if (!active) return;
      if (dones_matched >= handovers.size()) begin
        tb_error($sformatf("cycle %0d: report done without a hand-over", cycle));
        return;
      end
      log_line($sformatf("done %0d", cycle));
      item = handovers[dones_matched];
      since = (dones_matched > 0) ? handovers[dones_matched - 1].cycle : run_cycle;
      item.done_cycle = cycle;
      if (cycle - item.cycle > report_cycles_max) report_cycles_max = cycle - item.cycle;
      dones_matched++;

      // Check that the next pane closed only after this report, where a skip holds back no close
      if (item.scan && close_edge.exists(item.pane + 1) && close_edge[item.pane + 1] + CLOSE_DONE_SLACK < cycle)
        tb_error($sformatf("cycle %0d: pane %0d closed at cycle %0d, before the report of pane %0d had finished",
                           cycle, item.pane + 1, close_edge[item.pane + 1], item.pane));

      // The bound holds only for a report whose output was ready since the hand-over before it
      item.held = last_not_ready != NEVER && last_not_ready >= since;
      if (item.held) begin
        reports_held++;
        return;
      end
      reports_timed++;
      if (cycle - item.cycle > ready_report_cycles_max) ready_report_cycles_max = cycle - item.cycle;
      if (cycle - item.cycle > REPORT_LIMIT)
        tb_error($sformatf("cycle %0d: the report of pane %0d took %0d cycles from its hand-over, above %0d", cycle,
                           item.pane, cycle - item.cycle, REPORT_LIMIT));
    endfunction

    // Report TREADY once per cycle: the first cycle it is low after each hand-over goes to the event file
    function void note_sink(longint unsigned cycle, bit ready);
      if (!active || ready) return;
      last_not_ready = cycle;
      if (held_logged) return;
      log_line($sformatf("held %0d", cycle));
      held_logged = 1;
    endfunction

    // A full candidate table allows refusals of updates of the open panes
    function void note_table_full(longint unsigned cycle);
      if (!active) return;
      table_full_seen = 1;
      if (cur == last_full_pane) return;
      last_full_pane = cur;
      for (longint pane = cur - 1; pane <= cur + 2 + cfg.panes; pane++) may_marks[pane] = 1;
    endfunction

    // An enable while a drain runs resumes the run and ends the drain after the report in progress
    function void note_resume();
      draining = 0;
    endfunction

    function void note_drain(longint unsigned cycle);
      draining = 1;
      drain_pane = cur;
      out_drain_reports = 0;
      ingest.raise_hi(cur + 2 * longint'(cfg.panes) + 4, cycle);
    endfunction

    // One output beat
    function void observe_output(longint unsigned cycle, bit [RECORD_W-1:0] data);
      int unsigned kind = data[7:0];
      if (!active) begin
        tb_error($sformatf("cycle %0d: output record of kind %0h outside a run", cycle, kind));
        return;
      end
      log_line($sformatf("record %0d %064h", cycle, data));
      if (kind == KIND_TOP_RESULT) begin
        hh_result_t record = decode_result(data);
        if (record.pane != next_pane)
          tb_error($sformatf("cycle %0d: result of pane %0d while pane %0d is due", cycle, record.pane, next_pane));
        pending_results.push_back(data);
      end else if (kind == KIND_REPORT_END) begin
        check_report(cycle, decode_report_end(data));
      end else begin
        tb_error($sformatf("cycle %0d: output record of unknown kind %0h", cycle, kind));
      end
    endfunction

    // Every check of one report, when its report-end arrives
    function void check_report(longint unsigned cycle, hh_report_end_t record);
      hh_handover handover;
      hh_result_t results[$];
      bit skip = (record.flags & FLAG_REPORT_SKIP) != 0;
      bit incomplete = (record.flags & FLAG_INCOMPLETE) != 0;
      longint pane = record.pane;
      longint first = pane - longint'(cfg.panes) + 1;
      longint unsigned threshold = record.threshold;
      bit top_k_fits = 0;
      longint unsigned guarantee = 0;
      longint unsigned possible = 0;
      string what = $sformatf("report-end of pane %0d", pane);

      out_reports++;
      if (skip) out_skips++;
      if (incomplete) out_incomplete++;
      if (draining && !skip && pane >= drain_pane) out_drain_reports++;
      report_ends.push_back(record);
      foreach (pending_results[index]) results.push_back(decode_result(pending_results[index]));
      pending_results.delete();
      results_of[pane] = results;

      // Fields
      if (record.flags & ~(FLAG_REPORT_SKIP | FLAG_INCOMPLETE))
        tb_error($sformatf("%s has flags %0h", what, record.flags));
      if (!record.unused_clear) tb_error($sformatf("%s has nonzero unused bits", what));
      if (record.panes != cfg.panes) tb_error($sformatf("%s has P %0d, expected %0d", what, record.panes, cfg.panes));
      if (pane != next_pane) tb_error($sformatf("cycle %0d: %s, expected pane %0d next", cycle, what, next_pane));
      if (record.start_time != cfg.start_of(pane))
        tb_error($sformatf("%s has start %0d, expected %0d", what, record.start_time, cfg.start_of(pane)));
      if (record.results != results.size())
        tb_error($sformatf("%s counts %0d results, %0d were written", what, record.results, results.size()));

      // Hand-over of this report
      if (ends_matched >= handovers.size()) begin
        tb_error($sformatf("cycle %0d: %s without a hand-over", cycle, what));
        handover = new();
        handover.pane = pane;
        handover.scan = !skip;
        threshold_log.values_between(cycle, cycle, handover.thresholds);
        top_k_log.values_between(cycle, cycle, handover.top_ks);
      end else begin
        handover = handovers[ends_matched++];
      end
      if (handover.pane != pane || handover.scan == skip)
        tb_error($sformatf("%s (skip %0d) follows the hand-over of pane %0d with scan %0d", what, skip,
                           handover.pane, handover.scan));
      if (!(threshold inside {handover.thresholds}))
        tb_error($sformatf("%s has T %0d, the hand-over saw %p", what, threshold, handover.thresholds));

      // A report that took a lowered T at its hand-over is marked
      for (int index = 1; index < threshold_log.value.size(); index++) begin
        if (threshold_log.value[index] < threshold_log.value[index - 1] && threshold == threshold_log.value[index] &&
            handover.cycle + HANDOVER_SLACK >= threshold_log.first_cycle[index] &&
            handover.cycle <= threshold_log.last_cycle[index] + HANDOVER_SLACK && !incomplete && !skip)
          tb_error($sformatf("%s uses T %0d, lowered at its hand-over, and is not flagged incomplete", what,
                             threshold));
      end

      // Skip-ahead
      if (skip) begin
        longint after = pane + longint'(record.covered);
        if (record.covered < 2) tb_error($sformatf("%s skips %0d panes", what, record.covered));
        if (results.size() != 0 || record.above != 0) tb_error($sformatf("%s of a skip lists keys", what));
        if (incomplete) tb_error($sformatf("%s of a skip is flagged incomplete", what));
        if (cur < after) tb_error($sformatf("%s skips to pane %0d, the current pane is %0d", what, after, cur));
        for (longint held = first; held <= pane + 1; held++)
          if (data_sure.exists(held)) tb_error($sformatf("%s skips while pane %0d holds data", what, held));
        finalize_upto(after - 1);
        for (longint held = pane; held < after; held++)
          if (data_sure.exists(held))
            tb_error($sformatf("%s skipped pane %0d, which holds counted events", what, held));
        next_pane = after;
        return;
      end
      if (record.covered != 1) tb_error($sformatf("%s covers %0d panes", what, record.covered));
      next_pane = pane + 1;

      // Result order, fields and estimates
      foreach (results[index]) begin
        hh_result_t result = results[index];
        longint unsigned low;
        longint unsigned high;
        bit saturated_sure;
        bit saturated_maybe;
        bit saturated = (result.flags & FLAG_SATURATED) != 0;
        string name = $sformatf("result %0d of pane %0d (ad %0d)", index + 1, pane, result.ad);
        out_results++;
        listed_keys[result.ad] = 1;
        if (result.kind != KIND_TOP_RESULT || result.flags & ~FLAG_SATURATED || !result.unused_clear)
          tb_error($sformatf("%s has flags %0h or nonzero unused bits", name, result.flags));
        if (result.rank != index + 1) tb_error($sformatf("%s has rank %0d", name, result.rank));
        if (result.panes != cfg.panes) tb_error($sformatf("%s has P %0d", name, result.panes));
        if (result.estimate < threshold)
          tb_error($sformatf("%s has estimate %0d below T %0d", name, result.estimate, threshold));
        if (!run_keys.exists(result.ad)) tb_error($sformatf("%s names a key with no weighted event", name));
        for (int other = 0; other < index; other++)
          if (results[other].ad == result.ad) tb_error($sformatf("%s lists its key a second time", name));
        if (index > 0) begin
          hh_result_t previous = results[index - 1];
          if (previous.estimate < result.estimate || (previous.estimate == result.estimate && previous.ad > result.ad))
            tb_error($sformatf("%s (estimate %0d) ranks after ad %0d (estimate %0d)", name, result.estimate,
                               previous.ad, previous.estimate));
        end
        estimate(result.ad, first, pane, low, high, saturated_sure, saturated_maybe);
        checked_estimates++;
        if (result.estimate < low || result.estimate > high)
          tb_error($sformatf("%s has estimate %0d, the model allows %0d to %0d", name, result.estimate, low, high));
        if (saturated && !saturated_maybe) tb_error($sformatf("%s is flagged saturated", name));
        if (!saturated && saturated_sure) tb_error($sformatf("%s is not flagged saturated", name));
      end

      // Number of results against K and the keys above T
      foreach (handover.top_ks[index])
        if (record.results == ((handover.top_ks[index] < record.above) ? handover.top_ks[index] : record.above))
          top_k_fits = 1;
      if (!top_k_fits)
        tb_error($sformatf("%s writes %0d results with %0d keys above T and K of %p", what, record.results,
                           record.above, handover.top_ks));
      if (handover.copy_bound >= 0) checked_copies++;
      if (handover.copy_bound >= 0 && record.above > longint'(handover.copy_bound))
        tb_error($sformatf("%s counts %0d keys above T, the candidate copy held at most %0d", what, record.above,
                           handover.copy_bound));

      // Keys of the guarantee and keys that can be above T
      foreach (run_keys[key]) begin
        longint unsigned low;
        longint unsigned high;
        bit saturated_sure;
        bit saturated_maybe;
        longint unsigned count = true_low(key, first, pane);
        estimate(key, first, pane, low, high, saturated_sure, saturated_maybe);
        if (high >= threshold) possible++;
        if (count < threshold) continue;
        guarantee++;
        if (incomplete) continue;
        checked_guarantee++;
        if (listed(results, key)) continue;
        if (results.size() < record.above && results.size() > 0) begin
          hh_result_t last = results[$];
          checked_ranked_out++;
          if (low > last.estimate || (low == last.estimate && high == low && key < last.ad))
            tb_error($sformatf("%s leaves out ad %0d (count %0d, estimate %0d to %0d), ranked before its last result",
                               what, key, count, low, high));
        end else begin
          tb_error($sformatf("%s leaves out ad %0d, whose count %0d reaches T %0d", what, key, count, threshold));
        end
      end
      if (record.above > possible)
        tb_error($sformatf("%s counts %0d keys above T, at most %0d can be", what, record.above, possible));
      if (!incomplete && record.above < guarantee)
        tb_error($sformatf("%s counts %0d keys above T, %0d keys surely reach it", what, record.above, guarantee));

      // Incomplete flag
      if (incomplete && !may_marks.exists(pane))
        tb_error($sformatf("%s is flagged incomplete with no refusal or lower T that can mark it", what));
      if (!incomplete && must_marks.exists(pane)) tb_error($sformatf("%s is not flagged incomplete", what));
    endfunction

    static function bit listed(hh_result_t results[$], bit [31:0] key);
      foreach (results[index]) if (results[index].ad == key) return 1;
      return 0;
    endfunction

    // Reports a drain must write: it closes panes while any slot holds data
    function longint drain_reports(bit maybe);
      longint pane = drain_pane;
      forever begin
        bit data = 0;
        for (longint held = pane - longint'(cfg.panes) + 1; held <= pane + 1; held++)
          if (maybe ? data_maybe.exists(held) : data_sure.exists(held)) data = 1;
        if (!data) break;
        pane++;
      end
      return pane - drain_pane;
    endfunction

    // End of run: the engine is idle and its counters have been read
    function void final_check(counters_t counter);
      longint unsigned late_low;
      longint unsigned late_high;
      longint unsigned early_low;
      longint unsigned early_high;
      finalize_upto(64'sh7FFF_FFFF_FFFF_FFFF);

      if (pending_results.size() != 0) tb_error($sformatf("%0d results without a report-end", pending_results.size()));
      if (ends_matched != handovers.size())
        tb_error($sformatf("%0d hand-overs without a report-end", handovers.size() - ends_matched));
      if (dones_matched != handovers.size())
        tb_error($sformatf("%0d hand-overs without report done", handovers.size() - dones_matched));
      foreach (data_sure[pane])
        if (pane >= next_pane - longint'(cfg.panes) + 1)
          tb_error($sformatf("pane %0d holds counted events, but the reports end at pane %0d", pane, next_pane - 1));
      if (draining) begin
        longint low = drain_reports(0);
        longint high = drain_reports(1);
        if (check_drain_count && (out_drain_reports < low || out_drain_reports > high))
          tb_error($sformatf("the drain from pane %0d wrote %0d reports, expected %0d to %0d", drain_pane,
                             out_drain_reports, low, high));
      end

      // Counters from the ingest model
      check_counter(counter, HH_CNT_RECORDS_PORT0, ingest.records_port[0]);
      check_counter(counter, HH_CNT_RECORDS_PORT1, ingest.records_port[1]);
      check_counter(counter, HH_CNT_EVENTS_IN, ingest.events_in);
      check_counter(counter, HH_CNT_REJECT_VERSION, ingest.reject_version);
      check_counter(counter, HH_CNT_REJECT_TYPE, ingest.reject_type);
      check_counter(counter, HH_CNT_REJECT_RESERVED, ingest.reject_reserved);
      check_counter(counter, HH_CNT_REJECT_KEEP, ingest.reject_keep);
      check_counter(counter, HH_CNT_WM_IGNORED, ingest.wm_ignored);
      check_counter(counter, HH_CNT_WM_REGRESSED, ingest.wm_regressed);
      check_counter(counter, HH_CNT_WM_ACCEPTED, ingest.wm_accepted);

      // Counters from the reports
      check_counter(counter, HH_CNT_REPORTS, out_reports);
      check_counter(counter, HH_CNT_PANES_CLOSED, out_reports);
      check_counter(counter, HH_CNT_SKIP_AHEADS, out_skips);
      check_counter(counter, HH_CNT_RESULT_RECORDS, out_results);
      check_counter(counter, HH_CNT_INCOMPLETE_REPORTS, out_incomplete);

      // Late and early events within the close latency rule, and conservation
      late_low = late_sure;
      late_high = late_sure + late_maybe;
      early_low = early_sure;
      early_high = early_sure + early_maybe;
      if (counter[HH_CNT_EVENTS_LATE] < late_low || counter[HH_CNT_EVENTS_LATE] > late_high)
        tb_error($sformatf("EVENTS_LATE reads %0d, expected %0d to %0d", counter[HH_CNT_EVENTS_LATE], late_low,
                           late_high));
      if (counter[HH_CNT_EVENTS_EARLY] < early_low || counter[HH_CNT_EVENTS_EARLY] > early_high)
        tb_error($sformatf("EVENTS_EARLY reads %0d, expected %0d to %0d", counter[HH_CNT_EVENTS_EARLY], early_low,
                           early_high));
      if (counter[HH_CNT_EVENTS_LATE] + counter[HH_CNT_EVENTS_EARLY] > late_sure + early_sure + dropped_maybe)
        tb_error($sformatf("EVENTS_LATE + EVENTS_EARLY reads %0d, at most %0d events can have been dropped",
                           counter[HH_CNT_EVENTS_LATE] + counter[HH_CNT_EVENTS_EARLY],
                           late_sure + early_sure + dropped_maybe));
      if (counter[HH_CNT_EVENTS_IN] != counter[HH_CNT_EVENTS_COUNTED] + counter[HH_CNT_EVENTS_LATE] +
                                       counter[HH_CNT_EVENTS_EARLY])
        tb_error($sformatf("EVENTS_IN %0d differs from EVENTS_COUNTED %0d + EVENTS_LATE %0d + EVENTS_EARLY %0d",
                           counter[HH_CNT_EVENTS_IN], counter[HH_CNT_EVENTS_COUNTED], counter[HH_CNT_EVENTS_LATE],
                           counter[HH_CNT_EVENTS_EARLY]));
      if (counter[HH_CNT_FORCE_CLOSES] > future_maybe || counter[HH_CNT_FORCE_CLOSES] > out_reports)
        tb_error($sformatf("FORCE_CLOSES reads %0d, only %0d events could be two panes ahead",
                           counter[HH_CNT_FORCE_CLOSES], future_maybe));

      // Candidate tables
      if (counter[HH_CNT_ADMISSIONS] != counter[HH_CNT_EVICTIONS])
        tb_error($sformatf("ADMISSIONS %0d and EVICTIONS %0d differ on an idle engine", counter[HH_CNT_ADMISSIONS],
                           counter[HH_CNT_EVICTIONS]));
      if (counter[HH_CNT_ADMISSIONS] < listed_keys.size())
        tb_error($sformatf("ADMISSIONS reads %0d, %0d keys were listed", counter[HH_CNT_ADMISSIONS],
                           listed_keys.size()));
      if (!table_full_seen && counter[HH_CNT_REFUSALS] != 0)
        tb_error($sformatf("REFUSALS reads %0d, but no candidate table was ever full", counter[HH_CNT_REFUSALS]));

      log_line($sformatf("counters %s", counters_text(counter)));
      log_line("end");
      active = 0;
      ingest.active = 0;
    endfunction

    static function string counters_text(counters_t counter);
      string text = "";
      foreach (counter[index]) text = {text, (index == 0) ? "" : " ", $sformatf("%0d", counter[index])};
      return text;
    endfunction

    static function void check_counter(counters_t counter, int unsigned index, longint unsigned expected);
      if (counter[index] != expected)
        tb_error($sformatf("counter %s reads %0d, expected %0d", hh_counter_name(index), counter[index], expected));
    endfunction
  endclass

endpackage
