// Heavy-hitter engine conservation properties for simulation

module gtw_hh_conservation_props
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  localparam int unsigned NUM_LANES = 2 * NUM_PORTS,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
  localparam int unsigned CNT_NUM_W = int'(HH_CNT_NUM)
) (
  input logic                                                i_clk,
  input logic                                                i_rst_n,
  input logic         [NUM_PORTS-1:0][BEAT_W-1:0]            i_s_axis_tdata,
  input logic         [NUM_PORTS-1:0][BEAT_W/8-1:0]          i_s_axis_tkeep,
  input logic         [NUM_PORTS-1:0]                        i_s_axis_tvalid,
  input logic         [NUM_PORTS-1:0]                        i_s_axis_tready,
  input logic         [NUM_PORTS-1:0][1:0]                   i_rec_push,
  input logic         [NUM_PORTS-1:0][1:0][RECORD_W-1:0]     i_rec_data,
  input logic         [NUM_PORTS-1:0][1:0]                   i_rec_keep_err,
  input logic         [CNT_NUM_W-1:0][CNT_INCR_W-1:0]        i_cnt_incr,
  input logic         [NUM_LANES-1:0]                        i_enq_valid,
  input logic         [NUM_LANES-1:0][BANK_BITS-1:0]         i_enq_bank,
  input logic         [NUM_LANES-1:0][NUM_BANKS-1:0]         i_enq_ready,
  input logic         [NUM_LANES-1:0][NUM_BANKS-1:0]         i_pop,
  input queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0]         i_head,
  input logic         [NUM_BANKS-1:0]                        i_upd_valid,
  input logic         [NUM_BANKS-1:0][NUM_LANES-1:0]         i_upd_mask,
  input lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0]         i_upd_counts,
  input logic         [NUM_LANES-1:0]                        i_wm_pop
);

  localparam logic [1:0] KIND_WATERMARK = 2'd2;

  // Events and records crossing each boundary in this cycle and since reset
  longint unsigned accepted_now;
  longint unsigned pushed_now;
  longint unsigned exited_now;
  longint unsigned dropped_now;
  longint unsigned enqueued_now;
  longint unsigned popped_now;
  longint unsigned delivered_now;
  longint unsigned counted_now;
  longint unsigned records_now;
  longint unsigned records_pushed_now;
  longint unsigned rejected_now;
  longint unsigned ignored_now;
  longint unsigned marks_queued_now;
  longint unsigned marks_taken_now;
  longint unsigned marks_done_now;
  longint unsigned accepted;
  longint unsigned pushed;
  longint unsigned exited;
  longint unsigned dropped;
  longint unsigned enqueued;
  longint unsigned popped;
  longint unsigned delivered;
  longint unsigned counted;
  longint unsigned records;
  longint unsigned records_pushed;
  longint unsigned rejected;
  longint unsigned ignored;
  longint unsigned marks_queued;
  longint unsigned marks_taken;
  longint unsigned marks_done;

  // Events and records held between the boundaries
  longint unsigned port_events   [NUM_PORTS];
  longint unsigned port_records  [NUM_PORTS];
  longint unsigned lane_events   [NUM_LANES];
  longint unsigned lane_records  [NUM_LANES];
  longint unsigned queue_events  [NUM_LANES];
  longint unsigned fifo_marks    [NUM_LANES];
  logic            marks_pushed  [NUM_LANES];
  longint unsigned bank_events   [NUM_BANKS];
  longint unsigned in_port;
  longint unsigned in_lanes;
  longint unsigned in_queues;
  longint unsigned in_xbar;
  longint unsigned in_banks;
  longint unsigned records_in_port;
  longint unsigned records_in_lanes;
  longint unsigned marks_in_fifos;
  longint unsigned marks_in_tracker;

  function automatic logic is_event(input logic [RECORD_W-1:0] data);
    in_record_t record;
    record = in_record_t'(data);
    return record_version_ok(record) && record_reserved_ok(record) &&
        ((record.rec_type == REC_TYPE_IMPRESSION) || (record.rec_type == REC_TYPE_CLICK));
  endfunction

  // Events and records in each port's skid buffer
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_count
    always_comb begin
      port_events[p] = 0;
      port_records[p] = 0;
      for (int unsigned h = 0; h < 2; h++) begin
        if ((g_port[p].u_port_rx.count_r != '0) && g_port[p].u_port_rx.head_r.present[h]) begin
          port_records[p]++;
          if (!g_port[p].u_port_rx.head_r.keep_err[h] && is_event(g_port[p].u_port_rx.head_r.data[h])) begin
            port_events[p]++;
          end
        end
        if ((g_port[p].u_port_rx.count_r == 2'd2) && g_port[p].u_port_rx.spare_r.present[h]) begin
          port_records[p]++;
          if (!g_port[p].u_port_rx.spare_r.keep_err[h] &&
              is_event(g_port[p].u_port_rx.spare_r.data[h])) begin
            port_events[p]++;
          end
        end
      end
    end
  end

  // Events and records in each lane's classifier stages, watermark FIFO and queues
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_count
    always_comb begin
      lane_events[l] = 0;
      lane_records[l] = 0;
      if (g_lane[l].u_classifier.s1_valid_r) begin
        lane_records[l]++;
        if ((g_lane[l].u_classifier.s1_reject_r == '0) &&
            (g_lane[l].u_classifier.s1_record_r.kind != KIND_WATERMARK)) begin
          lane_events[l]++;
        end
      end
      if (g_lane[l].u_classifier.s2_valid_r) begin
        lane_records[l]++;
        if (g_lane[l].u_classifier.s2_record_r.kind != KIND_WATERMARK) begin
          lane_events[l]++;
        end
      end
      if (g_lane[l].u_classifier.s3_valid_r) begin
        lane_records[l]++;
        if (g_lane[l].u_classifier.s3_record_r.kind != KIND_WATERMARK) begin
          lane_events[l]++;
        end
      end
      fifo_marks[l] = longint'(g_lane[l].u_classifier.u_wm_fifo.count_r);
      marks_pushed[l] = g_lane[l].u_classifier.wm_push;

      queue_events[l] = 0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
          if (g_lane[l].u_queues.used_r[b][s]) begin
            queue_events[l] += longint'(g_lane[l].u_queues.slots_r[b][s].impressions) +
                longint'(g_lane[l].u_queues.slots_r[b][s].clicks);
          end
        end
      end
    end
  end

  // Events in the first stage of each sketch bank, where they are counted
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_count
    always_comb begin
      bank_events[b] = 0;
      if (g_bank[b].u_bank.s1_valid_r && (g_bank[b].u_bank.s1_tag_r.kind == 0)) begin
        bank_events[b] = longint'(g_bank[b].u_bank.s1_events_r);
      end
    end
  end

  // Count events and records at each boundary
  always_comb begin
    accepted_now = 0;
    pushed_now = 0;
    records_now = 0;
    records_pushed_now = 0;
    in_port = 0;
    records_in_port = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (i_s_axis_tvalid[p] && i_s_axis_tready[p] &&
            (i_s_axis_tkeep[p][KEEP_HALF_W*h+:KEEP_HALF_W] != '0)) begin
          records_now++;
          if ((i_s_axis_tkeep[p][KEEP_HALF_W*h+:KEEP_HALF_W] == '1) &&
              is_event(i_s_axis_tdata[p][RECORD_W*h+:RECORD_W])) begin
            accepted_now++;
          end
        end
        if (i_rec_push[p][h]) begin
          records_pushed_now++;
          if (!i_rec_keep_err[p][h] && is_event(i_rec_data[p][h])) begin
            pushed_now++;
          end
        end
      end
      in_port += port_events[p];
      records_in_port += port_records[p];
    end

    exited_now = longint'(i_cnt_incr[HH_CNT_EVENTS_IN]);
    dropped_now = longint'(i_cnt_incr[HH_CNT_EVENTS_LATE]) + longint'(i_cnt_incr[HH_CNT_EVENTS_EARLY]);
    counted_now = longint'(i_cnt_incr[HH_CNT_EVENTS_COUNTED]);
    rejected_now = longint'(i_cnt_incr[HH_CNT_REJECT_VERSION]) +
        longint'(i_cnt_incr[HH_CNT_REJECT_TYPE]) + longint'(i_cnt_incr[HH_CNT_REJECT_RESERVED]) +
        longint'(i_cnt_incr[HH_CNT_REJECT_KEEP]);
    ignored_now = longint'(i_cnt_incr[HH_CNT_WM_IGNORED]);
    marks_done_now = longint'(i_cnt_incr[HH_CNT_WM_ACCEPTED]) +
        longint'(i_cnt_incr[HH_CNT_WM_REGRESSED]);

    enqueued_now = 0;
    popped_now = 0;
    marks_queued_now = 0;
    marks_taken_now = 0;
    in_lanes = 0;
    records_in_lanes = 0;
    in_queues = 0;
    marks_in_fifos = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_enq_valid[l] && i_enq_ready[l][i_enq_bank[l]]) begin
        enqueued_now++;
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (i_pop[l][b]) begin
          popped_now += longint'(i_head[l][b].impressions) + longint'(i_head[l][b].clicks);
        end
      end
      marks_queued_now += longint'(marks_pushed[l]);
      marks_taken_now += longint'(i_wm_pop[l]);
      in_lanes += lane_events[l];
      records_in_lanes += lane_records[l];
      in_queues += queue_events[l];
      marks_in_fifos += fifo_marks[l];
    end

    delivered_now = 0;
    in_banks = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_upd_valid[b] && i_upd_mask[b][l]) begin
          delivered_now += longint'(i_upd_counts[b][l].impressions) +
              longint'(i_upd_counts[b][l].clicks);
        end
      end
      in_banks += bank_events[b];
    end
    in_xbar = delivered_now;

    // A popped watermark is judged in the next cycle and counted in the one after
    marks_in_tracker = longint'(u_wm_tracker.pick_valid_r) + longint'(u_wm_tracker.cnt_accepted_r) +
        longint'(u_wm_tracker.cnt_regressed_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted <= 0;
      pushed <= 0;
      exited <= 0;
      dropped <= 0;
      enqueued <= 0;
      popped <= 0;
      delivered <= 0;
      counted <= 0;
      records <= 0;
      records_pushed <= 0;
      rejected <= 0;
      ignored <= 0;
      marks_queued <= 0;
      marks_taken <= 0;
      marks_done <= 0;
    end else begin
      accepted <= accepted + accepted_now;
      pushed <= pushed + pushed_now;
      exited <= exited + exited_now;
      dropped <= dropped + dropped_now;
      enqueued <= enqueued + enqueued_now;
      popped <= popped + popped_now;
      delivered <= delivered + delivered_now;
      counted <= counted + counted_now;
      records <= records + records_now;
      records_pushed <= records_pushed + records_pushed_now;
      rejected <= rejected + rejected_now;
      ignored <= ignored + ignored_now;
      marks_queued <= marks_queued + marks_queued_now;
      marks_taken <= marks_taken + marks_taken_now;
      marks_done <= marks_done + marks_done_now;
    end
  end

  // An enable from idle needs the tracker quiet, so a restart never meets a picked watermark
  a_restart_without_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(u_wm_tracker.i_restart && u_wm_tracker.pick_valid_r));

  // Events in equal events out plus events held, at every boundary
  a_hh_cons_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accepted - pushed) == in_port);
  a_hh_cons_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pushed - exited) == in_lanes);
  a_hh_cons_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exited_now == (enqueued_now + dropped_now));
  a_hh_cons_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enqueued - popped) == in_queues);
  a_hh_cons_xbar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (popped - delivered) == in_xbar);
  a_hh_cons_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (delivered - counted) == in_banks);

  // Records in equal records out plus records held, at every boundary
  a_hh_records_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (records - records_pushed) == records_in_port);
  a_hh_records_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (records_pushed - exited - rejected - ignored - marks_queued) == records_in_lanes);
  a_hh_marks_fifos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (marks_queued - marks_taken) == marks_in_fifos);
  a_hh_marks_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (marks_taken - marks_done) == marks_in_tracker);

  // Events accepted equal counted, late and early events plus those in flight, and records
  // accepted equal events in, rejected records and watermarks plus those in flight
  a_hh_cons_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted == (counted + dropped + in_port + in_lanes + in_queues + in_xbar + in_banks));
  a_hh_records_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      records == (exited + rejected + ignored + marks_done + records_in_port + records_in_lanes +
                  marks_in_fifos + marks_in_tracker));

endmodule

bind gtw_hh_top gtw_hh_conservation_props #(
  .NUM_PORTS  (NUM_PORTS),
  .NUM_BANKS  (NUM_BANKS),
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_hh_conservation_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_s_axis_tdata (i_s_axis_tdata),
  .i_s_axis_tkeep (i_s_axis_tkeep),
  .i_s_axis_tvalid(i_s_axis_tvalid),
  .i_s_axis_tready(o_s_axis_tready),
  .i_rec_push     (rec_push),
  .i_rec_data     (rec_data),
  .i_rec_keep_err (rec_keep_err),
  .i_cnt_incr     (cnt_incr),
  .i_enq_valid    (enq_valid),
  .i_enq_bank     (enq_bank),
  .i_enq_ready    (enq_ready),
  .i_pop          (pop),
  .i_head         (head),
  .i_upd_valid    (upd_valid),
  .i_upd_mask     (upd_mask),
  .i_upd_counts   (upd_counts),
  .i_wm_pop       (wm_pop)
);
