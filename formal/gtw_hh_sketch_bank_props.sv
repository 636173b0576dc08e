// Sketch bank map, table and hold properties for simulation

module gtw_hh_sketch_bank_props
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter int unsigned ROWS = HH_ROWS_DEF,
  parameter int unsigned CELLS = HH_CELLS_DEF,
  parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF,
  localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1,
  localparam int unsigned CELL_W = (CELLS > 1) ? $clog2(CELLS) : 1
) (
  input logic                                                i_clk,
  input logic                                                i_rst_n,
  input logic                                                i_upd_valid,
  input update_tag_t                                         i_upd_tag,
  input logic          [NUM_LANES-1:0]                       i_upd_mask,
  input lane_counts_t  [NUM_LANES-1:0]                       i_upd_counts,
  input logic                                                o_hold,
  input logic          [          1:0]                       i_weight_sel,
  input logic          [  PANES_W-1:0]                       i_panes,
  input logic          [THRESHOLD_W-1:0]                     i_threshold,
  input logic          [          1:0][WINDOW_W-1:0]         i_parity_window,
  input logic                                                i_probe_req,
  input logic          [   CAND_W-1:0]                       i_probe_entry,
  input logic                                                i_probe_go,
  input logic                                                o_probe_ready,
  input logic          [    SLOTS-1:0]                       i_report_mask,
  input logic          [    SLOTS-1:0]                       i_keep_mask,
  input logic          [THRESHOLD_W-1:0]                     i_report_threshold,
  input logic                                                o_probe_valid,
  input probe_result_t                                       o_probe_result,
  input logic                                                i_clear_start,
  input logic          [    SLOTS-1:0]                       i_clear_slots,
  input logic                                                o_clear_done,
  input logic          [CANDIDATES-1:0]                      o_cand_valid,
  input logic          [    SLOTS-1:0]                       o_slot_written,
  input logic                                                o_refuse_valid,
  input logic          [ WINDOW_W-1:0]                       o_refuse_pane,
  input logic          [          1:0]                       o_parity_busy,
  input logic                                                o_cnt_admitted,
  input logic                                                o_cnt_refused,
  input logic                                                o_cnt_evicted,
  input logic          [          1:0][WINDOW_W-1:0]         i_pane,
  input logic          [     ROWS-1:0][SLOTS-1:0][SLOT_COUNT_W-1:0] i_s1_view,
  input logic          [     ROWS-1:0][ESTIMATE_W-1:0]       i_s5_first,
  input logic          [     ROWS-1:0][ESTIMATE_W-1:0]       i_s5_second,
  input logic          [ESTIMATE_W-1:0]                      i_s6_estimate,
  input logic                                                i_table_insert,
  input logic                                                i_table_refuse,
  input logic                                                i_table_evict,
  input logic          [CANDIDATES-1:0]                      i_lowest_free,
  input logic          [    KEY_W-1:0]                       i_cand_key        [CANDIDATES]
);

  localparam int unsigned LAST = 7;
  localparam int unsigned WAIT_LIMIT = 3;

  typedef logic [SLOT_COUNT_W-1:0] count_t;
  typedef logic [ESTIMATE_W-1:0] estimate_t;
  typedef count_t [SLOTS-1:0] word_t;

  typedef enum logic [1:0] {
    KIND_UPDATE,
    KIND_PROBE,
    KIND_CLEAR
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
    logic                        last;
  } op_t;

  // What the cells give the operation when it passes stage 1
  typedef struct packed {
    count_t [ROWS-1:0]    write_value;
    estimate_t [ROWS-1:0] estimate;
    estimate_t [ROWS-1:0] keep;
    logic                 saturated;
  } expect_t;

  // Probe and clear issue
  logic                                     clear_step;
  logic                                     clear_on_r;
  logic          [    CELL_W-1:0]           clear_cell_r;
  logic          [     SLOTS-1:0]           clear_slots_r;
  logic                                     clear_busy;
  logic                                     clear_all_r;
  logic                                     clear_parity_r;
  logic                                     clear_parity;
  logic                                     clear_shape_ok;
  logic                                     waiting;

  // Registered inputs
  logic                                     settled_r;
  logic          [           1:0][WINDOW_W-1:0] window_r;
  logic          [   PANES_W-1:0]           panes_r;
  logic          [THRESHOLD_W-1:0]          threshold_r;
  logic          [THRESHOLD_W-1:0]          report_threshold_r;
  logic          [           2:0]           hold_seen_r;
  logic          [           1:0]           wait_count_r;
  logic          [           1:0]           pane_change;

  // Shadow pipeline
  op_t                                      op0;
  logic                                     op0_valid;
  op_t           [      LAST:1]             op_r;
  logic          [      LAST:1]             valid_r;
  expect_t                                  expect1;
  expect_t       [      LAST:2]             expect_r;
  logic          [           1:0]           shadow_busy;

  // Cells read by stage 1, with the write of stage 2 that the RAM has not taken yet
  word_t         [      ROWS-1:0]           ram_cell;
  word_t         [      ROWS-1:0]           reference;
  logic          [      ROWS-1:0][SLOTS-1:0] wr_en;
  logic          [      ROWS-1:0][CELL_W-1:0] wr_addr;
  count_t        [      ROWS-1:0]           wr_value;

  // Checks formed each cycle
  logic                                     view_ok;
  logic                                     write_ok;
  logic                                     clear_apart;
  logic                                     keys_unique;
  logic                                     entry_free;
  logic                                     present;
  logic          [CANDIDATES-1:0]           lowest_free;
  logic                                     full;
  logic                                     reach;
  logic                                     below;
  estimate_t                                low;
  estimate_t                                keep_low;

  // Table after the stage 6 action
  logic          [CANDIDATES-1:0]           table_valid_nxt;
  logic          [CANDIDATES-1:0]           table_valid_r;
  logic          [CANDIDATES-1:0]           valid_before_r;
  logic          [CANDIDATES-1:0][KEY_W-1:0] keys_before_r;
  logic                                     insert_r;
  logic          [CANDIDATES-1:0]           insert_entry_r;
  logic          [    KEY_W-1:0]            insert_key_r;
  logic                                     keys_kept;

  function automatic logic [SLOTS-1:0] slot_of(input logic [WINDOW_W-1:0] pane);
    return SLOTS'(1) << pane[SLOT_W-1:0];
  endfunction

  // Slots of panes q-P+1 to q+1
  function automatic logic [SLOTS-1:0] admission_mask(input logic [WINDOW_W-1:0] pane,
                                                      input logic [PANES_W-1:0] panes);
    logic [SLOTS-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j <= PANES_MAX; j++) begin
      if (j <= 32'(panes)) begin
        mask |= slot_of(pane + WINDOW_W'(1) - WINDOW_W'(j));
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
    longint unsigned sum;
    sum = longint'(base) + longint'(weight);
    return (sum > longint'({SLOT_COUNT_W{1'b1}})) ? '1 : SLOT_COUNT_W'(sum);
  endfunction

  function automatic estimate_t masked_sum(input word_t word, input logic [SLOTS-1:0] mask);
    longint unsigned sum;
    sum = 0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (mask[s]) begin
        sum += longint'(word[s]);
      end
    end
    return ESTIMATE_W'(sum);
  endfunction

  function automatic estimate_t row_minimum(input estimate_t [ROWS-1:0] rows);
    estimate_t low_row;
    low_row = rows[0];
    for (int unsigned r = 1; r < ROWS; r++) begin
      if (rows[r] < low_row) begin
        low_row = rows[r];
      end
    end
    return low_row;
  endfunction

  // Read the cells of the stage 1 operation and the write ports
  for (genvar r = 0; r < ROWS; r++) begin : g_row_view
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign ram_cell[r][s] =
          g_row[r].u_ram.mem[op_r[1].cells[r]][s*SLOT_COUNT_W+:SLOT_COUNT_W];
    end
    assign wr_en[r] = g_row[r].wr_en;
    assign wr_addr[r] = g_row[r].wr_addr;
    assign wr_value[r] = g_row[r].wr_data[SLOT_COUNT_W-1:0];
  end

  // Issue probes and step the clear walk
  always_comb begin
    clear_step = clear_on_r && !i_upd_valid && !i_probe_go;
    waiting = (i_probe_req && !i_probe_go) || (clear_on_r && !clear_step);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_on_r <= 1'b0;
      clear_cell_r <= '0;
      clear_slots_r <= '0;
    end else begin
      if (i_clear_start) begin
        clear_on_r <= 1'b1;
        clear_cell_r <= '0;
        clear_slots_r <= i_clear_slots;
      end else if (clear_step) begin
        clear_on_r <= (32'(clear_cell_r) != CELLS - 1);
        clear_cell_r <= clear_cell_r + 1'b1;
      end
    end
    if (i_clear_start) begin
      clear_all_r <= (i_clear_slots == '1);
      clear_parity_r <= clear_parity;
    end
  end

  // Register inputs
  always_ff @(posedge i_clk) begin
    settled_r <= i_rst_n;
    window_r <= i_parity_window;
    panes_r <= i_panes;
    threshold_r <= i_threshold;
    report_threshold_r <= i_report_threshold;
    if (!i_rst_n) begin
      hold_seen_r <= '0;
      wait_count_r <= '0;
    end else begin
      hold_seen_r <= {hold_seen_r[1:0], o_hold};
      wait_count_r <= waiting ? wait_count_r + 1'b1 : '0;
    end
  end

  // Find the parity whose report clears the slot, and the changes of pane or P
  always_comb begin
    clear_busy = clear_on_r || (valid_r[1] && (op_r[1].kind == KIND_CLEAR)) ||
        (valid_r[2] && (op_r[2].kind == KIND_CLEAR));
    clear_parity = i_clear_slots != slot_of(window_r[0] + WINDOW_W'(1) - WINDOW_W'(panes_r));
    clear_shape_ok =
        (i_clear_slots == slot_of(window_r[clear_parity] + WINDOW_W'(1) - WINDOW_W'(panes_r))) &&
        (window_r[!clear_parity] == window_r[clear_parity] + WINDOW_W'(1)) &&
        settled_r && (i_parity_window == window_r) && (i_panes == panes_r) &&
        (panes_r >= PANES_W'(1)) && (32'(panes_r) <= PANES_MAX) &&
        !o_parity_busy[clear_parity] && !(i_upd_valid && (i_upd_tag.parity == clear_parity));
    for (int unsigned p = 0; p < 2; p++) begin
      pane_change[p] = !settled_r || (i_parity_window[p] != window_r[p]) || (i_panes != panes_r);
    end
  end

  // Form the stage 0 operation
  always_comb begin
    op0 = '0;
    op0_valid = i_upd_valid || i_probe_go || clear_step;
    if (i_upd_valid) begin
      op0.kind = KIND_UPDATE;
      op0.key = i_upd_tag.key;
      op0.parity = i_upd_tag.parity;
      op0.pane = window_r[i_upd_tag.parity];
      op0.own = slot_of(op0.pane);
      op0.sum_mask = admission_mask(op0.pane, panes_r);
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_upd_mask[l]) begin
          if (i_weight_sel[WEIGHT_IMPRESSIONS]) begin
            op0.weight += WEIGHT_W'(i_upd_counts[l].impressions);
          end
          if (i_weight_sel[WEIGHT_CLICKS]) begin
            op0.weight += WEIGHT_W'(i_upd_counts[l].clicks);
          end
        end
      end
      op0.write_slots = (op0.weight != '0) ? op0.own : '0;
    end else if (i_probe_go) begin
      op0.kind = KIND_PROBE;
      op0.key = i_cand_key[i_probe_entry];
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

  // Take the stage 1 results from the cells as the RAM holds them and the write of stage 2
  always_comb begin
    expect1 = '0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      word_t  after;
      count_t own_old;
      reference[r] = ram_cell[r];
      if (valid_r[2] && (op_r[2].cells[r] == op_r[1].cells[r])) begin
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (op_r[2].write_slots[s]) begin
            reference[r][s] = expect_r[2].write_value[r];
          end
        end
      end
      own_old = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (op_r[1].own[s]) begin
          own_old = reference[r][s];
        end
      end
      after = reference[r];
      if (op_r[1].kind == KIND_UPDATE) begin
        expect1.write_value[r] = saturating_add(own_old, op_r[1].weight);
        for (int unsigned s = 0; s < SLOTS; s++) begin
          if (op_r[1].own[s]) begin
            after[s] = expect1.write_value[r];
          end
        end
      end
      expect1.estimate[r] = masked_sum(after, op_r[1].sum_mask);
      expect1.keep[r] = masked_sum(reference[r], op_r[1].keep_mask);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if ((op_r[1].kind == KIND_PROBE) && op_r[1].sum_mask[s] && (reference[r][s] == '1)) begin
          expect1.saturated = 1'b1;
        end
      end
    end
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

  // Form the checks of the cycle
  always_comb begin
    view_ok = 1'b1;
    for (int unsigned r = 0; r < ROWS; r++) begin
      view_ok &= (i_s1_view[r] == reference[r]);
    end

    write_ok = 1'b1;
    for (int unsigned r = 0; r < ROWS; r++) begin
      write_ok &= (wr_en[r] == (valid_r[2] ? op_r[2].write_slots : '0));
      if (valid_r[2] && (op_r[2].write_slots != '0)) begin
        write_ok &= (wr_addr[r] == op_r[2].cells[r]) && (wr_value[r] == expect_r[2].write_value[r]);
      end
    end

    clear_apart = 1'b1;
    if (valid_r[2] && (op_r[2].kind == KIND_CLEAR)) begin
      if (i_upd_valid) begin
        clear_apart &= ((op_r[2].write_slots & (op0.own | op0.sum_mask)) == '0);
      end
      for (int unsigned i = 1; i <= LAST; i++) begin
        if (valid_r[i] && (op_r[i].kind == KIND_UPDATE)) begin
          clear_apart &= ((op_r[2].write_slots & (op_r[i].own | op_r[i].sum_mask)) == '0);
        end
      end
    end

    shadow_busy = '0;
    if (i_upd_valid) begin
      shadow_busy[i_upd_tag.parity] = 1'b1;
    end
    for (int unsigned i = 1; i <= LAST; i++) begin
      if (valid_r[i] && (op_r[i].kind == KIND_UPDATE)) begin
        shadow_busy[op_r[i].parity] = 1'b1;
      end
    end

    entry_free = 1'b1;
    for (int unsigned i = 1; i < LAST; i++) begin
      if (valid_r[i] && (op_r[i].kind == KIND_PROBE) && (op_r[i].entry == i_probe_entry)) begin
        entry_free = 1'b0;
      end
    end
  end

  // Decide the stage 6 operation on the table as it stands
  always_comb begin
    logic found;
    found = 1'b0;
    present = 1'b0;
    keys_unique = 1'b1;
    lowest_free = '0;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      present |= o_cand_valid[e] && (i_cand_key[e] == op_r[6].key);
      if (!o_cand_valid[e] && !found) begin
        lowest_free[e] = 1'b1;
        found = 1'b1;
      end
      for (int unsigned j = e + 1; j < CANDIDATES; j++) begin
        keys_unique &= !(o_cand_valid[e] && o_cand_valid[j] && (i_cand_key[e] == i_cand_key[j]));
      end
    end
    full = !found;
    low = row_minimum(expect_r[6].estimate);
    keep_low = row_minimum(expect_r[6].keep);
    reach = (low >= ESTIMATE_W'(threshold_r));
    below = (keep_low < ESTIMATE_W'(report_threshold_r));

    table_valid_nxt = o_cand_valid;
    if (i_table_insert) begin
      table_valid_nxt |= lowest_free;
    end
    if (i_table_evict) begin
      table_valid_nxt[op_r[6].entry] = 1'b0;
    end
  end

  // Follow the valid bits and keys across the action
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_valid_r <= '0;
      valid_before_r <= '0;
      insert_r <= 1'b0;
    end else begin
      table_valid_r <= table_valid_nxt;
      valid_before_r <= o_cand_valid;
      insert_r <= i_table_insert;
    end
    insert_entry_r <= lowest_free;
    insert_key_r <= op_r[6].key;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      keys_before_r[e] <= i_cand_key[e];
    end
  end

  // Check that an insert wrote its key and that every other valid entry kept its own
  always_comb begin
    keys_kept = 1'b1;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (insert_r && insert_entry_r[e]) begin
        keys_kept &= (i_cand_key[e] == insert_key_r);
      end else if (valid_before_r[e] && o_cand_valid[e]) begin
        keys_kept &= (i_cand_key[e] == keys_before_r[e]);
      end
    end
  end

  // Inputs from the crossbar, window control and the reporter
  m_panes_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> ((i_panes >= PANES_W'(1)) && (32'(i_panes) <= PANES_MAX)));
  for (genvar p = 0; p < 2; p++) begin : g_parity
    m_pane_steady :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        pane_change[p] |-> (!o_parity_busy[p] && !(i_upd_valid && (i_upd_tag.parity == 1'(p)))));
  end
  m_hold_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) hold_seen_r[0] |-> !i_upd_valid);
  m_probe_go :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_go == (i_probe_req && o_probe_ready));
  m_probe_entry :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_req |-> (o_cand_valid[i_probe_entry] && entry_free && !clear_on_r));
  m_probe_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_probe_req && !i_probe_go) |=> (i_probe_req && $stable(i_probe_entry)));
  m_clear_start :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_start |->
      (!clear_busy && ((i_clear_slots == '1) ? (!i_upd_valid && (o_parity_busy == 2'b00)) :
                                                 clear_shape_ok)));
  m_clear_quiet :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_busy |->
      (clear_all_r ? !i_upd_valid :
                     (!(i_upd_valid && (i_upd_tag.parity == clear_parity_r)) &&
                      (i_parity_window == window_r) && (i_panes == panes_r))));

  // Property 1: forwarding, write values and estimates against the cells
  a_map_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[1] && (op_r[1].kind != KIND_CLEAR)) |-> view_ok);
  a_map_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_ok);
  a_map_row_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] |->
      ((i_s5_first == expect_r[5].estimate) &&
       ((op_r[5].kind != KIND_PROBE) || (i_s5_second == expect_r[5].keep))));
  a_map_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[6] |-> (i_s6_estimate == low));
  a_map_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_probe_valid == (valid_r[LAST] && (op_r[LAST].kind == KIND_PROBE)));
  a_map_probe_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_probe_valid |->
      ((o_probe_result.key == op_r[LAST].key) &&
       (o_probe_result.estimate == row_minimum(expect_r[LAST].estimate)) &&
       (o_probe_result.saturated == expect_r[LAST].saturated)));

  // Property 2: own slot of the registered pane, clears away from every update inside
  a_map_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_parity_busy == shadow_busy);
  a_map_own_pane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[2] && (op_r[2].kind == KIND_UPDATE)) |->
      ((i_pane[op_r[2].parity] == op_r[2].pane) &&
       (o_slot_written == ((op_r[2].weight != '0) ? slot_of(i_pane[op_r[2].parity]) : '0))));
  a_map_clear_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_apart);

  // Property 3: candidate table
  a_table_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_unique);
  a_table_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_insert == (valid_r[6] && (op_r[6].kind == KIND_UPDATE) &&
                         (op_r[6].write_slots != '0) && reach && !present && !full));
  a_table_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_insert |-> (i_lowest_free == lowest_free));
  a_table_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_refuse == (valid_r[6] && (op_r[6].kind == KIND_UPDATE) &&
                         (op_r[6].write_slots != '0) && reach && !present && full));
  a_table_evict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table_evict == (valid_r[6] && (op_r[6].kind == KIND_PROBE) && below));
  a_table_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled_r |->
      ((o_cnt_admitted == $past(i_table_insert)) && (o_cnt_refused == $past(i_table_refuse)) &&
       (o_refuse_valid == $past(i_table_refuse)) && (o_cnt_evicted == $past(i_table_evict))));
  a_table_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cand_valid == table_valid_r);
  a_table_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_kept);
  a_table_refuse_pane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refuse_valid |-> (valid_r[LAST] && (o_refuse_pane == op_r[LAST].pane)));

  // Property 4: hold spacing and waits
  a_hold_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> (hold_seen_r == '0));
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting |-> (wait_count_r < 2'(WAIT_LIMIT)));

endmodule

bind gtw_hh_sketch_bank gtw_hh_sketch_bank_props #(
  .NUM_LANES (NUM_LANES),
  .ROWS      (ROWS),
  .CELLS     (CELLS),
  .CANDIDATES(CANDIDATES)
) u_map_props (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_upd_valid       (i_upd_valid),
  .i_upd_tag         (i_upd_tag),
  .i_upd_mask        (i_upd_mask),
  .i_upd_counts      (i_upd_counts),
  .o_hold            (o_hold),
  .i_weight_sel      (i_weight_sel),
  .i_panes           (i_panes),
  .i_threshold       (i_threshold),
  .i_parity_window   (i_parity_window),
  .i_probe_req       (i_probe_req),
  .i_probe_entry     (i_probe_entry),
  .i_probe_go        (i_probe_go),
  .o_probe_ready     (o_probe_ready),
  .i_report_mask     (i_report_mask),
  .i_keep_mask       (i_keep_mask),
  .i_report_threshold(i_report_threshold),
  .o_probe_valid     (o_probe_valid),
  .o_probe_result    (o_probe_result),
  .i_clear_start     (i_clear_start),
  .i_clear_slots     (i_clear_slots),
  .o_clear_done      (o_clear_done),
  .o_cand_valid      (o_cand_valid),
  .o_slot_written    (o_slot_written),
  .o_refuse_valid    (o_refuse_valid),
  .o_refuse_pane     (o_refuse_pane),
  .o_parity_busy     (o_parity_busy),
  .o_cnt_admitted    (o_cnt_admitted),
  .o_cnt_refused     (o_cnt_refused),
  .o_cnt_evicted     (o_cnt_evicted),
  .i_pane            (pane_r),
  .i_s1_view         (s1_view),
  .i_s5_first        (s5_first_r),
  .i_s5_second       (s5_second_r),
  .i_s6_estimate     (s6_estimate),
  .i_table_insert    (table_insert),
  .i_table_refuse    (table_refuse),
  .i_table_evict     (table_evict),
  .i_lowest_free     (cand_lowest_free),
  .i_cand_key        (cand_key_r)
);
