// Side ring unit test

module tb_side_ring;
  import gtw_pkg::*;

  localparam int unsigned SEED = 1;
  localparam int unsigned NUM_LANES = 2 * NUM_PORTS_DEF;
  localparam int unsigned NUM_BANKS = NUM_BANKS_DEF;
  localparam int unsigned RING_COLUMNS = RING_COLUMNS_DEF;
  localparam int unsigned RING_COL_DEPTH = RING_COL_DEPTH_DEF;
  localparam int unsigned NUM_INPUTS = NUM_LANES + NUM_BANKS;
  localparam int unsigned CAPACITY = RING_COLUMNS * RING_COL_DEPTH;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned INPUT_FIELD_W = 4;
  localparam int unsigned SEQ_W = KEY_W - INPUT_FIELD_W;
  // Records that may still sit in the output buffer beyond the ring itself
  localparam int unsigned OUT_SLACK = 4;
  localparam int unsigned NUM_PHASES = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 20;
  // Longest gap between single output beats, and the shortest that still leaves a beat alone
  localparam int unsigned BEAT_GAP_MAX = 40;
  localparam int unsigned BEAT_GAP_MIN = 2;
  localparam int unsigned HOLD_CYCLES = 2000;

  typedef struct packed {
    logic [31:0]      seq;
    logic [31:0]      present_cycle;
    logic [7:0]       events;
    logic             is_spill;
    logic [7:0]       phase;
    logic [OUT_W-1:0] record;
  } item_t;

  logic                                       clk;
  logic                                       rst_n;
  logic        [ NUM_LANES-1:0]               lane_valid;
  side_entry_t [ NUM_LANES-1:0]               lane_entry;
  logic        [ NUM_BANKS-1:0]               spill_valid;
  spill_t      [ NUM_BANKS-1:0]               spill;
  logic        [           1:0][WINDOW_W-1:0] parity_window;
  logic                                       corr_valid;
  logic        [     OUT_W-1:0]               corr_data;
  logic                                       corr_ready;
  logic                                       half_full;
  logic                                       busy;
  logic        [CNT_INCR_W-1:0]               cnt_corrected;
  logic        [CNT_INCR_W-1:0]               cnt_dropped_late;
  logic        [CNT_INCR_W-1:0]               cnt_dropped_spill;
  logic                                       cnt_corr_records;

  gtw_side_ring #(
      .NUM_LANES     (NUM_LANES),
      .NUM_BANKS     (NUM_BANKS),
      .RING_COLUMNS  (RING_COLUMNS),
      .RING_COL_DEPTH(RING_COL_DEPTH)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_lane_valid       (lane_valid),
      .i_lane_entry       (lane_entry),
      .i_spill_valid      (spill_valid),
      .i_spill            (spill),
      .i_parity_window    (parity_window),
      .o_corr_valid       (corr_valid),
      .o_corr_data        (corr_data),
      .i_corr_ready       (corr_ready),
      .o_half_full        (half_full),
      .o_busy             (busy),
      .o_cnt_corrected    (cnt_corrected),
      .o_cnt_dropped_late (cnt_dropped_late),
      .o_cnt_dropped_spill(cnt_dropped_spill),
      .o_cnt_corr_records (cnt_corr_records)
  );

  // Reference state per input
  item_t                   pending              [NUM_INPUTS] [         $];
  int unsigned             out_history          [NUM_INPUTS] [         $];
  int unsigned             next_seq             [NUM_INPUTS];
  int unsigned             accepted             [NUM_PHASES] [NUM_INPUTS];

  // Stimulus knobs
  int unsigned             lane_pct;
  int unsigned             spill_pct;
  int unsigned             ready_pct;
  int unsigned             window_flip_pct;
  bit                      single_beats;
  int unsigned             beat_wait;
  bit                      inputs_on;
  bit                      slow_feed;
  int unsigned             phase;

  // Totals
  int unsigned             errors;
  int unsigned             cycle;
  int unsigned             presented;
  int unsigned             outputs;
  int unsigned             dropped_lane_items;
  int unsigned             dropped_spill_items;
  int unsigned             dropped_spill_events;
  int unsigned             dut_dropped_late;
  int unsigned             dut_dropped_spill;
  int unsigned             dut_corrected;
  int unsigned             dut_corr_records;
  int unsigned             output_events;
  int unsigned             presented_events;
  int unsigned             presented_lane_items;
  bit                      prev_hold;
  logic        [OUT_W-1:0] prev_data;
  bit                      prev_input;
  bit                      prev_half_full;
  int unsigned             outputs_at_half_fall;
  bit                      half_fall_seen;
  int unsigned             offered_hist         [         3];
  int unsigned             offered_at_rise;
  bit                      half_rise_seen;

  // Busy against the entries inside, checked once every entry up to a drain is resolved
  bit                      busy_at              [WATCHDOG_CYCLES+2];
  bit                      shown_at             [WATCHDOG_CYCLES+2];
  bit                      held_at              [WATCHDOG_CYCLES+2];
  bit                      single_at            [WATCHDOG_CYCLES+2];
  bit                      taken_at             [WATCHDOG_CYCLES+2];
  int                      inside_step          [WATCHDOG_CYCLES+3];
  int unsigned             first_sample;
  int unsigned             busy_checked_to;
  int                      inside_count;
  int unsigned             busy_inside_cycles;
  int unsigned             busy_empty_cycles;
  int unsigned             busy_held_cycles;
  int unsigned             busy_hidden_cycles;
  int unsigned             busy_falls;
  int unsigned             busy_single_falls;
  int unsigned             single_beats_taken;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Build one lane entry and its correction record
  task automatic make_lane(input int unsigned lane, output side_entry_t entry, output item_t item);
    out_record_t rec;
    entry = '0;
    entry.kind = ($urandom_range(1) != 0) ? SIDE_LATE : SIDE_EARLY;
    entry.source = SOURCE_W'($urandom());
    entry.key = {INPUT_FIELD_W'(lane), SEQ_W'(next_seq[lane])};
    if ($urandom_range(1) != 0) begin
      entry.impressions = 1;
    end else begin
      entry.clicks = 1;
    end
    entry.cost = UPD_COST_W'({$urandom(), $urandom()});
    entry.stamp = TIME_W'({$urandom(), $urandom()});
    rec = '0;
    rec.kind = (entry.kind == SIDE_LATE) ? OUT_KIND_LATE : OUT_KIND_EARLY;
    rec.source = entry.source;
    rec.key = entry.key;
    rec.impressions = COUNT_W'(entry.impressions);
    rec.clicks = COUNT_W'(entry.clicks);
    rec.cost = COST_W'(entry.cost);
    rec.time_ms = entry.stamp;
    item = '0;
    item.seq = next_seq[lane];
    item.present_cycle = cycle + 1;
    item.events = 8'(entry.impressions) + 8'(entry.clicks);
    item.phase = 8'(phase);
    item.record = rec;
    next_seq[lane]++;
  endtask

  // Build one spill and its correction record, stamped with the window of its parity
  task automatic make_spill(input int unsigned bank, output spill_t entry, output item_t item);
    out_record_t rec;
    int unsigned input_index;
    input_index = NUM_LANES + bank;
    entry.key = {INPUT_FIELD_W'(input_index), SEQ_W'(next_seq[input_index])};
    entry.parity = ($urandom_range(1) != 0);
    entry.impressions = UPD_EVENTS_W'($urandom());
    entry.clicks = UPD_EVENTS_W'($urandom());
    entry.cost = UPD_COST_W'({$urandom(), $urandom()});
    rec = '0;
    rec.kind = OUT_KIND_SPILL;
    rec.window = parity_window[entry.parity];
    rec.key = entry.key;
    rec.impressions = COUNT_W'(entry.impressions);
    rec.clicks = COUNT_W'(entry.clicks);
    rec.cost = COST_W'(entry.cost);
    item = '0;
    item.seq = next_seq[input_index];
    item.present_cycle = cycle + 1;
    item.events = 8'(entry.impressions) + 8'(entry.clicks);
    item.is_spill = 1'b1;
    item.phase = 8'(phase);
    item.record = rec;
    next_seq[input_index]++;
  endtask

  // Drive inputs between edges
  always @(negedge clk) begin
    if (!single_beats) begin
      corr_ready <= ($urandom_range(99) < ready_pct);
    end else if (beat_wait == 0) begin
      corr_ready <= 1'b1;
      beat_wait = $urandom_range(BEAT_GAP_MAX, BEAT_GAP_MIN);
    end else begin
      corr_ready <= 1'b0;
      beat_wait--;
    end
    if ($urandom_range(99) < window_flip_pct) begin
      parity_window[$urandom_range(1)] = $urandom();
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      item_t item;
      side_entry_t entry;
      lane_valid[l] = 1'b0;
      if (rst_n && inputs_on && (slow_feed ? (l == 0 && cycle % 4 == 0) : ($urandom_range(
              99
          ) < lane_pct))) begin
        make_lane(l, entry, item);
        lane_valid[l] = 1'b1;
        lane_entry[l] = entry;
        pending[l].push_back(item);
        presented++;
        presented_lane_items++;
        presented_events += 32'(item.events);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      item_t  item;
      spill_t entry;
      spill_valid[b] = 1'b0;
      if (rst_n && inputs_on && !slow_feed && ($urandom_range(99) < spill_pct)) begin
        make_spill(b, entry, item);
        spill_valid[b] = 1'b1;
        spill[b] = entry;
        pending[NUM_LANES+b].push_back(item);
        presented++;
        presented_events += 32'(item.events);
      end
    end
  end

  // A dropped entry needs a full staging buffer: two earlier entries of its input still
  // on their way out, so both must leave after it was offered.
  task automatic resolve_drop(input int unsigned index, input item_t item);
    int unsigned depth;
    depth = out_history[index].size();
    if (depth < STAGE_DEPTH || out_history[index][depth-STAGE_DEPTH] <= item.present_cycle) begin
      fail($sformatf(
           "input %0d seq %0d dropped at cycle %0d while its staging had room",
           index,
           item.seq,
           item.present_cycle
           ));
    end
    if (item.is_spill) begin
      dropped_spill_items++;
      dropped_spill_events += 32'(item.events);
    end else begin
      dropped_lane_items++;
    end
  endtask

  task automatic check_output(input logic [OUT_W-1:0] data);
    out_record_t rec;
    int unsigned index;
    int unsigned seq;
    item_t item;
    rec   = out_record_t'(data);
    index = 32'(rec.key[KEY_W-1-:INPUT_FIELD_W]);
    seq   = 32'(rec.key[SEQ_W-1:0]);
    if (index >= NUM_INPUTS) begin
      fail($sformatf("record with unknown key %08h", rec.key));
      return;
    end
    while (pending[index].size() != 0 && pending[index][0].seq < seq) begin
      resolve_drop(index, pending[index].pop_front());
    end
    if (pending[index].size() == 0 || pending[index][0].seq != seq) begin
      fail($sformatf("input %0d seq %0d out of order or repeated", index, seq));
      return;
    end
    item = pending[index].pop_front();
    if (data != item.record) begin
      fail($sformatf("input %0d seq %0d: record %h, expected %h", index, seq, data, item.record));
    end
    inside_step[item.present_cycle+1]++;
    inside_step[cycle+1]--;
    out_history[index].push_back(cycle);
    if (out_history[index].size() > STAGE_DEPTH) begin
      void'(out_history[index].pop_front());
    end
    accepted[int'(item.phase)][index]++;
    outputs++;
    output_events += 32'(item.events);
  endtask

  // Check outputs and counters before the edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      prev_hold  = 1'b0;
      prev_input = 1'b0;
      first_sample = cycle + 1;
    end else begin
      int unsigned lanes_offered;
      int unsigned spill_events_offered;
      logic [CNT_INCR_W-1:0] record_events;
      out_record_t shown;
      lanes_offered = 0;
      spill_events_offered = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        lanes_offered += 32'(lane_valid[l]);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (spill_valid[b]) begin
          spill_events_offered += 32'(spill[b].impressions) + 32'(spill[b].clicks);
        end
      end
      if (32'(cnt_dropped_late) > lanes_offered || 32'(cnt_dropped_spill) > spill_events_offered) begin
        fail("drop counters exceed what was offered");
      end
      dut_dropped_late += 32'(cnt_dropped_late);
      dut_dropped_spill += 32'(cnt_dropped_spill);

      if (prev_hold && (!corr_valid || corr_data != prev_data)) begin
        fail("correction changed or dropped while not accepted");
      end
      prev_hold = corr_valid && !corr_ready;
      prev_data = corr_data;

      shown = out_record_t'(corr_data);
      record_events = CNT_INCR_W'(shown.impressions) + CNT_INCR_W'(shown.clicks);
      if (cnt_corr_records != (corr_valid && corr_ready)) begin
        fail("correction record pulse wrong");
      end
      if (cnt_corrected != ((corr_valid && corr_ready) ? record_events : '0)) begin
        fail("corrected event count wrong");
      end
      dut_corrected += 32'(cnt_corrected);
      dut_corr_records += 32'(cnt_corr_records);
      if (corr_valid && corr_ready) begin
        check_output(corr_data);
      end
      busy_at[cycle] = busy;
      shown_at[cycle] = corr_valid;
      held_at[cycle] = corr_valid && !corr_ready;
      single_at[cycle] = single_beats;
      taken_at[cycle] = corr_valid && corr_ready;
      if (single_beats && corr_valid && corr_ready) begin
        single_beats_taken++;
      end

      if (prev_input && !busy) begin
        fail("not busy after an input was offered");
      end
      prev_input = (lane_valid != '0) || (spill_valid != '0);

      // Entries offered two edges back have reached the ring count by now
      offered_hist[2] = offered_hist[1];
      offered_hist[1] = offered_hist[0];
      offered_hist[0] += 32'($countones(lane_valid)) + 32'($countones(spill_valid));
      if (!prev_half_full && half_full && !half_rise_seen) begin
        half_rise_seen  = 1'b1;
        offered_at_rise = offered_hist[2];
      end
      if (prev_half_full && !half_full && !half_fall_seen) begin
        half_fall_seen = 1'b1;
        outputs_at_half_fall = outputs;
      end
      prev_half_full = half_full;
    end
  end

  // Whatever is still pending once the ring is empty was dropped
  task automatic resolve_pending();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      while (pending[i].size() != 0) begin
        resolve_drop(i, pending[i].pop_front());
      end
    end
  endtask

  // Compare busy with the entries inside, accepted and not yet taken, over every sample since
  // the last check. An entry offered at sample p and taken at sample d is inside from p + 1 to d.
  task automatic check_busy();
    int unsigned last;
    last = cycle;
    for (int unsigned s = busy_checked_to + 1; s <= last; s++) begin
      int count_before;
      count_before = inside_count;
      inside_count += inside_step[s];
      if (s < first_sample) begin
        continue;
      end
      if (inside_count < 0) begin
        fail($sformatf("sample %0d: %0d entries inside", s, inside_count));
      end else if (busy_at[s] != (inside_count != 0)) begin
        fail($sformatf("sample %0d: busy %0d with %0d entries inside", s, busy_at[s],
                       inside_count));
      end
      if (inside_count > 0) begin
        busy_inside_cycles++;
        busy_held_cycles += 32'(held_at[s]);
        busy_hidden_cycles += 32'(!shown_at[s]);
      end else begin
        busy_empty_cycles++;
        if (count_before > 0) begin
          busy_falls++;
          busy_single_falls += 32'(single_at[s-1] && taken_at[s-1]);
        end
      end
    end
    busy_checked_to = last;
    $display("[%0d] busy checked to sample %0d: %0d cycles with entries inside, %0d without",
             cycle, last, busy_inside_cycles, busy_empty_cycles);
  endtask

  // Run with output always ready until nothing is left, then settle every entry so far
  task automatic drain();
    int unsigned quiet;
    inputs_on = 1'b0;
    single_beats = 1'b0;
    ready_pct = 100;
    quiet = 0;
    while (quiet < 10) begin
      @(negedge clk);
      quiet = (corr_valid || busy) ? 0 : quiet + 1;
    end
    resolve_pending();
    check_busy();
  endtask

  // Hold the output, then let single beats out with gaps until nothing is shown for a while
  task automatic release_single_beats(input int unsigned limit);
    int unsigned quiet;
    int unsigned waited;
    inputs_on = 1'b0;
    beat_wait = 0;
    single_beats = 1'b1;
    quiet = 0;
    waited = 0;
    while (quiet < 4 * BEAT_GAP_MAX && waited < limit) begin
      @(negedge clk);
      quiet = corr_valid ? 0 : quiet + 1;
      waited++;
    end
    single_beats = 1'b0;
    $display("[%0d] %0d single beats let out", cycle, single_beats_taken);
  endtask

  task automatic run_phase(input string name, input int unsigned cycles, input int unsigned lanes,
                           input int unsigned spills, input int unsigned ready);
    int unsigned outputs_before;
    int unsigned drops_before;
    outputs_before = outputs;
    drops_before = dut_dropped_late + dut_dropped_spill;
    lane_pct = lanes;
    spill_pct = spills;
    ready_pct = ready;
    inputs_on = 1'b1;
    repeat (cycles) @(negedge clk);
    $display("[%0d] %s: %0d records out, %0d events dropped so far in phase", cycle, name,
             outputs - outputs_before, dut_dropped_late + dut_dropped_spill - drops_before);
  endtask

  initial begin
    int unsigned ring_total;
    int unsigned min_share;
    int unsigned max_share;
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    inputs_on = 1'b0;
    slow_feed = 1'b0;
    lane_pct = 0;
    spill_pct = 0;
    ready_pct = 0;
    window_flip_pct = 5;
    single_beats = 1'b0;
    beat_wait = 0;
    busy_checked_to = 0;
    inside_count = 0;
    phase = 0;
    lane_valid = '0;
    spill_valid = '0;
    lane_entry = '0;
    spill = '0;
    parity_window = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (corr_valid || busy || half_full) begin
      fail("ring not empty after reset");
    end

    phase = 1;
    run_phase("light load", 3000, 10, 5, 90);
    phase = 2;
    run_phase("heavy load, slow output", 4000, 60, 40, 50);
    drain();

    $display("[%0d] ring full with the output stopped", cycle);
    phase = 3;
    ring_total = outputs;
    half_fall_seen = 1'b0;
    run_phase("fill", 1500, 80, 80, 0);
    if (!half_full) begin
      fail("half full not raised with the ring full");
    end
    drain();
    ring_total = outputs - ring_total;
    $display("MEASURED side_ring_records_held_while_stopped=%0d", ring_total);
    if (ring_total < CAPACITY + STAGE_DEPTH * NUM_INPUTS
        || ring_total > CAPACITY + STAGE_DEPTH * NUM_INPUTS + OUT_SLACK) begin
      fail($sformatf("%0d records held while stopped, ring holds %0d", ring_total, CAPACITY));
    end
    if (!half_fall_seen) begin
      fail("half full never fell");
    end else begin
      int unsigned remaining;
      remaining = outputs - outputs_at_half_fall;
      $display("[%0d] half full fell with %0d records left", cycle, remaining);
      if (remaining < CAPACITY / 2 || remaining > CAPACITY / 2 + OUT_SLACK) begin
        fail($sformatf("half full fell with %0d records left", remaining));
      end
    end

    // With the output stopped, the records held outside the ring follow from the total
    // held once the ring is full, which gives the exact fill at which half full rose.
    $display("[%0d] half-full threshold, one slow input with the output stopped", cycle);
    phase = 6;
    ring_total = outputs;
    half_rise_seen = 1'b0;
    offered_hist = '{default: 0};
    slow_feed = 1'b1;
    run_phase("slow fill", 4 * (CAPACITY + 2 * OUT_SLACK + STAGE_DEPTH), 0, 0, 0);
    slow_feed = 1'b0;
    drain();
    ring_total = outputs - ring_total;
    if (!half_rise_seen) begin
      fail("half full never rose");
    end else begin
      int unsigned outside;
      outside = ring_total - CAPACITY - STAGE_DEPTH;
      $display("MEASURED side_ring_half_full_rise_occupancy=%0d", offered_at_rise - outside);
      if (offered_at_rise - outside != CAPACITY / 2 + 1) begin
        fail($sformatf("half full rose at occupancy %0d", offered_at_rise - outside));
      end
    end

    $display("[%0d] equal overload on every input, ring full", cycle);
    phase = 4;
    run_phase("overload", 6000, 70, 70, 100);
    drain();
    min_share = '1;
    max_share = 0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      min_share = (accepted[4][i] < min_share) ? accepted[4][i] : min_share;
      max_share = (accepted[4][i] > max_share) ? accepted[4][i] : max_share;
    end
    $display("MEASURED side_ring_input_share_min_max=%0d/%0d", min_share, max_share);
    if (min_share * 4 < max_share * 3) begin
      fail("inputs not served evenly under overload");
    end

    phase = 5;
    for (int n = 0; n < 10; n++) begin
      run_phase($sformatf("random %0d", n), 800, $urandom_range(60), $urandom_range(40),
                $urandom_range(100));
    end
    drain();

    // Busy must stay high through a long hold and fall right after the last single beat
    $display("[%0d] output held, then released one beat at a time", cycle);
    phase = 7;
    run_phase("sparse fill, output held", HOLD_CYCLES, 2, 1, 0);
    run_phase("output held, no input", HOLD_CYCLES, 0, 0, 0);
    release_single_beats(40000);
    if (corr_valid || busy) begin
      fail("entries left after the single beats");
    end
    beat_wait = 0;
    single_beats = 1'b1;
    run_phase("single beats with input", 3000, 3, 2, 0);
    release_single_beats(40000);
    drain();

    if (busy_held_cycles < HOLD_CYCLES) begin
      fail($sformatf("busy checked in only %0d cycles with the output held", busy_held_cycles));
    end
    if (busy_hidden_cycles == 0) begin
      fail("busy never checked with entries inside and none shown at the output");
    end
    if (busy_empty_cycles == 0 || busy_falls == 0) begin
      fail("busy never checked with the ring empty or as it empties");
    end
    if (busy_single_falls < 2) begin
      fail($sformatf("busy checked at %0d falls after a single beat", busy_single_falls));
    end
    if (single_beats_taken < 100) begin
      fail($sformatf("only %0d single beats let out", single_beats_taken));
    end
    $display("[%0d] busy checked in %0d held cycles, %0d with nothing shown and at %0d falls",
             cycle, busy_held_cycles, busy_hidden_cycles, busy_falls);
    $display("[%0d] %0d of the falls came after a single beat", cycle, busy_single_falls);
    $display("MEASURED side_ring_busy_cycles_checked=%0d", busy_inside_cycles + busy_empty_cycles);

    $display("[%0d] %0d offered, %0d out, %0d lane and %0d spill entries dropped", cycle,
             presented, outputs, dropped_lane_items, dropped_spill_items);
    if (presented != outputs + dropped_lane_items + dropped_spill_items) begin
      fail("entries not conserved");
    end
    if (dut_dropped_late != dropped_lane_items) begin
      fail($sformatf(
           "late drop counter %0d, dropped lane entries %0d", dut_dropped_late, dropped_lane_items
           ));
    end
    if (dut_dropped_spill != dropped_spill_events) begin
      fail($sformatf(
           "spill drop counter %0d, dropped spill events %0d",
           dut_dropped_spill,
           dropped_spill_events
           ));
    end
    if (dut_corrected != output_events || dut_corr_records != outputs) begin
      fail("correction counters disagree with the records seen");
    end
    if (presented_events != output_events + dropped_lane_items + dropped_spill_events) begin
      fail("events not conserved");
    end
    $display("MEASURED side_ring_drop_fraction=%0.4f",
             real'(presented - outputs) / real'(presented));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
