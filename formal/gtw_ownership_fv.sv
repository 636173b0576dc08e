// Parity table ownership at the top level

module gtw_ownership_fv
  import gtw_pkg::*;
#(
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

  // Flush scanner states, in the order of its own encoding
  localparam logic [2:0] SCAN_INIT = 3'd0;
  localparam logic [2:0] SCAN_IDLE = 3'd1;
  localparam logic [2:0] SCAN_SCAN = 3'd2;
  localparam logic [2:0] SCAN_END = 3'd4;

  logic                     first_r = 1'b1;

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

  // Window control and flush state, seen through the hierarchy
  logic [1:0]               owns;
  logic [1:0]               busy;
  logic [1:0]               busy_r;
  logic [1:0]               busy_rr;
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
  logic [2:0]               scan_state;
  logic                     scanner_init_done;
  logic                     scanner_parity;
  logic                     scanner_scan;
  logic                     flush_start;
  logic                     flush_scan;
  logic                     start_parity;
  logic                     clearing;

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

  assign owns = u_formal.u_top.flush_owns;
  assign busy = u_formal.u_top.parity_busy;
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
  assign scan_state = u_formal.u_top.u_flush_scanner.state_r;
  assign scanner_init_done = u_formal.u_top.u_flush_scanner.init_done_r;
  assign scanner_parity = u_formal.u_top.u_flush_scanner.parity_r;
  assign scanner_scan = u_formal.u_top.u_flush_scanner.scan_r;
  assign flush_start = u_formal.u_top.flush_start;
  assign flush_scan = u_formal.u_top.flush_scan;
  assign start_parity = u_formal.u_top.flush_parity;
  assign clearing = (state[0] == TABLE_CLEARING);

  // Start in reset, and keep the busy flags of the last two cycles
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    busy_r <= busy;
    busy_rr <= busy_r;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Check ownership against the tags in flight
  always_comb begin
    if (i_rst_n && !first_r) begin
      assert ((owns & busy) == 2'b00);
      if (flush_start && flush_scan) begin
        assert (!busy[start_parity]);
        assert (!busy_r[start_parity]);
        assert (!busy_rr[start_parity]);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_comb begin
      if (i_rst_n && !first_r) begin
        if (u_formal.u_top.upd_valid[b]) begin
          assert (!owns[u_formal.u_top.upd_tag[b].parity]);
        end
        if (u_formal.u_top.g_bank[b].u_bank.s4_write_r) begin
          assert (!owns[u_formal.u_top.g_bank[b].u_bank.s4_location_r.slot.parity]);
        end
      end
    end
  end

  // Lemmas on window control, the flush scanner and the pipeline that make the checks above
  // inductive. Each is proved with them.
  always_comb begin
    if (i_rst_n && !first_r) begin
      // Windows and the table that drains or flushes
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
      end
      if (quiet) begin
        assert (!busy_r[closed_index[0]]);
      end
      if (skipping) begin
        assert ((state[0] == TABLE_OPEN) && (state[1] == TABLE_OPEN) && !flush_busy);
      end

      // Flush command and scanner
      assert (scan_state <= SCAN_END);
      assert (scanner_init_done == (scan_state != SCAN_INIT));
      if (flush_start_pending) begin
        assert (flush_busy);
      end
      if (flush_busy) begin
        assert ((scan_state >= SCAN_SCAN) || ((scan_state == SCAN_IDLE) && flush_start_pending));
      end
      if (scan_state >= SCAN_SCAN) begin
        assert (flush_busy && !flush_start_pending);
        assert (scanner_parity == flush_parity);
        assert (scanner_scan == flush_kind_scan);
      end

      // Table clear after reset, with nothing in the pipeline
      assert ((state[0] == TABLE_CLEARING) == (state[1] == TABLE_CLEARING));
      if (scan_state == SCAN_INIT) begin
        assert (clearing);
      end
      if (clearing) begin
        assert (!flush_busy && !flush_start_pending);
        assert (busy == 2'b00);
        assert (!u_formal.u_top.g_port[0].u_port_rx.tready_r);
        assert (u_formal.u_top.g_port[0].u_port_rx.count_r == '0);
        assert (u_formal.u_top.lane_busy == '0);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_lemma
    always_comb begin
      if (i_rst_n && !first_r) begin
        if (u_formal.u_top.g_bank[b].u_bank.s4_write_r || u_formal.u_top.g_bank[b].u_bank.s4_spill_r) begin
          assert (u_formal.u_top.g_bank[b].u_bank.s4_valid_r);
        end
        if (u_formal.u_top.g_bank[b].u_bank.s3_write_r || u_formal.u_top.g_bank[b].u_bank.s3_spill_r) begin
          assert (u_formal.u_top.g_bank[b].u_bank.s3_valid_r);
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
        if (i_rst_n && !first_r) begin
          assert (occupancy <= OCC_W'(QUEUE_DEPTH));
          assert (wr_ptr == PTR_W'(rd_ptr + PTR_W'(occupancy)));
          for (int unsigned s = 0; s < QUEUE_DEPTH; s++) begin
            assert (used[s] == (OCC_W'(PTR_W'(PTR_W'(s) - rd_ptr)) < occupancy));
          end
        end
      end
    end
  end

  // Reach a flush of a closed window and an update beside it
  always_comb begin
    if (i_rst_n && !first_r) begin
      cover (flush_start && flush_scan);
      cover ((owns != 2'b00) && !clearing && (u_formal.u_top.upd_valid != '0));
    end
  end

endmodule
