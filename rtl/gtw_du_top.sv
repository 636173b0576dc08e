// Distinct-user counter top level

module gtw_du_top
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  parameter int unsigned WM_FIFO_DEPTH = WM_FIFO_DEPTH_DEF,
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
  parameter int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter int unsigned REGS_PER_WORD = DU_REGS_PER_WORD_DEF,
  localparam int unsigned NUM_LANES = 2 * NUM_PORTS,
  localparam int unsigned AXIL_ADDR_W = 12
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // Ingest streams
  input  logic [NUM_PORTS-1:0][BEAT_W-1:0]    i_s_axis_tdata,
  input  logic [NUM_PORTS-1:0][BEAT_W/8-1:0]  i_s_axis_tkeep,
  input  logic [NUM_PORTS-1:0]                i_s_axis_tlast,
  input  logic [NUM_PORTS-1:0]                i_s_axis_tvalid,
  output logic [NUM_PORTS-1:0]                o_s_axis_tready,

  // Result stream
  output logic [OUT_W-1:0]                    o_m_axis_tdata,
  output logic [OUT_W/8-1:0]                  o_m_axis_tkeep,
  output logic                                o_m_axis_tlast,
  output logic                                o_m_axis_tvalid,
  input  logic                                i_m_axis_tready,

  // Register port
  input  logic [AXIL_ADDR_W-1:0]              i_s_axil_awaddr,
  input  logic                                i_s_axil_awvalid,
  output logic                                o_s_axil_awready,
  input  logic [31:0]                         i_s_axil_wdata,
  input  logic [3:0]                          i_s_axil_wstrb,
  input  logic                                i_s_axil_wvalid,
  output logic                                o_s_axil_wready,
  output logic [1:0]                          o_s_axil_bresp,
  output logic                                o_s_axil_bvalid,
  input  logic                                i_s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0]              i_s_axil_araddr,
  input  logic                                i_s_axil_arvalid,
  output logic                                o_s_axil_arready,
  output logic [31:0]                         o_s_axil_rdata,
  output logic [1:0]                          o_s_axil_rresp,
  output logic                                o_s_axil_rvalid,
  input  logic                                i_s_axil_rready
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W;
  localparam int unsigned WORDS = CAMPAIGNS * (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD);
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned CNT_NUM_W = int'(DU_CNT_NUM);

  // Configuration and control
  config_t                                    cfg;
  logic [NUM_SOURCES-1:0]                     source_enable;
  logic                                       enable;
  logic                                       enable_set;
  logic                                       drain_req;
  logic [1:0]                                 type_sel;
  logic                                       export_en;

  // Window control outputs
  bounds_t                                    bounds;
  logic [1:0]                                 table_open;
  logic [1:0][1:0]                            table_state;
  logic [1:0]                                 flush_owns;
  logic [1:0]                                 table_release;
  logic                                       freeze;
  logic                                       ingest_open;
  logic                                       tracker_restart;
  logic                                       ctrl_init_done;
  logic                                       ctrl_idle;
  logic                                       drain_done;
  logic                                       flush_start;
  logic                                       flush_parity;
  logic [WINDOW_W-1:0]                        flush_window;
  logic [TIME_W-1:0]                          flush_window_start;
  logic [31:0]                                flush_windows_covered;
  logic                                       flush_scan;
  logic                                       flush_done;
  logic                                       flushing;
  logic                                       cnt_closed;
  logic                                       cnt_force;
  logic                                       cnt_skip;

  // Port ingest
  logic [NUM_PORTS-1:0][1:0]                  rec_push;
  logic [NUM_PORTS-1:0][1:0][RECORD_W-1:0]    rec_data;
  logic [NUM_PORTS-1:0][1:0]                  rec_keep_err;
  logic [NUM_PORTS-1:0][1:0]                  rec_ready;
  logic [NUM_PORTS-1:0]                       port_busy;
  logic [NUM_PORTS-1:0]                       port_backpressure;
  logic [NUM_PORTS-1:0][1:0]                  port_records;

  // User hash to classifier
  logic [NUM_LANES-1:0]                       hashed_push;
  logic [NUM_LANES-1:0][RECORD_W-1:0]         hashed_data;
  logic [NUM_LANES-1:0]                       hashed_keep_err;
  logic [NUM_LANES-1:0][EXCLUDE_W-1:0]        hashed_exclude;
  logic [NUM_LANES-1:0]                       hashed_ready;
  logic [NUM_LANES-1:0]                       hash_busy;

  // Lanes
  logic [NUM_LANES-1:0]                       enq_valid;
  logic [NUM_LANES-1:0][BANK_BITS-1:0]        enq_bank;
  queue_entry_t [NUM_LANES-1:0]               enq_entry;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0]        enq_ready;
  logic [NUM_LANES-1:0]                       wm_valid;
  logic [NUM_LANES-1:0][SOURCE_W-1:0]         wm_source;
  logic [NUM_LANES-1:0][TIME_W-1:0]           wm_time;
  logic [NUM_LANES-1:0]                       wm_pop;
  logic [NUM_LANES-1:0]                       force_req;
  logic [NUM_LANES-1:0][WINDOW_W-1:0]         force_window;
  logic [NUM_LANES-1:0]                       lane_busy;
  logic [NUM_LANES-1:0]                       lane_cnt_events_in;
  logic [NUM_LANES-1:0]                       lane_cnt_late;
  logic [NUM_LANES-1:0]                       lane_cnt_early;
  logic [NUM_LANES-1:0]                       lane_cnt_rej_version;
  logic [NUM_LANES-1:0]                       lane_cnt_rej_type;
  logic [NUM_LANES-1:0]                       lane_cnt_rej_reserved;
  logic [NUM_LANES-1:0]                       lane_cnt_rej_keep;
  logic [NUM_LANES-1:0]                       lane_cnt_wm_ignored;
  logic [NUM_LANES-1:0][EXCLUDE_W-1:0]        lane_cnt_excluded;

  // Queues
  logic [NUM_LANES-1:0][NUM_BANKS-1:0]        head_valid;
  queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0] head;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0]        pop;
  logic [NUM_LANES-1:0][1:0]                  queue_parity_busy;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] occupancy;

  // Crossbar to banks
  logic [NUM_BANKS-1:0]                       upd_valid;
  update_tag_t [NUM_BANKS-1:0]                upd_tag;
  logic [NUM_BANKS-1:0][NUM_LANES-1:0]        upd_mask;
  lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0] upd_counts;
  logic [1:0]                                 xbar_parity_busy;

  // Register banks
  logic                                       walk_parity;
  logic                                       walk_rd_en;
  logic [ADDR_W-1:0]                          walk_rd_addr;
  logic [NUM_BANKS-1:0]                       walk_rd_valid;
  logic [NUM_BANKS-1:0][WORD_W-1:0]           walk_rd_data;
  logic                                       walk_clr_en;
  logic [ADDR_W-1:0]                          walk_clr_addr;
  logic [NUM_BANKS-1:0]                       bank_init_done;
  logic [NUM_BANKS-1:0][1:0]                  bank_has_data;
  logic [NUM_BANKS-1:0][1:0][DU_EVENTS_W-1:0] bank_events;
  logic [NUM_BANKS-1:0][1:0]                  bank_parity_busy;
  logic [NUM_BANKS-1:0][UPD_EVENTS_W-1:0]     bank_cnt_counted;

  // Estimator counters
  logic                                       cnt_results;
  logic                                       cnt_export;
  logic                                       cnt_saturated;
  logic                                       cnt_window_end;

  // Watermarks
  logic [TIME_W-1:0]                          eff_wm;
  logic [NUM_SOURCES-1:0]                     source_active;
  logic                                       cnt_wm_regressed;
  logic                                       cnt_wm_accepted;

  // Aggregates
  logic                                       init_done;
  logic [1:0]                                 parity_busy;
  logic [1:0]                                 table_live;
  logic                                       pipeline_busy;
  logic                                       tracker_busy;
  logic                                       ingest_stall;
  logic [CNT_NUM_W-1:0][CNT_INCR_W-1:0]       cnt_incr;

  // Port ingest
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gtw_port_rx u_port_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept       (ingest_open),
      .i_tdata        (i_s_axis_tdata[p]),
      .i_tkeep        (i_s_axis_tkeep[p]),
      .i_tlast        (i_s_axis_tlast[p]),
      .i_tvalid       (i_s_axis_tvalid[p]),
      .o_tready       (o_s_axis_tready[p]),
      .o_rec_push     (rec_push[p]),
      .o_rec_data     (rec_data[p]),
      .o_rec_keep_err (rec_keep_err[p]),
      .i_rec_ready    (rec_ready[p]),
      .o_busy         (port_busy[p]),
      .o_backpressure (port_backpressure[p]),
      .o_records      (port_records[p])
    );
  end

  // User hash, classifier and queues of each lane
  // Late and early events are dropped and only counted, so the side entries are left open.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    gtw_du_user_hash #(
      .CAMPAIGNS (CAMPAIGNS),
      .INDEX_BITS(INDEX_BITS)
    ) u_user_hash (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_type_sel     (type_sel),
      .i_rec_push     (rec_push[l/2][l%2]),
      .i_rec_data     (rec_data[l/2][l%2]),
      .i_rec_keep_err (rec_keep_err[l/2][l%2]),
      .o_rec_ready    (rec_ready[l/2][l%2]),
      .o_rec_push     (hashed_push[l]),
      .o_rec_data     (hashed_data[l]),
      .o_rec_keep_err (hashed_keep_err[l]),
      .o_rec_exclude  (hashed_exclude[l]),
      .i_rec_ready    (hashed_ready[l]),
      .o_busy         (hash_busy[l])
    );

    gtw_lane_classifier #(
      .NUM_BANKS    (NUM_BANKS),
      .NUM_SOURCES  (NUM_SOURCES),
      .WM_FIFO_DEPTH(WM_FIFO_DEPTH),
      .BANK_FROM_KEY(1'b1),
      .BANK_KEY_LSB (DU_KEY_INDEX_LSB)
    ) u_classifier (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rec_push         (hashed_push[l]),
      .i_rec_data         (hashed_data[l]),
      .i_rec_keep_err     (hashed_keep_err[l]),
      .i_rec_exclude      (hashed_exclude[l]),
      .o_rec_ready        (hashed_ready[l]),
      .i_bounds           (bounds),
      .i_table_open       (table_open),
      .i_source_enable    (source_enable),
      .i_freeze           (freeze),
      .o_enq_valid        (enq_valid[l]),
      .o_enq_bank         (enq_bank[l]),
      .o_enq_entry        (enq_entry[l]),
      .i_enq_ready        (enq_ready[l]),
      .o_side_valid       (),
      .o_side_entry       (),
      .o_wm_valid         (wm_valid[l]),
      .o_wm_source        (wm_source[l]),
      .o_wm_time          (wm_time[l]),
      .i_wm_pop           (wm_pop[l]),
      .o_force_req        (force_req[l]),
      .o_force_window     (force_window[l]),
      .o_busy             (lane_busy[l]),
      .o_cnt_events_in    (lane_cnt_events_in[l]),
      .o_cnt_late         (lane_cnt_late[l]),
      .o_cnt_early        (lane_cnt_early[l]),
      .o_cnt_rej_version  (lane_cnt_rej_version[l]),
      .o_cnt_rej_type     (lane_cnt_rej_type[l]),
      .o_cnt_rej_reserved (lane_cnt_rej_reserved[l]),
      .o_cnt_rej_keep     (lane_cnt_rej_keep[l]),
      .o_cnt_wm_ignored   (lane_cnt_wm_ignored[l]),
      .o_cnt_excluded     (lane_cnt_excluded[l])
    );

    gtw_lane_queues #(
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enq_valid   (enq_valid[l]),
      .i_enq_bank    (enq_bank[l]),
      .i_enq_entry   (enq_entry[l]),
      .o_enq_ready   (enq_ready[l]),
      .o_head_valid  (head_valid[l]),
      .o_head        (head[l]),
      .i_pop         (pop[l]),
      .o_parity_busy (queue_parity_busy[l]),
      .o_occupancy   (occupancy[l])
    );
  end

  // Bank crossbar, never held
  gtw_bank_xbar #(
    .NUM_LANES(NUM_LANES),
    .NUM_BANKS(NUM_BANKS)
  ) u_xbar (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_head_valid  (head_valid),
    .i_head        (head),
    .i_hold        ('0),
    .o_pop         (pop),
    .o_upd_valid   (upd_valid),
    .o_upd_tag     (upd_tag),
    .o_upd_mask    (upd_mask),
    .o_upd_counts  (upd_counts),
    .o_parity_busy (xbar_parity_busy)
  );

  // Register banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    gtw_du_register_bank #(
      .NUM_LANES    (NUM_LANES),
      .NUM_BANKS    (NUM_BANKS),
      .CAMPAIGNS    (CAMPAIGNS),
      .INDEX_BITS   (INDEX_BITS),
      .REGS_PER_WORD(REGS_PER_WORD)
    ) u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_upd_valid     (upd_valid[b]),
      .i_upd_tag       (upd_tag[b]),
      .i_upd_mask      (upd_mask[b]),
      .i_upd_counts    (upd_counts[b]),
      .i_flush_owns    (flush_owns),
      .i_release       (table_release),
      .i_walk_parity   (walk_parity),
      .i_walk_rd_en    (walk_rd_en),
      .i_walk_rd_addr  (walk_rd_addr),
      .o_walk_rd_valid (walk_rd_valid[b]),
      .o_walk_rd_data  (walk_rd_data[b]),
      .i_walk_clr_en   (walk_clr_en),
      .i_walk_clr_addr (walk_clr_addr),
      .o_init_done     (bank_init_done[b]),
      .o_has_data      (bank_has_data[b]),
      .o_events        (bank_events[b]),
      .o_parity_busy   (bank_parity_busy[b]),
      .o_cnt_counted   (bank_cnt_counted[b])
    );
  end

  // Watermark tracker
  gtw_wm_tracker #(
    .NUM_LANES  (NUM_LANES),
    .NUM_SOURCES(NUM_SOURCES)
  ) u_wm_tracker (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_wm_valid       (wm_valid),
    .i_wm_source      (wm_source),
    .i_wm_time        (wm_time),
    .o_wm_pop         (wm_pop),
    .i_source_enable  (source_enable),
    .i_tick_period    (cfg.tick_period),
    .i_idle_timeout   (cfg.idle_timeout),
    .i_stall          (ingest_stall),
    .i_restart        (tracker_restart),
    .o_eff_wm         (eff_wm),
    .o_busy           (tracker_busy),
    .o_source_active  (source_active),
    .o_cnt_regressed  (cnt_wm_regressed),
    .o_cnt_accepted   (cnt_wm_accepted)
  );

  // Window control
  gtw_window_ctrl #(
    .NUM_LANES(NUM_LANES)
  ) u_window_ctrl (
    .i_clk                   (i_clk),
    .i_rst_n                 (i_rst_n),
    .i_cfg                   (cfg),
    .i_enable                (enable),
    .i_enable_set            (enable_set),
    .i_drain_req             (drain_req),
    .i_eff_wm                (eff_wm),
    .i_force_req             (force_req),
    .i_force_window          (force_window),
    .i_init_done             (init_done),
    .i_flush_done            (flush_done),
    .i_table_live            (table_live),
    .i_parity_busy           (parity_busy),
    .i_pipeline_busy         (pipeline_busy),
    .i_output_busy           (1'b0),
    .o_bounds                (bounds),
    .o_table_open            (table_open),
    .o_table_state           (table_state),
    .o_flush_owns            (flush_owns),
    .o_release               (table_release),
    .o_parity_window         (),
    .o_freeze                (freeze),
    .o_ingest_open           (ingest_open),
    .o_tracker_restart       (tracker_restart),
    .o_init_done             (ctrl_init_done),
    .o_idle                  (ctrl_idle),
    .o_drain_done            (drain_done),
    .o_flush_start           (flush_start),
    .o_flush_parity          (flush_parity),
    .o_flush_window          (flush_window),
    .o_flush_window_start    (flush_window_start),
    .o_flush_windows_covered (flush_windows_covered),
    .o_flush_scan            (flush_scan),
    .o_cnt_closed            (cnt_closed),
    .o_cnt_force             (cnt_force),
    .o_cnt_skip              (cnt_skip)
  );

  // Estimator
  gtw_du_estimator #(
    .NUM_BANKS    (NUM_BANKS),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_estimator (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_start           (flush_start),
    .i_parity          (flush_parity),
    .i_window          (flush_window),
    .i_window_start    (flush_window_start),
    .i_windows_covered (flush_windows_covered),
    .i_scan            (flush_scan),
    .i_has_data        (bank_has_data),
    .i_events          (bank_events),
    .i_export          (export_en),
    .o_done            (flush_done),
    .o_active          (flushing),
    .o_walk_parity     (walk_parity),
    .o_walk_rd_en      (walk_rd_en),
    .o_walk_rd_addr    (walk_rd_addr),
    .i_walk_rd_valid   (walk_rd_valid),
    .i_walk_rd_data    (walk_rd_data),
    .o_walk_clr_en     (walk_clr_en),
    .o_walk_clr_addr   (walk_clr_addr),
    .o_tdata           (o_m_axis_tdata),
    .o_tvalid          (o_m_axis_tvalid),
    .i_tready          (i_m_axis_tready),
    .o_cnt_results     (cnt_results),
    .o_cnt_export      (cnt_export),
    .o_cnt_saturated   (cnt_saturated),
    .o_cnt_window_end  (cnt_window_end)
  );

  assign o_m_axis_tkeep = '1;
  assign o_m_axis_tlast = 1'b1;

  // Registers
  gtw_du_regs #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_BANKS    (NUM_BANKS),
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .NUM_SOURCES  (NUM_SOURCES),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_awaddr        (i_s_axil_awaddr),
    .i_awvalid       (i_s_axil_awvalid),
    .o_awready       (o_s_axil_awready),
    .i_wdata         (i_s_axil_wdata),
    .i_wstrb         (i_s_axil_wstrb),
    .i_wvalid        (i_s_axil_wvalid),
    .o_wready        (o_s_axil_wready),
    .o_bresp         (o_s_axil_bresp),
    .o_bvalid        (o_s_axil_bvalid),
    .i_bready        (i_s_axil_bready),
    .i_araddr        (i_s_axil_araddr),
    .i_arvalid       (i_s_axil_arvalid),
    .o_arready       (o_s_axil_arready),
    .o_rdata         (o_s_axil_rdata),
    .o_rresp         (o_s_axil_rresp),
    .o_rvalid        (o_s_axil_rvalid),
    .i_rready        (i_s_axil_rready),
    .o_cfg           (cfg),
    .o_source_enable (source_enable),
    .o_enable        (enable),
    .o_enable_set    (enable_set),
    .o_drain_req     (drain_req),
    .o_type_sel      (type_sel),
    .o_export        (export_en),
    .i_init_done     (ctrl_init_done),
    .i_idle          (ctrl_idle),
    .i_drain_done    (drain_done),
    .i_has_data      (|table_live),
    .i_flushing      (flushing),
    .i_table_state   (table_state),
    .i_bounds        (bounds),
    .i_eff_wm        (eff_wm),
    .i_source_active (source_active),
    .i_occupancy     (occupancy),
    .i_cnt_incr      (cnt_incr)
  );

  // Aggregate busy and data state
  // Every stage that can hold an event of either parity takes part, so that a skip never
  // overtakes a straggler.
  always_comb begin
    parity_busy = xbar_parity_busy;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      parity_busy |= queue_parity_busy[l];
    end
    table_live = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      parity_busy |= bank_parity_busy[b];
      table_live |= bank_has_data[b];
    end
    init_done = &bank_init_done;
    pipeline_busy = tracker_busy | (|port_busy) | (|hash_busy) | (|lane_busy) | (|parity_busy);
    ingest_stall = |port_backpressure;
  end

  // Sum counter increments
  always_comb begin
    cnt_incr = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cnt_incr[int'(DU_CNT_RECORDS_PORT0) + int'(p)] = CNT_INCR_W'(port_records[p]);
      cnt_incr[int'(DU_CNT_BACKPRESSURE_PORT0) + int'(p)] = CNT_INCR_W'(port_backpressure[p]);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      cnt_incr[DU_CNT_EVENTS_IN] += CNT_INCR_W'(lane_cnt_events_in[l]);
      cnt_incr[DU_CNT_EVENTS_LATE] += CNT_INCR_W'(lane_cnt_late[l]);
      cnt_incr[DU_CNT_EVENTS_EARLY] += CNT_INCR_W'(lane_cnt_early[l]);
      cnt_incr[DU_CNT_REJECT_VERSION] += CNT_INCR_W'(lane_cnt_rej_version[l]);
      cnt_incr[DU_CNT_REJECT_TYPE] += CNT_INCR_W'(lane_cnt_rej_type[l]);
      cnt_incr[DU_CNT_REJECT_RESERVED] += CNT_INCR_W'(lane_cnt_rej_reserved[l]);
      cnt_incr[DU_CNT_REJECT_KEEP] += CNT_INCR_W'(lane_cnt_rej_keep[l]);
      cnt_incr[DU_CNT_WM_IGNORED] += CNT_INCR_W'(lane_cnt_wm_ignored[l]);
      cnt_incr[DU_CNT_NO_USER] += CNT_INCR_W'(lane_cnt_excluded[l][EXCLUDE_NO_USER]);
      cnt_incr[DU_CNT_CAMPAIGN_RANGE] += CNT_INCR_W'(lane_cnt_excluded[l][EXCLUDE_CAMPAIGN]);
      cnt_incr[DU_CNT_FILTERED] += CNT_INCR_W'(lane_cnt_excluded[l][EXCLUDE_FILTERED]);
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      cnt_incr[DU_CNT_EVENTS_COUNTED] += CNT_INCR_W'(bank_cnt_counted[b]);
    end
    cnt_incr[DU_CNT_WM_REGRESSED] = CNT_INCR_W'(cnt_wm_regressed);
    cnt_incr[DU_CNT_WM_ACCEPTED] = CNT_INCR_W'(cnt_wm_accepted);
    cnt_incr[DU_CNT_WINDOWS_CLOSED] = CNT_INCR_W'(cnt_closed) + CNT_INCR_W'(cnt_skip);
    cnt_incr[DU_CNT_FORCE_CLOSES] = CNT_INCR_W'(cnt_force);
    cnt_incr[DU_CNT_SKIP_AHEADS] = CNT_INCR_W'(cnt_skip);
    cnt_incr[DU_CNT_RESULT_RECORDS] = CNT_INCR_W'(cnt_results);
    cnt_incr[DU_CNT_EXPORT_BEATS] = CNT_INCR_W'(cnt_export);
    cnt_incr[DU_CNT_SATURATIONS] = CNT_INCR_W'(cnt_saturated);
    cnt_incr[DU_CNT_WINDOW_END_RECORDS] = CNT_INCR_W'(cnt_window_end);
  end

`ifndef SYNTHESIS
  a_walk_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_rd_en || walk_clr_en) |-> flush_owns[walk_parity]);
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_update_open
    a_update_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_valid[b] |-> !flush_owns[upd_tag[b].parity]);
  end
  a_tdata_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axis_tvalid |-> !$isunknown(o_m_axis_tdata));
`endif

endmodule
