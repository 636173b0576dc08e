// Parity ownership of the distinct-user counter at the top level

module gtw_du_ownership_top_fv
  import gtw_pkg::*;
#(
  localparam int unsigned NUM_PORTS = 1,
  localparam int unsigned NUM_LANES = 2,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned QUEUE_DEPTH = 2,
  localparam int unsigned WORDS = 4,
  localparam int unsigned ADDR_W = 2,
  localparam int unsigned WORD_W = 24,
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

  localparam int unsigned PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CAMPAIGN_WORDS = 2;

  // Estimator states, in the order of its own encoding
  localparam logic [2:0] EST_IDLE = 3'd0;
  localparam logic [2:0] EST_WALK = 3'd1;
  localparam logic [2:0] EST_FINISH = 3'd2;
  localparam logic [2:0] EST_DONE = 3'd4;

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

  // Window control, estimator and walk, seen through the hierarchy
  logic [1:0]               owns;
  logic [1:0]               busy;
  logic [1:0]               busy_r;
  logic [1:0]               busy_rr;
  logic [1:0]               release_parity;
  table_state_e [1:0]       state;
  logic [WINDOW_W-1:0]      cur_index;
  logic [WINDOW_W-1:0]      next_index;
  logic [WINDOW_W-1:0]      closed_index;
  logic                     cur_parity;
  logic                     bounds_valid;
  logic                     ctrl_idle;
  logic                     quiet;
  logic                     skipping;
  logic                     flush_busy;
  logic                     flush_start_pending;
  logic                     flush_kind_scan;
  logic                     flush_parity;
  logic                     flush_start;
  logic                     flush_scan;
  logic                     start_parity;
  logic                     clearing;
  logic [2:0]               est_state;
  logic                     est_parity;
  logic                     est_scan;
  logic [ADDR_W-1:0]        walk_position;
  logic                     walk_rd_en;
  logic                     walk_clr_en;
  logic [ADDR_W-1:0]        walk_clr_addr;
  logic                     walk_parity;

  // RAM words of every bank and parity
  logic [NUM_BANKS-1:0][1:0][WORDS-1:0][WORD_W-1:0] ram_word;
  logic [NUM_BANKS-1:0][1:0]                        ram_clear;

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

  assign owns = u_formal.u_top.flush_owns;
  assign busy = u_formal.u_top.parity_busy;
  assign release_parity = u_formal.u_top.table_release;
  assign state[0] = table_state_e'(u_formal.u_top.table_state[0]);
  assign state[1] = table_state_e'(u_formal.u_top.table_state[1]);
  assign cur_index = u_formal.u_top.u_window_ctrl.cur_index_r;
  assign next_index = u_formal.u_top.u_window_ctrl.next_index_r;
  assign closed_index = u_formal.u_top.u_window_ctrl.closed_index_r;
  assign cur_parity = u_formal.u_top.bounds.cur_index[0];
  assign bounds_valid = u_formal.u_top.u_window_ctrl.bounds_valid_r;
  assign ctrl_idle = u_formal.u_top.u_window_ctrl.idle_r;
  assign quiet = u_formal.u_top.u_window_ctrl.quiet_r;
  assign skipping = (u_formal.u_top.u_window_ctrl.skip_state_r != '0);
  assign flush_busy = u_formal.u_top.u_window_ctrl.flush_busy_r;
  assign flush_start_pending = u_formal.u_top.u_window_ctrl.flush_start_r;
  assign flush_kind_scan = u_formal.u_top.u_window_ctrl.flush_kind_scan_r;
  assign flush_parity = u_formal.u_top.u_window_ctrl.flush_parity_r;
  assign flush_start = u_formal.u_top.flush_start;
  assign flush_scan = u_formal.u_top.flush_scan;
  assign start_parity = u_formal.u_top.flush_parity;
  assign clearing = (state[0] == TABLE_CLEARING);
  assign est_state = u_formal.u_top.u_estimator.state_r;
  assign est_parity = u_formal.u_top.u_estimator.parity_r;
  assign est_scan = u_formal.u_top.u_estimator.scan_r;
  assign walk_position = ADDR_W'(32'(u_formal.u_top.u_estimator.walk_campaign_r) * CAMPAIGN_WORDS +
                                 32'(u_formal.u_top.u_estimator.walk_word_r));
  assign walk_rd_en = u_formal.u_top.walk_rd_en;
  assign walk_clr_en = u_formal.u_top.walk_clr_en;
  assign walk_clr_addr = u_formal.u_top.walk_clr_addr;
  assign walk_parity = u_formal.u_top.walk_parity;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ram
    for (genvar p = 0; p < 2; p++) begin : g_parity
      for (genvar w = 0; w < WORDS; w++) begin : g_word
        assign ram_word[b][p][w] = u_formal.u_top.g_bank[b].u_bank.g_parity[p].u_ram.mem[w];
      end
      assign ram_clear[b][p] = (ram_word[b][p] == '0);
    end
  end

  // Start in reset, and keep the busy flags of the last two cycles
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    busy_r <= busy;
    busy_rr <= busy_r;
  end

  assign checking = i_rst_n && !first_r;

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Property 1: no update reaches a bank, and no bank writes an update, for a parity owned by
  // the flush, and the walk reads and clears only the parity it owns
  always_comb begin
    if (checking) begin
      assert ((owns & busy) == 2'b00);
      if (flush_start && flush_scan) begin
        assert (!busy[start_parity] && !busy_r[start_parity] && !busy_rr[start_parity]);
      end
      if (walk_rd_en || walk_clr_en) begin
        assert (!clearing && owns[walk_parity]);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_comb begin
      if (checking) begin
        if (u_formal.u_top.upd_valid[b]) begin
          assert (!owns[u_formal.u_top.upd_tag[b].parity]);
        end
        if (u_formal.u_top.g_bank[b].u_bank.s3_valid_r) begin
          assert (!owns[u_formal.u_top.g_bank[b].u_bank.s3_location_r.parity]);
        end
      end
    end
  end

  // Property 2: a parity is released only once every word of it in every bank is clear
  always_comb begin
    if (checking) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (release_parity[p]) begin
          for (int unsigned b = 0; b < NUM_BANKS; b++) begin
            assert (ram_clear[b][p]);
          end
        end
      end
    end
  end

  // Lemmas on window control, the estimator, the banks and the queues that make the checks
  // above inductive. Each is proved with them.
  always_comb begin
    if (checking) begin
      // Windows and the parity that drains or flushes
      assert (next_index == cur_index + 1'b1);
      for (int unsigned p = 0; p < 2; p++) begin
        if ((state[p] == TABLE_DRAINING) || (state[p] == TABLE_FLUSHING)) begin
          assert (cur_parity != 1'(p));
          assert (closed_index[0] == 1'(p));
          assert (closed_index + 1'b1 == cur_index);
          assert (bounds_valid && !ctrl_idle);
        end
        if (state[p] == TABLE_FLUSHING) begin
          assert (flush_busy && flush_kind_scan && (flush_parity == 1'(p)));
        end
        if (release_parity[p]) begin
          assert ((state[p] == TABLE_OPEN) && !flush_busy);
        end
      end
      if (quiet) begin
        assert (!busy_r[closed_index[0]]);
      end
      if (skipping) begin
        assert ((state[0] == TABLE_OPEN) && (state[1] == TABLE_OPEN) && !flush_busy);
      end

      // Flush command and estimator
      assert (est_state <= EST_DONE);
      assert (flush_busy == ((est_state != EST_IDLE) || flush_start_pending));
      if (flush_start_pending) begin
        assert (est_state == EST_IDLE);
      end
      if (est_state != EST_IDLE) begin
        assert ((est_parity == flush_parity) && (est_scan == flush_kind_scan));
      end
      if (est_state == EST_WALK) begin
        assert (est_scan);
      end
      if (flush_busy && flush_kind_scan) begin
        assert (state[flush_parity] == TABLE_FLUSHING);
      end

      // Register clear after reset, with nothing inside
      assert ((state[0] == TABLE_CLEARING) == (state[1] == TABLE_CLEARING));
      if (!u_formal.u_top.g_bank[0].u_bank.init_done_r) begin
        assert (clearing);
      end
      if (clearing) begin
        assert (!flush_busy && !flush_start_pending && (est_state == EST_IDLE));
        assert (busy == 2'b00);
        assert (!u_formal.u_top.g_port[0].u_port_rx.tready_r);
        assert (u_formal.u_top.g_port[0].u_port_rx.count_r == '0);
        assert (u_formal.u_top.hash_busy == '0);
        assert (u_formal.u_top.lane_busy == '0);
        assert (!u_formal.u_top.walk_clr_en);
      end

      // The walk clears each word it has read, and a flush past its walk leaves no word set
      if (walk_clr_en) begin
        assert ((est_state == EST_WALK) || (est_state == EST_FINISH));
        if (est_state == EST_WALK) begin
          assert ((walk_position != '0) && (walk_clr_addr == walk_position - 1'b1));
        end else begin
          assert (walk_clr_addr == ADDR_W'(WORDS - 1));
        end
      end
      if (est_scan && (est_state != EST_IDLE)) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          for (int unsigned w = 0; w < WORDS; w++) begin
            if (((est_state != EST_WALK) || (ADDR_W'(w) < walk_position)) &&
                !(walk_clr_en && (walk_clr_addr == ADDR_W'(w)))) begin
              assert (ram_word[b][est_parity][w] == '0);
            end
          end
        end
      end
    end
  end

  // A bank without data of a parity holds zeros there, and its clear after reset runs in step
  // with the other banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_lemma
    always_comb begin
      if (checking) begin
        assert (u_formal.u_top.g_bank[b].u_bank.init_done_r ==
                u_formal.u_top.g_bank[0].u_bank.init_done_r);
        assert (u_formal.u_top.g_bank[b].u_bank.init_address_r ==
                u_formal.u_top.g_bank[0].u_bank.init_address_r);
        if (u_formal.u_top.g_bank[b].u_bank.s3_write_r != '0) begin
          assert (u_formal.u_top.g_bank[b].u_bank.s3_valid_r);
          assert (u_formal.u_top.g_bank[b].u_bank.s3_write_r ==
                  (u_formal.u_top.g_bank[b].u_bank.s3_location_r.parity ? 2'b10 : 2'b01));
        end
        if (u_formal.u_top.g_bank[b].u_bank.s3_valid_r) begin
          assert (u_formal.u_top.g_bank[b].u_bank.s3_write_r != '0);
        end
        for (int unsigned p = 0; p < 2; p++) begin
          if (!u_formal.u_top.g_bank[b].u_bank.has_data_r[p]) begin
            assert (!(u_formal.u_top.g_bank[b].u_bank.s2_valid_r &&
                      (u_formal.u_top.g_bank[b].u_bank.s2_location_r.parity == 1'(p))));
            assert (!(u_formal.u_top.g_bank[b].u_bank.s3_valid_r &&
                      (u_formal.u_top.g_bank[b].u_bank.s3_location_r.parity == 1'(p))));
            if (u_formal.u_top.g_bank[b].u_bank.init_done_r) begin
              assert (ram_clear[b][p]);
            end
          end
          if ((owns[p] && !clearing) || release_parity[p]) begin
            assert (!(u_formal.u_top.g_bank[b].u_bank.s1_valid_r &&
                      (u_formal.u_top.g_bank[b].u_bank.s1_location_r.parity == 1'(p))));
            assert (!(u_formal.u_top.g_bank[b].u_bank.s2_valid_r &&
                      (u_formal.u_top.g_bank[b].u_bank.s2_location_r.parity == 1'(p))));
            assert (!(u_formal.u_top.g_bank[b].u_bank.s3_valid_r &&
                      (u_formal.u_top.g_bank[b].u_bank.s3_location_r.parity == 1'(p))));
          end
        end
        if (clearing && !u_formal.u_top.g_bank[b].u_bank.init_done_r) begin
          for (int unsigned p = 0; p < 2; p++) begin
            for (int unsigned w = 0; w < WORDS; w++) begin
              if (ADDR_W'(w) < u_formal.u_top.g_bank[b].u_bank.init_address_r) begin
                assert (ram_word[b][p][w] == '0);
              end
            end
          end
        end
        if (clearing) begin
          assert (u_formal.u_top.g_bank[b].u_bank.has_data_r == '0);
        end
      end
    end
  end

  // Queue slots in use lie between the read and write pointers
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
      logic [PTR_W-1:0]       rd_ptr;
      logic [PTR_W-1:0]       wr_ptr;
      logic [OCC_W-1:0]       occupancy;
      logic [QUEUE_DEPTH-1:0] used;

      assign rd_ptr = u_formal.u_top.g_lane[l].u_queues.rd_ptr_r[b];
      assign wr_ptr = u_formal.u_top.g_lane[l].u_queues.wr_ptr_r[b];
      assign occupancy = u_formal.u_top.g_lane[l].u_queues.occ_r[b];
      assign used = u_formal.u_top.g_lane[l].u_queues.used_r[b];

      always_comb begin
        if (checking) begin
          assert (occupancy <= OCC_W'(QUEUE_DEPTH));
          assert (wr_ptr == PTR_W'(rd_ptr + PTR_W'(occupancy)));
          for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
            assert (used[s] == (OCC_W'(PTR_W'(PTR_W'(s) - rd_ptr)) < occupancy));
          end
        end
      end
    end
  end

  // Reach a hand-over, and a walk that clears a word with data beside an update
  always_comb begin
    if (checking) begin
      cover (flush_start && flush_scan);
      cover (walk_clr_en && (u_formal.u_top.upd_valid != '0) &&
             ((ram_word[0][walk_parity][walk_clr_addr] != '0) ||
              (ram_word[1][walk_parity][walk_clr_addr] != '0)));
    end
  end

endmodule
