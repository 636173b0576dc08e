// Heavy-hitter engine cover points

module gtw_hh_sketch_bank_cover
  import gtw_hh_pkg::*;
#(
    parameter  int unsigned ROWS   = HH_ROWS_DEF,
    parameter  int unsigned CELLS  = HH_CELLS_DEF,
    localparam int unsigned CELL_W = (CELLS > 1) ? $clog2(CELLS) : 1
) (
    input logic                                              i_clk,
    input logic                                              i_rst_n,
    input logic                                              i_upd_valid,
    input logic                                              i_upd_write,
    input logic [    ROWS-1:0][CELL_W-1:0]                   i_upd_cell,
    input logic                                              i_probe_req,
    input logic                                              i_clear_active,
    input logic                                              i_hold,
    input logic                                              i_own_write,
    input logic [   SLOTS-1:0]                               i_own_slot,
    input logic [    ROWS-1:0][ SLOTS-1:0][SLOT_COUNT_W-1:0] i_own_view,
    input logic [WEIGHT_W-1:0]                               i_own_weight,
    input logic                                              i_refused
);

  localparam int unsigned SPACINGS = 4;

  logic [SPACINGS-1:0]                       write_r;
  logic [SPACINGS-1:0][ROWS-1:0][CELL_W-1:0] cell_r;
  logic [SPACINGS-1:0]                       same_cell;
  logic                                      own_overflow;

  // Keep the cells of the last four writing updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
    end else begin
      write_r <= {write_r[SPACINGS-2:0], i_upd_valid && i_upd_write};
    end
  end

  always_ff @(posedge i_clk) begin
    cell_r <= {cell_r[SPACINGS-2:0], i_upd_cell};
  end

  // Match an update against each of them, in any row
  always_comb begin
    for (int unsigned k = 0; k < SPACINGS; k++) begin
      same_cell[k] = 1'b0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        same_cell[k] |= i_upd_valid && write_r[k] && (i_upd_cell[r] == cell_r[k][r]);
      end
    end
  end

  // Find an own slot add that overflows, in any row
  always_comb begin
    own_overflow = 1'b0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      logic [SLOT_COUNT_W-1:0] own_old;
      logic [  SLOT_COUNT_W:0] sum;
      own_old = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        own_old |= i_own_slot[s] ? i_own_view[r][s] : '0;
      end
      sum = {1'b0, own_old} + (SLOT_COUNT_W + 1)'(i_own_weight);
      own_overflow |= i_own_write && sum[SLOT_COUNT_W];
    end
  end

  c_hh_refusal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused);

  // The hold follows two waiting cycles, so a saturated bank had an update in both. The formatter
  // splits system calls inside properties, so it skips these.
  // verilog_format: off
  c_hh_hold_probe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold && $past(i_probe_req) && $past(i_upd_valid) && $past(i_upd_valid, 2));

  c_hh_hold_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold && $past(i_clear_active) && $past(i_upd_valid) && $past(i_upd_valid, 2));
  // verilog_format: on

  c_hh_slot_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) own_overflow);

  c_hh_cell_spacing_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_cell[0]);

  c_hh_cell_spacing_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_cell[1]);

  c_hh_cell_spacing_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_cell[2]);

  c_hh_cell_spacing_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_cell[3]);

endmodule

module gtw_hh_reporter_cover
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
    parameter int unsigned NUM_BANKS  = NUM_BANKS_DEF,
    parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_start,
    input logic                                 i_scan,
    input logic [NUM_BANKS-1:0][CANDIDATES-1:0] i_cand_valid,
    input logic                                 i_active,
    input logic [    OUT_W-1:0]                 i_tdata,
    input logic                                 i_tvalid,
    input logic                                 i_tready
);

  hh_report_end_t record;
  logic           beat;

  assign record = hh_report_end_t'(i_tdata);
  assign beat   = i_tvalid && i_tready;

  // verilog_format: off
  c_hh_full_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_scan && ($countones(i_cand_valid) == NUM_BANKS * CANDIDATES));
  // verilog_format: on

  c_hh_skip_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && (record.kind == HH_KIND_REPORT_END) && record.flags[HH_FLAG_SKIP]);

  c_hh_output_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tready && i_active);

endmodule

module gtw_hh_top_cover
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
    parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
    parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF,
    localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_flush_start,
    input logic                        i_flush_scan,
    input logic                        i_report_done,
    input logic                        i_reporting,
    input logic [THRESHOLD_W-1:0]      i_threshold,
    input logic                        i_threshold_lowered,
    input logic [            1:0][1:0] i_table_state,
    input logic [  NUM_LANES-1:0]      i_force_req,
    input logic                        i_draining
);

  localparam int unsigned DRAIN_HANDOVERS_W = 2;

  logic                         pane_waiting;
  logic [DRAIN_HANDOVERS_W-1:0] drain_handovers_r;
  logic [        NUM_BANKS-1:0] readmit;

  // Look for a closed pane waiting for its hand-over
  always_comb begin
    pane_waiting = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      pane_waiting |= (table_state_e'(i_table_state[p]) == TABLE_DRAINING);
    end
  end

  // Count the hand-overs of a drain, stopping at three. A report already running at the request
  // is left out, because the drain did not close its pane.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_draining) begin
      drain_handovers_r <= '0;
    end else if (i_flush_start && (drain_handovers_r != '1)) begin
      drain_handovers_r <= drain_handovers_r + 1'b1;
    end
  end

  // Keep the keys evicted by the running report, per bank and entry. The key of an admission
  // never leaves its bank, so the bank's table stage is read by name from the bound scope.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_watch
    logic                  evict;
    logic                  insert;
    logic [     KEY_W-1:0] key;
    logic [    CAND_W-1:0] entry;
    logic [CANDIDATES-1:0] evicted_r;
    logic [     KEY_W-1:0] evicted_key_r[CANDIDATES];

    assign evict  = g_bank[b].u_bank.table_evict;
    assign insert = g_bank[b].u_bank.table_insert;
    assign key    = g_bank[b].u_bank.s6_tag_r.key;
    assign entry  = g_bank[b].u_bank.s6_tag_r.entry;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_report_done) begin
        evicted_r <= '0;
      end else if (evict && i_reporting) begin
        evicted_r[entry] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (evict) begin
        evicted_key_r[entry] <= key;
      end
    end

    always_comb begin
      readmit[b] = 1'b0;
      for (int unsigned e = 0; e < CANDIDATES; e++) begin
        readmit[b] |= insert && evicted_r[e] && (evicted_key_r[e] == key);
      end
    end
  end

  c_hh_evict_readmit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) readmit != '0);

  // verilog_format: off
  c_hh_threshold_at_handover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_start && i_flush_scan && (i_threshold != $past(i_threshold)));
  // verilog_format: on

  c_hh_lowered_marks_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_threshold_lowered && !i_flush_start && pane_waiting);

  c_hh_drain_three_reports :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_draining && i_flush_start && (drain_handovers_r == DRAIN_HANDOVERS_W'(2)));

  c_hh_force_in_report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_force_req != '0) && i_reporting);

endmodule

bind gtw_hh_sketch_bank gtw_hh_sketch_bank_cover #(
    .ROWS (ROWS),
    .CELLS(CELLS)
) u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_upd_valid   (i_upd_valid),
    .i_upd_write   (s1_write_slots_nxt != '0),
    .i_upd_cell    (s1_cell_nxt),
    .i_probe_req   (i_probe_req),
    .i_clear_active(clear_active_r),
    .i_hold        (o_hold),
    .i_own_write   (s1_valid_r && (s1_tag_r.kind == OP_UPDATE) && s1_tag_r.write),
    .i_own_slot    (s1_own_r),
    .i_own_view    (s1_view),
    .i_own_weight  (s1_weight_r),
    .i_refused     (o_cnt_refused)
);

bind gtw_hh_reporter gtw_hh_reporter_cover #(
    .NUM_BANKS (NUM_BANKS),
    .CANDIDATES(CANDIDATES)
) u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (i_start),
    .i_scan      (i_scan),
    .i_cand_valid(i_cand_valid),
    .i_active    (o_active),
    .i_tdata     (o_tdata),
    .i_tvalid    (o_tvalid),
    .i_tready    (i_tready)
);

bind gtw_hh_top gtw_hh_top_cover #(
    .NUM_LANES (NUM_LANES),
    .NUM_BANKS (NUM_BANKS),
    .CANDIDATES(CANDIDATES)
) u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_flush_start      (flush_start),
    .i_flush_scan       (flush_scan),
    .i_report_done      (report_done),
    .i_reporting        (reporting),
    .i_threshold        (threshold),
    .i_threshold_lowered(threshold_lowered),
    .i_table_state      (table_state),
    .i_force_req        (force_req),
    .i_draining         (u_regs.drain_active_r)
);
