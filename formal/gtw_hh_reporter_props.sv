// Reporter properties for simulation

module gtw_hh_reporter_props
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned CELLS = HH_CELLS_DEF,
  parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF,
  parameter int unsigned TOPK_MAX = HH_TOPK_MAX_DEF,
  localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1
) (
  input logic                                            i_clk,
  input logic                                            i_rst_n,
  input logic                                            i_start,
  input logic                                            i_scan,
  input logic          [   WINDOW_W-1:0]                 i_pane,
  input logic          [THRESHOLD_W-1:0]                 i_threshold,
  input logic          [     TOPK_W-1:0]                 i_topk,
  input logic          [  NUM_BANKS-1:0][CANDIDATES-1:0] i_cand_valid,
  input logic          [  NUM_BANKS-1:0]                 i_probe_go,
  input logic          [  NUM_BANKS-1:0][    CAND_W-1:0] i_probe_entry,
  input logic          [  NUM_BANKS-1:0]                 i_probe_valid,
  input probe_result_t [  NUM_BANKS-1:0]                 i_probe_result,
  input logic                                            i_done,
  input logic          [      OUT_W-1:0]                 i_tdata,
  input logic                                            i_tvalid,
  input logic                                            i_tready
);

  // Four cycles per probe, then the clear of every cell or the records, and the done pulse
  localparam longint unsigned PROBE_CYCLES = 4;
  localparam longint unsigned CLEAR_LIMIT = 4 * CELLS + 3;
  localparam longint unsigned REPORT_FIXED = (CLEAR_LIMIT + 4 > TOPK_MAX + 13) ?
      CLEAR_LIMIT + 4 : TOPK_MAX + 13;
  localparam longint unsigned SKIP_BOUND = 3;

  // Report taken at the hand-over
  logic                                 report_r;
  logic                                 scan_r;
  longint unsigned                      timer_r;
  logic [NUM_BANKS-1:0][CANDIDATES-1:0] copy_r;
  logic [NUM_BANKS-1:0][CANDIDATES-1:0] probed_r;
  logic [THRESHOLD_W-1:0]               threshold_r;
  longint unsigned                      topk_r;
  logic [WINDOW_W-1:0]                  pane_r;
  logic                                 ready_r;

  // Results returned and records seen
  longint unsigned                      copied;
  longint unsigned                      above_r;
  longint unsigned                      expected;
  longint unsigned                      written_r;
  logic                                 ended_r;
  logic [ESTIMATE_W-1:0]                last_estimate_r;
  logic [KEY_W-1:0]                     last_key_r;
  longint unsigned                      bound;
  probe_result_t                        arriving;
  hh_result_t                           result_out;
  hh_report_end_t                       end_out;
  logic                                 result_taken;
  logic                                 end_taken;

  assign result_out = hh_result_t'(i_tdata);
  assign end_out = hh_report_end_t'(i_tdata);
  assign result_taken = i_tvalid && i_tready && (result_out.kind == HH_KIND_RESULT);
  assign end_taken = i_tvalid && i_tready && (end_out.kind == HH_KIND_REPORT_END);

  always_comb begin
    arriving = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_probe_valid[b]) begin
        arriving = i_probe_result[b];
      end
    end
    copied = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned e = 0; e < CANDIDATES; e++) begin
        copied += longint'(copy_r[b][e]);
      end
    end
    expected = (topk_r < above_r) ? topk_r : above_r;
    bound = scan_r ? PROBE_CYCLES * copied + REPORT_FIXED : SKIP_BOUND;
  end

  // Follow each report from its hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= 1'b0;
      scan_r <= 1'b0;
      timer_r <= 0;
      copy_r <= '0;
      probed_r <= '0;
      threshold_r <= '0;
      topk_r <= 0;
      pane_r <= '0;
      ready_r <= 1'b0;
      above_r <= 0;
      written_r <= 0;
      ended_r <= 1'b0;
      last_estimate_r <= '0;
      last_key_r <= '0;
    end else if (i_start) begin
      report_r <= 1'b1;
      scan_r <= i_scan;
      timer_r <= 1;
      copy_r <= i_scan ? i_cand_valid : '0;
      probed_r <= '0;
      threshold_r <= i_threshold;
      topk_r <= (longint'(i_topk) > TOPK_MAX) ? TOPK_MAX : longint'(i_topk);
      pane_r <= i_pane;
      ready_r <= i_tready;
      above_r <= 0;
      written_r <= 0;
      ended_r <= 1'b0;
    end else begin
      if (i_done) begin
        report_r <= 1'b0;
      end
      timer_r <= timer_r + 1;
      ready_r <= ready_r && i_tready;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (i_probe_go[b]) begin
          probed_r[b][i_probe_entry[b]] <= 1'b1;
        end
      end
      if ((i_probe_valid != '0) && (arriving.estimate >= ESTIMATE_W'(threshold_r))) begin
        above_r <= above_r + 1;
      end
      if (result_taken) begin
        written_r <= written_r + 1;
        last_estimate_r <= result_out.estimate;
        last_key_r <= result_out.key;
      end
      if (end_taken) begin
        ended_r <= 1'b1;
      end
    end
  end

  // Every probe is of an entry in the copy that this report has not probed yet
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_probe
    a_probe_in_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_probe_go[b] |-> report_r && scan_r && copy_r[b][i_probe_entry[b]]);
    a_probe_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_probe_go[b] |-> !probed_r[b][i_probe_entry[b]]);
  end

  // A report probes its whole copy and writes its report end before the done pulse
  a_done_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> report_r && (probed_r == copy_r) && ended_r);

  // With the output always ready, the done pulse comes within the bound
  a_report_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_r && ready_r |-> timer_r <= bound);

  // A record is held with its data until taken
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !i_tready |=> i_tvalid && $stable(i_tdata));

  // Results come in rank order, at or above T, and end with a report end that counts them
  a_record_in_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && i_tready |-> report_r && !ended_r);
  a_result_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_taken |-> scan_r && (written_r < expected) && (longint'(result_out.rank) == written_r + 1)
          && (result_out.pane == pane_r) && (result_out.estimate >= ESTIMATE_W'(threshold_r)));
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_taken && (written_r != 0) |->
          {last_estimate_r, ~last_key_r} >= {result_out.estimate, ~result_out.key});
  a_end_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && i_tready && !result_taken |-> end_taken && (written_r == expected)
          && (longint'(end_out.results) == expected) && (longint'(end_out.above_threshold) == above_r)
          && (end_out.flags[HH_FLAG_SKIP] == !scan_r) && (end_out.pane == pane_r)
          && (end_out.threshold == threshold_r));

endmodule

bind gtw_hh_top gtw_hh_reporter_props #(
  .NUM_BANKS (NUM_BANKS),
  .CELLS     (CELLS),
  .CANDIDATES(CANDIDATES),
  .TOPK_MAX  (TOPK_MAX)
) u_reporter_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_start       (flush_start),
  .i_scan        (flush_scan),
  .i_pane        (flush_window),
  .i_threshold   (threshold),
  .i_topk        (topk),
  .i_cand_valid  (cand_valid),
  .i_probe_go    (probe_go),
  .i_probe_entry (probe_entry),
  .i_probe_valid (probe_valid),
  .i_probe_result(probe_result),
  .i_done        (report_done),
  .i_tdata       (o_m_axis_tdata),
  .i_tvalid      (o_m_axis_tvalid),
  .i_tready      (i_m_axis_tready)
);
