// Event conservation at the top level

// A lemma is asserted when the boundaries are proved, and assumed when the total is proved from
// them.
`define GTW_LEMMA(expr) if (CHECK_TOTAL) assume (expr); else assert (expr);

module gtw_conservation_fv
  import gtw_pkg::*;
#(
  parameter bit CHECK_TOTAL = 1'b0,
  localparam int unsigned NUM_PORTS = 1,
  localparam int unsigned NUM_LANES = 2,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned QUEUE_DEPTH = 4,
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
  localparam int unsigned BALANCE_W = 10;
  localparam int unsigned SKID_DEPTH = 2;
  localparam logic [1:0] KIND_WATERMARK = 2'd2;

  logic                     first_r = 1'b1;
  logic                     checking;

  // Outputs of the block, unused here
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
  logic [BALANCE_W-1:0]     side_now;
  logic [BALANCE_W-1:0]     enqueued_now;
  logic [BALANCE_W-1:0]     popped_now;
  logic [BALANCE_W-1:0]     delivered_now;
  logic [BALANCE_W-1:0]     sunk_now;

  // Events that have crossed each boundary since reset
  logic [BALANCE_W-1:0]     accepted_r;
  logic [BALANCE_W-1:0]     pushed_r;
  logic [BALANCE_W-1:0]     exited_r;
  logic [BALANCE_W-1:0]     side_r;
  logic [BALANCE_W-1:0]     enqueued_r;
  logic [BALANCE_W-1:0]     popped_r;
  logic [BALANCE_W-1:0]     delivered_r;
  logic [BALANCE_W-1:0]     sunk_r;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BALANCE_W-1:0] queue_enqueued_r;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][BALANCE_W-1:0] queue_popped_r;
  logic [BALANCE_W-1:0]     queues_enqueued;
  logic [BALANCE_W-1:0]     queues_popped;

  // Events held between the boundaries
  logic [BALANCE_W-1:0]     in_port;
  logic [BALANCE_W-1:0]     in_lanes;
  logic [BALANCE_W-1:0]     in_queues;
  logic [BALANCE_W-1:0]     in_xbar;
  logic [BALANCE_W-1:0]     in_banks;
  logic [NUM_LANES-1:0][BALANCE_W-1:0] lane_events;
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

  gtw_formal_top u_formal (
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

  // Count events at each boundary. Counted, late, early and spilled events are taken from the
  // increments that the registers add up.
  always_comb begin
    accepted_now = '0;
    pushed_now = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (i_s_axis_tvalid[0] && s_axis_tready[0] &&
          (i_s_axis_tkeep[0][KEEP_HALF_W*h+:KEEP_HALF_W] == '1) &&
          is_event(i_s_axis_tdata[0][RECORD_W*h+:RECORD_W])) begin
        accepted_now += 1'b1;
      end
      if (u_formal.u_top.rec_push[0][h] && !u_formal.u_top.rec_keep_err[0][h] &&
          is_event(u_formal.u_top.rec_data[0][h])) begin
        pushed_now += 1'b1;
      end
    end

    exited_now = BALANCE_W'(u_formal.u_top.cnt_incr[CNT_EVENTS_IN]);
    side_now = BALANCE_W'(u_formal.u_top.cnt_incr[CNT_EVENTS_LATE]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[CNT_EVENTS_EARLY]);
    sunk_now = BALANCE_W'(u_formal.u_top.cnt_incr[CNT_EVENTS_COUNTED]) +
        BALANCE_W'(u_formal.u_top.cnt_incr[CNT_EVENTS_SPILLED]);

    enqueued_now = '0;
    popped_now = '0;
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
      side_r <= '0;
      enqueued_r <= '0;
      popped_r <= '0;
      delivered_r <= '0;
      sunk_r <= '0;
    end else begin
      accepted_r <= accepted_r + accepted_now;
      pushed_r <= pushed_r + pushed_now;
      exited_r <= exited_r + exited_now;
      side_r <= side_r + side_now;
      enqueued_r <= enqueued_r + enqueued_now;
      popped_r <= popped_r + popped_now;
      delivered_r <= delivered_r + delivered_now;
      sunk_r <= sunk_r + sunk_now;
    end
  end

  // Events in the skid buffer of the port
  always_comb begin
    in_port = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if ((u_formal.u_top.g_port[0].u_port_rx.count_r != '0) &&
          u_formal.u_top.g_port[0].u_port_rx.head_r.present[h] &&
          !u_formal.u_top.g_port[0].u_port_rx.head_r.keep_err[h] &&
          is_event(u_formal.u_top.g_port[0].u_port_rx.head_r.data[h])) begin
        in_port += 1'b1;
      end
      if ((u_formal.u_top.g_port[0].u_port_rx.count_r == 2'(SKID_DEPTH)) &&
          u_formal.u_top.g_port[0].u_port_rx.spare_r.present[h] &&
          !u_formal.u_top.g_port[0].u_port_rx.spare_r.keep_err[h] &&
          is_event(u_formal.u_top.g_port[0].u_port_rx.spare_r.data[h])) begin
        in_port += 1'b1;
      end
    end
  end

  // Events in the classifier stages and in every queue
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    always_comb begin
      lane_events[l] = '0;
      if (u_formal.u_top.g_lane[l].u_classifier.s1_valid_r &&
          (u_formal.u_top.g_lane[l].u_classifier.s1_reject_r == '0) &&
          (u_formal.u_top.g_lane[l].u_classifier.s1_record_r.kind != KIND_WATERMARK)) begin
        lane_events[l] += 1'b1;
      end
      if (u_formal.u_top.g_lane[l].u_classifier.s2_valid_r &&
          (u_formal.u_top.g_lane[l].u_classifier.s2_record_r.kind != KIND_WATERMARK)) begin
        lane_events[l] += 1'b1;
      end
      if (u_formal.u_top.g_lane[l].u_classifier.s3_valid_r &&
          (u_formal.u_top.g_lane[l].u_classifier.s3_record_r.kind != KIND_WATERMARK)) begin
        lane_events[l] += 1'b1;
      end
    end

    // Classifier stages hold known record kinds, and the tied exclusion input leaves stage 1 clear
    always_comb begin
      if (checking) begin
        if (u_formal.u_top.g_lane[l].u_classifier.s1_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_record_r.kind <= KIND_WATERMARK)
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s1_exclude_r == '0)
        end
        if (u_formal.u_top.g_lane[l].u_classifier.s2_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s2_record_r.kind <= KIND_WATERMARK)
        end
        if (u_formal.u_top.g_lane[l].u_classifier.s3_valid_r) begin
          `GTW_LEMMA(u_formal.u_top.g_lane[l].u_classifier.s3_record_r.kind <= KIND_WATERMARK)
        end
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

  // Events in the update registers of the crossbar and in the bank stages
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
      if (u_formal.u_top.g_bank[b].u_bank.s1_valid_r) begin
        bank_events[b] += BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s1_request_r.events);
      end
      if (u_formal.u_top.g_bank[b].u_bank.s2_valid_r) begin
        bank_events[b] += BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s2_request_r.events);
      end
      if (u_formal.u_top.g_bank[b].u_bank.s3_valid_r) begin
        bank_events[b] += BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s3_events_r);
      end
      if (u_formal.u_top.g_bank[b].u_bank.s4_valid_r) begin
        bank_events[b] += BALANCE_W'(u_formal.u_top.g_bank[b].u_bank.s4_events_r);
      end
    end

    // Every update in stages 3 and 4 is either written or spilled
    always_comb begin
      if (checking) begin
        `GTW_LEMMA(u_formal.u_top.g_bank[b].u_bank.s3_valid_r ==
                   (u_formal.u_top.g_bank[b].u_bank.s3_write_r || u_formal.u_top.g_bank[b].u_bank.s3_spill_r))
        `GTW_LEMMA(!(u_formal.u_top.g_bank[b].u_bank.s3_write_r && u_formal.u_top.g_bank[b].u_bank.s3_spill_r))
        `GTW_LEMMA(u_formal.u_top.g_bank[b].u_bank.s4_valid_r ==
                   (u_formal.u_top.g_bank[b].u_bank.s4_write_r || u_formal.u_top.g_bank[b].u_bank.s4_spill_r))
        `GTW_LEMMA(!(u_formal.u_top.g_bank[b].u_bank.s4_write_r && u_formal.u_top.g_bank[b].u_bank.s4_spill_r))
      end
    end
  end

  always_comb begin
    in_lanes = '0;
    in_queues = '0;
    queues_enqueued = '0;
    queues_popped = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      in_lanes += lane_events[l];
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
  end

  // Events in equal events out plus events held, at every boundary. Summed, these give
  // accepted = counted + late + early + spilled + in flight.
  always_comb begin
    if (checking) begin
      `GTW_LEMMA(BALANCE_W'(accepted_r - pushed_r) == in_port)
      `GTW_LEMMA(BALANCE_W'(pushed_r - exited_r) == in_lanes)
      `GTW_LEMMA(exited_now == enqueued_now + side_now)
      `GTW_LEMMA(exited_r == enqueued_r + side_r)
      `GTW_LEMMA(BALANCE_W'(popped_r - delivered_r) == in_xbar)
      `GTW_LEMMA(BALANCE_W'(delivered_r - sunk_r) == in_banks)

      // Tie the counts of the whole block to those of its queues
      `GTW_LEMMA(enqueued_r == queues_enqueued)
      `GTW_LEMMA(popped_r == queues_popped)

      // The port holds at most its skid buffer and is ready only with room
      `GTW_LEMMA(u_formal.u_top.g_port[0].u_port_rx.count_r <= 2'(SKID_DEPTH))
      if (u_formal.u_top.g_port[0].u_port_rx.tready_r) begin
        `GTW_LEMMA(u_formal.u_top.g_port[0].u_port_rx.count_r < 2'(SKID_DEPTH))
      end
    end
  end

  // Check the sums over all queues and over the whole block, from the lemmas above as they hold in
  // the same cycle. The lemmas are proved without the sums, so the argument is not circular.
  if (CHECK_TOTAL) begin : g_total
    always_comb begin
      if (checking) begin
        assert (BALANCE_W'(enqueued_r - popped_r) == in_queues);
        assert (BALANCE_W'(accepted_r - side_r - sunk_r) ==
                in_port + in_lanes + in_queues + in_xbar + in_banks);
      end
    end
  end

  // Reach counted and late events
  always_comb begin
    if (checking) begin
      cover (u_formal.u_top.cnt_incr[CNT_EVENTS_COUNTED] != '0);
      cover (u_formal.u_top.cnt_incr[CNT_EVENTS_LATE] != '0);
    end
  end

endmodule

`undef GTW_LEMMA
