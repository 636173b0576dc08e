// Event and record conservation in the heavy-hitter engine

// A lemma is asserted by the task that proves its group, and assumed by the tasks that prove the
// sums from the lemmas of both groups.
`define GTW_LEMMA(expr) if (PROVE >= 2) assume (expr); else if (PROVE == 0) assert (expr);
`define GTW_MARK_LEMMA(expr) if (PROVE >= 2) assume (expr); else if (PROVE == 1) assert (expr);
`define GTW_SUM(expr) if (PROVE == 3) assume (expr); else if (PROVE == 2) assert (expr);

module gtw_hh_conservation_fv
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned PROVE = 0,
  localparam int unsigned NUM_PORTS = 1,
  localparam int unsigned NUM_LANES = 2,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned QUEUE_DEPTH = 2,
  localparam int unsigned WM_FIFO_DEPTH = 2,
  localparam int unsigned AXIL_ADDR_W = 12
) (
  input logic                               i_clk,
  input logic                               i_rst_n,
  input logic [NUM_PORTS-1:0][BEAT_W-1:0]   i_s_axis_tdata,
  input logic [NUM_PORTS-1:0][BEAT_W/8-1:0] i_s_axis_tkeep,
  input logic [NUM_PORTS-1:0]               i_s_axis_tlast,
  input logic [NUM_PORTS-1:0]               i_s_axis_tvalid,
  input logic                               i_m_axis_tready,
  input logic [AXIL_ADDR_W-1:0]             i_s_axil_awaddr,
  input logic                               i_s_axil_awvalid,
  input logic [31:0]                        i_s_axil_wdata,
  input logic [3:0]                         i_s_axil_wstrb,
  input logic                               i_s_axil_wvalid,
  input logic                               i_s_axil_bready,
  input logic [AXIL_ADDR_W-1:0]             i_s_axil_araddr,
  input logic                               i_s_axil_arvalid,
  input logic                               i_s_axil_rready
);

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WM_PTR_W = $clog2(WM_FIFO_DEPTH);
  localparam int unsigned WM_COUNT_W = $clog2(WM_FIFO_DEPTH + 1);
  localparam int unsigned BALANCE_W = 10;
  localparam int unsigned SKID_DEPTH = 2;
  localparam logic [1:0] KIND_WATERMARK = 2'd2;
  localparam logic [2:0] REJECT_LAST = 3'd4;
  localparam logic [1:0] OP_UPDATE = 2'd0;

  logic                     first_r = 1'b1;
  logic                     checking;

  // Outputs of the engine, unused here
  logic [NUM_PORTS-1:0]     s_axis_tready;
  logic [OUT_W-1:0]         m_axis_tdata;
  logic [OUT_W/8-1:0]       m_axis_tkeep;
  logic                     m_axis_tlast;
  logic                     m_axis_tvalid;
  logic                     s_axil_awready;
  logic                     s_axil_wready;
  logic [1:0]               s_axil_bresp;
  logic                     s_axil_bvalid;
  logic                     s_axil_arready;
  logic [31:0]              s_axil_rdata;
  logic [1:0]               s_axil_rresp;
  logic                     s_axil_rvalid;

  // Events crossing each boundary in this cycle
  logic [BALANCE_W-1:0]     accepted_now;
  logic [BALANCE_W-1:0]     pushed_now;
  logic [BALANCE_W-1:0]     exited_now;
  logic [BALANCE_W-1:0]     dropped_now;
  logic [BALANCE_W-1:0]     enqueued_now;
  logic [BALANCE_W-1:0]     popped_now;
  logic [BALANCE_W-1:0]     delivered_now;
  logic [BALANCE_W-1:0]     counted_now;

  // Records crossing each boundary in this cycle
  logic [BALANCE_W-1:0]     records_now;
  logic [BALANCE_W-1:0]     records_pushed_now;
  logic [BALANCE_W-1:0]     rejected_now;
  logic [BALANCE_W-1:0]     ignored_now;
  logic [BALANCE_W-1:0]     marks_queued_now;
  logic [BALANCE_W-1:0]     marks_taken_now;
  logic [BALANCE_W-1:0]     marks_done_now;

  // Events and records that have crossed each boundary since reset
  logic [BALANCE_W-1:0]     accepted_r;
  logic [BALANCE_W-1:0]     pushed_r;
  logic [BALANCE_W-1:0]     exited_r;
  logic [BALANCE_W-1:0]     dropped_r;
  logic [BALANCE_W-1:0]     enqueued_r;
  logic [BALANCE_W-1:0]     popped_r;
  logic [BALANCE_W-1:0]     delivered_r;
  logic [BALANCE_W-1:0]     counted_r;
  logic [BALANCE_W-1:0]     records_r;
  logic [BALANCE_W-1:0]     records_pushed_r;
  logic [BALANCE_W-1:0]     rejected_r;
  logic [BALANCE_W-1:0]     ignored_r;
  logic [BALANCE_W-1:0]     marks_queued_r;
  logic [BALANCE_W-1:0]     marks_taken_r;
  logic [BALANCE_W-1:0]     marks_done_r;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BALANCE_W-1:0] queue_enqueued_r;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BALANCE_W-1:0] queue_popped_r;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] fifo_pushed_r;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] fifo_popped_r;
  logic [BALANCE_W-1:0]     queues_enqueued;
  logic [BALANCE_W-1:0]     queues_popped;
  logic [BALANCE_W-1:0]     fifos_pushed;
  logic [BALANCE_W-1:0]     fifos_popped;

  // Events and records held between the boundaries
  logic [BALANCE_W-1:0]     in_port;
  logic [BALANCE_W-1:0]     in_lanes;
  logic [BALANCE_W-1:0]     in_queues;
  logic [BALANCE_W-1:0]     in_xbar;
  logic [BALANCE_W-1:0]     in_banks;
  logic [BALANCE_W-1:0]     records_in_port;
  logic [BALANCE_W-1:0]     records_in_lanes;
  logic [BALANCE_W-1:0]     marks_in_fifos;
  logic [BALANCE_W-1:0]     marks_in_tracker;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] lane_events;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] lane_records;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] fifo_marks;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BALANCE_W-1:0] queue_events;
  logic [NUM_BANKS-1:0][BALANCE_W-1:0] xbar_events;
  logic [NUM_BANKS-1:0][BALANCE_W-1:0] bank_events;

  // A record half that the classifier will count as an event
  function automatic logic is_event(input logic [RECORD_W-1:0] data);
    in_record_t record;
    record = in_record_t'(data);
    return record_version_ok(record) && record_reserved_ok(record) &&
        ((record.rec_type == REC_TYPE_IMPRESSION) || (record.rec_type == REC_TYPE_CLICK));
  endfunction

  function automatic logic [BALANCE_W-1:0] records(input logic [1:0] impressions,
                                                   input logic [1:0] clicks);
    return BALANCE_W'(impressions) + BALANCE_W'(clicks);
  endfunction

  gtw_hh_formal_top u_formal (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_axis_tdata   (i_s_axis_tdata),
    .i_s_axis_tkeep   (i_s_axis_tkeep),
    .i_s_axis_tlast   (i_s_axis_tlast),
    .i_s_axis_tvalid  (i_s_axis_tvalid),
    .o_s_axis_tready  (s_axis_tready),
    .o_m_axis_tdata   (m_axis_tdata),
    .o_m_axis_tkeep   (m_axis_tkeep),
    .o_m_axis_tlast   (m_axis_tlast),
    .o_m_axis_tvalid  (m_axis_tvalid),
    .i_m_axis_tready  (i_m_axis_tready),
    .i_s_axil_awaddr  (i_s_axil_awaddr),
    .i_s_axil_awvalid (i_s_axil_awvalid),
    .o_s_axil_awready (s_axil_awready),
    .i_s_axil_wdata   (i_s_axil_wdata),
    .i_s_axil_wstrb   (i_s_axil_wstrb),
    .i_s_axil_wvalid  (i_s_axil_wvalid),
    .o_s_axil_wready  (s_axil_wready),
    .o_s_axil_bresp   (s_axil_bresp),
    .o_s_axil_bvalid  (s_axil_bvalid),
    .i_s_axil_bready  (i_s_axil_bready),
    .i_s_axil_araddr  (i_s_axil_araddr),
    .i_s_axil_arvalid (i_s_axil_arvalid),
    .o_s_axil_arready (s_axil_arready),
    .o_s_axil_rdata   (s_axil_rdata),
    .o_s_axil_rresp   (s_axil_rresp),
    .o_s_axil_rvalid  (s_axil_rvalid),
    .i_s_axil_rready  (i_s_axil_rready)
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = i_rst_n && !first_r;

  // Count events and records at each boundary, taking counted, dropped, rejected and watermark
  // records from the increments that the registers add up
  always_comb begin
    accepted_now = '0;
    pushed_now = '0;
    records_now = '0;
    records_pushed_now = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (i_s_axis_tvalid[0] && s_axis_tready[0] &&
          (i_s_axis_tkeep[0][KEEP_HALF_W*h+:KEEP_HALF_W] != '0)) begin
        records_now += 1'b1;
        if ((i_s_axis_tkeep[0][KEEP_HALF_W*h+:KEEP_HALF_W] == '1) &&
            is_event(i_s_axis_tdata[0][RECORD_W*h+:RECORD_W])) begin
          accepted_now += 1'b1;
        end
      end
      if (u_formal.u_top.rec_push[0][h]) begin
        records_pushed_now += 1'b1;
        if (!u_formal.u_top.rec_keep_err[0][h] && is_event(u_formal.u_top.rec_data[0][h])) begin
          pushed_now += 1'b1;
        end
      end
    end

    exited_now = BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_EVENTS_IN]);
    dropped_now = BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_EVENTS_LATE]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_EVENTS_EARLY]);
    counted_now = BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_EVENTS_COUNTED]);
    rejected_now = BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_REJECT_VERSION]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_REJECT_TYPE]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_REJECT_RESERVED]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_REJECT_KEEP]);
    ignored_now = BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_WM_IGNORED]);
    marks_done_now = BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_WM_ACCEPTED]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[HH_CNT_WM_REGRESSED]);

    enqueued_now = '0;
    popped_now = '0;
    marks_queued_now = '0;
    marks_taken_now = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (u_formal.u_top.enq_valid[l] && u_formal.u_top.enq_ready[l][u_formal.u_top.enq_bank[l]]) begin
        enqueued_now += 1'b1;
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (u_formal.u_top.pop[l][b]) begin
          popped_now += records(u_formal.u_top.head[l][b].impressions,
                                u_formal.u_top.head[l][b].clicks);
        end
      end
      if (u_formal.u_top.wm_pop[l]) begin
        marks_taken_now += 1'b1;
      end
    end
    if (u_formal.u_top.g_lane[0].u_classifier.wm_push) begin
      marks_queued_now += 1'b1;
    end
    if (u_formal.u_top.g_lane[1].u_classifier.wm_push) begin
      marks_queued_now += 1'b1;
    end

    delivered_now = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (u_formal.u_top.upd_valid[b] && u_formal.u_top.upd_mask[b][l]) begin
          delivered_now += records(u_formal.u_top.upd_counts[b][l].impressions,
                                   u_formal.u_top.upd_counts[b][l].clicks);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      pushed_r <= '0;
      exited_r <= '0;
      dropped_r <= '0;
      enqueued_r <= '0;
      popped_r <= '0;
      delivered_r <= '0;
      counted_r <= '0;
      records_r <= '0;
      records_pushed_r <= '0;
      rejected_r <= '0;
      ignored_r <= '0;
      marks_queued_r <= '0;
      marks_taken_r <= '0;
      marks_done_r <= '0;
    end else begin
      accepted_r <= accepted_r + accepted_now;
      pushed_r <= pushed_r + pushed_now;
      exited_r <= exited_r + exited_now;
      dropped_r <= dropped_r + dropped_now;
      enqueued_r <= enqueued_r + enqueued_now;
      popped_r <= popped_r + popped_now;
      delivered_r <= delivered_r + delivered_now;
      counted_r <= counted_r + counted_now;
      records_r <= records_r + records_now;
      records_pushed_r <= records_pushed_r + records_pushed_now;
      rejected_r <= rejected_r + rejected_now;
      ignored_r <= ignored_r + ignored_now;
      marks_queued_r <= marks_queued_r + marks_queued_now;
      marks_taken_r <= marks_taken_r + marks_taken_now;
      marks_done_r <= marks_done_r + marks_done_now;
    end
  end

  // Events and records in the skid buffer of the port
  always_comb begin
    in_port = '0;
    records_in_port = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if ((u_formal.u_top.g_port[0].u_port_rx.count_r != '0) &&
          u_formal.u_top.g_port[0].u_port_rx.head_r.present[h]) begin
        records_in_port += 1'b1;
        if (!u_formal.u_top.g_port[0].u_port_rx.head_r.keep_err[h] &&
            is_event(u_formal.u_top.g_port[0].u_port_rx.head_r.data[h])) begin
          in_port += 1'b1;
        end
      end
      if ((u_formal.u_top.g_port[0].u_port_rx.count_r == 2'(SKID_DEPTH)) &&
          u_formal.u_top.g_port[0].u_port_rx.spare_r.present[h]) begin
        records_in_port += 1'b1;
        if (!u_formal.u_top.g_port[0].u_port_rx.spare_r.keep_err[h] &&
            is_event(u_formal.u_top.g_port[0].u_port_rx.spare_r.data[h])) begin
          in_port += 1'b1;
        end
      end
    end
  end

  // Events and records in the classifier stages, the watermark FIFOs and every queue
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [WM_PTR_W-1:0]   fifo_rd_ptr;
    logic [WM_PTR_W-1:0]   fifo_wr_ptr;
    logic [WM_COUNT_W-1:0] fifo_count;

    assign fifo_rd_ptr = u_formal.u_top.g_lane[l].u_classifier.u_wm_fifo.rd_ptr_r;
    assign fifo_wr_ptr = u_formal.u_top.g_lane[l].u_classifier.u_wm_fifo.wr_ptr_r;
    assign fifo_count = u_formal.u_top.g_lane[l].u_classifier.u_wm_fifo.count_r;

    always_comb begin
      lane_events[l] = '0;
      lane_records[l] = '0;
      if (u_formal.u_top.g_lane[l].u_classifier.s1_valid_r) begin
        lane_records[l] += 1'b1;
        if ((u_formal.u_top.g_lane[l].u_classifier.s1_reject_r == '0) &&
            (u_formal.u_top.g_lane[l].u_classifier.s1_record_r.kind != KIND_WATERMARK)) begin
          lane_events[l] += 1'b1;
        end
      end
      if (u_formal.u_top.g_lane[l].u_classifier.s2_valid_r) begin
        lane_records[l] += 1'b1;
        if (u_formal.u_top.g_lane[l].u_classifier.s2_record_r.kind != KIND_WATERMARK) begin
          lane_events[l] += 1'b1;
        end
      end
      if (u_formal.u_top.g_lane[l].u_classifier.s3_valid_r) begin
        lane_records[l] += 1'b1;
        if (u_formal.u_top.g_lane[l].u_classifier.s3_record_r.kind != KIND_WATERMARK) begin
          lane_events[l] += 1'b1;
        end
      end
      fifo_marks[l] = BALANCE_W'(fifo_count);
    end

    // Count watermarks in and out of this lane's FIFO
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fifo_pushed_r[l] <= '0;
        fifo_popped_r[l] <= '0;
      end else begin
        if (u_formal.u_top.g_lane[l].u_classifier.wm_push) begin
          fifo_pushed_r[l] <= fifo_pushed_r[l] + 1'b1;
        end
        if (u_formal.u_top.wm_pop[l]) begin
          fifo_popped_r[l] <= fifo_popped_r[l] + 1'b1;
        end
      end
    end

    // Stages hold known record kinds, stage 1 no exclusion from the tied input, and the FIFO holds
    // what entered it less what left
    always_comb begin
      if (checking) begin
        if (u_formal.u_top.g_lane[l].u_classifier.s1_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_record_r.kind <= KIND_WATERMARK)
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_reject_r <= REJECT_LAST)
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_exclude_r == '0)
        end
        if (u_formal.u_top.g_lane[l].u_classifier.s2_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s2_record_r.kind <= KIND_WATERMARK)
        end
        if (u_formal.u_top.g_lane[l].u_classifier.s3_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s3_record_r.kind <= KIND_WATERMARK)
        end
        `GTW_LEMMA(fifo_count <= WM_COUNT_W'(WM_FIFO_DEPTH))
        `GTW_LEMMA(fifo_wr_ptr == WM_PTR_W'(fifo_rd_ptr + WM_PTR_W'(fifo_count)))
        `GTW_LEMMA(BALANCE_W'(fifo_pushed_r[l] - fifo_popped_r[l]) == fifo_marks[l])
      end
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
      logic [PTR_W-1:0]           rd_ptr;
      logic [PTR_W-1:0]           wr_ptr;
      logic [PTR_W-1:0]           tail_ptr;
      logic [OCC_W-1:0]           occupancy;
      logic [QUEUE_DEPTH-1:0]     used;
      queue_entry_t               tail;

      assign rd_ptr = u_formal.u_top.g_lane[l].u_queues.rd_ptr_r[b];
      assign wr_ptr = u_formal.u_top.g_lane[l].u_queues.wr_ptr_r[b];
      assign tail_ptr = wr_ptr - 1'b1;
      assign occupancy = u_formal.u_top.g_lane[l].u_queues.occ_r[b];
      assign used = u_formal.u_top.g_lane[l].u_queues.used_r[b];
      assign tail = u_formal.u_top.g_lane[l].u_queues.slots_r[b][tail_ptr];

      // Count records in and out of this queue
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          queue_enqueued_r[l][b] <= '0;
          queue_popped_r[l][b] <= '0;
        end else begin
          if (u_formal.u_top.enq_valid[l] && (u_formal.u_top.enq_bank[l] == 1'(b)) &&
              u_formal.u_top.enq_ready[l][b]) begin
            queue_enqueued_r[l][b] <= queue_enqueued_r[l][b] + 1'b1;
          end
          if (u_formal.u_top.pop[l][b]) begin
            queue_popped_r[l][b] <= queue_popped_r[l][b] +
                records(u_formal.u_top.head[l][b].impressions, u_formal.u_top.head[l][b].clicks);
          end
        end
      end

      always_comb begin
        queue_events[l][b] = '0;
        for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
          if (used[s]) begin
            queue_events[l][b] += records(u_formal.u_top.g_lane[l].u_queues.slots_r[b][s].impressions,
                                          u_formal.u_top.g_lane[l].u_queues.slots_r[b][s].clicks);
          end
        end
      end

      // Records enqueued equal records popped plus records held, for each queue
      always_comb begin
        if (checking) begin
          `GTW_LEMMA(BALANCE_W'(queue_enqueued_r[l][b] - queue_popped_r[l][b]) == queue_events[l][b])

          // Slots in use lie between the pointers, and the tail is the lane's last record
          `GTW_LEMMA(occupancy <= OCC_W'(QUEUE_DEPTH))
          `GTW_LEMMA(wr_ptr == PTR_W'(rd_ptr + PTR_W'(occupancy)))
          for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
            `GTW_LEMMA(used[s] == (OCC_W'(PTR_W'(PTR_W'(s) - rd_ptr)) < occupancy))
          end
          if (u_formal.u_top.g_lane[l].u_queues.prev_valid_r &&
              u_formal.u_top.g_lane[l].u_queues.prev_single_r &&
              (u_formal.u_top.g_lane[l].u_queues.prev_bank_r == 1'(b)) && (occupancy != '0)) begin
            `GTW_LEMMA(tail.impressions == u_formal.u_top.g_lane[l].u_queues.prev_counts_r.impressions)
            `GTW_LEMMA(tail.clicks == u_formal.u_top.g_lane[l].u_queues.prev_counts_r.clicks)
            `GTW_LEMMA(records(tail.impressions, tail.clicks) == BALANCE_W'(1))
          end
        end
      end
    end
  end

  // Events in the update registers of the crossbar and in the first stage of each sketch bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_comb begin
      xbar_events[b] = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (u_formal.u_top.upd_valid[b] && u_formal.u_top.upd_mask[b][l]) begin
          xbar_events[b] += records(u_formal.u_top.upd_counts[b][l].impressions,
                                    u_formal.u_top.upd_counts[b][l].clicks);
        end
      end

      bank_events[b] = '0;
      if (u_formal.u_top.g_bank[b].u_bank.s1_valid_r &&
          (u_formal.u_top.g_bank[b].u_bank.s1_tag_r.kind == OP_UPDATE)) begin
        bank_events[b] = BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s1_events_r);
      end
    end
  end

  always_comb begin
    in_lanes = '0;
    records_in_lanes = '0;
    marks_in_fifos = '0;
    in_queues = '0;
    queues_enqueued = '0;
    queues_popped = '0;
    fifos_pushed = '0;
    fifos_popped = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      in_lanes += lane_events[l];
      records_in_lanes += lane_records[l];
      marks_in_fifos += fifo_marks[l];
      fifos_pushed += fifo_pushed_r[l];
      fifos_popped += fifo_popped_r[l];
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        in_queues += queue_events[l][b];
        queues_enqueued += queue_enqueued_r[l][b];
        queues_popped += queue_popped_r[l][b];
      end
    end
    in_xbar = '0;
    in_banks = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      in_xbar += xbar_events[b];
      in_banks += bank_events[b];
    end

    // A popped watermark is judged in the next cycle and counted in the one after
    marks_in_tracker = BALANCE_W'(u_formal.u_top.u_wm_tracker.pick_valid_r) +
        BALANCE_W'(u_formal.u_top.u_wm_tracker.cnt_accepted_r) +
        BALANCE_W'(u_formal.u_top.u_wm_tracker.cnt_regressed_r);
  end

  // Events and records in equal those out plus those held, at every boundary
  always_comb begin
    if (checking) begin
      `GTW_LEMMA(BALANCE_W'(accepted_r - pushed_r) == in_port)
      `GTW_LEMMA(BALANCE_W'(pushed_r - exited_r) == in_lanes)
      `GTW_LEMMA(exited_now == enqueued_now + dropped_now)
      `GTW_LEMMA(exited_r == enqueued_r + dropped_r)
      `GTW_LEMMA(BALANCE_W'(popped_r - delivered_r) == in_xbar)
      `GTW_LEMMA(BALANCE_W'(delivered_r - counted_r) == in_banks)

      `GTW_LEMMA(BALANCE_W'(records_r - records_pushed_r) == records_in_port)
      `GTW_LEMMA(BALANCE_W'(records_pushed_r - exited_r - rejected_r - ignored_r - marks_queued_r) ==
                 records_in_lanes)

      // Tie the counts of the whole engine to those of its queues and FIFOs
      `GTW_LEMMA(enqueued_r == queues_enqueued)
      `GTW_LEMMA(popped_r == queues_popped)
      `GTW_LEMMA(marks_queued_r == fifos_pushed)
      `GTW_LEMMA(marks_taken_r == fifos_popped)

      // The port holds at most its skid buffer and is ready only with room
      `GTW_LEMMA(u_formal.u_top.g_port[0].u_port_rx.count_r <= 2'(SKID_DEPTH))
      if (u_formal.u_top.g_port[0].u_port_rx.tready_r) begin
        `GTW_LEMMA(u_formal.u_top.g_port[0].u_port_rx.count_r < 2'(SKID_DEPTH))
      end

    end
  end

  // Every watermark taken by the tracker is judged and counted once
  always_comb begin
    if (checking) begin
      `GTW_MARK_LEMMA(!(u_formal.u_top.u_wm_tracker.cnt_accepted_r &&
                        u_formal.u_top.u_wm_tracker.cnt_regressed_r))
      `GTW_MARK_LEMMA(BALANCE_W'(marks_taken_r - marks_done_r) == marks_in_tracker)
    end
  end

  // Sum the balances of the queues and FIFOs, from the lemmas above as they hold in the same cycle
  always_comb begin
    if (checking) begin
      `GTW_SUM(BALANCE_W'(enqueued_r - popped_r) == in_queues)
      `GTW_SUM(BALANCE_W'(marks_queued_r - marks_taken_r) == marks_in_fifos)
    end
  end

  // Check both totals over the whole engine, from the lemmas and sums in the same cycle
  if (PROVE == 3) begin : g_total
    always_comb begin
      if (checking) begin
        assert (BALANCE_W'(accepted_r - counted_r - dropped_r) ==
                in_port + in_lanes + in_queues + in_xbar + in_banks);
        assert (BALANCE_W'(records_r - exited_r - rejected_r - ignored_r - marks_done_r) ==
                records_in_port + records_in_lanes + marks_in_fifos + marks_in_tracker);
      end
    end
  end

  // Reach counted, dropped and rejected events and a judged watermark
  always_comb begin
    if (checking) begin
      cover (u_formal.u_top.cnt_incr[HH_CNT_EVENTS_COUNTED] != '0);
      cover (dropped_now != '0);
      cover (rejected_now != '0);
      cover (marks_done_now != '0);
    end
  end

endmodule

`undef GTW_LEMMA
`undef GTW_MARK_LEMMA
`undef GTW_SUM
