// Event conservation properties for simulation

module gtw_conservation_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  localparam int unsigned NUM_LANES = 2 * NUM_PORTS,
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1,
  localparam int unsigned CNT_NUM_W = int'(CNT_NUM)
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
  input lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0]         i_upd_counts
);

  localparam logic [1:0] KIND_WATERMARK = 2'd2;

  // Events crossing each boundary in this cycle and since reset
  longint unsigned accepted_now;
  longint unsigned pushed_now;
  longint unsigned exited_now;
  longint unsigned side_now;
  longint unsigned enqueued_now;
  longint unsigned popped_now;
  longint unsigned delivered_now;
  longint unsigned sunk_now;
  longint unsigned accepted;
  longint unsigned pushed;
  longint unsigned exited;
  longint unsigned side;
  longint unsigned enqueued;
  longint unsigned popped;
  longint unsigned delivered;
  longint unsigned sunk;

  // Events held between the boundaries
  longint unsigned port_events  [NUM_PORTS];
  longint unsigned lane_events  [NUM_LANES];
  longint unsigned queue_events [NUM_LANES];
  longint unsigned bank_events  [NUM_BANKS];
  longint unsigned in_port;
  longint unsigned in_lanes;
  longint unsigned in_queues;
  longint unsigned in_xbar;
  longint unsigned in_banks;

  function automatic logic is_event(input logic [RECORD_W-1:0] data);
    in_record_t record;
    record = in_record_t'(data);
    return record_version_ok(record) && record_reserved_ok(record) &&
        ((record.rec_type == REC_TYPE_IMPRESSION) || (record.rec_type == REC_TYPE_CLICK));
  endfunction

  // Events in each port's skid buffer
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_count
    always_comb begin
      port_events[p] = 0;
      for (int unsigned h = 0; h < 2; h++) begin
        if ((g_port[p].u_port_rx.count_r != '0) && g_port[p].u_port_rx.head_r.present[h] &&
            !g_port[p].u_port_rx.head_r.keep_err[h] && is_event(g_port[p].u_port_rx.head_r.data[h])) begin
          port_events[p]++;
        end
        if ((g_port[p].u_port_rx.count_r == 2'd2) && g_port[p].u_port_rx.spare_r.present[h] &&
            !g_port[p].u_port_rx.spare_r.keep_err[h] &&
            is_event(g_port[p].u_port_rx.spare_r.data[h])) begin
          port_events[p]++;
        end
      end
    end
  end

  // Events in each lane's classifier stages and queues
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_count
    always_comb begin
      lane_events[l] = 0;
      if (g_lane[l].u_classifier.s1_valid_r && (g_lane[l].u_classifier.s1_reject_r == '0) &&
          (g_lane[l].u_classifier.s1_record_r.kind != KIND_WATERMARK)) begin
        lane_events[l]++;
      end
      if (g_lane[l].u_classifier.s2_valid_r &&
          (g_lane[l].u_classifier.s2_record_r.kind != KIND_WATERMARK)) begin
        lane_events[l]++;
      end
      if (g_lane[l].u_classifier.s3_valid_r &&
          (g_lane[l].u_classifier.s3_record_r.kind != KIND_WATERMARK)) begin
        lane_events[l]++;
      end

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

  // Events in each bank's stages
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_count
    always_comb begin
      bank_events[b] = 0;
      if (g_bank[b].u_bank.s1_valid_r) begin
        bank_events[b] += longint'(g_bank[b].u_bank.s1_request_r.events);
      end
      if (g_bank[b].u_bank.s2_valid_r) begin
        bank_events[b] += longint'(g_bank[b].u_bank.s2_request_r.events);
      end
      if (g_bank[b].u_bank.s3_valid_r) begin
        bank_events[b] += longint'(g_bank[b].u_bank.s3_events_r);
      end
      if (g_bank[b].u_bank.s4_valid_r) begin
        bank_events[b] += longint'(g_bank[b].u_bank.s4_events_r);
      end
    end
  end

  // Count events at each boundary
  always_comb begin
    accepted_now = 0;
    pushed_now = 0;
    in_port = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (i_s_axis_tvalid[p] && i_s_axis_tready[p] &&
            (i_s_axis_tkeep[p][KEEP_HALF_W*h+:KEEP_HALF_W] == '1) &&
            is_event(i_s_axis_tdata[p][RECORD_W*h+:RECORD_W])) begin
          accepted_now++;
        end
        if (i_rec_push[p][h] && !i_rec_keep_err[p][h] && is_event(i_rec_data[p][h])) begin
          pushed_now++;
        end
      end
      in_port += port_events[p];
    end

    exited_now = longint'(i_cnt_incr[CNT_EVENTS_IN]);
    side_now = longint'(i_cnt_incr[CNT_EVENTS_LATE]) + longint'(i_cnt_incr[CNT_EVENTS_EARLY]);
    sunk_now = longint'(i_cnt_incr[CNT_EVENTS_COUNTED]) + longint'(i_cnt_incr[CNT_EVENTS_SPILLED]);

    enqueued_now = 0;
    popped_now = 0;
    in_lanes = 0;
    in_queues = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_enq_valid[l] && i_enq_ready[l][i_enq_bank[l]]) begin
        enqueued_now++;
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (i_pop[l][b]) begin
          popped_now += longint'(i_head[l][b].impressions) + longint'(i_head[l][b].clicks);
        end
      end
      in_lanes += lane_events[l];
      in_queues += queue_events[l];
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
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted <= 0;
      pushed <= 0;
      exited <= 0;
      side <= 0;
      enqueued <= 0;
      popped <= 0;
      delivered <= 0;
      sunk <= 0;
    end else begin
      accepted <= accepted + accepted_now;
      pushed <= pushed + pushed_now;
      exited <= exited + exited_now;
      side <= side + side_now;
      enqueued <= enqueued + enqueued_now;
      popped <= popped + popped_now;
      delivered <= delivered + delivered_now;
      sunk <= sunk + sunk_now;
    end
  end

  // Events in equal events out plus events held, at every boundary
  a_cons_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accepted - pushed) == in_port);
  a_cons_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pushed - exited) == in_lanes);
  a_cons_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exited_now == (enqueued_now + side_now));
  a_cons_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enqueued - popped) == in_queues);
  a_cons_xbar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (popped - delivered) == in_xbar);
  a_cons_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (delivered - sunk) == in_banks);

  // Accepted equals counted, late, early and spilled events plus those in flight
  a_cons_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted == (sunk + side + in_port + in_lanes + in_queues + in_xbar + in_banks));

endmodule

bind gtw_top gtw_conservation_props #(
  .NUM_PORTS  (NUM_PORTS),
  .NUM_BANKS  (NUM_BANKS),
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_conservation_props (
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
  .i_upd_counts   (upd_counts)
);
