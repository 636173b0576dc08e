// Sketch bank unit test

module tb_hh_sketch_bank;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned ENVS = 3;

  logic                   clk;
  logic        [ENVS-1:0] done;
  int unsigned            errors [ENVS];
  int unsigned            cycles;

  // Formal size: 2 rows of 4 cells, 4 candidates, 2 lanes
  tb_hh_sketch_bank_env #(
      .NAME      ("formal"),
      .NUM_LANES (2),
      .ROWS      (2),
      .CELLS     (4),
      .CANDIDATES(4),
      .SEED      (11),
      .POOL_KEYS (24),
      .GROUPS    (3),
      .GROUP_KEYS(4),
      .PHASE_OPS (4000),
      .WINDOWS   (16)
  ) u_formal (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  // Keys that collide in every row: 4 rows of 8 cells, 6 candidates, 3 lanes
  tb_hh_sketch_bank_env #(
      .NAME      ("small"),
      .NUM_LANES (3),
      .ROWS      (4),
      .CELLS     (8),
      .CANDIDATES(6),
      .SEED      (22),
      .POOL_KEYS (40),
      .GROUPS    (4),
      .GROUP_KEYS(5),
      .PHASE_OPS (4000),
      .WINDOWS   (16)
  ) u_small (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  // Full size: 4 rows of 512 cells, 32 candidates, 4 lanes
  tb_hh_sketch_bank_env #(
      .NAME      ("full"),
      .NUM_LANES (4),
      .ROWS      (4),
      .CELLS     (512),
      .CANDIDATES(32),
      .SEED      (33),
      .POOL_KEYS (300),
      .GROUPS    (12),
      .GROUP_KEYS(6),
      .PHASE_OPS (6000),
      .WINDOWS   (14)
  ) u_full (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int unsigned total;
    wait (done == '1);
    total = 0;
    for (int unsigned i = 0; i < ENVS; i++) begin
      total += errors[i];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

module tb_hh_sketch_bank_env
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
    parameter string       NAME       = "full",
    parameter int unsigned NUM_LANES  = 4,
    parameter int unsigned ROWS       = 4,
    parameter int unsigned CELLS      = 512,
    parameter int unsigned CANDIDATES = 32,
    parameter int unsigned SEED       = 1,
    parameter int unsigned POOL_KEYS  = 300,
    parameter int unsigned GROUPS     = 12,
    parameter int unsigned GROUP_KEYS = 6,
    parameter int unsigned PHASE_OPS  = 2500,
    parameter int unsigned WINDOWS    = 10
) (
    input  logic        i_clk,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int unsigned CELL_W = $clog2(CELLS);
  localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1;
  localparam longint unsigned SLOT_MAX = (64'd1 << SLOT_COUNT_W) - 1;
  localparam longint unsigned NO_ESTIMATE = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned MAX_SPACING = 8;
  localparam int unsigned RECENT_KEYS = 8;
  localparam int unsigned QUIET_CYCLES = 10;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned SWEEP_ROUNDS = 6;
  localparam int unsigned SWEEP_REPEATS = 4;
  localparam int unsigned HOLD_PROBES = 48;
  localparam int unsigned HOLD_SPACING = 4;
  localparam int unsigned CLEAR_MARGIN = 8;
  localparam int unsigned EDGE_TRIALS = 8;

  // Cycles from stage 0 to the event count, the slot write, the clear done pulse and the results
  // of the table stage (probe result, table counters, candidate valid bits)
  localparam int unsigned LAT_COUNTED = 1;
  localparam int unsigned LAT_WRITTEN = 2;
  localparam int unsigned LAT_CLEAR_DONE = 3;
  localparam int unsigned LAT_TABLE = 7;

  // Cell index masks of the interface specification, rows 0 to 3, index bits 0 to 8
  localparam logic [KEY_W-1:0] INDEX_MASK[4][9] = '{
      '{
          32'h428A2F98,
          32'h71374491,
          32'hB5C0FBCF,
          32'hE9B5DBA5,
          32'h3956C25B,
          32'h59F111F1,
          32'h923F82A4,
          32'hAB1C5ED5,
          32'hD807AA98
      },
      '{
          32'h12835B01,
          32'h243185BE,
          32'h550C7DC3,
          32'h72BE5D74,
          32'h80DEB1FE,
          32'h9BDC06A7,
          32'hC19BF174,
          32'hE49B69C1,
          32'hEFBE4786
      },
      '{
          32'h0FC19DC6,
          32'h240CA1CC,
          32'h2DE92C6F,
          32'h4A7484AA,
          32'h5CB0A9DC,
          32'h76F988DA,
          32'h983E5152,
          32'hA831C66D,
          32'hB00327C8
      },
      '{
          32'hBF597FC7,
          32'hC6E00BF3,
          32'hD5A79147,
          32'h06CA6351,
          32'h14292967,
          32'h27B70A85,
          32'h2E1B2138,
          32'h4D2C6DFC,
          32'h53380D13
      }
  };

  typedef struct packed {
    logic [KEY_W-1:0]             key;
    logic                         parity;
    logic [NUM_LANES-1:0]         mask;
    lane_counts_t [NUM_LANES-1:0] counts;
  } update_t;

  typedef struct packed {
    logic                admitted;
    logic                refused;
    logic                evicted;
    logic [WINDOW_W-1:0] pane;
  } action_t;

  typedef struct packed {
    logic [7:0]              row;
    logic [15:0]             word;
    logic [7:0]              slot;
    logic [SLOT_COUNT_W-1:0] value;
  } backdoor_t;

  // Bank ports
  logic                                           rst_n;
  logic                                           upd_valid;
  update_tag_t                                    upd_tag;
  logic          [   NUM_LANES-1:0]               upd_mask;
  lane_counts_t  [   NUM_LANES-1:0]               upd_counts;
  logic                                           hold;
  logic          [             1:0]               weight_sel;
  logic          [     PANES_W-1:0]               panes;
  logic          [ THRESHOLD_W-1:0]               threshold;
  logic          [             1:0][WINDOW_W-1:0] parity_window;
  logic                                           probe_req;
  logic          [      CAND_W-1:0]               probe_entry;
  logic                                           probe_go;
  logic                                           probe_ready;
  logic          [       SLOTS-1:0]               report_mask;
  logic          [       SLOTS-1:0]               keep_mask;
  logic          [ THRESHOLD_W-1:0]               report_threshold;
  logic                                           probe_valid;
  probe_result_t                                  probe_result;
  logic                                           clear_start;
  logic          [       SLOTS-1:0]               clear_slots;
  logic                                           clear_done;
  logic          [  CANDIDATES-1:0]               cand_valid;
  logic          [       SLOTS-1:0]               slot_written;
  logic                                           refuse_valid;
  logic          [    WINDOW_W-1:0]               refuse_pane;
  logic          [             1:0]               parity_busy;
  logic          [UPD_EVENTS_W-1:0]               cnt_counted;
  logic                                           cnt_admitted;
  logic                                           cnt_refused;
  logic                                           cnt_evicted;

  gtw_hh_sketch_bank #(
      .NUM_LANES (NUM_LANES),
      .ROWS      (ROWS),
      .CELLS     (CELLS),
      .CANDIDATES(CANDIDATES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_upd_valid       (upd_valid),
      .i_upd_tag         (upd_tag),
      .i_upd_mask        (upd_mask),
      .i_upd_counts      (upd_counts),
      .o_hold            (hold),
      .i_weight_sel      (weight_sel),
      .i_panes           (panes),
      .i_threshold       (threshold),
      .i_parity_window   (parity_window),
      .i_probe_req       (probe_req),
      .i_probe_entry     (probe_entry),
      .i_probe_go        (probe_go),
      .o_probe_ready     (probe_ready),
      .i_report_mask     (report_mask),
      .i_keep_mask       (keep_mask),
      .i_report_threshold(report_threshold),
      .o_probe_valid     (probe_valid),
      .o_probe_result    (probe_result),
      .i_clear_start     (clear_start),
      .i_clear_slots     (clear_slots),
      .o_clear_done      (clear_done),
      .o_cand_valid      (cand_valid),
      .o_slot_written    (slot_written),
      .o_refuse_valid    (refuse_valid),
      .o_refuse_pane     (refuse_pane),
      .o_parity_busy     (parity_busy),
      .o_cnt_counted     (cnt_counted),
      .o_cnt_admitted    (cnt_admitted),
      .o_cnt_refused     (cnt_refused),
      .o_cnt_evicted     (cnt_evicted)
  );

  // Reference sketch and candidate table
  longint unsigned ref_slots[int unsigned];
  logic [WINDOW_W-1:0] ref_pane[2];
  int unsigned ref_panes;
  bit ref_valid[CANDIDATES];
  logic [KEY_W-1:0] ref_key[CANDIDATES];
  bit ref_clear_active;
  int unsigned ref_clear_cell;
  logic [SLOTS-1:0] ref_clear_slots;
  int unsigned ref_wait;
  bit ref_hold;

  // Key pools
  bit known_keys[logic [KEY_W-1:0]];
  logic [KEY_W-1:0] pool[$];
  logic [KEY_W-1:0] group_pool[$];
  logic [KEY_W:0] recent[$];

  // Driver state and expectations by cycle
  longint unsigned cycle;
  bit monitor_on;
  bit hold_before;
  int unsigned probe_queue[$];
  bit clear_start_req;
  logic [SLOTS-1:0] clear_slots_req;
  longint unsigned clear_start_cycle;
  longint unsigned clear_done_cycle;
  int unsigned exp_counted[longint unsigned];
  logic [SLOTS-1:0] exp_written[longint unsigned];
  probe_result_t exp_probe[longint unsigned];
  action_t exp_action[longint unsigned];
  bit exp_done[longint unsigned];
  logic [CANDIDATES-1:0] cand_hist[longint unsigned];
  logic [1:0] upd_hist[longint unsigned];
  longint unsigned probe_last[CANDIDATES];
  longint unsigned go_cycles[$];
  longint unsigned probe_issue[$];
  longint unsigned action_issue[$];
  bit record_gos;
  longint unsigned last_write[int unsigned];
  logic [SLOTS-1:0] last_write_slot[int unsigned];

  // Cycle handed to the driver process
  bit cycle_request;
  bit cycle_has_update;
  update_t cycle_update;
  bit cycle_taken;

  // Backdoor into the sketch RAMs
  event backdoor_go;
  event compare_go;
  backdoor_t backdoor_items[$];
  bit compare_request;
  logic [ROWS-1:0] compare_done;

  // Results
  int unsigned errors;
  int unsigned total_updates;
  int unsigned zero_weight_updates;
  int unsigned total_probes;
  int unsigned saturated_probes;
  int unsigned total_admissions;
  int unsigned total_refusals;
  int unsigned total_evictions;
  int unsigned clear_steps;
  int unsigned clears_done;
  int unsigned total_holds;
  int unsigned busy_cycles[2];
  int unsigned both_busy_cycles;
  int unsigned spacing_same[MAX_SPACING+1];
  int unsigned spacing_other[MAX_SPACING+1];
  int unsigned words_compared;
  int unsigned probe_latency_min;
  int unsigned probe_latency_max;
  int unsigned action_latency_min;
  int unsigned action_latency_max;
  int unsigned edge_admitted;
  int unsigned edge_rejected;
  int unsigned readmit_cases;
  int unsigned clear_probes;
  longint unsigned largest_estimate;
  int unsigned hold_spacing_min;
  int unsigned hold_spacing_max;
  int unsigned hold_probes_seen;
  int unsigned hold_stream_cycles;
  int unsigned hold_stream_updates;
  int unsigned hold_stream_holds;
  int unsigned clear_loaded_holds;
  longint unsigned clear_idle_cycles;
  longint unsigned clear_loaded_cycles;

  for (genvar r = 0; r < ROWS; r++) begin : g_backdoor
    always @(backdoor_go) begin
      foreach (backdoor_items[i]) begin
        if (32'(backdoor_items[i].row) == r) begin
          u_dut.g_row[r].u_ram.mem[backdoor_items[i].word][backdoor_items[i].slot*SLOT_COUNT_W+:SLOT_COUNT_W] =
              backdoor_items[i].value;
        end
      end
    end

    // Compare the row with the reference
    always @(compare_go) begin
      longint unsigned stored;
      longint unsigned expected;
      for (int unsigned word = 0; word < CELLS; word++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          stored   = 64'(u_dut.g_row[r].u_ram.mem[word][s*SLOT_COUNT_W+:SLOT_COUNT_W]);
          expected = slot_value(r, word, s);
          if (stored !== expected) begin
            fail($sformatf(
                 "row %0d cell %0d slot %0d holds %0d, expected %0d", r, word, s, stored, expected
                 ));
          end
        end
        words_compared++;
      end
      compare_done[r] = 1'b1;
    end
  end

  assign o_errors = errors;

  function automatic void fail(input string message);
    errors++;
    $error("[%s] cycle %0d: %s", NAME, cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("[%s] too many errors", NAME);
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // Reference hash and masks
  function automatic int unsigned cell_of(input int unsigned row, input logic [KEY_W-1:0] key);
    int unsigned index;
    index = 0;
    for (int unsigned i = 0; i < CELL_W; i++) begin
      index |= 32'(^(key & INDEX_MASK[row][i])) << i;
    end
    return index;
  endfunction

  function automatic logic [SLOTS-1:0] slot_run(input logic [WINDOW_W-1:0] first,
                                                input int unsigned count);
    logic [SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < count; i++) begin
      mask[(first+i)%SLOTS] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [SLOTS-1:0] admit_mask(input logic parity);
    return slot_run(ref_pane[parity] - WINDOW_W'(ref_panes) + 1, ref_panes + 1);
  endfunction

  function automatic int unsigned slot_index(input int unsigned row, input int unsigned word,
                                             input int unsigned slot);
    return (row * CELLS + word) * SLOTS + slot;
  endfunction

  function automatic longint unsigned slot_value(input int unsigned row, input int unsigned word,
                                                 input int unsigned slot);
    int unsigned index;
    index = slot_index(row, word, slot);
    return ref_slots.exists(index) ? ref_slots[index] : 0;
  endfunction

  function automatic longint unsigned row_sum(input int unsigned row, input logic [KEY_W-1:0] key,
                                              input logic [SLOTS-1:0] mask);
    longint unsigned sum;
    sum = 0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (mask[s]) begin
        sum += slot_value(row, cell_of(row, key), s);
      end
    end
    return sum;
  endfunction

  function automatic longint unsigned estimate(input logic [KEY_W-1:0] key,
                                               input logic [SLOTS-1:0] mask);
    longint unsigned smallest;
    smallest = NO_ESTIMATE;
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (row_sum(r, key, mask) < smallest) begin
        smallest = row_sum(r, key, mask);
      end
    end
    return smallest;
  endfunction

  // Admission estimate of an update
  function automatic longint unsigned admit_estimate(input logic [KEY_W-1:0] key,
                                                     input logic parity, input int unsigned weight);
    longint unsigned smallest;
    longint unsigned sum;
    longint unsigned own;
    int unsigned slot;
    slot = ref_pane[parity] % SLOTS;
    smallest = NO_ESTIMATE;
    for (int unsigned r = 0; r < ROWS; r++) begin
      own = slot_value(r, cell_of(r, key), slot) + 64'(weight);
      if (own > SLOT_MAX) begin
        own = SLOT_MAX;
      end
      sum = row_sum(r, key, admit_mask(parity) & ~(SLOTS'(1) << slot)) + own;
      if (sum < smallest) begin
        smallest = sum;
      end
    end
    return smallest;
  endfunction

  function automatic int unsigned weight_of(input update_t update);
    int unsigned weight;
    weight = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (update.mask[l]) begin
        weight += weight_sel[0] ? 32'(update.counts[l].impressions) : 0;
        weight += weight_sel[1] ? 32'(update.counts[l].clicks) : 0;
      end
    end
    return weight;
  endfunction

  function automatic int unsigned events_of(input update_t update);
    int unsigned events;
    events = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (update.mask[l]) begin
        events += 32'(update.counts[l].impressions) + 32'(update.counts[l].clicks);
      end
    end
    return events;
  endfunction

  function automatic int find_key(input logic [KEY_W-1:0] key);
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (ref_valid[e] && (ref_key[e] == key)) begin
        return int'(e);
      end
    end
    return -1;
  endfunction

  function automatic int unsigned valid_count();
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      count += ref_valid[e] ? 1 : 0;
    end
    return count;
  endfunction

  function automatic logic [CANDIDATES-1:0] valid_bits();
    logic [CANDIDATES-1:0] bits;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      bits[e] = ref_valid[e];
    end
    return bits;
  endfunction

  // Count spacings to earlier writes
  function automatic void note_spacing(input logic [KEY_W-1:0] key, input int unsigned slot);
    int unsigned index;
    longint unsigned distance;
    bit same_seen[MAX_SPACING+1];
    bit other_seen[MAX_SPACING+1];
    for (int unsigned r = 0; r < ROWS; r++) begin
      index = r * CELLS + cell_of(r, key);
      if (last_write.exists(index)) begin
        distance = cycle - last_write[index];
        if ((distance >= 1) && (distance <= MAX_SPACING)) begin
          if (last_write_slot[index][slot]) begin
            same_seen[distance] = 1'b1;
          end else begin
            other_seen[distance] = 1'b1;
          end
        end
      end
      last_write[index] = cycle;
      last_write_slot[index] = SLOTS'(1) << slot;
    end
    for (int unsigned d = 1; d <= MAX_SPACING; d++) begin
      spacing_same[d] += same_seen[d] ? 1 : 0;
      spacing_other[d] += other_seen[d] ? 1 : 0;
    end
  endfunction

  // Apply an update to the reference
  function automatic void model_update(input update_t update);
    int unsigned weight;
    int unsigned slot;
    int unsigned index;
    longint unsigned admission;
    longint unsigned value;
    int entry;
    action_t action;

    weight = weight_of(update);
    slot   = ref_pane[update.parity] % SLOTS;
    total_updates++;
    exp_counted[cycle+LAT_COUNTED] = events_of(update);
    if (weight == 0) begin
      zero_weight_updates++;
      return;
    end

    admission = admit_estimate(update.key, update.parity, weight);
    note_spacing(update.key, slot);
    for (int unsigned r = 0; r < ROWS; r++) begin
      index = slot_index(r, cell_of(r, update.key), slot);
      value = slot_value(r, cell_of(r, update.key), slot) + 64'(weight);
      ref_slots[index] = (value > SLOT_MAX) ? SLOT_MAX : value;
    end
    exp_written[cycle+LAT_WRITTEN] = SLOTS'(1) << slot;

    if (admission >= 64'(threshold)) begin
      if (find_key(update.key) < 0) begin
        action = '0;
        entry  = -1;
        for (int unsigned e = 0; e < CANDIDATES; e++) begin
          if (!ref_valid[e] && (entry < 0)) begin
            entry = int'(e);
          end
        end
        if (entry >= 0) begin
          ref_valid[entry] = 1'b1;
          ref_key[entry]   = update.key;
          action.admitted  = 1'b1;
          total_admissions++;
        end else begin
          action.refused = 1'b1;
          action.pane = ref_pane[update.parity];
          total_refusals++;
        end
        exp_action[cycle+LAT_TABLE] = action;
        action_issue.push_back(cycle);
      end
    end
  endfunction

  // Apply a probe to the reference
  function automatic void model_probe(input int unsigned entry);
    probe_result_t result;
    longint unsigned report;
    longint unsigned keep;
    bit saturated;
    action_t action;

    if (!ref_valid[entry]) begin
      fail($sformatf("test error: probe of free entry %0d", entry));
      return;
    end
    total_probes++;
    probe_last[entry] = cycle;
    report = estimate(ref_key[entry], report_mask);
    keep = estimate(ref_key[entry], keep_mask);
    saturated = 1'b0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (report_mask[s] && (slot_value(r, cell_of(r, ref_key[entry]), s) == SLOT_MAX)) begin
          saturated = 1'b1;
        end
      end
    end
    saturated_probes += saturated ? 1 : 0;
    if (report > largest_estimate) begin
      largest_estimate = report;
    end
    result.key = ref_key[entry];
    result.estimate = ESTIMATE_W'(report);
    result.saturated = saturated;
    exp_probe[cycle+LAT_TABLE] = result;
    probe_issue.push_back(cycle);

    if (keep < 64'(report_threshold)) begin
      ref_valid[entry] = 1'b0;
      action = '0;
      action.evicted = 1'b1;
      exp_action[cycle+LAT_TABLE] = action;
      action_issue.push_back(cycle);
      total_evictions++;
    end
  endfunction

  function automatic void model_clear_step();
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (ref_clear_slots[s]) begin
          ref_slots[slot_index(r, ref_clear_cell, s)] = 0;
        end
      end
    end
    clear_steps++;
    if (ref_clear_cell == CELLS - 1) begin
      ref_clear_active = 1'b0;
      exp_done[cycle+LAT_CLEAR_DONE] = 1'b1;
    end
    ref_clear_cell++;
  endfunction

  // Check every output
  function automatic void check_cycle();
    int unsigned counted;
    logic [SLOTS-1:0] written;
    action_t action;
    logic [CANDIDATES-1:0] valid_expected;
    logic [1:0] busy_expected;
    bit done_expected;
    longint unsigned issued;

    if (probe_ready !== !upd_valid) begin
      fail($sformatf("probe ready %b with update valid %b", probe_ready, upd_valid));
    end

    counted = exp_counted.exists(cycle) ? exp_counted[cycle] : 0;
    if (32'(cnt_counted) !== counted) begin
      fail($sformatf("events counted %0d, expected %0d", cnt_counted, counted));
    end

    written = exp_written.exists(cycle) ? exp_written[cycle] : '0;
    if (slot_written !== written) begin
      fail($sformatf("slot written %b, expected %b", slot_written, written));
    end

    if (exp_probe.exists(cycle)) begin
      if (probe_valid !== 1'b1) begin
        fail($sformatf("no probe result, expected key %h", exp_probe[cycle].key));
      end else if (probe_result !== exp_probe[cycle]) begin
        fail($sformatf(
             "probe result key %h estimate %0d saturated %0b, expected key %h estimate %0d saturated %0b",
             probe_result.key,
             probe_result.estimate,
             probe_result.saturated,
             exp_probe[cycle].key,
             exp_probe[cycle].estimate,
             exp_probe[cycle].saturated
             ));
      end
    end else if (probe_valid !== 1'b0) begin
      fail("probe result without a probe");
    end
    if (probe_valid === 1'b1) begin
      if (probe_issue.size() == 0) begin
        fail("probe result with no probe issued");
      end else begin
        issued = probe_issue.pop_front();
        probe_latency_min = (32'(cycle - issued) < probe_latency_min) ? 32'(cycle - issued) :
            probe_latency_min;
        probe_latency_max = (32'(cycle - issued) > probe_latency_max) ? 32'(cycle - issued) :
            probe_latency_max;
      end
    end

    action = exp_action.exists(cycle) ? exp_action[cycle] : '0;
    if ({cnt_admitted, cnt_refused, cnt_evicted, refuse_valid} !==
        {action.admitted, action.refused, action.evicted, action.refused}) begin
      fail($sformatf(
           "table admitted %b refused %b evicted %b refuse %b, expected %b %b %b",
           cnt_admitted,
           cnt_refused,
           cnt_evicted,
           refuse_valid,
           action.admitted,
           action.refused,
           action.evicted
           ));
    end
    if (action.refused && (refuse_pane !== action.pane)) begin
      fail($sformatf("refusal pane %0d, expected %0d", refuse_pane, action.pane));
    end
    if ((cnt_admitted === 1'b1) || (cnt_refused === 1'b1) || (cnt_evicted === 1'b1)) begin
      if (action_issue.size() == 0) begin
        fail("table action with no operation issued");
      end else begin
        issued = action_issue.pop_front();
        action_latency_min = (32'(cycle - issued) < action_latency_min) ? 32'(cycle - issued) :
            action_latency_min;
        action_latency_max = (32'(cycle - issued) > action_latency_max) ? 32'(cycle - issued) :
            action_latency_max;
      end
    end

    done_expected = exp_done.exists(cycle);
    if (clear_done !== done_expected) begin
      fail($sformatf("clear done %b, expected %b", clear_done, done_expected));
    end
    if (clear_done === 1'b1) begin
      clear_done_cycle = cycle;
      clears_done++;
    end

    valid_expected = cand_hist.exists(cycle - LAT_TABLE) ? cand_hist[cycle-LAT_TABLE] : '0;
    if (cand_valid !== valid_expected) begin
      fail($sformatf("candidate valid %b, expected %b", cand_valid, valid_expected));
    end

    busy_expected = '0;
    for (int unsigned d = 0; d <= LAT_TABLE; d++) begin
      if (upd_hist.exists(cycle - d) && upd_hist[cycle-d][1]) begin
        busy_expected[upd_hist[cycle-d][0]] = 1'b1;
      end
    end
    if (parity_busy !== busy_expected) begin
      fail($sformatf("parity busy %b, expected %b", parity_busy, busy_expected));
    end
    busy_cycles[0] += busy_expected[0] ? 1 : 0;
    busy_cycles[1] += busy_expected[1] ? 1 : 0;
    both_busy_cycles += (busy_expected == 2'b11) ? 1 : 0;
  endfunction

  function automatic void drive_update(input bit valid, input update_t update);
    upd_valid = valid;
    upd_tag.key = valid ? update.key : KEY_W'($urandom());
    upd_tag.parity = valid ? update.parity : 1'($urandom());
    upd_tag.bucket0 = BUCKET_FIELD_W'($urandom());
    upd_tag.bucket1 = BUCKET_FIELD_W'($urandom());
    upd_mask = valid ? update.mask : NUM_LANES'($urandom());
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      upd_counts[l] = valid ? update.counts[l] : lane_counts_t'({$urandom(), $urandom()});
    end
  endfunction

  // Drive one cycle, check it and apply its stage 0 operation to the reference. An update
  // waits while the bank held the crossbar in the cycle before, as the crossbar would.
  task automatic run_cycle(input bit has_update, input update_t update, output bit taken);
    bit go;
    bit clear_step;
    bit waiting;
    bit hold_expected;

    taken = has_update && !hold_before;
    drive_update(taken, update);
    probe_req = (probe_queue.size() != 0);
    probe_entry = probe_req ? CAND_W'(probe_queue[0]) : CAND_W'($urandom());
    go = probe_req && !taken;
    probe_go = go;
    clear_start = clear_start_req;
    clear_slots = clear_start_req ? clear_slots_req : SLOTS'($urandom());
    clear_step = ref_clear_active && !taken && !go;
    upd_hist[cycle] = {taken, update.parity};
    if (backdoor_items.size() != 0) begin
      ->backdoor_go;
    end
    if (compare_request) begin
      compare_done = '0;
      ->compare_go;
    end
    #1;
    backdoor_items.delete();
    if (compare_request) begin
      compare_request = 1'b0;
      if (compare_done !== '1) begin
        fail("RAM compare did not finish");
      end
    end

    if (monitor_on) begin
      check_cycle();
      hold_expected = ref_hold;
      if (hold !== hold_expected) begin
        fail($sformatf("hold %b, expected %b (waited %0d cycles)", hold, hold_expected, ref_wait));
      end
    end
    hold_before = (hold === 1'b1);
    total_holds += hold_before ? 1 : 0;

    waiting = (probe_req && !go) || (ref_clear_active && !clear_step);
    ref_hold = waiting && !go && !clear_step && (ref_wait == 1);
    if (!waiting || go || clear_step) begin
      ref_wait = 0;
    ref_hold = 1'b0;
    end else if (ref_wait < 2) begin
      ref_wait++;
    end

    if (taken) begin
      model_update(update);
    end else if (go) begin
      if (record_gos) begin
        go_cycles.push_back(cycle);
      end
      model_probe(probe_queue.pop_front());
    end else if (clear_step) begin
      model_clear_step();
    end
    if (clear_start_req) begin
      clear_start_req = 1'b0;
      ref_clear_active = 1'b1;
      ref_clear_cell = 0;
      ref_clear_slots = clear_slots_req;
      clear_start_cycle = cycle;
    end
    cand_hist[cycle] = valid_bits();

    // Forget old expectations
    if (cycle >= HISTORY) begin
      cand_hist.delete(cycle - HISTORY);
      upd_hist.delete(cycle - HISTORY);
      exp_counted.delete(cycle - HISTORY);
      exp_written.delete(cycle - HISTORY);
      exp_probe.delete(cycle - HISTORY);
      exp_action.delete(cycle - HISTORY);
      exp_done.delete(cycle - HISTORY);
    end

    @(negedge i_clk);
    cycle++;
  endtask

  // Hand one cycle to the driver process. Only that process runs the cycle, so a simulator that
  // copies task bodies into every caller keeps a single copy of the checks and the reference.
  task automatic tick(input bit has_update, input update_t update, output bit taken);
    cycle_has_update = has_update;
    cycle_update = update;
    cycle_request = 1'b1;
    wait (!cycle_request);
    taken = cycle_taken;
  endtask

  initial begin : driver
    forever begin
      wait (cycle_request);
      run_cycle(cycle_has_update, cycle_update, cycle_taken);
      cycle_request = 1'b0;
    end
  end

  task automatic send(input update_t update);
    bit taken;
    do begin
      tick(1'b1, update, taken);
    end while (!taken);
  endtask

  task automatic idle(input int unsigned cycles);
    bit taken;
    update_t none;
    none = '0;
    repeat (cycles) tick(1'b0, none, taken);
  endtask

  // Wait until nothing is queued or inside the bank
  task automatic wait_quiet();
    while ((probe_queue.size() != 0) || ref_clear_active || clear_start_req) begin
      idle(1);
    end
    idle(QUIET_CYCLES);
  endtask

  task automatic compare_ram();
    wait_quiet();
    compare_request = 1'b1;
    idle(1);
  endtask

  function automatic logic [KEY_W-1:0] new_key();
    logic [KEY_W-1:0] key;
    key = KEY_W'($urandom());
    while (known_keys.exists(
        key
    )) begin
      key = KEY_W'($urandom());
    end
    known_keys[key] = 1'b1;
    return key;
  endfunction

  // Offsets that keep a key's cells in the given rows. The cell index is linear over GF(2), so
  // key ^ d keeps the cell of row r when d has even parity with every mask word of row r. The
  // solutions are the null space of those words, found by elimination.
  function automatic void same_cell_basis(input logic [3:0] rows,
                                          output logic [KEY_W-1:0] basis[$]);
    logic [KEY_W-1:0] equations[$];
    logic [KEY_W-1:0] swap;
    int unsigned pivot[$];
    int unsigned rank;
    int found;
    logic [KEY_W-1:0] vector;
    bit is_pivot;

    basis.delete();
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (rows[r]) begin
        for (int unsigned i = 0; i < CELL_W; i++) begin
          equations.push_back(INDEX_MASK[r][i]);
        end
      end
    end
    rank = 0;
    for (int unsigned column = 0; column < KEY_W; column++) begin
      found = -1;
      for (int unsigned j = rank; j < equations.size(); j++) begin
        if (equations[j][column] && (found < 0)) begin
          found = int'(j);
        end
      end
      if (found < 0) begin
        continue;
      end
      swap = equations[rank];
      equations[rank] = equations[found];
      equations[found] = swap;
      for (int unsigned j = 0; j < equations.size(); j++) begin
        if ((j != rank) && equations[j][column]) begin
          equations[j] ^= equations[rank];
        end
      end
      pivot.push_back(column);
      rank++;
    end
    for (int unsigned column = 0; column < KEY_W; column++) begin
      is_pivot = 1'b0;
      foreach (pivot[i]) begin
        is_pivot |= (pivot[i] == column);
      end
      if (is_pivot) begin
        continue;
      end
      vector = '0;
      vector[column] = 1'b1;
      for (int unsigned i = 0; i < rank; i++) begin
        if (equations[i][column]) begin
          vector[pivot[i]] = 1'b1;
        end
      end
      basis.push_back(vector);
    end
  endfunction

  // New key sharing cells in given rows
  function automatic logic [KEY_W-1:0] colliding_key(input logic [KEY_W-1:0] base,
                                                     input logic [3:0] rows);
    logic [KEY_W-1:0] basis  [$];
    logic [KEY_W-1:0] offset;
    logic [KEY_W-1:0] key;
    same_cell_basis(rows, basis);
    if (basis.size() == 0) begin
      return new_key();
    end
    offset = '0;
    key = base;
    while ((offset == '0) || known_keys.exists(
        key
    )) begin
      offset = '0;
      foreach (basis[i]) begin
        if ($urandom_range(0, 1) == 1) begin
          offset ^= basis[i];
        end
      end
      key = base ^ offset;
    end
    known_keys[key] = 1'b1;
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (rows[r] && (cell_of(r, key) !== cell_of(r, base))) begin
        fail($sformatf("test error: key %h misses the cell of %h in row %0d", key, base, r));
      end
    end
    return key;
  endfunction

  // Build the key pools
  function automatic void make_pools();
    logic [KEY_W-1:0] base;
    logic [3:0] rows;
    logic [KEY_W-1:0] basis[$];
    for (int unsigned i = 0; i < POOL_KEYS; i++) begin
      pool.push_back(new_key());
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      base = new_key();
      group_pool.push_back(base);
      for (int unsigned k = 1; k < GROUP_KEYS; k++) begin
        do begin
          rows = 4'($urandom()) & 4'((1 << ROWS) - 1);
          same_cell_basis(rows, basis);
        end while ((rows == '0) || (basis.size() == 0));
        group_pool.push_back(colliding_key(base, rows));
      end
    end
  endfunction

  function automatic update_t make_update(input logic [KEY_W-1:0] key, input logic parity);
    update_t update;
    int unsigned records;
    update.key = key;
    update.parity = parity;
    do begin
      update.mask = NUM_LANES'($urandom());
    end while (update.mask == '0);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (update.mask[l]) begin
        records = $urandom_range(1, 2);
        update.counts[l].impressions = 2'($urandom_range(0, records));
        update.counts[l].clicks = 2'(records) - update.counts[l].impressions;
        update.counts[l].cost = (COST_IN_W + 1)'({$urandom(), $urandom()});
      end else if ($urandom_range(0, 3) == 0) begin
        // Unserved lanes must be ignored even when not zero
        update.counts[l] = lane_counts_t'({$urandom(), $urandom()});
      end else begin
        update.counts[l] = '0;
      end
    end
    return update;
  endfunction

  function automatic logic [KEY_W-1:0] pick_key();
    int unsigned choice;
    logic [KEY_W:0] previous;
    choice = $urandom_range(0, 99);
    if ((choice < 20) && (recent.size() > 0)) begin
      previous = recent[$urandom_range(0, recent.size()-1)];
      return previous[KEY_W-1:0];
    end else if (choice < 55) begin
      return group_pool[$urandom_range(0, group_pool.size()-1)];
    end
    return pool[$urandom_range(0, pool.size()-1)];
  endfunction

  task automatic send_key(input logic [KEY_W-1:0] key, input logic parity);
    send(make_update(key, parity));
    recent.push_back({parity, key});
    if (recent.size() > RECENT_KEYS) begin
      void'(recent.pop_front());
    end
  endtask

  // An entry can be probed when the design already shows it valid and no probe of it is
  // queued or inside the bank, so that nothing can change it before the probe evicts it
  function automatic bit probe_allowed(input int unsigned entry);
    if (!cand_hist.exists(cycle - LAT_TABLE) || !cand_hist[cycle-LAT_TABLE][entry]) begin
      return 1'b0;
    end
    if (cycle < probe_last[entry] + LAT_TABLE + 1) begin
      return 1'b0;
    end
    foreach (probe_queue[i]) begin
      if (probe_queue[i] == entry) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void queue_random_probe();
    int unsigned start;
    int unsigned entry;
    start = $urandom_range(0, CANDIDATES - 1);
    for (int unsigned i = 0; i < CANDIDATES; i++) begin
      entry = (start + i) % CANDIDATES;
      if (probe_allowed(entry)) begin
        probe_queue.push_back(entry);
        return;
      end
    end
  endfunction

  // Slots free for clears
  function automatic logic [SLOTS-1:0] free_slots();
    return ~(admit_mask(1'b0) | admit_mask(1'b1));
  endfunction

  // Run one traffic step
  task automatic traffic_step(input logic [1:0] parities, input int unsigned probe_percent,
                              input bit allow_clear);
    logic parity;
    logic [SLOTS-1:0] slots;
    if ((probe_queue.size() < 3) && ($urandom_range(0, 99) < probe_percent)) begin
      queue_random_probe();
    end
    if (allow_clear && !ref_clear_active && !clear_start_req && ($urandom_range(0, 999) < 2)) begin
      slots = free_slots() & SLOTS'($urandom());
      if (slots != '0) begin
        clear_slots_req = slots;
        clear_start_req = 1'b1;
      end
    end
    if ($urandom_range(0, 99) < 25) begin
      idle($urandom_range(1, MAX_SPACING));
    end else if (parities != 2'b00) begin
      parity = (parities == 2'b11) ? 1'($urandom_range(0, 1)) : parities[1];
      send_key(pick_key(), parity);
    end else begin
      idle(1);
    end
  endtask

  task automatic set_thresholds(input longint unsigned admit, input longint unsigned report);
    wait_quiet();
    threshold = THRESHOLD_W'(admit);
    report_threshold = THRESHOLD_W'(report);
    idle(1);
  endtask

  // Move the panes while quiet
  task automatic set_panes(input logic [WINDOW_W-1:0] pane0, input logic [WINDOW_W-1:0] pane1,
                           input int unsigned count);
    wait_quiet();
    parity_window[0] = pane0;
    parity_window[1] = pane1;
    panes = PANES_W'(count);
    idle(1);
    ref_pane[0] = pane0;
    ref_pane[1] = pane1;
    ref_panes   = count;
    idle(1);
  endtask

  task automatic run_clear(input logic [SLOTS-1:0] slots);
    wait_quiet();
    clear_slots_req = slots;
    clear_start_req = 1'b1;
    wait_quiet();
  endtask

  task automatic reset_bank();
    wait_quiet();
    monitor_on = 1'b0;
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      ref_valid[e] = 1'b0;
    end
    ref_clear_active = 1'b0;
    ref_wait = 0;
    ref_hold = 1'b0;
    hold_before = 1'b0;
    cand_hist.delete();
    upd_hist.delete();
    exp_counted.delete();
    exp_written.delete();
    exp_probe.delete();
    exp_action.delete();
    exp_done.delete();
    probe_issue.delete();
    action_issue.delete();
    monitor_on = 1'b1;
    // The registered panes take the inputs again in the first cycle after reset
    idle(2);
  endtask

  // Admit at the threshold, not below
  task automatic threshold_edges();
    logic [KEY_W-1:0] key;
    logic parity;
    update_t update;
    longint unsigned admission;
    bit exact;
    $display("[%s] cycle %0d: threshold edges", NAME, cycle);
    for (int unsigned trial = 0; trial < EDGE_TRIALS; trial++) begin
      key = group_pool[$urandom_range(0, group_pool.size()-1)];
      parity = 1'($urandom_range(0, 1));
      wait_quiet();
      if ((find_key(key) >= 0) || (valid_count() == CANDIDATES)) begin
        continue;
      end
      update = make_update(key, parity);
      admission = admit_estimate(key, parity, weight_of(update));
      exact = (trial % 2 == 0);
      set_thresholds(exact ? admission : admission + 1, report_threshold);
      send(update);
      wait_quiet();
      if ((find_key(key) >= 0) !== exact) begin
        fail($sformatf("test error: threshold edge %0d did not go as planned", trial));
      end
      if (exact) begin
        edge_admitted++;
      end else begin
        edge_rejected++;
      end
    end
  endtask

  // Fill, refuse and empty
  task automatic fill_and_empty();
    logic [KEY_W-1:0] key;
    int unsigned refusals_before;
    $display("[%s] cycle %0d: fill the table, refuse, evict", NAME, cycle);
    set_thresholds(1, report_threshold);
    while (valid_count() < CANDIDATES) begin
      send_key(new_key(), 1'($urandom_range(0, 1)));
      idle($urandom_range(0, 2));
    end
    refusals_before = total_refusals;
    for (int unsigned i = 0; i < 3; i++) begin
      key = new_key();
      send_key(key, 1'(i % 2));
    end
    wait_quiet();
    if (total_refusals !== refusals_before + 3) begin
      fail("test error: a full table did not refuse three new keys");
    end
    set_thresholds(1, SLOT_MAX);
    empty_table();
  endtask

  // Evict every key by probes
  task automatic empty_table();
    set_thresholds(threshold, 1);
    keep_mask = '0;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (ref_valid[e]) begin
        probe_queue.push_back(e);
      end
    end
    wait_quiet();
    if (valid_count() !== 0) begin
      fail("test error: the table did not empty");
    end
  endtask

  // Evict a key and update it in the next cycle, which admits it again. Then update a key in
  // the cycle before its probe, which must count the update and keep the key.
  task automatic readmit_order();
    logic [KEY_W-1:0] key;
    logic parity;
    update_t update;
    int entry;
    longint unsigned keep;
    bit taken;
    $display("[%s] cycle %0d: eviction and admission in pipeline order", NAME, cycle);
    report_mask = '1;
    keep_mask   = '1;
    for (int unsigned round = 0; round < 4; round++) begin
      key = new_key();
      parity = 1'(round % 2);
      set_thresholds(1, 1);
      send_key(key, parity);
      wait_quiet();
      entry = find_key(key);
      if (entry < 0) begin
        fail("test error: key not admitted");
        continue;
      end

      // Probe evicts, the update right after admits again
      set_thresholds(1, estimate(key, keep_mask) + 1);
      probe_queue.push_back(entry);
      idle(1);
      if (find_key(key) >= 0) begin
        fail("test error: the probe did not evict");
      end
      send_key(key, parity);
      wait_quiet();
      entry = find_key(key);
      if (entry < 0) begin
        fail("test error: the update right after the eviction was not admitted");
        continue;
      end
      readmit_cases++;

      // Update right before the probe: the keep estimate reaches the threshold only with it
      update = make_update(key, parity);
      keep   = estimate(key, keep_mask) + 64'(weight_of(update));
      set_thresholds(1, keep);
      probe_queue.push_back(entry);
      tick(1'b1, update, taken);
      if (!taken || (probe_queue.size() !== 1)) begin
        fail("test error: the update did not go ahead of the probe");
      end
      idle(1);
      wait_quiet();
      if (find_key(key) !== entry) begin
        fail("test error: the probe did not count the update just ahead of it");
      end
      readmit_cases++;

      // Update right before the probe, evicted all the same, then admitted right after
      update = make_update(key, parity);
      keep   = estimate(key, keep_mask) + 64'(weight_of(update));
      set_thresholds(1, keep + 1);
      probe_queue.push_back(entry);
      tick(1'b1, update, taken);
      idle(1);
      send_key(key, parity);
      wait_quiet();
      if (find_key(key) < 0) begin
        fail("test error: the key was not admitted again after its eviction");
      end
      readmit_cases++;
    end
    set_thresholds(1, SLOT_MAX);
    empty_table();
  endtask

  // Saturate preloaded cells and probe them
  task automatic saturation();
    logic [KEY_W-1:0] key;
    logic [KEY_W-1:0] mate;
    logic parity;
    int unsigned own;
    int entry;
    backdoor_t item;
    $display("[%s] cycle %0d: saturation", NAME, cycle);
    for (int unsigned round = 0; round < 4; round++) begin
      key = new_key();
      mate = colliding_key(key, 4'b0001);
      parity = 1'(round % 2);
      own = ref_pane[parity] % SLOTS;
      empty_table();
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          item.row   = 8'(r);
          item.word  = 16'(cell_of(r, key));
          item.slot  = 8'(s);
          item.value = SLOT_COUNT_W'(SLOT_MAX - ((s == own) ? 10 : $urandom_range(1, 3)));
          backdoor_items.push_back(item);
          ref_slots[slot_index(r, item.word, s)] = 64'(item.value);
        end
      end
      set_thresholds(SLOT_MAX, SLOT_MAX);
      send_key(key, parity);
      send_key(key, parity);
      idle(1);
      send_key(key, parity);
      send_key(mate, parity);
      send_key(key, parity);
      wait_quiet();
      entry = find_key(key);
      if (entry < 0) begin
        fail("test error: the saturated key was not admitted");
        continue;
      end
      set_thresholds(SLOT_MAX, 0);
      report_mask = '1;
      keep_mask   = '1;
      probe_queue.push_back(entry);
      wait_quiet();
      report_mask = ~(SLOTS'(1) << own);
      probe_queue.push_back(entry);
      wait_quiet();
      report_mask = SLOTS'(1) << own;
      probe_queue.push_back(entry);
      wait_quiet();
    end
    set_thresholds(1, SLOT_MAX);
    empty_table();
    run_clear('1);
  endtask

  // Probe a key one and two cycles after the clear step of its row 0 cell. That row alone holds
  // a saturated count in the cleared slot, so the saturated flag shows whether the probe saw the
  // clear that its read missed.
  task automatic clear_beside_probe();
    logic [KEY_W-1:0] key;
    logic [SLOTS-1:0] slot;
    int entry;
    int unsigned target;
    backdoor_t item;
    $display("[%s] cycle %0d: probes right behind a clear step", NAME, cycle);
    for (int unsigned distance = 1; distance <= 2; distance++) begin
      empty_table();
      set_thresholds(1, 0);
      key = new_key();
      send_key(key, 1'b0);
      wait_quiet();
      entry = find_key(key);
      slot  = free_slots() & ~(free_slots() - 1);
      if ((entry < 0) || (slot == '0)) begin
        fail("test error: no key or no free slot for the probe behind a clear");
        continue;
      end
      target = cell_of(0, key);
      item.row = 8'd0;
      item.word = 16'(target);
      item.slot = 8'($clog2(slot));
      item.value = SLOT_COUNT_W'(SLOT_MAX);
      backdoor_items.push_back(item);
      ref_slots[slot_index(0, target, item.slot)] = SLOT_MAX;
      report_mask = slot;
      keep_mask = '1;
      idle(1);
      clear_slots_req = slot;
      clear_start_req = 1'b1;
      idle(1);
      while (ref_clear_active && (ref_clear_cell <= target)) begin
        idle(1);
      end
      if (distance == 2) begin
        idle(1);
      end
      probe_queue.push_back(entry);
      wait_quiet();
      clear_probes++;
    end
  endtask

  // Sweep update spacings
  task automatic spacing_sweep();
    logic [KEY_W-1:0] key;
    logic parity;
    int unsigned group;
    int unsigned choice;
    $display("[%s] cycle %0d: spacing sweep, 1 to %0d cycles", NAME, cycle, MAX_SPACING);
    for (int unsigned spacing = 1; spacing <= MAX_SPACING; spacing++) begin
      for (int unsigned round = 0; round < SWEEP_ROUNDS; round++) begin
        group = $urandom_range(0, GROUPS - 1);
        key = group_pool[group*GROUP_KEYS+$urandom_range(0, GROUP_KEYS-1)];
        parity = 1'($urandom_range(0, 1));
        for (int unsigned repeat_index = 0; repeat_index < SWEEP_REPEATS; repeat_index++) begin
          send_key(key, parity);
          for (int unsigned gap = 1; gap < spacing; gap++) begin
            choice = $urandom_range(0, 9);
            if (choice < 3) begin
              idle(1);
            end else if (choice < 6) begin
              send_key(group_pool[group*GROUP_KEYS+$urandom_range(0, GROUP_KEYS-1)], parity);
            end else if (choice < 8) begin
              send_key(key, !parity);
            end else begin
              send_key(pool[$urandom_range(0, pool.size()-1)], 1'($urandom_range(0, 1)));
            end
          end
        end
      end
    end
  endtask

  // Check the hold rule under load
  task automatic hold_rule();
    int unsigned entries[$];
    longint unsigned start;
    int unsigned spacing;
    logic [SLOTS-1:0] slots;
    $display("[%s] cycle %0d: hold rule under a saturated update stream", NAME, cycle);
    set_thresholds(1, 0);
    while (valid_count() < ((CANDIDATES < 4) ? CANDIDATES : 4)) begin
      send_key(new_key(), 1'($urandom_range(0, 1)));
    end
    wait_quiet();
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (ref_valid[e]) begin
        entries.push_back(e);
      end
    end
    // Probes never evict here, so an entry can be asked again while an earlier probe is inside
    for (int unsigned i = 0; i < HOLD_PROBES; i++) begin
      probe_queue.push_back(entries[i%entries.size()]);
    end
    go_cycles.delete();
    record_gos = 1'b1;
    start = cycle;
    hold_stream_updates = total_updates;
    hold_stream_holds = total_holds;
    while (probe_queue.size() != 0) begin
      send_key(pick_key(), 1'($urandom_range(0, 1)));
    end
    record_gos = 1'b0;
    hold_stream_cycles = 32'(cycle - start);
    hold_stream_updates = total_updates - hold_stream_updates;
    hold_stream_holds = total_holds - hold_stream_holds;
    hold_spacing_min = '1;
    hold_spacing_max = 0;
    for (int unsigned i = 1; i < go_cycles.size(); i++) begin
      spacing = 32'(go_cycles[i] - go_cycles[i-1]);
      hold_spacing_min = (spacing < hold_spacing_min) ? spacing : hold_spacing_min;
      hold_spacing_max = (spacing > hold_spacing_max) ? spacing : hold_spacing_max;
    end
    hold_probes_seen = go_cycles.size();
    if ((hold_probes_seen !== HOLD_PROBES) || (hold_stream_holds !== HOLD_PROBES)) begin
      fail($sformatf(
           "%0d probes took %0d holds, expected %0d of each",
           hold_probes_seen,
           hold_stream_holds,
           HOLD_PROBES
           ));
    end
    if ((hold_spacing_min !== HOLD_SPACING) || (hold_spacing_max !== HOLD_SPACING)) begin
      fail($sformatf(
           "probes under a saturated stream %0d to %0d cycles apart, expected %0d",
           hold_spacing_min,
           hold_spacing_max,
           HOLD_SPACING
           ));
    end

    // Clear free slots under load
    wait_quiet();
    slots = free_slots();
    if (slots == '0) begin
      fail("test error: no free slot for the clear under load");
    end
    clear_slots_req  = slots;
    clear_start_req  = 1'b1;
    clear_done_cycle = 0;
    idle(1);
    clear_loaded_holds = total_holds;
    while (ref_clear_active || (clear_done_cycle < clear_start_cycle)) begin
      send_key(pick_key(), 1'($urandom_range(0, 1)));
    end
    clear_loaded_cycles = clear_done_cycle - clear_start_cycle;
    clear_loaded_holds  = total_holds - clear_loaded_holds;
    if (clear_loaded_holds !== CELLS) begin
      fail($sformatf("clear of %0d cells under load took %0d holds", CELLS, clear_loaded_holds));
    end
    if (clear_loaded_cycles > 4 * CELLS + CLEAR_MARGIN) begin
      fail($sformatf(
           "clear of %0d cells under load took %0d cycles, limit %0d",
           CELLS,
           clear_loaded_cycles,
           4 * CELLS + CLEAR_MARGIN
           ));
    end
    set_thresholds(1, SLOT_MAX);
    empty_table();
  endtask

  // Configure a traffic phase
  task automatic random_phase(input logic [WINDOW_W-1:0] pane);
    int unsigned choice;
    longint unsigned admit;
    choice = $urandom_range(0, 99);
    weight_sel = (choice < 70) ? 2'b11 : (choice < 82) ? 2'b01 : (choice < 94) ? 2'b10 : 2'b00;
    choice = $urandom_range(0, 99);
    admit = (choice < 20) ? $urandom_range(1, 8) : (choice < 60) ?
        $urandom_range(8, 64) : (choice < 90) ? $urandom_range(64, 600) : $urandom_range(600, 5000);
    set_thresholds(admit, admit);
    if ($urandom_range(0, 1) == 1) begin
      report_mask = slot_run(pane - WINDOW_W'(ref_panes) + 1, ref_panes);
      keep_mask   = slot_run(pane - WINDOW_W'(ref_panes) + 2, ref_panes + 1);
    end else begin
      report_mask = SLOTS'($urandom());
      keep_mask   = SLOTS'($urandom());
    end
    $display("[%s] cycle %0d: pane %0d, P %0d, weight select %b, threshold %0d", NAME, cycle, pane,
             ref_panes, weight_sel, admit);
  endtask

  // Report a pane as the reporter does, with updates of the next pane beside
  task automatic report_pane(input logic [WINDOW_W-1:0] pane);
    logic parity_next;
    logic [SLOTS-1:0] slot;
    parity_next = !pane[0];
    wait_quiet();
    report_mask = slot_run(pane - WINDOW_W'(ref_panes) + 1, ref_panes);
    keep_mask   = slot_run(pane - WINDOW_W'(ref_panes) + 2, ref_panes + 1);
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (ref_valid[e]) begin
        probe_queue.push_back(e);
      end
    end
    while (probe_queue.size() != 0) begin
      traffic_step(parity_next ? 2'b10 : 2'b01, 0, 1'b0);
    end
    slot = slot_run(pane - WINDOW_W'(ref_panes) + 1, 1);
    if ((slot & admit_mask(parity_next)) !== '0) begin
      fail("test error: the report clear overlaps the open pane");
    end
    clear_slots_req = slot;
    clear_start_req = 1'b1;
    while (clear_start_req || ref_clear_active) begin
      traffic_step(parity_next ? 2'b10 : 2'b01, 0, 1'b0);
    end
  endtask

  // Test sequence
  initial begin
    logic [WINDOW_W-1:0] pane;
    int unsigned count;

    void'($urandom(SEED));
    o_done = 1'b0;
    errors = 0;
    cycle = 0;
    monitor_on = 1'b0;
    hold_before = 1'b0;
    record_gos = 1'b0;
    compare_request = 1'b0;
    clear_start_req = 1'b0;
    clear_slots_req = '0;
    ref_clear_active = 1'b0;
    ref_wait = 0;
    ref_hold = 1'b0;
    largest_estimate = 0;
    probe_latency_min = '1;
    probe_latency_max = 0;
    action_latency_min = '1;
    action_latency_max = 0;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      ref_valid[e]  = 1'b0;
      probe_last[e] = 0;
    end
    make_pools();

    // Reset from the random start, with the first two panes open
    weight_sel = 2'b11;
    panes = PANES_W'(1);
    threshold = 32'd16;
    report_threshold = 32'd16;
    parity_window[0] = 32'd4;
    parity_window[1] = 32'd5;
    ref_pane[0] = 32'd4;
    ref_pane[1] = 32'd5;
    ref_panes = 1;
    report_mask = '1;
    keep_mask = '1;
    probe_queue.delete();
    drive_update(1'b0, '0);
    probe_req = 1'b0;
    probe_go = 1'b0;
    probe_entry = '0;
    clear_start = 1'b0;
    clear_slots = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    monitor_on = 1'b1;
    idle(2);

    // Clear every slot from the random start, with no traffic
    $display("[%s] cycle %0d: clear of %0d cells x %0d rows", NAME, cycle, CELLS, ROWS);
    clear_slots_req  = '1;
    clear_start_req  = 1'b1;
    clear_done_cycle = 0;
    wait_quiet();
    clear_idle_cycles = clear_done_cycle - clear_start_cycle;
    if (clear_idle_cycles !== CELLS + LAT_CLEAR_DONE) begin
      fail($sformatf(
           "idle clear took %0d cycles, expected %0d", clear_idle_cycles, CELLS + LAT_CLEAR_DONE));
    end
    ref_slots.delete();
    compare_ram();

    // Directed cases
    threshold_edges();
    fill_and_empty();
    readmit_order();
    saturation();
    clear_beside_probe();
    set_panes(32'd8, 32'd9, 3);
    set_thresholds(40, 40);
    spacing_sweep();
    compare_ram();
    hold_rule();
    compare_ram();

    // Panes close in turn: traffic to both open panes, then the report of the older one
    pane = 32'd8;
    for (int unsigned window = 0; window < WINDOWS; window++) begin
      if (window % 3 == 0) begin
        count = $urandom_range(1, PANES_MAX);
        set_panes(pane[0] ? pane + 1 : pane, pane[0] ? pane : pane + 1, count);
      end
      random_phase(pane);
      for (int unsigned i = 0; i < PHASE_OPS; i++) begin
        traffic_step(2'b11, 6, 1'b1);
      end
      weight_sel = 2'b11;
      set_thresholds(threshold, threshold);
      $display("[%s] cycle %0d: report of pane %0d, %0d candidates", NAME, cycle, pane,
               valid_count());
      report_pane(pane);
      wait_quiet();
      compare_ram();
      if (pane[0]) begin
        set_panes(pane + 1, pane + 2, ref_panes);
      end else begin
        set_panes(pane + 2, pane + 1, ref_panes);
      end
      pane++;
      if (window == WINDOWS / 2) begin
        $display("[%s] cycle %0d: reset beside a full sketch", NAME, cycle);
        reset_bank();
        compare_ram();
      end
    end

    wait_quiet();
    compare_ram();
    for (int unsigned d = 1; d <= MAX_SPACING; d++) begin
      if ((spacing_same[d] == 0) || (spacing_other[d] == 0)) begin
        fail($sformatf("no update of a written cell at spacing %0d", d));
      end
    end
    if ((probe_latency_min !== LAT_TABLE) || (probe_latency_max !== LAT_TABLE)) begin
      fail($sformatf("probe latency %0d to %0d", probe_latency_min, probe_latency_max));
    end
    if (saturated_probes == 0) begin
      fail("no saturated probe");
    end

    $display("MEASURED %s probe result latency: %0d to %0d cycles after stage 0", NAME,
             probe_latency_min, probe_latency_max);
    $display("MEASURED %s table result latency: %0d to %0d cycles after stage 0", NAME,
             action_latency_min, action_latency_max);
    $display(
        "MEASURED %s updates: %0d (weight zero %0d), probes: %0d (saturated %0d), clear steps: %0d in %0d clears",
        NAME, total_updates, zero_weight_updates, total_probes, saturated_probes, clear_steps,
        clears_done);
    $display(
        "MEASURED %s admissions %0d, refusals %0d, evictions %0d, threshold edges %0d admitted and %0d not, ordered re-admission cases %0d, probes behind a clear step %0d",
        NAME, total_admissions, total_refusals, total_evictions, edge_admitted, edge_rejected,
        readmit_cases, clear_probes);
    $display(
        "MEASURED %s written cell again after 1..8 cycles, same slot: %0d %0d %0d %0d %0d %0d %0d %0d",
        NAME, spacing_same[1], spacing_same[2], spacing_same[3], spacing_same[4], spacing_same[5],
        spacing_same[6], spacing_same[7], spacing_same[8]);
    $display(
        "MEASURED %s written cell again after 1..8 cycles, other slot: %0d %0d %0d %0d %0d %0d %0d %0d",
        NAME, spacing_other[1], spacing_other[2], spacing_other[3], spacing_other[4],
        spacing_other[5], spacing_other[6], spacing_other[7], spacing_other[8]);
    $display(
        "MEASURED %s saturated stream: %0d probes %0d to %0d cycles apart with %0d holds, %0d updates in %0d cycles, %0d holds in all",
        NAME, hold_probes_seen, hold_spacing_min, hold_spacing_max, hold_stream_holds,
        hold_stream_updates, hold_stream_cycles, total_holds);
    $display(
        "MEASURED %s clear of %0d cells: %0d cycles idle, %0d cycles and %0d holds under load (limit %0d cycles)",
        NAME, CELLS, clear_idle_cycles, clear_loaded_cycles, clear_loaded_holds,
        4 * CELLS + CLEAR_MARGIN);
    $display("MEASURED %s parity busy cycles: parity 0 %0d, parity 1 %0d, both %0d", NAME,
             busy_cycles[0], busy_cycles[1], both_busy_cycles);
    $display("MEASURED %s largest probe estimate %0d, RAM words compared with the reference %0d",
             NAME, largest_estimate, words_compared);
    $display("[%s] done at cycle %0d with %0d errors", NAME, cycle, errors);
    o_done = 1'b1;
  end

endmodule
