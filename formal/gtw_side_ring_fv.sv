// Side ring conservation and busy

module gtw_side_ring_fv
  import gtw_pkg::*;
#(
  // Step of the proof that this task checks, one of the PROVE_ values below
  parameter int unsigned PROVE = 5,
  localparam int unsigned NUM_LANES = 2,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned RING_COLUMNS = 2,
  localparam int unsigned RING_COL_DEPTH = 2
) (
  input logic                                    i_clk,
  input logic                                    i_rst_n,
  input logic        [NUM_LANES-1:0]             i_lane_valid,
  input side_entry_t [NUM_LANES-1:0]             i_lane_entry,
  input logic        [NUM_BANKS-1:0]             i_spill_valid,
  input spill_t      [NUM_BANKS-1:0]             i_spill,
  input logic        [1:0][WINDOW_W-1:0]         i_parity_window,
  input logic                                    i_corr_ready
);

  localparam int unsigned NUM_INPUTS = NUM_LANES + NUM_BANKS;
  localparam int unsigned CAPACITY = RING_COLUMNS * RING_COL_DEPTH;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned COL_W = $clog2(RING_COLUMNS);
  localparam int unsigned ROW_W = $clog2(RING_COL_DEPTH);
  localparam int unsigned INDEX_W = $clog2(CAPACITY) + 1;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_SUM_W = OUT_COUNT_W + 1;
  // Ten bits hold the largest fill (364 events) with the top bit clear.
  localparam int unsigned EV_W = 10;
  localparam int unsigned ENTRY_W = $clog2(NUM_INPUTS * STAGE_DEPTH + CAPACITY + 1 + OUT_DEPTH + 1);

  // Steps of the proof. The three groups of lemmas on the parts of the unit come first, then
  // the change of the ghost counts in one cycle, then the ghost counts over time, then the
  // conservation check. The busy check stands beside the last and rests on the groups alone.
  localparam int unsigned PROVE_STAGES = 0;
  localparam int unsigned PROVE_RING = 1;
  localparam int unsigned PROVE_OUTPUT = 2;
  localparam int unsigned NUM_GROUPS = 3;
  localparam int unsigned PROVE_STEP = 3;
  localparam int unsigned PROVE_GHOST = 4;
  localparam int unsigned PROVE_TOTAL = 5;
  localparam int unsigned PROVE_BUSY = 6;

  logic                  first_r = 1'b1;
  logic                  checking;

  // Outputs of the unit
  logic                  corr_valid;
  logic [OUT_W-1:0]      corr_data;
  logic                  half_full;
  logic                  busy;
  logic [CNT_INCR_W-1:0] cnt_corrected;
  logic [CNT_INCR_W-1:0] cnt_dropped_late;
  logic [CNT_INCR_W-1:0] cnt_dropped_spill;
  logic                  cnt_corr_records;

  // Events crossing the boundary of the unit now
  logic [EV_W-1:0]                 offered_late_now;
  logic [EV_W-1:0]                 offered_spill_now;
  logic [EV_W-1:0]                 offered_now;
  logic [EV_W-1:0]                 dropped_late_now;
  logic [EV_W-1:0]                 dropped_spill_now;
  logic [EV_W-1:0]                 corrected_now;

  // Events moving between the parts of the unit now
  logic [NUM_INPUTS-1:0][EV_W-1:0] granted_now;
  logic [EV_W-1:0]                 granted_late_now;
  logic [EV_W-1:0]                 granted_spill_now;
  logic [EV_W-1:0]                 read_now;

  // Ghost count of the events held by the unit, from what it was offered less what it
  // corrected and dropped, and of each part, from what entered and left that part. The lane
  // stages and the spill stages are two parts, as the unit counts their drops apart.
  logic [EV_W-1:0]       held_r;
  logic [EV_W-1:0]       late_held_r;
  logic [EV_W-1:0]       spill_held_r;
  logic [EV_W-1:0]       ring_held_r;
  logic [EV_W-1:0]       inflight_held_r;
  logic [EV_W-1:0]       out_held_r;
  logic [EV_W-1:0]       parts_held;

  // The same counts one cycle on, unless in reset
  logic [EV_W-1:0]       held_next;
  logic [EV_W-1:0]       late_held_next;
  logic [EV_W-1:0]       spill_held_next;
  logic [EV_W-1:0]       ring_held_next;
  logic [EV_W-1:0]       inflight_held_next;
  logic [EV_W-1:0]       out_held_next;
  logic [EV_W-1:0]       parts_held_next;

  // Events held in each part, from its state
  logic [NUM_INPUTS-1:0][EV_W-1:0] stage_events;
  logic [EV_W-1:0]                 late_events;
  logic [EV_W-1:0]                 spill_events;
  side_entry_t [CAPACITY-1:0]      ring_word;
  logic [CAPACITY-1:0][EV_W-1:0]   ring_slot_events;
  logic [EV_W-1:0]                 ring_events;
  logic [EV_W-1:0]                 inflight_events;
  logic [EV_W-1:0]                 out_events;
  logic [EV_W-1:0]                 held;

  // Lemmas of each step now, and of the groups in the cycle before
  logic [NUM_INPUTS-1:0]           stage_ok;
  logic [NUM_GROUPS-1:0]           group_ok;
  logic [NUM_GROUPS-1:0]           group_ok_r;
  logic                            step_ok;
  logic                            ghost_ok;

  // Ghost count of the entries inside, from the entries offered less those dropped on a full
  // staging buffer and those taken at the output, and the entries held by the parts
  logic [NUM_INPUTS-1:0]           offered_inputs;
  logic [NUM_INPUTS-1:0][1:0]      stage_fill;
  logic [ENTRY_W-1:0]              offered_entries_now;
  logic [ENTRY_W-1:0]              dropped_entries_now;
  logic                            taken_now;
  logic [ENTRY_W-1:0]              entries_r;
  logic [ENTRY_W-1:0]              entries_next;
  logic [ENTRY_W-1:0]              entries_held;

  function automatic logic [EV_W-1:0] events(side_entry_t e);
    return EV_W'(e.impressions) + EV_W'(e.clicks);
  endfunction

  // Distance from one ring or buffer position forward to another
  function automatic logic [INDEX_W-1:0] ring_distance(logic [INDEX_W-1:0] from,
                                                       logic [INDEX_W-1:0] to);
    return (to >= from) ? to - from : to + INDEX_W'(CAPACITY) - from;
  endfunction

  function automatic logic [OUT_SUM_W-1:0] out_distance(logic [OUT_PTR_W-1:0] from,
                                                        logic [OUT_PTR_W-1:0] to);
    return (to >= from) ? OUT_SUM_W'(to - from) : OUT_SUM_W'(to) + OUT_SUM_W'(OUT_DEPTH) -
        OUT_SUM_W'(from);
  endfunction

  gtw_side_ring #(
    .NUM_LANES     (NUM_LANES),
    .NUM_BANKS     (NUM_BANKS),
    .RING_COLUMNS  (RING_COLUMNS),
    .RING_COL_DEPTH(RING_COL_DEPTH)
  ) u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_lane_valid       (i_lane_valid),
    .i_lane_entry       (i_lane_entry),
    .i_spill_valid      (i_spill_valid),
    .i_spill            (i_spill),
    .i_parity_window    (i_parity_window),
    .o_corr_valid       (corr_valid),
    .o_corr_data        (corr_data),
    .i_corr_ready       (i_corr_ready),
    .o_half_full        (half_full),
    .o_busy             (busy),
    .o_cnt_corrected    (cnt_corrected),
    .o_cnt_dropped_late (cnt_dropped_late),
    .o_cnt_dropped_spill(cnt_dropped_spill),
    .o_cnt_corr_records (cnt_corr_records)
  );

  assign checking = i_rst_n && !first_r;

  // Start in reset
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Limit a lane to one late or early event per entry
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_lane_valid[l]) begin
        assume ((i_lane_entry[l].kind == SIDE_LATE) || (i_lane_entry[l].kind == SIDE_EARLY));
        assume (events(i_lane_entry[l]) == EV_W'(1));
      end
    end
  end

  // Count events offered on the lanes and by the banks
  always_comb begin
    offered_late_now = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_lane_valid[l]) begin
        offered_late_now += events(i_lane_entry[l]);
      end
    end
    offered_spill_now = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_spill_valid[b]) begin
        offered_spill_now += EV_W'(i_spill[b].impressions) + EV_W'(i_spill[b].clicks);
      end
    end
  end

  // Take drops and corrections from the unit's own counter increments
  assign offered_now = offered_late_now + offered_spill_now;
  assign dropped_late_now = EV_W'(cnt_dropped_late);
  assign dropped_spill_now = EV_W'(cnt_dropped_spill);
  assign corrected_now = EV_W'(cnt_corrected);

  // Staging buffers
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_stage
    logic [1:0]  count;
    logic        rd_ptr;
    logic        wr_ptr;
    side_entry_t slot[STAGE_DEPTH];

    assign count = u_dut.g_stage[i].u_stage.count_r;
    assign rd_ptr = u_dut.g_stage[i].u_stage.rd_ptr_r;
    assign wr_ptr = u_dut.g_stage[i].u_stage.wr_ptr_r;
    for (genvar s = 0; s < STAGE_DEPTH; s++) begin : g_slot
      assign slot[s] = u_dut.g_stage[i].u_stage.slots_r[s];
    end

    always_comb begin
      stage_events[i] = '0;
      for (int unsigned s = 0; s < STAGE_DEPTH; s++) begin
        if (2'(1'(s) ^ rd_ptr) < count) begin
          stage_events[i] += events(slot[s]);
        end
      end
      granted_now[i] = u_dut.stage_pop[i] ? events(u_dut.stage_head[i]) : '0;
      stage_ok[i] = (count <= 2'(STAGE_DEPTH)) && (wr_ptr == (rd_ptr ^ count[0]));
      stage_fill[i] = count;
    end

    // Check the fill and the pointers
    always_comb begin
      if (checking && (PROVE == PROVE_STAGES)) begin
        assert (count <= 2'(STAGE_DEPTH));
        assert (wr_ptr == (rd_ptr ^ count[0]));
      end
    end
  end

  // Add up the lane stages and the spill stages
  always_comb begin
    late_events = '0;
    granted_late_now = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      late_events += stage_events[l];
      granted_late_now += granted_now[l];
    end
    spill_events = '0;
    granted_spill_now = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      spill_events += stage_events[NUM_LANES+b];
      granted_spill_now += granted_now[NUM_LANES+b];
    end
  end

  // Ring positions from the read pointer up to the occupancy
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] occ;

  assign read_index = {1'b0, ROW_W'(u_dut.rd_row_r), COL_W'(u_dut.rd_col_r)};
  assign write_index = {1'b0, ROW_W'(u_dut.wr_row_r), COL_W'(u_dut.wr_col_r)};
  assign occ = INDEX_W'(u_dut.occ_r);

  for (genvar q = 0; q < CAPACITY; q++) begin : g_ring
    assign ring_word[q] = u_dut.g_column[q % RING_COLUMNS].u_column.mem[q / RING_COLUMNS];
    assign ring_slot_events[q] =
        (ring_distance(read_index, INDEX_W'(q)) < occ) ? events(ring_word[q]) : '0;
  end

  always_comb begin
    ring_events = '0;
    for (int unsigned q = 0; q < CAPACITY; q++) begin
      ring_events += ring_slot_events[q];
    end
  end

  // Read in flight and output buffer
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_PTR_W-1:0]   out_rd_ptr;
  logic [OUT_PTR_W-1:0]   out_wr_ptr;
  side_entry_t            out_slot[OUT_DEPTH];

  assign read_now = u_dut.rd_issue ? events(ring_word[read_index[INDEX_W-2:0]]) : '0;
  assign inflight_events = u_dut.inflight_r ? events(u_dut.col_rd_data[u_dut.inflight_col_r]) : '0;
  assign out_count = u_dut.u_out.count_r;
  assign out_rd_ptr = u_dut.u_out.rd_ptr_r;
  assign out_wr_ptr = u_dut.u_out.wr_ptr_r;
  for (genvar s = 0; s < OUT_DEPTH; s++) begin : g_out
    assign out_slot[s] = u_dut.u_out.slots_r[s];
  end

  always_comb begin
    out_events = '0;
    for (int unsigned s = 0; s < OUT_DEPTH; s++) begin
      if (out_distance(out_rd_ptr, OUT_PTR_W'(s)) < OUT_SUM_W'(out_count)) begin
        out_events += events(out_slot[s]);
      end
    end
    held = late_events + spill_events + ring_events + inflight_events + out_events;
  end

  // Move the ghost counts. A read in flight always enters the output buffer, so the buffer
  // takes what the ghost count of the read held.
  assign held_next = held_r + offered_now - (corrected_now + dropped_late_now + dropped_spill_now);
  assign late_held_next = late_held_r + offered_late_now - dropped_late_now - granted_late_now;
  assign spill_held_next = spill_held_r + offered_spill_now - dropped_spill_now - granted_spill_now;
  assign ring_held_next = ring_held_r + granted_late_now + granted_spill_now - read_now;
  assign inflight_held_next = read_now;
  assign out_held_next = out_held_r + inflight_held_r - corrected_now;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      held_r <= '0;
      late_held_r <= '0;
      spill_held_r <= '0;
      ring_held_r <= '0;
      inflight_held_r <= '0;
      out_held_r <= '0;
    end else begin
      held_r <= held_next;
      late_held_r <= late_held_next;
      spill_held_r <= spill_held_next;
      ring_held_r <= ring_held_next;
      inflight_held_r <= inflight_held_next;
      out_held_r <= out_held_next;
    end
  end

  assign parts_held = late_held_r + spill_held_r + ring_held_r + inflight_held_r + out_held_r;
  assign parts_held_next = late_held_next + spill_held_next + ring_held_next + inflight_held_next +
      out_held_next;

  // Count entries in and out, a drop being judged on the registered staging fill
  assign offered_inputs = {i_spill_valid, i_lane_valid};
  assign taken_now = corr_valid && i_corr_ready;

  always_comb begin
    offered_entries_now = '0;
    dropped_entries_now = '0;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      offered_entries_now += ENTRY_W'(offered_inputs[i]);
      dropped_entries_now += ENTRY_W'(offered_inputs[i] && (stage_fill[i] == 2'(STAGE_DEPTH)));
    end
    entries_held = ENTRY_W'(u_dut.inflight_r) + ENTRY_W'(out_count) + ENTRY_W'(occ);
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      entries_held += ENTRY_W'(stage_fill[i]);
    end
  end

  assign entries_next = entries_r + offered_entries_now - dropped_entries_now - ENTRY_W'(taken_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= '0;
    end else begin
      entries_r <= entries_next;
    end
  end

  // Collect the lemmas of each step
  always_comb begin
    group_ok[PROVE_STAGES] = (&stage_ok) && (late_held_r == late_events) &&
        (spill_held_r == spill_events);
    group_ok[PROVE_RING] = (occ <= INDEX_W'(CAPACITY)) &&
        (ring_distance(read_index, write_index) == ((occ == INDEX_W'(CAPACITY)) ? '0 : occ)) &&
        (ring_held_r == ring_events);
    group_ok[PROVE_OUTPUT] = (out_rd_ptr < OUT_PTR_W'(OUT_DEPTH)) &&
        (out_wr_ptr < OUT_PTR_W'(OUT_DEPTH)) &&
        (OUT_SUM_W'(out_count) + OUT_SUM_W'(u_dut.inflight_r) <= OUT_SUM_W'(OUT_DEPTH)) &&
        (out_distance(out_rd_ptr, out_wr_ptr) ==
         ((out_count == OUT_COUNT_W'(OUT_DEPTH)) ? '0 : OUT_SUM_W'(out_count))) &&
        (inflight_held_r == inflight_events) && (out_held_r == out_events);
    step_ok = (held_next - parts_held_next == held_r - parts_held);
    ghost_ok = (held_r == parts_held);
  end

  // Check the events waiting in the stages
  always_comb begin
    if (checking && (PROVE == PROVE_STAGES)) begin
      assert (late_held_r == late_events);
      assert (spill_held_r == spill_events);
    end
  end

  // Check the ring pointers against the occupancy, and the events in the ring
  always_comb begin
    if (checking && (PROVE == PROVE_RING)) begin
      assert (occ <= INDEX_W'(CAPACITY));
      assert (ring_distance(read_index, write_index) == ((occ == INDEX_W'(CAPACITY)) ? '0 : occ));
      assert (ring_held_r == ring_events);
    end
  end

  // Check the output buffer pointers and room, and the events in flight and buffered
  always_comb begin
    if (checking && (PROVE == PROVE_OUTPUT)) begin
      assert (out_rd_ptr < OUT_PTR_W'(OUT_DEPTH));
      assert (out_wr_ptr < OUT_PTR_W'(OUT_DEPTH));
      assert (OUT_SUM_W'(out_count) + OUT_SUM_W'(u_dut.inflight_r) <= OUT_SUM_W'(OUT_DEPTH));
      assert (out_distance(out_rd_ptr, out_wr_ptr) ==
              ((out_count == OUT_COUNT_W'(OUT_DEPTH)) ? '0 : OUT_SUM_W'(out_count)));
      assert (inflight_held_r == inflight_events);
      assert (out_held_r == out_events);
    end
  end

  // Check that in one cycle the parts together change by what the unit takes in less what it
  // gives out, whatever the counts
  always_comb begin
    if (checking && (PROVE == PROVE_STEP)) begin
      assert (held_next - parts_held_next == held_r - parts_held);
    end
  end

  // Check that the ghost counts of the parts add up to the unit's
  always_comb begin
    if (checking && (PROVE == PROVE_GHOST)) begin
      assert (held_r == parts_held);
    end
  end

  // Check that the parts hold every entry inside, and that busy shows exactly when one is
  always_comb begin
    if (checking && (PROVE == PROVE_BUSY)) begin
      assert (entries_r == entries_held);
      assert (busy == (entries_r != '0));
    end
  end

  // Remember which groups held. A reset cycle claims nothing, so it counts as held.
  always_ff @(posedge i_clk) begin
    group_ok_r <= group_ok | {NUM_GROUPS{!checking}};
  end

  // Each group assumes the other groups one cycle back, which is sound by induction on time.
  // Later steps assume earlier ones in the same cycle, and no step assumes a later one.
  always_comb begin
    if (PROVE < NUM_GROUPS) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (g != PROVE) begin
          assume (group_ok_r[g]);
        end
      end
    end else if ((PROVE == PROVE_GHOST) && checking) begin
      assume (step_ok);
    end else if ((PROVE == PROVE_TOTAL) && checking) begin
      assume (&group_ok);
      assume (ghost_ok);
    end else if ((PROVE == PROVE_BUSY) && checking) begin
      assume (&group_ok);
    end
  end

  // Offered = corrected + dropped + held, and nothing leaves that was not offered
  always_comb begin
    if (checking && (PROVE == PROVE_TOTAL)) begin
      assert (held_r == held);
      assert (!held_r[EV_W-1]);
    end
  end

  // Reach drops of both kinds, a full ring and a correction taken
  always_comb begin
    if (checking) begin
      cover (cnt_dropped_late != '0);
      cover (cnt_dropped_spill != '0);
      cover ((occ == INDEX_W'(CAPACITY)) && (out_count == OUT_COUNT_W'(OUT_DEPTH)));
      cover ((cnt_corrected != '0) && (held_r > EV_W'(8)));
      cover (busy && (&u_dut.stage_empty) && !corr_valid);
      cover ((entries_r == ENTRY_W'(1'b1)) && taken_now && (offered_inputs == '0));
    end
  end

endmodule
