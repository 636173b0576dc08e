// Sketch bank against an abstract map

module gtw_hh_sketch_bank_fv
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2,
  parameter int unsigned ROWS = 2,
  parameter int unsigned CELLS = 4,
  parameter int unsigned CANDIDATES = 4,
  // Clears as the reporter issues them, which the proof of clear safety needs
  parameter bit REPORT_CLEARS = 1'b0,
  localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1
) (
  input logic                                       i_clk,
  input logic                                       i_rst_n,
  input logic                                       i_upd_valid,
  input update_tag_t                                i_upd_tag,
  input logic         [  NUM_LANES-1:0]             i_upd_mask,
  input lane_counts_t [  NUM_LANES-1:0]             i_upd_counts,
  input logic         [            1:0]             i_weight_sel,
  input logic         [    PANES_W-1:0]             i_panes,
  input logic         [THRESHOLD_W-1:0]             i_threshold,
  input logic         [            1:0][WINDOW_W-1:0] i_parity_window,
  input logic                                       i_probe_req,
  input logic         [     CAND_W-1:0]             i_probe_entry,
  input logic         [      SLOTS-1:0]             i_report_mask,
  input logic         [      SLOTS-1:0]             i_keep_mask,
  input logic         [THRESHOLD_W-1:0]             i_report_threshold,
  input logic                                       i_clear_start,
  input logic         [      SLOTS-1:0]             i_clear_slots,
  input logic                                       i_clear_parity
);

  localparam int unsigned CELL_W = (CELLS > 1) ? $clog2(CELLS) : 1;
  localparam int unsigned LAST = 7;
  localparam int unsigned PAIRS = SLOTS / 2;
  localparam int unsigned QUADS = SLOTS / 4;
  localparam int unsigned PAIR_W = SLOT_COUNT_W + 1;
  localparam int unsigned QUAD_W = SLOT_COUNT_W + 2;
  localparam int unsigned WAIT_LIMIT = 3;

  typedef logic [SLOT_COUNT_W-1:0] count_t;
  typedef logic [ESTIMATE_W-1:0] estimate_t;
  typedef count_t [SLOTS-1:0] word_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef pair_t [PAIRS-1:0] pairs_t;

  // Operation kinds, encoded as in the bank's tag
  typedef enum logic [1:0] {
    KIND_UPDATE = 2'd0,
    KIND_PROBE  = 2'd1,
    KIND_CLEAR  = 2'd2
  } kind_e;

  // One operation as it entered stage 0
  typedef struct packed {
    kind_e                       kind;
    logic [KEY_W-1:0]            key;
    logic                        parity;
    logic [WINDOW_W-1:0]         pane;
    logic [CAND_W-1:0]           entry;
    logic [ROWS-1:0][CELL_W-1:0] cells;
    logic [SLOTS-1:0]            own;
    logic [SLOTS-1:0]            sum_mask;
    logic [SLOTS-1:0]            keep_mask;
    logic [SLOTS-1:0]            write_slots;
    logic [WEIGHT_W-1:0]         weight;
    logic [UPD_EVENTS_W-1:0]     events;
    logic                        last;
  } op_t;

  // What the map gives the operation when it passes stage 1. The first sum takes the summed
  // slots, less the own slot of an update, and the second the keep slots or the new own value.
  // Both are kept in pairs of slots, so that every stage compares with sums of the same order.
  typedef struct packed {
    count_t [ROWS-1:0] write_value;
    pairs_t [ROWS-1:0] first;
    pairs_t [ROWS-1:0] second;
    logic              saturated;
  } expect_t;

  // What the candidate table does with the operation in stage 6
  typedef struct packed {
    logic insert;
    logic refuse;
    logic evict;
  } action_t;

  logic                                          first_r = 1'b1;
  logic                                          checking;

  // Bank outputs
  logic                                          hold;
  logic                                          probe_ready;
  logic                                          probe_valid;
  probe_result_t                                 probe_result;
  logic                                          clear_done;
  logic          [      CANDIDATES-1:0]          cand_valid;
  logic          [           SLOTS-1:0]          slot_written;
  logic                                          refuse_valid;
  logic          [        WINDOW_W-1:0]          refuse_pane;
  logic          [                 1:0]          parity_busy;
  logic          [    UPD_EVENTS_W-1:0]          cnt_counted;
  logic                                          cnt_admitted;
  logic                                          cnt_refused;
  logic                                          cnt_evicted;

  // Probe and clear issue, as the reporter and the clear walk do it
  logic                                          probe_go;
  logic                                          clear_step;
  logic                                          clear_on_r;
  logic          [          CELL_W-1:0]          clear_cell_r;
  logic          [           SLOTS-1:0]          clear_slots_r;

  // Environment registers
  logic                                          settled_r;
  logic          [                 1:0][WINDOW_W-1:0] window_r;
  logic          [         PANES_W-1:0]          panes_r;
  logic          [     THRESHOLD_W-1:0]          threshold_r;
  logic          [     THRESHOLD_W-1:0]          report_threshold_r;
  logic                                          probe_wait_r;
  logic          [          CAND_W-1:0]          probe_entry_r;
  logic          [                 2:0]          hold_seen_r;
  logic          [                 1:0]          wait_count_r;
  logic                                          waiting;

  // Clear in progress, until its last step has written
  logic                                          clear_busy;
  logic                                          clear_all_r;
  logic                                          clear_parity_r;

  // Shadow pipeline: stages 1 to 6 and the result register
  op_t                                           op0;
  logic                                          op0_valid;
  op_t           [            LAST:1]            op_r;
  logic          [            LAST:1]            valid_r;
  expect_t                                       expect1;
  expect_t       [            LAST:2]            expect_r;
  estimate_t     [            LAST:2][ROWS-1:0] row_estimate;
  estimate_t     [            LAST:2][ROWS-1:0] row_keep;
  estimate_t     [            LAST:2]           low_estimate;
  estimate_t     [            LAST:2]           low_keep;
  action_t                                       action;
  action_t                                       action_r;

  // Abstract map of the cells, and the RAM seen through the hierarchy
  word_t         [            ROWS-1:0][CELLS-1:0] map_r;
  word_t         [            ROWS-1:0][CELLS-1:0] map_nxt;
  word_t         [            ROWS-1:0][CELLS-1:0] ram_word;
  word_t         [            ROWS-1:0][CELLS-1:0] ram_after;
  word_t         [            ROWS-1:0]           ram_read;
  word_t         [            ROWS-1:0]           s1_view;
  logic          [            ROWS-1:0][SLOTS-1:0] ram_wr_en;
  logic          [            ROWS-1:0][CELL_W-1:0] ram_wr_addr;
  logic          [            ROWS-1:0][SLOTS*SLOT_COUNT_W-1:0] ram_wr_data;

  // Candidate table of the map
  logic          [      CANDIDATES-1:0]          ghost_valid_r;
  logic          [      CANDIDATES-1:0][KEY_W-1:0] ghost_key_r;
  logic          [      CANDIDATES-1:0]          cand_match;
  logic          [      CANDIDATES-1:0]          lowest_free;
  logic          [      CANDIDATES-1:0][KEY_W-1:0] cand_key;

  function automatic logic [SLOTS-1:0] slot_of(input logic [WINDOW_W-1:0] pane);
    return SLOTS'(1) << pane[SLOT_W-1:0];
  endfunction

  // Slot of pane q-P+1, the oldest of the window of pane q
  function automatic logic [SLOTS-1:0] oldest_slot(input logic [WINDOW_W-1:0] pane,
                                                   input logic [PANES_W-1:0] panes);
    return SLOTS'(1) << (pane[SLOT_W-1:0] + SLOT_W'(1) - SLOT_W'(panes));
  endfunction

  // Slots of panes q-P+1 to q+1
  function automatic logic [SLOTS-1:0] admission_mask(input logic [WINDOW_W-1:0] pane,
                                                      input logic [PANES_W-1:0] panes);
    logic [SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j <= PANES_MAX; j++) begin
      if (j <= 32'(panes)) begin
        mask |= SLOTS'(1) << (pane[SLOT_W-1:0] + SLOT_W'(1) - SLOT_W'(j));
      end
    end
    return mask;
  endfunction

  function automatic logic [CELL_W-1:0] cell_of(input int unsigned row,
                                                input logic [KEY_W-1:0] key);
    logic [CELL_W-1:0] index;
    for (int unsigned i = 0; i < CELL_W; i++) begin
      index[i] = ^(key & ROW_HASH_MATRIX[row][i]);
    end
    return index;
  endfunction

  function automatic count_t saturating_add(input count_t base, input logic [WEIGHT_W-1:0] weight);
    logic [SLOT_COUNT_W:0] sum;
    sum = {1'b0, base} + (SLOT_COUNT_W + 1)'(weight);
    return sum[SLOT_COUNT_W] ? '1 : sum[SLOT_COUNT_W-1:0];
  endfunction

  function automatic pairs_t pair_sums(input word_t word, input logic [SLOTS-1:0] mask);
    pairs_t pairs;
    for (int unsigned k = 0; k < PAIRS; k++) begin
      pairs[k] = (mask[2*k] ? PAIR_W'(word[2*k]) : '0) + (mask[2*k+1] ? PAIR_W'(word[2*k+1]) : '0);
    end
    return pairs;
  endfunction

  function automatic logic [QUAD_W-1:0] quad_sum(input pairs_t pairs, input int unsigned quad);
    return QUAD_W'(pairs[2*quad]) + QUAD_W'(pairs[2*quad+1]);
  endfunction

  function automatic estimate_t total(input pairs_t pairs);
    return ESTIMATE_W'(quad_sum(pairs, 0)) + ESTIMATE_W'(quad_sum(pairs, 1));
  endfunction

  function automatic estimate_t row_minimum(input estimate_t [ROWS-1:0] rows);
    estimate_t low;
    low = rows[0];
    for (int unsigned r = 1; r < ROWS; r++) begin
      if (rows[r] < low) begin
        low = rows[r];
      end
    end
    return low;
  endfunction

  // Admission or report estimate of every row, and keep estimate of every row
  function automatic estimate_t [ROWS-1:0] estimates(input op_t op, input expect_t expected);
    estimate_t [ROWS-1:0] rows;
    for (int unsigned r = 0; r < ROWS; r++) begin
      rows[r] = total(expected.first[r]) +
          ((op.kind == KIND_UPDATE) ? total(expected.second[r]) : '0);
    end
    return rows;
  endfunction

  function automatic estimate_t [ROWS-1:0] keeps(input expect_t expected);
    estimate_t [ROWS-1:0] rows;
    for (int unsigned r = 0; r < ROWS; r++) begin
      rows[r] = total(expected.second[r]);
    end
    return rows;
  endfunction

  gtw_hh_sketch_bank #(
    .NUM_LANES (NUM_LANES),
    .ROWS      (ROWS),
    .CELLS     (CELLS),
    .CANDIDATES(CANDIDATES)
  ) u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_upd_valid       (i_upd_valid),
    .i_upd_tag         (i_upd_tag),
    .i_upd_mask        (i_upd_mask),
    .i_upd_counts      (i_upd_counts),
    .o_hold            (hold),
    .i_weight_sel      (i_weight_sel),
    .i_panes           (i_panes),
    .i_threshold       (i_threshold),
    .i_parity_window   (i_parity_window),
    .i_probe_req       (i_probe_req),
    .i_probe_entry     (i_probe_entry),
    .i_probe_go        (probe_go),
    .o_probe_ready     (probe_ready),
    .i_report_mask     (i_report_mask),
    .i_keep_mask       (i_keep_mask),
    .i_report_threshold(i_report_threshold),
    .o_probe_valid     (probe_valid),
    .o_probe_result    (probe_result),
    .i_clear_start     (i_clear_start),
    .i_clear_slots     (i_clear_slots),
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

  // Read the RAMs and the candidate keys through the hierarchy
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < CELLS; c++) begin : g_cell
      for (genvar s = 0; s < SLOTS; s++) begin : g_slot
        assign ram_word[r][c][s] =
            u_dut.g_row[r].u_ram.mem[c][s*SLOT_COUNT_W+:SLOT_COUNT_W];
      end
    end
    for (genvar s = 0; s < SLOTS; s++) begin : g_read
      assign ram_read[r][s] = u_dut.g_row[r].u_ram.rd_data_r[s*SLOT_COUNT_W+:SLOT_COUNT_W];
      assign s1_view[r][s] = u_dut.s1_view[r][s];
    end
    assign ram_wr_en[r] = u_dut.g_row[r].wr_en;
    assign ram_wr_addr[r] = u_dut.g_row[r].wr_addr;
    assign ram_wr_data[r] = u_dut.g_row[r].wr_data;
  end

  for (genvar e = 0; e < CANDIDATES; e++) begin : g_cand
    assign cand_key[e] = u_dut.cand_key_r[e];
  end

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign checking = i_rst_n && !first_r;

  // Issue a probe as the reporter does, and step the clear walk in idle cycles
  always_comb begin
    probe_go = i_probe_req && probe_ready;
    clear_step = clear_on_r && !i_upd_valid && !probe_go;
    waiting = (i_probe_req && !probe_go) || (clear_on_r && !clear_step);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_on_r    <= 1'b0;
      clear_cell_r  <= '0;
      clear_slots_r <= '0;
    end else if (i_clear_start) begin
      clear_on_r    <= 1'b1;
      clear_cell_r  <= '0;
      clear_slots_r <= i_clear_slots;
    end else if (clear_step) begin
      clear_on_r   <= (32'(clear_cell_r) != CELLS - 1);
      clear_cell_r <= clear_cell_r + 1'b1;
    end
  end

  // Register the inputs that the bank registers or compares a cycle late
  always_ff @(posedge i_clk) begin
    settled_r <= i_rst_n;
    window_r <= i_parity_window;
    panes_r <= i_panes;
    threshold_r <= i_threshold;
    report_threshold_r <= i_report_threshold;
    probe_entry_r <= i_probe_entry;
    if (!i_rst_n) begin
      probe_wait_r <= 1'b0;
      hold_seen_r  <= '0;
      wait_count_r <= '0;
    end else begin
      probe_wait_r <= i_probe_req && !probe_go;
      hold_seen_r  <= {hold_seen_r[1:0], hold};
      wait_count_r <= waiting ? wait_count_r + 1'b1 : '0;
    end
  end

  // Follow a clear until its last write
  assign clear_busy = clear_on_r || (valid_r[1] && (op_r[1].kind == KIND_CLEAR)) ||
      (valid_r[2] && (op_r[2].kind == KIND_CLEAR));

  always_ff @(posedge i_clk) begin
    if (i_clear_start) begin
      clear_all_r <= (i_clear_slots == '1);
      clear_parity_r <= i_clear_parity;
    end
  end

  // Restrict the inputs to what the crossbar, window control and the reporter produce
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end

    // The engine is enabled only with P from 1 to 6, and only an enabled engine counts
    if (i_upd_valid) begin
      assume ((i_panes >= PANES_W'(1)) && (32'(i_panes) <= PANES_MAX));
    end

    // A pane and P change only while no update of that parity is inside
    for (int unsigned p = 0; p < 2; p++) begin
      if (!settled_r || (i_parity_window[p] != window_r[p]) || (i_panes != panes_r)) begin
        assume (!parity_busy[p]);
        assume (!(i_upd_valid && (i_upd_tag.parity == 1'(p))));
      end
    end

    // The crossbar grants nothing in a held cycle
    if (hold_seen_r[0]) begin
      assume (!i_upd_valid);
    end

    // A probe names a valid entry that has no probe in flight, and waits for its go. The
    // reporter probes each entry of its copy once and clears only after its last probe.
    if (i_probe_req) begin
      assume (ghost_valid_r[i_probe_entry]);
      for (int unsigned i = 1; i < LAST; i++) begin
        assume (!(valid_r[i] && (op_r[i].kind == KIND_PROBE) && (op_r[i].entry == i_probe_entry)));
      end
      assume (!clear_on_r);
    end
    if (probe_wait_r) begin
      assume (i_probe_req && (i_probe_entry == probe_entry_r));
    end

    // One clear walk at a time, as the bank's input contract requires
    if (i_clear_start) begin
      assume (!clear_on_r);
    end

    // Reset clears all slots with no update inside. A report clears the oldest slot of the
    // window of its pane c while pane c+1 is open on the other parity.
    if (REPORT_CLEARS) begin
      if (i_clear_start) begin
        assume (!clear_busy);
        if (i_clear_slots == '1) begin
          assume (!i_upd_valid && (parity_busy == 2'b00));
        end else begin
          assume (settled_r && (i_parity_window == window_r) && (i_panes == panes_r));
          assume ((panes_r >= PANES_W'(1)) && (32'(panes_r) <= PANES_MAX));
          assume (i_clear_slots ==
                  oldest_slot(window_r[i_clear_parity], panes_r));
          assume (window_r[!i_clear_parity] == window_r[i_clear_parity] + WINDOW_W'(1));
          assume (!parity_busy[i_clear_parity]);
          assume (!(i_upd_valid && (i_upd_tag.parity == i_clear_parity)));
        end
      end
      if (clear_busy) begin
        if (clear_all_r) begin
          assume (!i_upd_valid);
        end else begin
          assume (!(i_upd_valid && (i_upd_tag.parity == clear_parity_r)));
          assume ((i_parity_window == window_r) && (i_panes == panes_r));
        end
      end
    end
  end

  // Form the stage 0 operation as the specification describes it
  always_comb begin
    op0 = '0;
    op0_valid = i_upd_valid || probe_go || clear_step;
    if (i_upd_valid) begin
      op0.kind = KIND_UPDATE;
      op0.key = i_upd_tag.key;
      op0.parity = i_upd_tag.parity;
      op0.pane = window_r[i_upd_tag.parity];
      op0.own = slot_of(op0.pane);
      op0.sum_mask = admission_mask(op0.pane, panes_r);
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_upd_mask[l]) begin
          op0.events += UPD_EVENTS_W'(i_upd_counts[l].impressions) +
              UPD_EVENTS_W'(i_upd_counts[l].clicks);
          if (i_weight_sel[WEIGHT_IMPRESSIONS]) begin
            op0.weight += WEIGHT_W'(i_upd_counts[l].impressions);
          end
          if (i_weight_sel[WEIGHT_CLICKS]) begin
            op0.weight += WEIGHT_W'(i_upd_counts[l].clicks);
          end
        end
      end
      op0.write_slots = (op0.weight != '0) ? op0.own : '0;
    end else if (probe_go) begin
      op0.kind = KIND_PROBE;
      op0.key = ghost_key_r[i_probe_entry];
      op0.entry = i_probe_entry;
      op0.sum_mask = i_report_mask;
      op0.keep_mask = i_keep_mask;
    end else begin
      op0.kind = KIND_CLEAR;
      op0.write_slots = clear_slots_r;
      op0.last = (32'(clear_cell_r) == CELLS - 1);
    end
    for (int unsigned r = 0; r < ROWS; r++) begin
      op0.cells[r] = (op0.kind == KIND_CLEAR) ? clear_cell_r : cell_of(r, op0.key);
    end
  end

  // Apply the stage 1 operation to the map, and take its results from the map
  always_comb begin
    expect1 = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      word_t  word;
      count_t own_old;
      word = map_r[r][op_r[1].cells[r]];
      own_old = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (op_r[1].own[s]) begin
          own_old = word[s];
        end
      end
      expect1.first[r] = pair_sums(word, op_r[1].sum_mask & ~op_r[1].own);
      expect1.second[r] = pair_sums(word, op_r[1].keep_mask);
      if (op_r[1].kind == KIND_UPDATE) begin
        expect1.write_value[r] = saturating_add(own_old, op_r[1].weight);
        expect1.second[r] = '0;
        expect1.second[r][0] = PAIR_W'(expect1.write_value[r]);
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if ((op_r[1].kind == KIND_PROBE) && op_r[1].sum_mask[s] && (word[s] == '1)) begin
          expect1.saturated = 1'b1;
        end
      end
    end

    map_nxt = map_r;
    if (valid_r[1]) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (op_r[1].write_slots[s]) begin
            map_nxt[r][op_r[1].cells[r]][s] = expect1.write_value[r];
          end
        end
      end
    end
  end

  // Take the RAM contents after this edge as the map while in reset
  always_comb begin
    ram_after = ram_word;
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (ram_wr_en[r][s]) begin
          ram_after[r][ram_wr_addr[r]][s] = ram_wr_data[r][s*SLOT_COUNT_W+:SLOT_COUNT_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    map_r <= i_rst_n ? map_nxt : ram_after;
  end

  // Shift the shadow pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:1], op0_valid};
    end
    op_r <= {op_r[LAST-1:1], op0};
    expect_r <= {expect_r[LAST-1:2], expect1};
  end

  // Estimates of the operations in flight
  always_comb begin
    for (int unsigned i = 2; i <= LAST; i++) begin
      row_estimate[i] = estimates(op_r[i], expect_r[i]);
      row_keep[i] = keeps(expect_r[i]);
      low_estimate[i] = row_minimum(row_estimate[i]);
      low_keep[i] = row_minimum(row_keep[i]);
    end
  end

  // Decide the stage 6 operation on the map's table
  always_comb begin
    logic           found;
    logic           reach;
    logic           present;
    estimate_t      low;
    estimate_t      keep_low;
    found = 1'b0;
    lowest_free = '0;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      cand_match[e] = ghost_valid_r[e] && (ghost_key_r[e] == op_r[6].key);
      if (!ghost_valid_r[e] && !found) begin
        lowest_free[e] = 1'b1;
        found = 1'b1;
      end
    end
    present = |cand_match;
    low = low_estimate[6];
    keep_low = low_keep[6];
    reach = (low >= ESTIMATE_W'(threshold_r));
    action = '0;
    if (valid_r[6] && (op_r[6].kind == KIND_UPDATE) && (op_r[6].write_slots != '0) && reach &&
        !present) begin
      action.insert = found;
      action.refuse = !found;
    end
    action.evict = valid_r[6] && (op_r[6].kind == KIND_PROBE) &&
        (keep_low < ESTIMATE_W'(report_threshold_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ghost_valid_r <= '0;
      action_r <= '0;
    end else begin
      action_r <= action;
      if (action.insert) begin
        ghost_valid_r <= ghost_valid_r | lowest_free;
      end
      if (action.evict) begin
        ghost_valid_r[op_r[6].entry] <= 1'b0;
      end
    end
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (action.insert && lowest_free[e]) begin
        ghost_key_r[e] <= op_r[6].key;
      end
    end
  end

  // Property 1: the cells equal the map, every read sees the map through forwarding, and every
  // write value and estimate is the map's
  always_comb begin
    if (checking) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned c = 0; c < CELLS; c++) begin
          for (int unsigned s = 0; s < SLOTS; s++) begin
            if (valid_r[2] && op_r[2].write_slots[s] && (op_r[2].cells[r] == CELL_W'(c))) begin
              assert (map_r[r][c][s] == expect_r[2].write_value[r]);
            end else begin
              assert (map_r[r][c][s] == ram_word[r][c][s]);
            end
          end
        end
      end

      // Forwarding into stage 1
      if (valid_r[1] && (op_r[1].kind != KIND_CLEAR)) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          for (int unsigned s = 0; s < SLOTS; s++) begin
            assert (s1_view[r][s] == map_r[r][op_r[1].cells[r]][s]);
          end
        end
        if (op_r[1].kind == KIND_PROBE) begin
          assert (u_dut.s1_saturated == expect1.saturated);
        end
      end

      // Write values
      if (valid_r[2]) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          assert (u_dut.s2_write_data_r[r] == expect_r[2].write_value[r]);
        end
      end

      // Row sums once complete, and the minimum over rows
      if (valid_r[5]) begin
        assert (u_dut.s5_first_r == row_estimate[5]);
        assert (u_dut.s5_second_r == row_keep[5]);
      end
      if (valid_r[6]) begin
        assert (u_dut.s6_estimate == low_estimate[6]);
        if (op_r[6].kind == KIND_UPDATE) begin
          assert (u_dut.s6_reach_r ==
                  (low_estimate[6] >= ESTIMATE_W'(threshold_r)));
        end
        if (op_r[6].kind == KIND_PROBE) begin
          assert (u_dut.s6_below_r ==
                  (low_keep[6] < ESTIMATE_W'(report_threshold_r)));
        end
      end

      // Probe results
      assert (probe_valid == (valid_r[LAST] && (op_r[LAST].kind == KIND_PROBE)));
      if (probe_valid) begin
        assert (probe_result.key == op_r[LAST].key);
        assert (probe_result.estimate == low_estimate[LAST]);
        assert (probe_result.saturated == expect_r[LAST].saturated);
      end
    end
  end

  // Property 2: writes only to the own slot of the registered pane, and clears away from the
  // slots of every update inside
  always_comb begin
    if (checking) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        assert (ram_wr_en[r] == (valid_r[2] ? op_r[2].write_slots : '0));
        if (valid_r[2] && (op_r[2].write_slots != '0)) begin
          assert (ram_wr_addr[r] == op_r[2].cells[r]);
        end
      end
      if (valid_r[2] && (op_r[2].kind == KIND_UPDATE)) begin
        assert (u_dut.pane_r[op_r[2].parity] == op_r[2].pane);
        assert (op_r[2].write_slots ==
                ((op_r[2].weight != '0) ? slot_of(u_dut.pane_r[op_r[2].parity]) : '0));
      end
      assert (slot_written ==
              ((valid_r[2] && (op_r[2].kind == KIND_UPDATE)) ? op_r[2].write_slots : '0));
      if (REPORT_CLEARS && valid_r[2] && (op_r[2].kind == KIND_CLEAR)) begin
        if (i_upd_valid) begin
          assert ((op_r[2].write_slots & (op0.own | op0.sum_mask)) == '0);
        end
        for (int unsigned i = 1; i <= LAST; i++) begin
          if (valid_r[i] && (op_r[i].kind == KIND_UPDATE)) begin
            assert ((op_r[2].write_slots & (op_r[i].own | op_r[i].sum_mask)) == '0);
          end
        end
      end
    end
  end

  // Property 3: the candidate table
  always_comb begin
    if (checking) begin
      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        for (int unsigned j = i + 1; j < CANDIDATES; j++) begin
          assert (!(cand_valid[i] && cand_valid[j] && (cand_key[i] == cand_key[j])));
        end
      end
      assert (u_dut.table_insert == action.insert);
      assert (u_dut.table_refuse == action.refuse);
      assert (u_dut.table_evict == action.evict);
      if (action.insert) begin
        assert (u_dut.cand_lowest_free == lowest_free);
      end
      assert (cnt_admitted == action_r.insert);
      assert (refuse_valid == action_r.refuse);
      assert (cnt_refused == action_r.refuse);
      assert (cnt_evicted == action_r.evict);
      if (refuse_valid) begin
        assert (refuse_pane == op_r[LAST].pane);
      end
    end
  end

  // Property 4: holds at least four cycles apart, and no probe or clear step waits four cycles
  always_comb begin
    if (checking) begin
      if (hold) begin
        assert (hold_seen_r == '0);
      end
      if (waiting) begin
        assert (wait_count_r < 2'(WAIT_LIMIT));
      end
      assert (probe_ready == !i_upd_valid);
    end
  end

  // Relate the bank's state to the shadow, so that the proof closes by induction
  always_comb begin
    if (checking) begin
      // Panes, P and busy parities
      for (int unsigned p = 0; p < 2; p++) begin
        logic busy;
        busy = i_upd_valid && (i_upd_tag.parity == 1'(p));
        for (int unsigned i = 1; i <= LAST; i++) begin
          busy |= valid_r[i] && (op_r[i].kind == KIND_UPDATE) && (op_r[i].parity == 1'(p));
        end
        assert (parity_busy[p] == busy);
        if (settled_r) begin
          assert (u_dut.pane_r[p] == window_r[p]);
          if ((panes_r >= PANES_W'(1)) && (32'(panes_r) <= PANES_MAX)) begin
            assert (u_dut.admit_mask_r[p] == admission_mask(window_r[p], panes_r));
          end
        end else begin
          assert (u_dut.pane_r[p] == '0);
          assert (u_dut.admit_mask_r[p] == '0);
        end
      end
      for (int unsigned i = 1; i <= LAST; i++) begin
        if (valid_r[i] && (op_r[i].kind == KIND_UPDATE)) begin
          assert (settled_r);
          assert ((panes_r >= PANES_W'(1)) && (32'(panes_r) <= PANES_MAX));
          assert (op_r[i].pane == window_r[op_r[i].parity]);
          assert (op_r[i].own == slot_of(op_r[i].pane));
          assert (op_r[i].sum_mask == admission_mask(op_r[i].pane, panes_r));
          assert (op_r[i].write_slots == ((op_r[i].weight != '0) ? op_r[i].own : '0));
        end
        if (valid_r[i] && (op_r[i].kind == KIND_PROBE)) begin
          assert ((op_r[i].write_slots == '0) && (op_r[i].own == '0));
        end
        if (valid_r[i] && (op_r[i].kind == KIND_CLEAR)) begin
          assert ((op_r[i].sum_mask == '0) && (op_r[i].keep_mask == '0) && (op_r[i].own == '0));
        end
        if (valid_r[i]) begin
          assert (op_r[i].kind != 2'd3);
          if (op_r[i].kind == KIND_UPDATE) begin
            assert (op_r[i].keep_mask == '0);
          end
        end
      end
      assert (cnt_counted ==
              ((valid_r[1] && (op_r[1].kind == KIND_UPDATE)) ? op_r[1].events : '0));

      // Clear walk
      assert (u_dut.clear_active_r == clear_on_r);
      if (clear_on_r) begin
        assert (u_dut.clear_cell_r == clear_cell_r);
        assert (u_dut.clear_slots_r == clear_slots_r);
      end
      assert (clear_done ==
              (valid_r[3] && (op_r[3].kind == KIND_CLEAR) && op_r[3].last));
      for (int unsigned i = 1; i <= LAST; i++) begin
        if (valid_r[i] && (op_r[i].kind == KIND_CLEAR)) begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            assert (op_r[i].cells[r] == op_r[i].cells[0]);
          end
        end
      end

      // Clear in progress under the reporter's rules
      if (REPORT_CLEARS) begin
        for (int unsigned i = 1; i <= 2; i++) begin
          if (valid_r[i] && (op_r[i].kind == KIND_CLEAR)) begin
            assert (op_r[i].write_slots == clear_slots_r);
          end
        end
        if (clear_busy) begin
          assert (clear_all_r == (clear_slots_r == '1));
          for (int unsigned i = 1; i <= LAST; i++) begin
            if (valid_r[i] && (op_r[i].kind == KIND_UPDATE)) begin
              assert (!clear_all_r && (op_r[i].parity != clear_parity_r));
            end
          end
          if (!clear_all_r) begin
            assert (settled_r);
            assert ((panes_r >= PANES_W'(1)) && (32'(panes_r) <= PANES_MAX));
            assert (clear_slots_r ==
                    oldest_slot(window_r[clear_parity_r], panes_r));
            assert (window_r[!clear_parity_r] == window_r[clear_parity_r] + WINDOW_W'(1));
          end
        end
      end

      // Waits and holds
      assert (u_dut.wait_r == ((wait_count_r > 2'd2) ? 2'd2 : wait_count_r));
      assert (u_dut.hold_r == (wait_count_r == 2'd2));
      if (wait_count_r == 2'd3) begin
        assert (hold_seen_r[0]);
      end
      if (hold_seen_r[0]) begin
        assert ((wait_count_r == 2'd0) || (wait_count_r == 2'd3));
      end
      if (hold_seen_r[1]) begin
        assert (wait_count_r == 2'd0);
      end
      if (hold_seen_r[2]) begin
        assert (wait_count_r <= 2'd1);
      end
      if (probe_wait_r) begin
        assert (wait_count_r != 2'd0);
      end

      // Probes in flight keep their entries
      for (int unsigned i = 1; i < LAST; i++) begin
        if (valid_r[i] && (op_r[i].kind == KIND_PROBE)) begin
          assert (ghost_valid_r[op_r[i].entry]);
          assert (ghost_key_r[op_r[i].entry] == op_r[i].key);
          for (int unsigned j = i + 1; j < LAST; j++) begin
            assert (!(valid_r[j] && (op_r[j].kind == KIND_PROBE) &&
                      (op_r[j].entry == op_r[i].entry)));
          end
        end
      end

      // Candidate table
      assert (cand_valid == ghost_valid_r);
      for (int unsigned e = 0; e < CANDIDATES; e++) begin
        if (ghost_valid_r[e]) begin
          assert (cand_key[e] == ghost_key_r[e]);
        end
        for (int unsigned j = e + 1; j < CANDIDATES; j++) begin
          assert (!(ghost_valid_r[e] && ghost_valid_r[j] && (ghost_key_r[e] == ghost_key_r[j])));
        end
      end

      // Stage valids
      assert (u_dut.s1_valid_r == valid_r[1]);
      assert (u_dut.s2_valid_r == valid_r[2]);
      assert (u_dut.s3_valid_r == valid_r[3]);
      assert (u_dut.s4_valid_r == valid_r[4]);
      assert (u_dut.s5_valid_r == valid_r[5]);
      assert (u_dut.s6_valid_r == valid_r[6]);
      assert (u_dut.out_update_r == (valid_r[LAST] && (op_r[LAST].kind == KIND_UPDATE)));
      if (valid_r[LAST] && (op_r[LAST].kind == KIND_UPDATE)) begin
        assert (u_dut.out_parity_r == op_r[LAST].parity);
      end

      // Stage 1
      if (valid_r[1]) begin
        assert (u_dut.s1_tag_r.kind == op_r[1].kind);
        assert (u_dut.s1_cell_r == op_r[1].cells);
        assert (u_dut.s1_write_slots_r == op_r[1].write_slots);
        for (int unsigned r = 0; r < ROWS; r++) begin
          assert (u_dut.s1_near_r[r] == (valid_r[2] && (op_r[2].cells[r] == op_r[1].cells[r])));
          if (valid_r[3]) begin
            assert (u_dut.s1_far_r[r] == (op_r[3].cells[r] == op_r[1].cells[r]));
          end
        end
        case (op_r[1].kind)
          KIND_UPDATE: begin
            assert (u_dut.s1_tag_r.key == op_r[1].key);
            assert (u_dut.s1_tag_r.parity == op_r[1].parity);
            assert (u_dut.s1_tag_r.write == (op_r[1].write_slots != '0));
            assert (u_dut.s1_own_r == op_r[1].own);
            assert (u_dut.s1_weight_r == op_r[1].weight);
            assert (u_dut.s1_events_r == op_r[1].events);
            assert (u_dut.s1_first_mask_r == (op_r[1].sum_mask & ~op_r[1].own));
            assert (u_dut.s1_second_mask_r == '0);
          end
          KIND_PROBE: begin
            assert (u_dut.s1_tag_r.key == op_r[1].key);
            assert (u_dut.s1_tag_r.entry == op_r[1].entry);
            assert (u_dut.s1_first_mask_r == op_r[1].sum_mask);
            assert (u_dut.s1_second_mask_r == op_r[1].keep_mask);
          end
          default: begin
            assert (u_dut.s1_first_mask_r == '0);
            assert (u_dut.s1_second_mask_r == '0);
            assert (u_dut.s1_last_r == op_r[1].last);
          end
        endcase
        if (op_r[1].kind != KIND_CLEAR) begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            for (int unsigned s = 0; s < SLOTS; s++) begin
              if (!(u_dut.log_slots_r[s] && (op_r[3].cells[r] == op_r[1].cells[r]))) begin
                assert (ram_read[r][s] == ram_word[r][op_r[1].cells[r]][s]);
              end
            end
          end
        end
      end

      // Write log
      assert (u_dut.log_slots_r == (valid_r[3] ? op_r[3].write_slots : '0));
      if (valid_r[3] && (op_r[3].write_slots != '0)) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          assert (u_dut.log_data_r[r] == expect_r[3].write_value[r]);
        end
      end

      // Stages 2 to 6
      for (int unsigned i = 2; i < LAST; i++) begin
        if (valid_r[i]) begin
          logic [1:0]       kind;
          logic [KEY_W-1:0] key;
          logic             parity;
          logic             write;
          logic [CAND_W-1:0] entry;
          logic             saturated;
          case (i)
            2: begin
              kind = u_dut.s2_tag_r.kind;
              key = u_dut.s2_tag_r.key;
              parity = u_dut.s2_tag_r.parity;
              write = u_dut.s2_tag_r.write;
              entry = u_dut.s2_tag_r.entry;
              saturated = u_dut.s2_tag_r.saturated;
            end
            3: begin
              kind = u_dut.s3_tag_r.kind;
              key = u_dut.s3_tag_r.key;
              parity = u_dut.s3_tag_r.parity;
              write = u_dut.s3_tag_r.write;
              entry = u_dut.s3_tag_r.entry;
              saturated = u_dut.s3_tag_r.saturated;
            end
            4: begin
              kind = u_dut.s4_tag_r.kind;
              key = u_dut.s4_tag_r.key;
              parity = u_dut.s4_tag_r.parity;
              write = u_dut.s4_tag_r.write;
              entry = u_dut.s4_tag_r.entry;
              saturated = u_dut.s4_tag_r.saturated;
            end
            5: begin
              kind = u_dut.s5_tag_r.kind;
              key = u_dut.s5_tag_r.key;
              parity = u_dut.s5_tag_r.parity;
              write = u_dut.s5_tag_r.write;
              entry = u_dut.s5_tag_r.entry;
              saturated = u_dut.s5_tag_r.saturated;
            end
            default: begin
              kind = u_dut.s6_tag_r.kind;
              key = u_dut.s6_tag_r.key;
              parity = u_dut.s6_tag_r.parity;
              write = u_dut.s6_tag_r.write;
              entry = u_dut.s6_tag_r.entry;
              saturated = u_dut.s6_tag_r.saturated;
            end
          endcase
          assert (kind == op_r[i].kind);
          if (op_r[i].kind == KIND_UPDATE) begin
            assert (key == op_r[i].key);
            assert (parity == op_r[i].parity);
            assert (write == (op_r[i].write_slots != '0));
          end
          if (op_r[i].kind == KIND_PROBE) begin
            assert (key == op_r[i].key);
            assert (entry == op_r[i].entry);
            assert (saturated == expect_r[i].saturated);
          end
        end
      end

      if (valid_r[2]) begin
        assert (u_dut.s2_cell_r == op_r[2].cells);
        assert (u_dut.s2_write_slots_r == op_r[2].write_slots);
        if (op_r[2].kind == KIND_CLEAR) begin
          assert (u_dut.s2_last_r == op_r[2].last);
        end
        assert (u_dut.s2_first_r == expect_r[2].first);
        assert (u_dut.s2_second_r == expect_r[2].second);
      end
      if (valid_r[3]) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          for (int unsigned j = 0; j < QUADS; j++) begin
            assert (u_dut.s3_first_r[r][j] == quad_sum(expect_r[3].first[r], j));
            assert (u_dut.s3_second_r[r][j] == quad_sum(expect_r[3].second[r], j));
          end
        end
      end
      if (valid_r[4]) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          assert (u_dut.s4_first_r[r] == total(expect_r[4].first[r]));
          assert (u_dut.s4_second_r[r] == total(expect_r[4].second[r]));
        end
      end

      // Values the map gives every operation in flight
      for (int unsigned i = 2; i <= LAST; i++) begin
        if (valid_r[i]) begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            if (op_r[i].kind == KIND_UPDATE) begin
              for (int unsigned k = 0; k < PAIRS; k++) begin
                assert (expect_r[i].second[r][k] ==
                        ((k == 0) ? PAIR_W'(expect_r[i].write_value[r]) : '0));
              end
            end else begin
              assert (expect_r[i].write_value[r] == '0);
            end
            if (op_r[i].kind == KIND_CLEAR) begin
              assert (expect_r[i].first[r] == '0);
              assert (expect_r[i].second[r] == '0);
            end
          end
        end
      end
    end
  end

  // Reach forwarding at every spacing, every table action, saturation and the waits
  always_comb begin
    if (checking) begin
      for (int unsigned i = 2; i <= 4; i++) begin
        cover (valid_r[1] && (op_r[1].kind == KIND_UPDATE) && valid_r[i] &&
               (op_r[i].kind == KIND_UPDATE) && (op_r[i].write_slots != '0) &&
               (op_r[i].cells[0] == op_r[1].cells[0]) && (op_r[i].own == op_r[1].own));
      end
      cover (valid_r[1] && (op_r[1].kind == KIND_UPDATE) && valid_r[2] &&
             (op_r[2].kind == KIND_UPDATE) && (op_r[2].write_slots != '0) &&
             (op_r[2].cells[0] == op_r[1].cells[0]) && (op_r[2].own != op_r[1].own) &&
             ((op_r[2].own & op_r[1].sum_mask) != '0));
      cover (valid_r[1] && (op_r[1].kind == KIND_PROBE) && valid_r[3] &&
             (op_r[3].kind == KIND_UPDATE) && (op_r[3].write_slots != '0) &&
             (op_r[3].cells[1] == op_r[1].cells[1]) &&
             ((op_r[3].write_slots & op_r[1].sum_mask) != '0));
      if (!REPORT_CLEARS) begin
        logic cleared;
        cleared = 1'b0;
        for (int unsigned s = 0; s < SLOTS; s++) begin
          cleared |= op_r[2].write_slots[s] && op_r[1].sum_mask[s] && (ram_read[0][s] != '0);
        end
        cover (valid_r[1] && (op_r[1].kind == KIND_UPDATE) && valid_r[2] &&
               (op_r[2].kind == KIND_CLEAR) && (op_r[2].cells[0] == op_r[1].cells[0]) && cleared);
      end
      if (REPORT_CLEARS) begin
        cover (valid_r[2] && (op_r[2].kind == KIND_CLEAR) && !clear_all_r && valid_r[1] &&
               (op_r[1].kind == KIND_UPDATE) && (op_r[1].write_slots != '0));
      end
      cover (action.insert && !lowest_free[0]);
      cover (action.refuse);
      cover (action.evict);
      cover (valid_r[6] && (op_r[6].kind == KIND_PROBE) && !action.evict &&
             (low_estimate[6] != '0));
      cover (probe_valid && probe_result.saturated);
      cover (valid_r[2] && (op_r[2].kind == KIND_UPDATE) && (op_r[2].write_slots != '0) &&
             (expect_r[2].write_value[0] == '1));
      cover (probe_go && (wait_count_r == 2'(WAIT_LIMIT)));
      cover (clear_step && (wait_count_r == 2'(WAIT_LIMIT)));
      cover (clear_done);
    end
  end

endmodule
