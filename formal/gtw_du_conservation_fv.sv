// Distinct-user counter event and record conservation

// A lemma is asserted by the task that proves its group, and assumed by the tasks that build on it.
`define GTW_LEMMA(expr) if (PROVE >= 2) assume (expr); else if (PROVE == 0) assert (expr);
`define GTW_MARK_LEMMA(expr) if (PROVE >= 2) assume (expr); else if (PROVE == 1) assert (expr);
`define GTW_SUM(expr) if (PROVE >= 3) assume (expr); else if (PROVE == 2) assert (expr);

module gtw_du_conservation_fv
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter int unsigned PROVE = 0,
  localparam int unsigned NUM_PORTS = 1,
  localparam int unsigned NUM_LANES = 2,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned QUEUE_DEPTH = 2,
  localparam int unsigned WM_FIFO_DEPTH = 2,
  localparam int unsigned HASH_STAGES = 5,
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

  logic                     first_r = 1'b1;
  logic                     checking;

  // Outputs of the counter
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
  logic [BALANCE_W-1:0]     hashed_now;
  logic [BALANCE_W-1:0]     excluded_now;
  logic [BALANCE_W-1:0]     exited_now;
  logic [BALANCE_W-1:0]     dropped_now;
  logic [BALANCE_W-1:0]     enqueued_now;
  logic [BALANCE_W-1:0]     popped_now;
  logic [BALANCE_W-1:0]     delivered_now;
  logic [BALANCE_W-1:0]     counted_now;

  // Records crossing each boundary in this cycle
  logic [BALANCE_W-1:0]     records_now;
  logic [BALANCE_W-1:0]     records_pushed_now;
  logic [BALANCE_W-1:0]     records_hashed_now;
  logic [BALANCE_W-1:0]     rejected_now;
  logic [BALANCE_W-1:0]     ignored_now;
  logic [BALANCE_W-1:0]     marks_queued_now;
  logic [BALANCE_W-1:0]     marks_taken_now;
  logic [BALANCE_W-1:0]     marks_done_now;

  // Events and records that have crossed each boundary since reset
  logic [BALANCE_W-1:0]     accepted_r;
  logic [BALANCE_W-1:0]     pushed_r;
  logic [BALANCE_W-1:0]     hashed_r;
  logic [BALANCE_W-1:0]     excluded_r;
  logic [BALANCE_W-1:0]     exited_r;
  logic [BALANCE_W-1:0]     dropped_r;
  logic [BALANCE_W-1:0]     enqueued_r;
  logic [BALANCE_W-1:0]     popped_r;
  logic [BALANCE_W-1:0]     delivered_r;
  logic [BALANCE_W-1:0]     counted_r;
  logic [BALANCE_W-1:0]     records_r;
  logic [BALANCE_W-1:0]     records_pushed_r;
  logic [BALANCE_W-1:0]     records_hashed_r;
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
  logic [BALANCE_W-1:0]     in_hash;
  logic [BALANCE_W-1:0]     in_lanes;
  logic [BALANCE_W-1:0]     in_queues;
  logic [BALANCE_W-1:0]     in_xbar;
  logic [BALANCE_W-1:0]     in_banks;
  logic [BALANCE_W-1:0]     records_in_port;
  logic [BALANCE_W-1:0]     records_in_hash;
  logic [BALANCE_W-1:0]     records_in_lanes;
  logic [BALANCE_W-1:0]     marks_in_fifos;
  logic [BALANCE_W-1:0]     marks_in_tracker;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] hash_events;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] hash_records;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] lane_events;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] lane_records;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] fifo_marks;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BALANCE_W-1:0] queue_events;
  logic [NUM_BANKS-1:0][BALANCE_W-1:0] xbar_events;
  logic [NUM_BANKS-1:0][BALANCE_W-1:0] bank_events;

  // Events counted into each parity since its release, and the window-end records
  logic [1:0][BALANCE_W-1:0] parity_counted_now;
  logic [1:0][BALANCE_W-1:0] parity_counted_r;
  logic [BALANCE_W-1:0]      reported_r;
  logic [1:0][BALANCE_W-1:0] bank_totals;
  du_window_end_t            end_record;
  logic                      end_leaves;
  logic                      skip_handover;

  // A record half that passes every check of steps 1 to 4 as an impression or click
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

  function automatic logic [BALANCE_W-1:0] ones(input logic [EXCLUDE_W-1:0] bits);
    logic [BALANCE_W-1:0] sum;
    sum = '0;
    for (int unsigned k = 0; k < EXCLUDE_W; k++) begin
      sum += BALANCE_W'(bits[k]);
    end
    return sum;
  endfunction

  gtw_du_formal_top u_formal (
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

  // Count events and records at each boundary, taking counted, dropped, rejected, excluded and
  // watermark records from the increments that the registers add up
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

    hashed_now = '0;
    records_hashed_now = '0;
    excluded_now = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (u_formal.u_top.hashed_push[l]) begin
        records_hashed_now += 1'b1;
        if (!u_formal.u_top.hashed_keep_err[l] && is_event(u_formal.u_top.hashed_data[l])) begin
          hashed_now += 1'b1;
        end
      end
      excluded_now += ones(u_formal.u_top.lane_cnt_excluded[l]);
    end

    exited_now = BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_EVENTS_IN]);
    dropped_now = BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_EVENTS_LATE]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_EVENTS_EARLY]);
    counted_now = BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_EVENTS_COUNTED]);
    rejected_now = BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_REJECT_VERSION]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_REJECT_TYPE]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_REJECT_RESERVED]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_REJECT_KEEP]);
    ignored_now = BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_WM_IGNORED]);
    marks_done_now = BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_WM_ACCEPTED]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[DU_CNT_WM_REGRESSED]);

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
      hashed_r <= '0;
      excluded_r <= '0;
      exited_r <= '0;
      dropped_r <= '0;
      enqueued_r <= '0;
      popped_r <= '0;
      delivered_r <= '0;
      counted_r <= '0;
      records_r <= '0;
      records_pushed_r <= '0;
      records_hashed_r <= '0;
      rejected_r <= '0;
      ignored_r <= '0;
      marks_queued_r <= '0;
      marks_taken_r <= '0;
      marks_done_r <= '0;
    end else begin
      accepted_r <= accepted_r + accepted_now;
      pushed_r <= pushed_r + pushed_now;
      hashed_r <= hashed_r + hashed_now;
      excluded_r <= excluded_r + excluded_now;
      exited_r <= exited_r + exited_now;
      dropped_r <= dropped_r + dropped_now;
      enqueued_r <= enqueued_r + enqueued_now;
      popped_r <= popped_r + popped_now;
      delivered_r <= delivered_r + delivered_now;
      counted_r <= counted_r + counted_now;
      records_r <= records_r + records_now;
      records_pushed_r <= records_pushed_r + records_pushed_now;
      records_hashed_r <= records_hashed_r + records_hashed_now;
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

  // Events and records in the user hash, the classifier stages, the watermark FIFOs and every queue
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic [WM_PTR_W-1:0]   fifo_rd_ptr;
    logic [WM_PTR_W-1:0]   fifo_wr_ptr;
    logic [WM_COUNT_W-1:0] fifo_count;

    assign fifo_rd_ptr = u_formal.u_top.g_lane[l].u_classifier.u_wm_fifo.rd_ptr_r;
    assign fifo_wr_ptr = u_formal.u_top.g_lane[l].u_classifier.u_wm_fifo.wr_ptr_r;
    assign fifo_count = u_formal.u_top.g_lane[l].u_classifier.u_wm_fifo.count_r;

    // A hash stage holds an event when its kept verdicts pass steps 1 to 4
    always_comb begin
      hash_events[l] = '0;
      hash_records[l] = '0;
      for (int unsigned k = 0; k < HASH_STAGES; k++) begin
        if (u_formal.u_top.g_lane[l].u_user_hash.valid_r[k]) begin
          hash_records[l] += 1'b1;
          if (!u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].keep_err &&
              u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].reserved_ok &&
              ((u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].version == RECORD_VERSION) ||
               (u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].version == RECORD_VERSION_2)) &&
              ((u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].rec_type == REC_TYPE_IMPRESSION) ||
               (u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].rec_type == REC_TYPE_CLICK))) begin
            hash_events[l] += 1'b1;
          end
        end
      end
    end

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

    // Hash stages carry at most one exclusion, and only for an event. Classifier stages hold
    // known record kinds and an exclusion only on an event in stage 1, and the FIFO holds what
    // entered it less what left.
    always_comb begin
      if (checking) begin
        for (int unsigned k = 0; k < HASH_STAGES; k++) begin
          if (u_formal.u_top.g_lane[l].u_user_hash.valid_r[k]) begin
            `GTW_LEMMA(ones(u_formal.u_top.g_lane[l].u_user_hash.fields_r[k].exclude) <= BALANCE_W'(1))
          end
        end
        if (u_formal.u_top.g_lane[l].u_classifier.s1_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_record_r.kind <= KIND_WATERMARK)
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_reject_r <= REJECT_LAST)
          `GTW_LEMMA(ones(u_formal.u_top.g_lane[l].u_classifier.s1_exclude_r) <= BALANCE_W'(1))
          if (u_formal.u_top.g_lane[l].u_classifier.s1_exclude_r != '0) begin
            `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_reject_r == '0)
            `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_record_r.kind != KIND_WATERMARK)
          end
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

  // Events in the update registers of the crossbar and in stage 1 of each register bank, where
  // they are counted
  logic [NUM_BANKS-1:0]                     bank_s1_valid;
  logic [NUM_BANKS-1:0]                     bank_s1_parity;
  logic [NUM_BANKS-1:0][BALANCE_W-1:0]      bank_s1_events;
  logic [NUM_BANKS-1:0]                     bank_later_valid;
  logic [NUM_BANKS-1:0][1:0]                bank_has_data;
  logic [NUM_BANKS-1:0][1:0][DU_EVENTS_W-1:0] bank_counts;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_s1_valid[b] = u_formal.u_top.g_bank[b].u_bank.s1_valid_r;
    assign bank_s1_parity[b] = u_formal.u_top.g_bank[b].u_bank.s1_location_r.parity;
    assign bank_s1_events[b] = BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s1_events_r);
    assign bank_later_valid[b] = u_formal.u_top.g_bank[b].u_bank.s2_valid_r ||
        u_formal.u_top.g_bank[b].u_bank.s3_valid_r;
    assign bank_has_data[b] = u_formal.u_top.g_bank[b].u_bank.has_data_r;
    assign bank_counts[b] = u_formal.u_top.g_bank[b].u_bank.events_r;

    always_comb begin
      xbar_events[b] = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (u_formal.u_top.upd_valid[b] && u_formal.u_top.upd_mask[b][l]) begin
          xbar_events[b] += records(u_formal.u_top.upd_counts[b][l].impressions,
                                    u_formal.u_top.upd_counts[b][l].clicks);
        end
      end

      bank_events[b] = '0;
      if (u_formal.u_top.g_bank[b].u_bank.s1_valid_r) begin
        bank_events[b] = BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s1_events_r);
      end
    end
  end

  always_comb begin
    in_hash = '0;
    records_in_hash = '0;
    in_lanes = '0;
    records_in_lanes = '0;
    marks_in_fifos = '0;
    in_queues = '0;
    queues_enqueued = '0;
    queues_popped = '0;
    fifos_pushed = '0;
    fifos_popped = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      in_hash += hash_events[l];
      records_in_hash += hash_records[l];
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
      `GTW_LEMMA(BALANCE_W'(pushed_r - hashed_r) == in_hash)
      `GTW_LEMMA(BALANCE_W'(hashed_r - excluded_r - exited_r) == in_lanes)
      `GTW_LEMMA(exited_now == enqueued_now + dropped_now)
      `GTW_LEMMA(exited_r == enqueued_r + dropped_r)
      `GTW_LEMMA(BALANCE_W'(popped_r - delivered_r) == in_xbar)
      `GTW_LEMMA(BALANCE_W'(delivered_r - counted_r) == in_banks)

      `GTW_LEMMA(BALANCE_W'(records_r - records_pushed_r) == records_in_port)
      `GTW_LEMMA(BALANCE_W'(records_pushed_r - records_hashed_r) == records_in_hash)
      `GTW_LEMMA(BALANCE_W'(records_hashed_r - exited_r - excluded_r - rejected_r - ignored_r -
                            marks_queued_r) == records_in_lanes)

      // Tie the counts of the whole counter to those of its queues and FIFOs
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

  // Check both totals over the whole counter, from the lemmas and sums in the same cycle: events
  // in equal counted, late and early events plus those held, and records accepted equal rejected
  // records, watermarks, records not counted and events in, plus those held
  if (PROVE == 3) begin : g_total
    always_comb begin
      if (checking) begin
        assert (BALANCE_W'(exited_r - counted_r - dropped_r) == in_queues + in_xbar + in_banks);
        assert (BALANCE_W'(accepted_r - excluded_r - exited_r) == in_port + in_hash + in_lanes);
        assert (BALANCE_W'(records_r - rejected_r - ignored_r - marks_done_r - excluded_r -
                           exited_r) ==
                records_in_port + records_in_hash + records_in_lanes + marks_in_fifos +
                marks_in_tracker);
      end
    end
  end


  // Windows: events counted into each parity since its release, the window-end records that leave
  // the port, and ownership of the flushed parity. Proved as one group by the windows task.
  typedef enum logic [1:0] {
    TABLE_OPEN_S = 2'd0,
    TABLE_DRAINING_S = 2'd1,
    TABLE_FLUSHING_S = 2'd2,
    TABLE_CLEARING_S = 2'd3
  } table_e;

  localparam logic [2:0] SKIP_CHECK_S = 3'd4;
  localparam logic [2:0] EST_IDLE = 3'd0;
  localparam logic [2:0] EST_END = 3'd3;
  localparam logic [2:0] EST_DONE = 3'd4;
  localparam logic [1:0] OUT_END_KIND = 2'd2;

  logic [1:0]                owns;
  logic [1:0]                busy;
  logic [1:0]                busy_r;
  logic [1:0]                release_now;
  table_e [1:0]              table_state;
  logic [WINDOW_W-1:0]       cur_index;
  logic                      cur_parity;
  logic [WINDOW_W-1:0]       closed_index;
  logic                      flush_busy;
  logic                      start_pending;
  logic                      est_active;
  logic [2:0]                est_state;
  logic                      est_parity;
  logic                      est_scan;
  logic [BALANCE_W-1:0]      est_pending;
  logic [1:0][BALANCE_W-1:0] last_reported_r;
  logic [1:0]                reported_since_r;
  logic [1:0]                arrive;
  du_window_end_t            held_record;
  logic                      stages_empty;

  assign owns = u_formal.u_top.flush_owns;
  assign busy = u_formal.u_top.parity_busy;
  assign release_now = u_formal.u_top.table_release;
  assign table_state[0] = table_e'(u_formal.u_top.u_window_ctrl.state_r[0]);
  assign table_state[1] = table_e'(u_formal.u_top.u_window_ctrl.state_r[1]);
  assign cur_index = u_formal.u_top.u_window_ctrl.cur_index_r;
  assign cur_parity = cur_index[0];
  assign closed_index = u_formal.u_top.u_window_ctrl.closed_index_r;
  assign flush_busy = u_formal.u_top.u_window_ctrl.flush_busy_r;
  assign start_pending = u_formal.u_top.u_window_ctrl.flush_start_r;
  assign est_active = u_formal.u_top.flushing;
  assign est_state = u_formal.u_top.u_estimator.state_r;
  assign est_parity = u_formal.u_top.u_estimator.parity_r;
  assign est_scan = u_formal.u_top.u_estimator.scan_r;
  assign held_record = du_window_end_t'(u_formal.u_top.u_estimator.tdata_r);
  assign end_record = du_window_end_t'(m_axis_tdata);
  assign end_leaves = m_axis_tvalid && i_m_axis_tready && (end_record.kind == DU_KIND_WINDOW_END);
  assign skip_handover = u_formal.u_top.flush_start && !u_formal.u_top.flush_scan;

  // Events counted into each parity in this cycle, as the banks count them in stage 1
  always_comb begin
    parity_counted_now = '0;
    arrive = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (bank_s1_valid[b] && (bank_s1_parity[b] == 1'(p))) begin
          parity_counted_now[p] += bank_s1_events[b];
          arrive[p] = 1'b1;
        end
      end
    end
    bank_totals = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        bank_totals[p] += BALANCE_W'(bank_counts[b][p]);
      end
    end
    stages_empty = (in_queues == '0) && (u_formal.u_top.upd_valid == '0);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      stages_empty &= !bank_s1_valid[b] && !bank_later_valid[b];
    end
  end

  // A parity starts counting again at its release, which opens it for window w+2
  always_ff @(posedge i_clk) begin
    busy_r <= busy;
    if (!i_rst_n) begin
      parity_counted_r <= '0;
      last_reported_r <= '0;
      reported_since_r <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        parity_counted_r[p] <= (release_now[p] ? '0 : parity_counted_r[p]) + parity_counted_now[p];
        if (release_now[p]) begin
          reported_since_r[p] <= 1'b0;
        end
        if (end_leaves && !end_record.flags[DU_FLAG_SKIP] && (end_record.window[0] == 1'(p))) begin
          last_reported_r[p] <= BALANCE_W'(end_record.events);
          reported_since_r[p] <= 1'b1;
        end
      end
    end
  end

  // Events that the estimator has summed so far plus those of the banks it has still to add
  always_comb begin
    est_pending = BALANCE_W'(u_formal.u_top.u_estimator.events_r);
    if (u_formal.u_top.u_estimator.events_busy_r) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (b >= 32'(u_formal.u_top.u_estimator.events_bank_r)) begin
          est_pending += BALANCE_W'(bank_counts[b][est_parity]);
        end
      end
    end
  end

  if (PROVE == 4) begin : g_windows
    // The window-end record of a flush carries the events counted into its window, a skip
    // carries none, nothing is counted into a parity after its record until the release, and a
    // skip finds no event of either parity past the end of its lane
    always_comb begin
      if (checking) begin
        if (end_leaves) begin
          if (end_record.flags[DU_FLAG_SKIP]) begin
            assert (end_record.events == '0);
            assert (end_record.campaigns == '0);
          end else begin
            assert (BALANCE_W'(end_record.events) == parity_counted_r[end_record.window[0]]);
          end
        end
        for (int unsigned p = 0; p < 2; p++) begin
          if (reported_since_r[p]) begin
            assert (!arrive[p]);
            assert (parity_counted_r[p] == last_reported_r[p]);
          end
          if (release_now[p]) begin
            assert (reported_since_r[p]);
          end
        end
        if (skip_handover) begin
          assert (stages_empty);
          assert (parity_counted_r == '0);
        end
      end
    end

    // Lemmas: counts of the banks, ownership of the flushed parity, and the hand-over
    always_comb begin
      if (checking) begin
        assert (bank_totals == parity_counted_r);
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          for (int unsigned p = 0; p < 2; p++) begin
            if (!bank_has_data[b][p]) begin
              assert (bank_counts[b][p] == '0);
            end
          end
        end
        assert ((owns & busy) == 2'b00);
        assert (u_formal.u_top.u_window_ctrl.next_index_r == cur_index + 1'b1);
        for (int unsigned p = 0; p < 2; p++) begin
          if ((table_state[p] == TABLE_DRAINING_S) || (table_state[p] == TABLE_FLUSHING_S)) begin
            assert (cur_parity != 1'(p));
            assert (closed_index[0] == 1'(p));
            assert (closed_index + 1'b1 == cur_index);
            assert (u_formal.u_top.u_window_ctrl.bounds_valid_r);
            assert (!u_formal.u_top.ctrl_idle);
          end
          if (table_state[p] == TABLE_FLUSHING_S) begin
            assert (flush_busy && u_formal.u_top.u_window_ctrl.flush_kind_scan_r);
            assert (u_formal.u_top.u_window_ctrl.flush_parity_r == 1'(p));
          end
          if (table_state[p] != TABLE_FLUSHING_S) begin
            assert (!reported_since_r[p] || release_now[p]);
          end
          if (release_now[p]) begin
            assert (table_state[p] == TABLE_OPEN_S);
            assert (!arrive[p]);
          end
        end
        if (u_formal.u_top.u_window_ctrl.quiet_r) begin
          assert (!busy_r[closed_index[0]]);
        end
        if (u_formal.u_top.u_window_ctrl.skip_state_r != '0) begin
          assert ((table_state[0] == TABLE_OPEN_S) && (table_state[1] == TABLE_OPEN_S));
          assert (!flush_busy);
        end
        if (u_formal.u_top.u_window_ctrl.skip_state_r == SKIP_CHECK_S) begin
          assert (u_formal.u_top.u_window_ctrl.freeze_r);
        end
        assert (u_formal.u_top.u_window_ctrl.skip_state_r <= SKIP_CHECK_S);

        // Flush command and estimator
        assert (est_state <= EST_DONE);
        assert (flush_busy == (start_pending || est_active));
        if (start_pending) begin
          assert (!est_active);
        end
        if (est_active) begin
          assert (est_parity == u_formal.u_top.u_window_ctrl.flush_parity_r);
          assert (est_scan == u_formal.u_top.u_window_ctrl.flush_kind_scan_r);
          assert (u_formal.u_top.u_estimator.window_r == u_formal.u_top.u_window_ctrl.flush_window_r);
        end
        if (flush_busy) begin
          assert (u_formal.u_top.u_window_ctrl.flush_window_r[0] ==
                  u_formal.u_top.u_window_ctrl.flush_parity_r);
        end
        if (flush_busy && u_formal.u_top.u_window_ctrl.flush_kind_scan_r) begin
          assert (table_state[u_formal.u_top.u_window_ctrl.flush_parity_r] == TABLE_FLUSHING_S);
        end
        if (u_formal.u_top.u_estimator.events_busy_r) begin
          assert (est_active && est_scan);
          assert ((est_state == 3'd1) || (est_state == 3'd2));
        end
        if (est_active && est_scan) begin
          assert (est_pending == parity_counted_r[est_parity]);
        end
        if (est_active && !est_scan) begin
          assert (est_state != 3'd1);
          assert (32'(u_formal.u_top.u_estimator.y_campaign_r) == 2);
          assert (u_formal.u_top.u_estimator.events_r == '0);
          assert (u_formal.u_top.u_estimator.results_r == '0);
        end
        assert ((u_formal.u_top.u_estimator.tvalid_r &&
                 (u_formal.u_top.u_estimator.tkind_r == OUT_END_KIND)) == (est_state == EST_END));
        if (u_formal.u_top.u_estimator.tvalid_r) begin
          assert ((held_record.kind == DU_KIND_WINDOW_END) ==
                  (u_formal.u_top.u_estimator.tkind_r == OUT_END_KIND));
        end
        if (est_state == EST_END) begin
          assert (held_record.events == u_formal.u_top.u_estimator.events_r);
          assert (held_record.campaigns == u_formal.u_top.u_estimator.results_r);
          assert (held_record.window == u_formal.u_top.u_estimator.window_r);
          assert (held_record.flags[DU_FLAG_SKIP] == !est_scan);
          assert (!u_formal.u_top.u_estimator.events_busy_r);
        end
        if ((est_state == EST_DONE) && est_scan) begin
          assert (reported_since_r[est_parity]);
        end
        for (int unsigned p = 0; p < 2; p++) begin
          if (reported_since_r[p] && (table_state[p] == TABLE_FLUSHING_S)) begin
            assert ((est_state == EST_DONE) && est_scan && (est_parity == 1'(p)));
          end
        end

        // Table clear after reset, with nothing inside the counter
        assert ((table_state[0] == TABLE_CLEARING_S) == (table_state[1] == TABLE_CLEARING_S));
        if (table_state[0] == TABLE_CLEARING_S) begin
          assert (!flush_busy && !start_pending && !est_active);
          assert (busy == 2'b00);
          assert (!u_formal.u_top.g_port[0].u_port_rx.tready_r);
          assert (u_formal.u_top.g_port[0].u_port_rx.count_r == '0);
          assert (u_formal.u_top.lane_busy == '0);
          assert (u_formal.u_top.hash_busy == '0);
          assert (parity_counted_r == '0);
        end
      end
    end

    // Queue slots in use lie between the pointers
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_window
      for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue_window
        always_comb begin
          if (checking) begin
            assert (g_lane[l].g_queue[b].occupancy <= OCC_W'(QUEUE_DEPTH));
            assert (g_lane[l].g_queue[b].wr_ptr ==
                    PTR_W'(g_lane[l].g_queue[b].rd_ptr + PTR_W'(g_lane[l].g_queue[b].occupancy)));
            for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
              assert (g_lane[l].g_queue[b].used[s] ==
                      (OCC_W'(PTR_W'(PTR_W'(s) - g_lane[l].g_queue[b].rd_ptr)) <
                       g_lane[l].g_queue[b].occupancy));
            end
          end
        end
      end
    end
  end

  // Reach counted, dropped, excluded and rejected events and a judged watermark
  always_comb begin
    if (checking) begin
      cover (counted_now != '0);
      cover (dropped_now != '0);
      cover (excluded_now != '0);
      cover (rejected_now != '0);
      cover (marks_done_now != '0);
    end
  end

endmodule

`undef GTW_LEMMA
`undef GTW_MARK_LEMMA
`undef GTW_SUM
