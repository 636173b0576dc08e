// Heavy-hitter reporter

module gtw_hh_reporter
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
    parameter  int unsigned NUM_BANKS  = NUM_BANKS_DEF,
    parameter  int unsigned CANDIDATES = HH_CANDIDATES_DEF,
    parameter  int unsigned TOPK_MAX   = HH_TOPK_MAX_DEF,
    localparam int unsigned CAND_W     = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1,
    localparam int unsigned COVERED_W  = 32
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  logic                                            i_scan,
    input  logic          [   WINDOW_W-1:0]                 i_pane,
    input  logic          [     TIME_W-1:0]                 i_pane_start,
    input  logic          [  COVERED_W-1:0]                 i_panes_covered,
    output logic                                            o_done,
    output logic                                            o_init_done,
    input  logic                                            i_restart,
    input  logic          [    PANES_W-1:0]                 i_panes,
    input  logic          [THRESHOLD_W-1:0]                 i_threshold,
    input  logic          [     TOPK_W-1:0]                 i_topk,
    input  logic                                            i_threshold_lowered,
    input  logic          [   WINDOW_W-1:0]                 i_oldest_pane,
    input  logic          [   WINDOW_W-1:0]                 i_cur_pane,
    input  logic          [  NUM_BANKS-1:0][CANDIDATES-1:0] i_cand_valid,
    output logic          [  NUM_BANKS-1:0]                 o_probe_req,
    output logic          [  NUM_BANKS-1:0][    CAND_W-1:0] o_probe_entry,
    output logic          [  NUM_BANKS-1:0]                 o_probe_go,
    input  logic          [  NUM_BANKS-1:0]                 i_probe_ready,
    output logic          [      SLOTS-1:0]                 o_report_mask,
    output logic          [      SLOTS-1:0]                 o_keep_mask,
    output logic          [THRESHOLD_W-1:0]                 o_report_threshold,
    input  logic          [  NUM_BANKS-1:0]                 i_probe_valid,
    input  probe_result_t [  NUM_BANKS-1:0]                 i_probe_result,
    output logic                                            o_clear_start,
    output logic          [      SLOTS-1:0]                 o_clear_slots,
    input  logic          [  NUM_BANKS-1:0]                 i_clear_done,
    input  logic          [  NUM_BANKS-1:0][     SLOTS-1:0] i_slot_written,
    input  logic          [  NUM_BANKS-1:0]                 i_refuse_valid,
    input  logic          [  NUM_BANKS-1:0][  WINDOW_W-1:0] i_refuse_pane,
    output logic          [      SLOTS-1:0]                 o_has_data,
    output logic                                            o_active,
    output logic          [      OUT_W-1:0]                 o_tdata,
    output logic                                            o_tvalid,
    input  logic                                            i_tready,
    output logic                                            o_cnt_reports,
    output logic                                            o_cnt_results,
    output logic                                            o_cnt_incomplete
);

  localparam int unsigned PROBES = NUM_BANKS * CANDIDATES;
  localparam int unsigned PROBE_CNT_W = $clog2(PROBES + 1);
  localparam int unsigned WRITE_W = $clog2(TOPK_MAX + 1);
  localparam logic [COVERED_W-1:0] REPORT_COVERS = COVERED_W'(1'b1);

  typedef enum logic [2:0] {
    ST_INIT_CLEAR,
    ST_INIT_WAIT,
    ST_IDLE,
    ST_PROBE,
    ST_SORT,
    ST_WRITE,
    ST_FINISH,
    ST_DONE
  } state_e;

  // Control state
  state_e                                           state_r;
  state_e                                           state_nxt;
  logic                                             init_done_r;

  // Command taken at the hand-over or skip
  logic                                             take;
  logic                                             take_scan;
  logic                                             take_skip;
  logic           [THRESHOLD_W-1:0]                 threshold_r;
  logic           [    WRITE_W-1:0]                 topk_r;
  logic           [    PANES_W-1:0]                 panes_r;
  logic           [   WINDOW_W-1:0]                 pane_r;
  logic           [     TIME_W-1:0]                 pane_start_r;
  logic           [  COVERED_W-1:0]                 covered_r;
  logic                                             skip_r;
  logic                                             incomplete_r;
  logic           [     SLOT_W-1:0]                 report_slot_r;
  logic           [      SLOTS-1:0]                 report_mask_r;
  logic           [      SLOTS-1:0]                 keep_mask_r;
  logic           [     SLOT_W-1:0]                 report_first;
  logic           [     SLOT_W-1:0]                 keep_first;
  logic           [    WRITE_W-1:0]                 topk_clamped;

  // Snapshot and probe issue
  logic           [  NUM_BANKS-1:0][CANDIDATES-1:0] rest_r;
  logic           [  NUM_BANKS-1:0][CANDIDATES-1:0] rest_nxt;
  logic           [  NUM_BANKS-1:0]                 present_r;
  logic           [  NUM_BANKS-1:0]                 present_nxt;
  logic           [  NUM_BANKS-1:0][    CAND_W-1:0] entry_r;
  logic           [  NUM_BANKS-1:0][    CAND_W-1:0] entry_nxt;
  logic           [  NUM_BANKS-1:0]                 req_r;
  logic           [  NUM_BANKS-1:0]                 req_nxt;
  logic           [  NUM_BANKS-1:0][CANDIDATES-1:0] lowest;
  logic           [  NUM_BANKS-1:0][    CAND_W-1:0] lowest_index;
  logic           [  NUM_BANKS-1:0]                 go;
  logic           [  NUM_BANKS-1:0]                 later;
  logic           [  NUM_BANKS-1:0]                 waiting_later;
  logic           [  NUM_BANKS-1:0]                 turn_later;
  logic           [  NUM_BANKS-1:0]                 turn_first;
  logic                                             all_issued;
  logic           [PROBE_CNT_W-1:0]                 issued_r;
  logic           [PROBE_CNT_W-1:0]                 returned_r;
  logic           [PROBE_CNT_W-1:0]                 above_r;

  // Result stage and sorted array
  probe_result_t                                    result_in;
  logic                                             result_valid_r;
  probe_result_t                                    result_r;
  logic                                             above;
  logic                                             insert;
  logic           [   TOPK_MAX-1:0]                 ahead;
  logic           [   TOPK_MAX-1:0]                 place;
  logic           [   TOPK_MAX-1:0]                 shift;
  probe_result_t  [   TOPK_MAX-1:0]                 rank_r;
  logic           [   TOPK_MAX-1:0]                 rank_valid_r;

  // Output stream
  logic           [    WRITE_W-1:0]                 write_count_r;
  logic           [    WRITE_W-1:0]                 write_count;
  logic           [    WRITE_W-1:0]                 out_count_r;
  logic                                             tvalid_r;
  logic           [      OUT_W-1:0]                 tdata_r;
  logic                                             tend_r;
  logic                                             out_free;
  logic                                             accept;
  logic                                             load_result;
  logic                                             load_end;
  probe_result_t                                    out_entry;
  hh_result_t                                       result_rec;
  hh_report_end_t                                   end_rec;

  // Slot clears and has-data flags
  logic                                             clear_start_r;
  logic           [      SLOTS-1:0]                 clear_slots_r;
  logic           [  NUM_BANKS-1:0]                 clear_wait_r;
  logic                                             clear_finish;
  logic                                             clear_over;
  logic                                             report_clear;
  logic           [      SLOTS-1:0]                 has_data_r;
  logic           [      SLOTS-1:0]                 written;

  // Incomplete marks
  logic           [      MARKS-1:0]                 marks_r;
  logic           [      MARKS-1:0]                 marks_nxt;
  logic           [      MARKS-1:0]                 refuse_set;
  logic           [      MARKS-1:0]                 lowered_set;
  logic           [      MARKS-1:0]                 take_mark;
  logic                                             mark_taken;
  logic           [  NUM_BANKS-1:0]                 refuse_r;
  logic           [  NUM_BANKS-1:0][    MARK_W-1:0] refuse_first_r;
  logic           [       MARK_W:0]                 lowered_count;
  logic           [     MARK_W-1:0]                 lowered_gap;

  // Run of COUNT marks from FIRST, wrapping at 16 panes
  function automatic logic [MARKS-1:0] mark_run(input logic [MARK_W-1:0] first,
                                                input logic [MARK_W:0] count);
    logic [2*MARKS-1:0] run;
    run = {MARKS'(0), MARKS'((32'd1 << count) - 32'd1)} << first;
    return run[MARKS-1:0] | run[2*MARKS-1:MARKS];
  endfunction

  // Take a command only when idle
  assign take = i_start && (state_r == ST_IDLE);
  assign take_scan = take && i_scan;
  assign take_skip = take && !i_scan;

  // Form the window masks and clamp K to the array
  always_comb begin
    report_first = i_pane[SLOT_W-1:0] + SLOT_W'(1'b1) - i_panes;
    keep_first   = report_first + SLOT_W'(1'b1);
    topk_clamped = (32'(i_topk) > TOPK_MAX) ? WRITE_W'(TOPK_MAX) : i_topk[WRITE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_slot_r <= '0;
      report_mask_r <= '0;
      keep_mask_r   <= '0;
      threshold_r   <= '0;
    end else if (take_scan) begin
      report_slot_r <= report_first;
      report_mask_r <= pane_mask(report_first, (SLOT_W + 1)'(i_panes));
      keep_mask_r   <= pane_mask(keep_first, (SLOT_W + 1)'(i_panes) + 1'b1);
      threshold_r   <= i_threshold;
    end else if (take_skip) begin
      threshold_r <= i_threshold;
    end
  end

  // Hold the command fields for the records
  always_ff @(posedge i_clk) begin
    if (take) begin
      topk_r <= topk_clamped;
      panes_r <= i_panes;
      pane_r <= i_pane;
      pane_start_r <= i_pane_start;
      covered_r <= i_scan ? REPORT_COVERS : i_panes_covered;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= 1'b0;
      incomplete_r <= 1'b0;
    end else if (take) begin
      skip_r <= !i_scan;
      incomplete_r <= i_scan && mark_taken;
    end
  end

  // Find the lowest remaining entry of each bank
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      lowest[b] = rest_r[b] & (~rest_r[b] + 1'b1);
      lowest_index[b] = '0;
      for (int unsigned e = 0; e < CANDIDATES; e++) begin
        if (lowest[b][e]) begin
          lowest_index[b] |= CAND_W'(e);
        end
      end
    end
  end

  // Present the next entry of a bank after its go, or once it has none presented
  assign go = req_r & i_probe_ready;

  always_comb begin
    rest_nxt = rest_r;
    present_nxt = present_r;
    entry_nxt = entry_r;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (take_scan) begin
        rest_nxt[b] = i_cand_valid[b];
        present_nxt[b] = 1'b0;
      end else if (go[b] || !present_r[b]) begin
        present_nxt[b] = (rest_r[b] != '0);
        if (rest_r[b] != '0) begin
          rest_nxt[b]  = rest_r[b] & ~lowest[b];
          entry_nxt[b] = lowest_index[b];
        end
      end
    end
  end

  // Pass the request to the next bank in turn that has an entry presented
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      later[b] = 1'b0;
      for (int unsigned a = 0; a < b; a++) begin
        later[b] |= req_r[a];
      end
    end
    waiting_later = present_nxt & later;
    turn_later = waiting_later & (~waiting_later + 1'b1);
    turn_first = present_nxt & (~present_nxt + 1'b1);

    req_nxt = req_r;
    if (take_scan) begin
      req_nxt = '0;
    end else if ((go != '0) || (req_r == '0)) begin
      req_nxt = (waiting_later != '0) ? turn_later : turn_first;
    end
  end

  assign all_issued = (present_r == '0) && (rest_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_r <= '0;
      present_r <= '0;
      entry_r <= '0;
      req_r <= '0;
    end else begin
      rest_r <= rest_nxt;
      present_r <= present_nxt;
      entry_r <= entry_nxt;
      req_r <= req_nxt;
    end
  end

  // Register the returning result
  always_comb begin
    result_in = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_probe_valid[b]) begin
        result_in |= i_probe_result[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= (i_probe_valid != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_probe_valid != '0) begin
      result_r <= result_in;
    end
  end

  // Rank the result against every entry, larger estimate first and then smaller ad ID
  always_comb begin
    above  = result_r.estimate >= ESTIMATE_W'(threshold_r);
    insert = result_valid_r && above;
    for (int unsigned e = 0; e < TOPK_MAX; e++) begin
      ahead[e] = !rank_valid_r[e]
          || ({result_r.estimate, ~result_r.key} > {rank_r[e].estimate, ~rank_r[e].key});
    end
    place[0] = ahead[0];
    shift[0] = 1'b0;
    for (int unsigned e = 1; e < TOPK_MAX; e++) begin
      place[e] = ahead[e] && !ahead[e-1];
      shift[e] = ahead[e] && ahead[e-1];
    end
  end

  // Insert in place and shift the entries behind it down one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_valid_r <= '0;
    end else if (take_scan) begin
      rank_valid_r <= '0;
    end else if (insert) begin
      rank_valid_r <= place | (shift & (rank_valid_r << 1)) | (~place & ~shift & rank_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      for (int unsigned e = 0; e < TOPK_MAX; e++) begin
        if (place[e]) begin
          rank_r[e] <= result_r;
        end
      end
      for (int unsigned e = 1; e < TOPK_MAX; e++) begin
        if (shift[e]) begin
          rank_r[e] <= rank_r[e-1];
        end
      end
    end
  end

  // Count probes issued, results sorted and results at or above T
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      returned_r <= '0;
      above_r <= '0;
    end else if (take) begin
      issued_r <= '0;
      returned_r <= '0;
      above_r <= '0;
    end else begin
      issued_r <= issued_r + PROBE_CNT_W'(go != '0);
      returned_r <= returned_r + PROBE_CNT_W'(result_valid_r);
      above_r <= above_r + PROBE_CNT_W'(insert);
    end
  end

  // Write the smaller of K and the count above T
  assign write_count = (32'(topk_r) < 32'(above_r)) ? topk_r : WRITE_W'(above_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_count_r <= '0;
    end else if (take) begin
      write_count_r <= '0;
    end else if ((state_r == ST_SORT) && (returned_r == issued_r)) begin
      write_count_r <= write_count;
    end
  end

  // Start the slot clear once the last probe has gone, if the slot holds data
  assign report_clear = (state_r == ST_PROBE) && all_issued && has_data_r[report_slot_r];
  assign clear_finish = (clear_wait_r != '0) && ((clear_wait_r & ~i_clear_done) == '0);
  assign clear_over   = (clear_wait_r & ~i_clear_done) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_start_r <= 1'b0;
      clear_slots_r <= '0;
      clear_wait_r  <= '0;
    end else begin
      clear_start_r <= (state_r == ST_INIT_CLEAR) || report_clear;
      if (state_r == ST_INIT_CLEAR) begin
        clear_slots_r <= '1;
        clear_wait_r  <= '1;
      end else if (report_clear) begin
        clear_slots_r <= SLOTS'(1'b1) << report_slot_r;
        clear_wait_r  <= '1;
      end else begin
        clear_wait_r <= clear_wait_r & ~i_clear_done;
      end
    end
  end

  // Set a has-data flag on any write of its slot, clear it when every bank has cleared the slot
  always_comb begin
    written = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      written |= i_slot_written[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_data_r <= '0;
    end else begin
      has_data_r <= (has_data_r & ~(clear_finish ? clear_slots_r : '0)) | written;
    end
  end

  // Register refusals before they mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refuse_r <= '0;
    end else begin
      refuse_r <= i_refuse_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      refuse_first_r[b] <= i_refuse_pane[b][MARK_W-1:0];
    end
  end

  // Mark panes q to q+P for a refusal, and the oldest pane to c+P for a lowered T
  always_comb begin
    // Take the pane gap at four bits first, since a cast would widen the subtraction and lose the wrap
    lowered_gap = i_cur_pane[MARK_W-1:0] - i_oldest_pane[MARK_W-1:0];
    lowered_count = {1'b0, lowered_gap} + (MARK_W + 1)'(i_panes) + 1'b1;
    refuse_set = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (refuse_r[b]) begin
        refuse_set |= mark_run(refuse_first_r[b], (MARK_W + 1)'(i_panes) + 1'b1);
      end
    end
    lowered_set = i_threshold_lowered ? mark_run(i_oldest_pane[MARK_W-1:0], lowered_count) : '0;
  end

  // A refusal still in its register counts towards the pane taken in the same cycle. A skip or
  // load drops it with the other marks, while a lowered T in that cycle applies to the new panes.
  always_comb begin
    take_mark  = MARKS'(1'b1) << i_pane[MARK_W-1:0];
    mark_taken = ((marks_r | refuse_set | lowered_set) & take_mark) != '0;
    if (i_restart || take_skip) begin
      marks_nxt = lowered_set;
    end else if (take_scan) begin
      marks_nxt = (marks_r | refuse_set | lowered_set) & ~take_mark;
    end else begin
      marks_nxt = marks_r | refuse_set | lowered_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r <= '0;
    end else begin
      marks_r <= marks_nxt;
    end
  end

  // Read the entry of the next rank
  always_comb begin
    out_entry = '0;
    for (int unsigned e = 0; e < TOPK_MAX; e++) begin
      if (32'(out_count_r) == e) begin
        out_entry = rank_r[e];
      end
    end
  end

  // Format a result and the report end
  always_comb begin
    result_rec = '0;
    result_rec.kind = HH_KIND_RESULT;
    result_rec.flags[HH_FLAG_SATURATED] = out_entry.saturated;
    result_rec.rank = 8'(out_count_r) + 8'd1;
    result_rec.panes = 8'(panes_r);
    result_rec.pane = pane_r;
    result_rec.key = out_entry.key;
    result_rec.estimate = out_entry.estimate;

    end_rec = '0;
    end_rec.kind = HH_KIND_REPORT_END;
    end_rec.flags[HH_FLAG_SKIP] = skip_r;
    end_rec.flags[HH_FLAG_INCOMPLETE] = incomplete_r;
    end_rec.results = 8'(write_count_r);
    end_rec.panes = 8'(panes_r);
    end_rec.pane = pane_r;
    end_rec.above_threshold = 32'(above_r);
    end_rec.panes_covered = covered_r;
    end_rec.threshold = threshold_r;
    end_rec.pane_start = pane_start_r;
  end

  // Load the output register whenever it is empty or being taken
  assign out_free = !tvalid_r || i_tready;
  assign load_result = (state_r == ST_WRITE) && out_free && (out_count_r != write_count_r);
  assign load_end = (state_r == ST_WRITE) && out_free && (out_count_r == write_count_r);
  assign accept = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
      tend_r <= 1'b0;
      out_count_r <= '0;
    end else begin
      if (load_result || load_end) begin
        tvalid_r <= 1'b1;
        tend_r   <= load_end;
      end else if (i_tready) begin
        tvalid_r <= 1'b0;
      end
      if (take) begin
        out_count_r <= '0;
      end else if (load_result) begin
        out_count_r <= out_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_end) begin
      tdata_r <= OUT_W'(end_rec);
    end else if (load_result) begin
      tdata_r <= OUT_W'(result_rec);
    end
  end

  // Sequence the reporter
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_INIT_CLEAR: begin
        state_nxt = ST_INIT_WAIT;
      end
      ST_INIT_WAIT: begin
        if (clear_finish) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (take_scan) begin
          state_nxt = ST_PROBE;
        end else if (take_skip) begin
          state_nxt = ST_WRITE;
        end
      end
      ST_PROBE: begin
        if (all_issued) begin
          state_nxt = ST_SORT;
        end
      end
      ST_SORT: begin
        if (returned_r == issued_r) begin
          state_nxt = ST_WRITE;
        end
      end
      ST_WRITE: begin
        if (load_end) begin
          state_nxt = ST_FINISH;
        end
      end
      ST_FINISH: begin
        if (out_free && clear_over) begin
          state_nxt = ST_DONE;
        end
      end
      ST_DONE: begin
        state_nxt = ST_IDLE;
      end
      default: state_nxt = ST_INIT_CLEAR;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_INIT_CLEAR;
      init_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if ((state_r == ST_INIT_WAIT) && clear_finish) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Outputs
  assign o_done = (state_r == ST_DONE);
  assign o_init_done = init_done_r;
  assign o_active = (state_r == ST_PROBE) || (state_r == ST_SORT) || (state_r == ST_WRITE)
      || (state_r == ST_FINISH) || (state_r == ST_DONE);
  assign o_probe_req = req_r;
  assign o_probe_entry = entry_r;
  assign o_probe_go = go;
  assign o_report_mask = report_mask_r;
  assign o_keep_mask = keep_mask_r;
  assign o_report_threshold = threshold_r;
  assign o_clear_start = clear_start_r;
  assign o_clear_slots = clear_slots_r;
  assign o_has_data = has_data_r;
  // TVALID stays low through reset because the flop only clears at the first edge.
  assign o_tvalid = tvalid_r && i_rst_n;
  assign o_tdata = tdata_r;
  assign o_cnt_results = accept && !tend_r;
  assign o_cnt_reports = accept && tend_r;
  assign o_cnt_incomplete = accept && tend_r && incomplete_r;

`ifndef SYNTHESIS
  logic done_owed;
  logic rank_ordered;

  initial begin
    if (TOPK_MAX >= (1 << TOPK_W)) begin
      $error("TOPK_MAX must fit the K field");
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_owed <= 1'b0;
    end else if (take) begin
      done_owed <= 1'b1;
    end else if (o_done) begin
      done_owed <= 1'b0;
    end
  end

  always_comb begin
    rank_ordered = 1'b1;
    for (int unsigned e = 1; e < TOPK_MAX; e++) begin
      if (rank_valid_r[e] && (!rank_valid_r[e-1]
          || ({rank_r[e-1].estimate, ~rank_r[e-1].key} <= {rank_r[e].estimate, ~rank_r[e].key})))
      begin
        rank_ordered = 1'b0;
      end
    end
  end

  // The formatter splits system calls inside properties, so it skips these.
  // verilog_format: off
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_probe_req != '0) && (o_probe_go == '0) |=> $stable(o_probe_req) && $stable(o_probe_entry));
  a_tdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tvalid && !i_tready) |=> o_tvalid && $stable(o_tdata));
  a_one_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_probe_req));
  a_one_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_probe_go));
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_probe_valid));
  a_clear_not_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear_start |-> $past(clear_wait_r) == '0);
  // verilog_format: on
  a_go_with_req_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_probe_go & ~(o_probe_req & i_probe_ready)) == '0);
  a_req_while_probing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_probe_req != '0) |-> (state_r == ST_PROBE));
  a_req_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_probe_req & ~present_r) == '0);
  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_probe_valid != '0) |->
        ((state_r == ST_PROBE) || (state_r == ST_SORT))
        && (32'(returned_r) + 32'(result_valid_r) < 32'(issued_r)));
  a_issued_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(issued_r) <= PROBES);
  a_clear_after_probes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_clear_start |-> !init_done_r || ((state_r == ST_SORT) && all_issued));
  a_clear_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_clear_done & ~clear_wait_r) == '0);
  a_write_during_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_finish |-> (written & clear_slots_r) == '0);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> done_owed);
  a_done_ends_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_active);
  a_init_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);
  a_rank_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_ordered);
  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_WRITE) |-> (32'(write_count_r) <= 32'(above_r)) && (write_count_r <= topk_r));
  a_lowered_marks_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_threshold_lowered |-> (i_cur_pane - i_oldest_pane) + 32'(i_panes) < MARKS);
  a_no_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_refuse_check
    a_refused_marks_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_refuse_valid[b] |-> (i_refuse_pane[b] - i_oldest_pane) + 32'(i_panes) < MARKS);
  end
`endif

endmodule
