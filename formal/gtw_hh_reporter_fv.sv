// Reporter harness

module gtw_hh_reporter_fv
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter bit CHECK_BOUND = 1'b0,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned CANDIDATES = 4,
  localparam int unsigned TOPK_MAX = 4,
  localparam int unsigned CELLS = 4,
  localparam int unsigned CAND_W = $clog2(CANDIDATES),
  localparam int unsigned COVERED_W = 32
) (
  input logic                                            i_clk,
  input logic                                            i_rst_n,
  input logic                                            i_start,
  input logic                                            i_scan,
  input logic          [   WINDOW_W-1:0]                 i_pane,
  input logic          [     TIME_W-1:0]                 i_pane_start,
  input logic          [  COVERED_W-1:0]                 i_panes_covered,
  input logic                                            i_restart,
  input logic          [    PANES_W-1:0]                 i_panes,
  input logic          [THRESHOLD_W-1:0]                 i_threshold,
  input logic          [     TOPK_W-1:0]                 i_topk,
  input logic                                            i_threshold_lowered,
  input logic          [   WINDOW_W-1:0]                 i_oldest_pane,
  input logic          [   WINDOW_W-1:0]                 i_cur_pane,
  input logic          [  NUM_BANKS-1:0][CANDIDATES-1:0] i_cand_valid,
  input logic          [  NUM_BANKS-1:0]                 i_probe_ready,
  input probe_result_t [  NUM_BANKS-1:0]                 i_probe_result,
  input logic          [  NUM_BANKS-1:0]                 i_clear_done,
  input logic          [  NUM_BANKS-1:0][     SLOTS-1:0] i_slot_written,
  input logic          [  NUM_BANKS-1:0]                 i_refuse_valid,
  input logic          [  NUM_BANKS-1:0][   WINDOW_W-1:0] i_refuse_pane,
  input logic                                            i_tready
);

  // Bank timing at the formal size. A probe result leaves seven cycles after its go. A request or
  // clear step waits at most three cycles, because the bank holds its grant after two. The last
  // clear step of four cells therefore enters by the 16th cycle after the start, and its done
  // pulse follows three cycles later.
  localparam int unsigned PROBES = NUM_BANKS * CANDIDATES;
  localparam int unsigned PROBE_LATENCY = 7;
  localparam int unsigned WAIT_LIMIT = 3;
  localparam int unsigned CLEAR_LIMIT = 4 * CELLS + 3;

  // Report bound: four cycles per probe, then the clear and the cycles to the done pulse
  localparam int unsigned PROBE_CYCLES = 4;
  localparam int unsigned REPORT_FIXED = (CLEAR_LIMIT + 4 > TOPK_MAX + 13) ?
      CLEAR_LIMIT + 4 : TOPK_MAX + 13;
  localparam int unsigned SKIP_BOUND = 3;

  localparam int unsigned TIMER_W = 7;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned AGE_W = 5;

  // Reporter states, whose names cannot be reached through the instance
  localparam logic [2:0] ST_IDLE = 3'd2;
  localparam logic [2:0] ST_PROBE = 3'd3;
  localparam logic [2:0] ST_SORT = 3'd4;
  localparam logic [2:0] ST_WRITE = 3'd5;
  localparam logic [2:0] ST_FINISH = 3'd6;
  localparam logic [2:0] ST_DONE = 3'd7;

  logic                                  first_r = 1'b1;
  logic                                  checking;

  // Reporter outputs
  logic                                  done;
  logic                                  init_done;
  logic [NUM_BANKS-1:0]                  probe_req;
  logic [NUM_BANKS-1:0][CAND_W-1:0]      probe_entry;
  logic [NUM_BANKS-1:0]                  probe_go;
  logic [SLOTS-1:0]                      report_mask;
  logic [SLOTS-1:0]                      keep_mask;
  logic [THRESHOLD_W-1:0]                report_threshold;
  logic [NUM_BANKS-1:0]                  probe_valid;
  logic                                  clear_start;
  logic [SLOTS-1:0]                      clear_slots;
  logic [SLOTS-1:0]                      has_data;
  logic                                  active;
  logic [OUT_W-1:0]                      tdata;
  logic                                  tvalid;
  logic                                  cnt_reports;
  logic                                  cnt_results;
  logic                                  cnt_incomplete;

  // Bank model
  logic [NUM_BANKS-1:0][PROBE_LATENCY-1:0] go_pipe_r;
  logic [NUM_BANKS-1:0][1:0]             wait_r;
  logic [NUM_BANKS-1:0]                  clearing_r;
  logic [NUM_BANKS-1:0][AGE_W-1:0]       clear_age_r;

  // Report taken at the hand-over
  logic                                  take;
  logic                                  report_r;
  logic                                  scan_r;
  logic [TIMER_W-1:0]                    timer_r;
  logic [NUM_BANKS-1:0][CANDIDATES-1:0]  copy_r;
  logic [NUM_BANKS-1:0][CANDIDATES-1:0]  probed_r;
  logic [THRESHOLD_W-1:0]                threshold_r;
  logic [COUNT_W-1:0]                    topk_r;
  logic [WINDOW_W-1:0]                   pane_r;
  logic [TIMER_W-1:0]                    last_go_r;
  logic [TIMER_W-1:0]                    clear_time_r;
  logic                                  ready_r;

  // Results returned and records seen
  logic [COUNT_W-1:0]                    returned_r;
  logic [COUNT_W-1:0]                    above_r;
  logic [COUNT_W-1:0]                    written_r;
  logic                                  ended_r;
  logic [ESTIMATE_W-1:0]                 last_estimate_r;
  logic [KEY_W-1:0]                      last_key_r;
  logic                                  stalled_r;
  logic [OUT_W-1:0]                      stalled_data_r;

  // Counts formed from the above
  logic [COUNT_W-1:0]                    copied;
  logic [COUNT_W-1:0]                    probed_count;
  logic [COUNT_W-1:0]                    in_flight;
  logic [COUNT_W-1:0]                    expected;
  logic [COUNT_W-1:0]                    ranked;
  logic [TIMER_W-1:0]                    bound;
  logic                                  accept;
  hh_result_t                            result_out;
  hh_report_end_t                        end_out;
  probe_result_t                         arriving;

  gtw_hh_reporter #(
    .NUM_BANKS (NUM_BANKS),
    .CANDIDATES(CANDIDATES),
    .TOPK_MAX  (TOPK_MAX)
  ) u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_start            (i_start),
    .i_scan             (i_scan),
    .i_pane             (i_pane),
    .i_pane_start       (i_pane_start),
    .i_panes_covered    (i_panes_covered),
    .o_done             (done),
    .o_init_done        (init_done),
    .i_restart          (i_restart),
    .i_panes            (i_panes),
    .i_threshold        (i_threshold),
    .i_topk             (i_topk),
    .i_threshold_lowered(i_threshold_lowered),
    .i_oldest_pane      (i_oldest_pane),
    .i_cur_pane         (i_cur_pane),
    .i_cand_valid       (i_cand_valid),
    .o_probe_req        (probe_req),
    .o_probe_entry      (probe_entry),
    .o_probe_go         (probe_go),
    .i_probe_ready      (i_probe_ready),
    .o_report_mask      (report_mask),
    .o_keep_mask        (keep_mask),
    .o_report_threshold (report_threshold),
    .i_probe_valid      (probe_valid),
    .i_probe_result     (i_probe_result),
    .o_clear_start      (clear_start),
    .o_clear_slots      (clear_slots),
    .i_clear_done       (i_clear_done),
    .i_slot_written     (i_slot_written),
    .i_refuse_valid     (i_refuse_valid),
    .i_refuse_pane      (i_refuse_pane),
    .o_has_data         (has_data),
    .o_active           (active),
    .o_tdata            (tdata),
    .o_tvalid           (tvalid),
    .i_tready           (i_tready),
    .o_cnt_reports      (cnt_reports),
    .o_cnt_results      (cnt_results),
    .o_cnt_incomplete   (cnt_incomplete)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign checking = i_rst_n && !first_r;

  // Return every probe result seven cycles after its go, as the bank pipeline does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_pipe_r <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        go_pipe_r[b] <= {go_pipe_r[b][PROBE_LATENCY-2:0], probe_go[b]};
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      probe_valid[b] = go_pipe_r[b][PROBE_LATENCY-1];
    end
  end

  // Count the cycles that a request and a clear have waited
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      clearing_r <= '0;
      clear_age_r <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        wait_r[b] <= (probe_req[b] && !probe_go[b]) ? wait_r[b] + 1'b1 : '0;
        if (clear_start) begin
          clearing_r[b] <= 1'b1;
          clear_age_r[b] <= AGE_W'(1);
        end else if (i_clear_done[b]) begin
          clearing_r[b] <= 1'b0;
          clear_age_r[b] <= '0;
        end else if (clearing_r[b]) begin
          clear_age_r[b] <= clear_age_r[b] + 1'b1;
        end
      end
    end
  end

  // Banks give a waiting request its cycle within four, and finish a clear within its limit. Window
  // control hands a report over only to an idle reporter after the first clear.
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (checking) begin
      assume (!i_start || (init_done && !active));
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (probe_req[b] && (wait_r[b] == 2'(WAIT_LIMIT))) begin
          assume (i_probe_ready[b]);
        end
        assume (!i_clear_done[b] || clearing_r[b]);
        if (clearing_r[b] && (clear_age_r[b] >= AGE_W'(CLEAR_LIMIT))) begin
          assume (i_clear_done[b]);
        end
      end
      if (CHECK_BOUND) begin
        assume (i_tready);
      end
    end
  end

  // Follow the report from its hand-over
  assign take = checking && i_start;
  assign accept = tvalid && i_tready;
  assign result_out = hh_result_t'(tdata);
  assign end_out = hh_report_end_t'(tdata);

  always_comb begin
    arriving = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (probe_valid[b]) begin
        arriving = i_probe_result[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= 1'b0;
      scan_r <= 1'b0;
      timer_r <= '0;
      copy_r <= '0;
      probed_r <= '0;
      threshold_r <= '0;
      topk_r <= '0;
      pane_r <= '0;
      last_go_r <= '0;
      clear_time_r <= '0;
      ready_r <= 1'b0;
      returned_r <= '0;
      above_r <= '0;
      written_r <= '0;
      ended_r <= 1'b0;
      last_estimate_r <= '0;
      last_key_r <= '0;
    end else if (take) begin
      report_r <= 1'b1;
      scan_r <= i_scan;
      timer_r <= TIMER_W'(1);
      copy_r <= i_scan ? i_cand_valid : '0;
      probed_r <= '0;
      threshold_r <= i_threshold;
      topk_r <= (32'(i_topk) > TOPK_MAX) ? COUNT_W'(TOPK_MAX) : COUNT_W'(i_topk);
      pane_r <= i_pane;
      last_go_r <= '0;
      clear_time_r <= '0;
      ready_r <= i_tready;
      returned_r <= '0;
      above_r <= '0;
      written_r <= '0;
      ended_r <= 1'b0;
    end else begin
      if (done) begin
        report_r <= 1'b0;
      end
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
      ready_r <= ready_r && i_tready;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (probe_go[b]) begin
          probed_r[b][probe_entry[b]] <= 1'b1;
          last_go_r <= timer_r;
        end
      end
      if (clear_start) begin
        clear_time_r <= timer_r;
      end
      if (probe_valid != '0) begin
        returned_r <= returned_r + 1'b1;
        if (arriving.estimate >= ESTIMATE_W'(threshold_r)) begin
          above_r <= above_r + 1'b1;
        end
      end
      if (accept && (result_out.kind == HH_KIND_RESULT)) begin
        written_r <= written_r + 1'b1;
        last_estimate_r <= result_out.estimate;
        last_key_r <= result_out.key;
      end
      if (accept && (end_out.kind == HH_KIND_REPORT_END)) begin
        ended_r <= 1'b1;
      end
    end
  end

  // Remember a record left waiting
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= 1'b0;
    end else begin
      stalled_r <= tvalid && !i_tready;
    end
    stalled_data_r <= tdata;
  end

  // Count the copy, the probes issued, the probes in flight and the ranked entries
  always_comb begin
    copied = '0;
    probed_count = '0;
    in_flight = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned e = 0; e < CANDIDATES; e++) begin
        copied += COUNT_W'(copy_r[b][e]);
        probed_count += COUNT_W'(probed_r[b][e]);
      end
      for (int unsigned k = 0; k < PROBE_LATENCY; k++) begin
        in_flight += COUNT_W'(go_pipe_r[b][k]);
      end
    end
    ranked = '0;
    for (int unsigned e = 0; e < TOPK_MAX; e++) begin
      ranked += COUNT_W'(u_dut.rank_valid_r[e]);
    end
    expected = (topk_r < above_r) ? topk_r : above_r;
    bound = scan_r ? TIMER_W'(PROBE_CYCLES * copied + REPORT_FIXED) : TIMER_W'(SKIP_BOUND);
  end

  // Property 1: every probe is of an entry of the copy not yet probed, and all are issued by the end
  always_comb begin
    if (checking) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (probe_go[b]) begin
          assert (report_r && scan_r && !take);
          assert (copy_r[b][probe_entry[b]]);
          assert (!probed_r[b][probe_entry[b]]);
        end
      end
      if (done) begin
        assert (report_r);
        assert (probed_r == copy_r);
        assert (returned_r == probed_count);
        assert (ended_r);
      end
    end
  end

  // Property 1: the report ends within its bound when the output is always ready
  if (CHECK_BOUND) begin : g_bound
    always_comb begin
      if (checking && report_r) begin
        assert (timer_r <= bound);
      end
    end
  end

  // Property 2: a record is held with its data until taken
  always_comb begin
    if (checking && stalled_r) begin
      assert (tvalid);
      assert (tdata == stalled_data_r);
    end
  end

  // Property 2: results in rank order above T, then one report end with the count min(K, above T)
  always_comb begin
    if (checking && accept) begin
      assert (report_r && !ended_r);
      if (result_out.kind == HH_KIND_RESULT) begin
        assert (scan_r);
        assert (written_r < expected);
        assert (32'(result_out.rank) == 32'(written_r) + 1);
        assert (result_out.pane == pane_r);
        assert (result_out.estimate >= ESTIMATE_W'(threshold_r));
        if (written_r != '0) begin
          assert ({last_estimate_r, ~last_key_r} >= {result_out.estimate, ~result_out.key});
        end
      end else begin
        assert (end_out.kind == HH_KIND_REPORT_END);
        assert (written_r == expected);
        assert (32'(end_out.results) == 32'(expected));
        assert (end_out.above_threshold == 32'(above_r));
        assert (end_out.flags[HH_FLAG_SKIP] == !scan_r);
        assert (end_out.pane == pane_r);
        assert (end_out.threshold == threshold_r);
      end
    end
  end

  // Tie the reporter's state to the report followed here
  always_comb begin
    if (checking) begin
      assert (report_r == active);
      assert (!report_r || (timer_r != '0));
      if (!report_r) begin
        assert ((u_dut.state_r == ST_IDLE) || !init_done);
        assert (!tvalid);
        assert (go_pipe_r == '0);
        assert (!u_dut.result_valid_r);
        assert (u_dut.req_r == '0);
        assert (u_dut.present_r == '0);
        assert (u_dut.rest_r == '0);
      end
      if (!init_done) begin
        assert (!report_r && !tvalid);
        assert (u_dut.state_r <= 3'd1);
      end else begin
        assert (u_dut.state_r >= ST_IDLE);
      end
      if ((u_dut.state_r == ST_IDLE) || (u_dut.state_r == ST_DONE)) begin
        assert (clearing_r == '0);
        assert (u_dut.clear_wait_r == '0);
        assert (!clear_start);
      end
      if (u_dut.state_r == 3'd0) begin
        assert (u_dut.clear_wait_r == '0);
        assert (clearing_r == '0);
      end
      if (u_dut.state_r == 3'd1) begin
        assert (u_dut.clear_wait_r == (clear_start ? '1 : clearing_r));
      end

      // Clear model and the reporter agree
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        assert (clear_age_r[b] <= AGE_W'(CLEAR_LIMIT));
        assert (clearing_r[b] == (clear_age_r[b] != '0));
        assert (wait_r[b] <= 2'(WAIT_LIMIT));
        if (!probe_req[b]) begin
          assert (wait_r[b] == '0);
        end
      end
      if (clear_start) begin
        assert (clearing_r == '0);
        assert (u_dut.clear_wait_r == '1);
      end else if (u_dut.state_r != 3'd0) begin
        assert (u_dut.clear_wait_r == clearing_r);
      end

      if (report_r) begin
        assert (u_dut.threshold_r == threshold_r);
        assert (u_dut.topk_r == topk_r);
        assert (u_dut.pane_r == pane_r);
        assert (u_dut.skip_r == !scan_r);
        assert (32'(u_dut.issued_r) == 32'(probed_count));
        assert (32'(u_dut.issued_r) == 32'(u_dut.returned_r) + 32'(in_flight) +
                32'(u_dut.result_valid_r));
        assert (32'(returned_r) == 32'(u_dut.returned_r) + 32'(u_dut.result_valid_r));
        assert (above_r <= returned_r);
        assert (u_dut.above_r <= u_dut.returned_r);
        assert (32'(above_r) == 32'(u_dut.above_r) +
                32'(u_dut.result_valid_r &&
                    (u_dut.result_r.estimate >= ESTIMATE_W'(threshold_r))));
        assert ((u_dut.req_r & ~u_dut.present_r) == '0);
        assert (32'(topk_r) <= TOPK_MAX);
        for (int unsigned k = 0; k < PROBE_LATENCY; k++) begin
          assert (!(go_pipe_r[0][k] && go_pipe_r[1][k]));
          if (go_pipe_r[0][k] || go_pipe_r[1][k]) begin
            assert (32'(timer_r) >= k + 3);
          end
        end
        if (u_dut.state_r == ST_PROBE) begin
          assert (clearing_r == '0);
          assert (u_dut.clear_wait_r == '0);
          assert (!clear_start);
        end
        assert ((u_dut.req_r & (u_dut.req_r - 1'b1)) == '0);
        if (u_dut.state_r < ST_FINISH) begin
          assert (!ended_r);
        end
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          assert ((probed_r[b] & ~copy_r[b]) == '0);
          assert ((u_dut.rest_r[b] & (probed_r[b] | ~copy_r[b])) == '0);
          if (u_dut.present_r[b]) begin
            assert (copy_r[b][u_dut.entry_r[b]]);
            assert (!probed_r[b][u_dut.entry_r[b]]);
            assert (!u_dut.rest_r[b][u_dut.entry_r[b]]);
            assert ((copy_r[b] & ~probed_r[b]) ==
                    (u_dut.rest_r[b] | (CANDIDATES'(1) << u_dut.entry_r[b])));
          end else if (u_dut.state_r != ST_PROBE || timer_r != TIMER_W'(1)) begin
            assert ((copy_r[b] & ~probed_r[b]) == u_dut.rest_r[b]);
          end
          if (u_dut.state_r == ST_PROBE && timer_r != TIMER_W'(1)) begin
            assert (u_dut.present_r[b] == ((copy_r[b] & ~probed_r[b]) != '0));
          end
        end
        if (u_dut.state_r == ST_PROBE && timer_r == TIMER_W'(1)) begin
          assert (u_dut.rest_r == copy_r);
          assert (u_dut.present_r == '0);
          assert (u_dut.req_r == '0);
          assert (probed_r == '0);
        end
        if (u_dut.state_r == ST_PROBE && timer_r != TIMER_W'(1)) begin
          assert ((u_dut.req_r == '0) == (u_dut.present_r == '0));
        end
        if (u_dut.state_r != ST_PROBE) begin
          assert (u_dut.rest_r == '0);
          assert (u_dut.present_r == '0);
          assert (u_dut.req_r == '0);
          assert (probed_r == copy_r);
        end
        if (u_dut.state_r >= ST_WRITE) begin
          assert (go_pipe_r == '0);
          assert (!u_dut.result_valid_r);
          assert (u_dut.write_count_r == expected);
          assert (u_dut.out_count_r <= u_dut.write_count_r);
        end else begin
          assert (u_dut.out_count_r == '0);
          assert (written_r == '0);
          assert (!tvalid);
        end
        if (scan_r) begin
          assert (32'(ranked) ==
                  ((32'(u_dut.above_r) < TOPK_MAX) ? 32'(u_dut.above_r) : TOPK_MAX));
          for (int unsigned e = 0; e < TOPK_MAX; e++) begin
            if (u_dut.rank_valid_r[e]) begin
              assert (u_dut.rank_r[e].estimate >= ESTIMATE_W'(threshold_r));
            end
          end
        end else begin
          assert (u_dut.state_r >= ST_WRITE);
          assert (expected == '0);
          assert (u_dut.above_r == '0);
          assert (clearing_r == '0);
          assert (!clear_start);
        end
        if (init_done && clear_start) begin
          assert (scan_r && (u_dut.state_r == ST_SORT));
        end

        // Records written so far and the record in the output register
        if (u_dut.state_r == ST_WRITE) begin
          assert (!ended_r);
          assert (32'(written_r) + 32'(tvalid && !u_dut.tend_r) == 32'(u_dut.out_count_r));
          assert (!tvalid || !u_dut.tend_r);
        end
        if (u_dut.state_r >= ST_FINISH) begin
          assert (written_r == expected);
          assert (u_dut.out_count_r == u_dut.write_count_r);
          assert (ended_r == !tvalid);
          assert (!tvalid || u_dut.tend_r);
        end
        if (tvalid && !u_dut.tend_r) begin
          assert (result_out.kind == HH_KIND_RESULT);
          assert (u_dut.out_count_r != '0);
          assert (32'(result_out.rank) == 32'(u_dut.out_count_r));
          assert (result_out.pane == pane_r);
          for (int unsigned e = 0; e < TOPK_MAX; e++) begin
            if (32'(u_dut.out_count_r) == e + 1) begin
              assert (result_out.estimate == u_dut.rank_r[e].estimate);
              assert (result_out.key == u_dut.rank_r[e].key);
            end
          end
        end
        if (tvalid && u_dut.tend_r) begin
          assert (end_out.kind == HH_KIND_REPORT_END);
          assert (32'(end_out.results) == 32'(expected));
          assert (end_out.above_threshold == 32'(above_r));
          assert (end_out.flags[HH_FLAG_SKIP] == !scan_r);
          assert (end_out.pane == pane_r);
          assert (end_out.threshold == threshold_r);
        end
        for (int unsigned e = 0; e < TOPK_MAX; e++) begin
          if (32'(written_r) == e + 1) begin
            assert (last_estimate_r == u_dut.rank_r[e].estimate);
            assert (last_key_r == u_dut.rank_r[e].key);
          end
        end
      end

      // The sorted array is a run of valid entries in rank order
      for (int unsigned e = 1; e < TOPK_MAX; e++) begin
        if (u_dut.rank_valid_r[e]) begin
          assert (u_dut.rank_valid_r[e-1]);
          assert ({u_dut.rank_r[e-1].estimate, ~u_dut.rank_r[e-1].key} >=
                  {u_dut.rank_r[e].estimate, ~u_dut.rank_r[e].key});
        end
      end
    end
  end

  // Bound the steps of the report in time
  if (CHECK_BOUND) begin : g_steps
    always_comb begin
      if (checking && report_r && scan_r) begin
        assert (ready_r);
        if (probed_count != '0) begin
          assert (last_go_r <= TIMER_W'(PROBE_CYCLES * probed_count + 1));
          assert (last_go_r < timer_r);
        end
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          for (int unsigned k = 0; k < PROBE_LATENCY; k++) begin
            if (go_pipe_r[b][k]) begin
              assert (probed_count != '0);
              assert (32'(timer_r) <= 32'(last_go_r) + k + 1);
            end
          end
          if (clearing_r[b]) begin
            assert (32'(timer_r) == 32'(clear_time_r) + 32'(clear_age_r[b]));
            assert (clear_time_r <= TIMER_W'(PROBE_CYCLES * copied + 3));
          end
        end
        if (u_dut.result_valid_r) begin
          assert (32'(timer_r) <= 32'(last_go_r) + PROBE_LATENCY + 1);
        end
        if (clear_start) begin
          assert (timer_r <= TIMER_W'(PROBE_CYCLES * copied + 3));
        end
        if (u_dut.state_r == ST_PROBE) begin
          if (u_dut.req_r != '0) begin
            for (int unsigned b = 0; b < NUM_BANKS; b++) begin
              if (u_dut.req_r[b]) begin
                assert (32'(timer_r) <= PROBE_CYCLES * 32'(probed_count) + 2 + 32'(wait_r[b]));
              end
            end
          end else if (timer_r != TIMER_W'(1)) begin
            assert (probed_count != '0);
            assert (32'(timer_r) == 32'(last_go_r) + 1);
          end
        end
        if (u_dut.state_r == ST_SORT) begin
          if (probed_count == '0) begin
            assert (timer_r == TIMER_W'(2));
          end else begin
            assert (32'(timer_r) <= 32'(last_go_r) + PROBE_LATENCY + 2);
          end
        end
        if (u_dut.state_r == ST_WRITE) begin
          assert (32'(timer_r) <= PROBE_CYCLES * 32'(copied) + 11 + 32'(u_dut.out_count_r));
        end
        if (u_dut.state_r == ST_FINISH) begin
          assert (32'(timer_r) <= PROBE_CYCLES * 32'(copied) + 12 + 32'(expected) ||
                  (clearing_r != '0));
        end
      end
      if (checking && report_r && !scan_r) begin
        assert (ready_r);
        if (u_dut.state_r == ST_WRITE) begin
          assert (timer_r == TIMER_W'(1));
        end
        if (u_dut.state_r == ST_FINISH) begin
          assert (timer_r == TIMER_W'(2));
        end
      end
    end
  end

  // Reach a full copy, a cut to K results and a skip
  always_comb begin
    if (checking) begin
      cover (done && scan_r && (copied == COUNT_W'(PROBES)));
      cover (done && scan_r && (written_r == COUNT_W'(TOPK_MAX)) && (above_r > written_r));
      cover (done && !scan_r);
    end
  end

  // Reach the bound with a full copy, or a result held by the output
  if (CHECK_BOUND) begin : g_bound_cover
    always_comb begin
      if (checking) begin
        cover (done && scan_r && (copied == COUNT_W'(PROBES)) && (timer_r == bound));
      end
    end
  end else begin : g_hold_cover
    always_comb begin
      if (checking) begin
        cover (stalled_r && tvalid && !i_tready && (result_out.kind == HH_KIND_RESULT));
      end
    end
  end

endmodule
