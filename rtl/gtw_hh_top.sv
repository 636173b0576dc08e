// Heavy-hitter engine top level

module gtw_hh_top
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  parameter int unsigned WM_FIFO_DEPTH = WM_FIFO_DEPTH_DEF,
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
  parameter int unsigned ROWS = HH_ROWS_DEF,
  parameter int unsigned CELLS = HH_CELLS_DEF,
  parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF,
  parameter int unsigned TOPK_MAX = HH_TOPK_MAX_DEF,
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

  // Report stream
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
  localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1;
  localparam int unsigned CNT_NUM_W = int'(HH_CNT_NUM);

  // Configuration and control
  config_t                                    cfg;
  logic [NUM_SOURCES-1:0]                     source_enable;
  logic                                       enable;
  logic                                       enable_set;
  logic                                       drain_req;
  logic [PANES_W-1:0]                         panes;
  logic [1:0]                                 weight_sel;
  logic [THRESHOLD_W-1:0]                     threshold;
  logic [TOPK_W-1:0]                          topk;
  logic                                       threshold_lowered;

  // Window control outputs
  bounds_t                                    bounds;
  logic [1:0]                                 table_open;
  logic [1:0][1:0]                            table_state;
  logic [1:0][WINDOW_W-1:0]                   parity_window;
  logic                                       freeze;
  logic                                       ingest_open;
  logic                                       tracker_restart;
  logic                                       ctrl_init_done;
  logic                                       ctrl_idle;
  logic                                       drain_done;
  logic                                       flush_start;
  logic [WINDOW_W-1:0]                        flush_window;
  logic [TIME_W-1:0]                          flush_window_start;
  logic [31:0]                                flush_windows_covered;
  logic                                       flush_scan;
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
  logic [NUM_BANKS-1:0]                       hold;

  // Probes and clears
  logic [NUM_BANKS-1:0]                       probe_req;
  logic [NUM_BANKS-1:0][CAND_W-1:0]           probe_entry;
  logic [NUM_BANKS-1:0]                       probe_go;
  logic [NUM_BANKS-1:0]                       probe_ready;
  logic [SLOTS-1:0]                           report_mask;
  logic [SLOTS-1:0]                           keep_mask;
  logic [THRESHOLD_W-1:0]                     report_threshold;
  logic [NUM_BANKS-1:0]                       probe_valid;
  probe_result_t [NUM_BANKS-1:0]              probe_result;
  logic                                       clear_start;
  logic [SLOTS-1:0]                           clear_slots;
  logic [NUM_BANKS-1:0]                       clear_done;

  // Bank state and events
  logic [NUM_BANKS-1:0][CANDIDATES-1:0]       cand_valid;
  logic [NUM_BANKS-1:0][SLOTS-1:0]            slot_written;
  logic [NUM_BANKS-1:0]                       refuse_valid;
  logic [NUM_BANKS-1:0][WINDOW_W-1:0]         refuse_pane;
  logic [NUM_BANKS-1:0][1:0]                  bank_parity_busy;
  logic [NUM_BANKS-1:0][UPD_EVENTS_W-1:0]     bank_cnt_counted;
  logic [NUM_BANKS-1:0]                       bank_cnt_admitted;
  logic [NUM_BANKS-1:0]                       bank_cnt_refused;
  logic [NUM_BANKS-1:0]                       bank_cnt_evicted;

  // Reporter
  logic                                       report_done;
  logic                                       init_done;
  logic [SLOTS-1:0]                           has_data;
  logic                                       reporting;
  logic [WINDOW_W-1:0]                        oldest_pane;
  logic                                       cnt_reports;
  logic                                       cnt_results;
  logic                                       cnt_incomplete;

  // Watermarks
  logic [TIME_W-1:0]                          eff_wm;
  logic [NUM_SOURCES-1:0]                     source_active;
  logic                                       cnt_wm_regressed;
  logic                                       cnt_wm_accepted;

  // Aggregates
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

  // Lane classifiers and queues
  // Late and early events are dropped and only counted, so the side entries are left open.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    gtw_lane_classifier #(
      .NUM_BANKS    (NUM_BANKS),
      .NUM_SOURCES  (NUM_SOURCES),
      .WM_FIFO_DEPTH(WM_FIFO_DEPTH)
    ) u_classifier (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rec_push         (rec_push[l/2][l%2]),
      .i_rec_data         (rec_data[l/2][l%2]),
      .i_rec_keep_err     (rec_keep_err[l/2][l%2]),
      .i_rec_exclude      ('0),
      .o_rec_ready        (rec_ready[l/2][l%2]),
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
      .o_cnt_excluded     ()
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

  // Bank crossbar
  gtw_bank_xbar #(
    .NUM_LANES(NUM_LANES),
    .NUM_BANKS(NUM_BANKS)
  ) u_xbar (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_head_valid  (head_valid),
    .i_head        (head),
    .i_hold        (hold),
    .o_pop         (pop),
    .o_upd_valid   (upd_valid),
    .o_upd_tag     (upd_tag),
    .o_upd_mask    (upd_mask),
    .o_upd_counts  (upd_counts),
    .o_parity_busy (xbar_parity_busy)
  );

  // Sketch banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    gtw_hh_sketch_bank #(
      .NUM_LANES (NUM_LANES),
      .ROWS      (ROWS),
      .CELLS     (CELLS),
      .CANDIDATES(CANDIDATES)
    ) u_bank (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_upd_valid        (upd_valid[b]),
      .i_upd_tag          (upd_tag[b]),
      .i_upd_mask         (upd_mask[b]),
      .i_upd_counts       (upd_counts[b]),
      .o_hold             (hold[b]),
      .i_weight_sel       (weight_sel),
      .i_panes            (panes),
      .i_threshold        (threshold),
      .i_parity_window    (parity_window),
      .i_probe_req        (probe_req[b]),
      .i_probe_entry      (probe_entry[b]),
      .i_probe_go         (probe_go[b]),
      .o_probe_ready      (probe_ready[b]),
      .i_report_mask      (report_mask),
      .i_keep_mask        (keep_mask),
      .i_report_threshold (report_threshold),
      .o_probe_valid      (probe_valid[b]),
      .o_probe_result     (probe_result[b]),
      .i_clear_start      (clear_start),
      .i_clear_slots      (clear_slots),
      .o_clear_done       (clear_done[b]),
      .o_cand_valid       (cand_valid[b]),
      .o_slot_written     (slot_written[b]),
      .o_refuse_valid     (refuse_valid[b]),
      .o_refuse_pane      (refuse_pane[b]),
      .o_parity_busy      (bank_parity_busy[b]),
      .o_cnt_counted      (bank_cnt_counted[b]),
      .o_cnt_admitted     (bank_cnt_admitted[b]),
      .o_cnt_refused      (bank_cnt_refused[b]),
      .o_cnt_evicted      (bank_cnt_evicted[b])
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

  // Window control, one window per pane
  // Slots need no table ownership, and the reporter takes the parity with the pane index.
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
    .i_flush_done            (report_done),
    .i_table_live            (table_live),
    .i_parity_busy           (parity_busy),
    .i_pipeline_busy         (pipeline_busy),
    .i_output_busy           (1'b0),
    .o_bounds                (bounds),
    .o_table_open            (table_open),
    .o_table_state           (table_state),
    .o_flush_owns            (),
    .o_release               (),
    .o_parity_window         (parity_window),
    .o_freeze                (freeze),
    .o_ingest_open           (ingest_open),
    .o_tracker_restart       (tracker_restart),
    .o_init_done             (ctrl_init_done),
    .o_idle                  (ctrl_idle),
    .o_drain_done            (drain_done),
    .o_flush_start           (flush_start),
    .o_flush_parity          (),
    .o_flush_window          (flush_window),
    .o_flush_window_start    (flush_window_start),
    .o_flush_windows_covered (flush_windows_covered),
    .o_flush_scan            (flush_scan),
    .o_cnt_closed            (cnt_closed),
    .o_cnt_force             (cnt_force),
    .o_cnt_skip              (cnt_skip)
  );

  // Reporter
  gtw_hh_reporter #(
    .NUM_BANKS (NUM_BANKS),
    .CANDIDATES(CANDIDATES),
    .TOPK_MAX  (TOPK_MAX)
  ) u_reporter (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_start            (flush_start),
    .i_scan             (flush_scan),
    .i_pane             (flush_window),
    .i_pane_start       (flush_window_start),
    .i_panes_covered    (flush_windows_covered),
    .o_done             (report_done),
    .o_init_done        (init_done),
    .i_restart          (tracker_restart),
    .i_panes            (panes),
    .i_threshold        (threshold),
    .i_topk             (topk),
    .i_threshold_lowered(threshold_lowered),
    .i_oldest_pane      (oldest_pane),
    .i_cur_pane         (bounds.cur_index),
    .i_cand_valid       (cand_valid),
    .o_probe_req        (probe_req),
    .o_probe_entry      (probe_entry),
    .o_probe_go         (probe_go),
    .i_probe_ready      (probe_ready),
    .o_report_mask      (report_mask),
    .o_keep_mask        (keep_mask),
    .o_report_threshold (report_threshold),
    .i_probe_valid      (probe_valid),
    .i_probe_result     (probe_result),
    .o_clear_start      (clear_start),
    .o_clear_slots      (clear_slots),
    .i_clear_done       (clear_done),
    .i_slot_written     (slot_written),
    .i_refuse_valid     (refuse_valid),
    .i_refuse_pane      (refuse_pane),
    .o_has_data         (has_data),
    .o_active           (reporting),
    .o_tdata            (o_m_axis_tdata),
    .o_tvalid           (o_m_axis_tvalid),
    .i_tready           (i_m_axis_tready),
    .o_cnt_reports      (cnt_reports),
    .o_cnt_results      (cnt_results),
    .o_cnt_incomplete   (cnt_incomplete)
  );

  assign o_m_axis_tkeep = '1;
  assign o_m_axis_tlast = 1'b1;

  // Registers
  gtw_hh_regs #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_BANKS  (NUM_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .NUM_SOURCES(NUM_SOURCES),
    .ROWS       (ROWS),
    .CELLS      (CELLS),
    .CANDIDATES (CANDIDATES),
    .TOPK_MAX   (TOPK_MAX)
  ) u_regs (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_awaddr            (i_s_axil_awaddr),
    .i_awvalid           (i_s_axil_awvalid),
    .o_awready           (o_s_axil_awready),
    .i_wdata             (i_s_axil_wdata),
    .i_wstrb             (i_s_axil_wstrb),
    .i_wvalid            (i_s_axil_wvalid),
    .o_wready            (o_s_axil_wready),
    .o_bresp             (o_s_axil_bresp),
    .o_bvalid            (o_s_axil_bvalid),
    .i_bready            (i_s_axil_bready),
    .i_araddr            (i_s_axil_araddr),
    .i_arvalid           (i_s_axil_arvalid),
    .o_arready           (o_s_axil_arready),
    .o_rdata             (o_s_axil_rdata),
    .o_rresp             (o_s_axil_rresp),
    .o_rvalid            (o_s_axil_rvalid),
    .i_rready            (i_s_axil_rready),
    .o_cfg               (cfg),
    .o_source_enable     (source_enable),
    .o_enable            (enable),
    .o_enable_set        (enable_set),
    .o_drain_req         (drain_req),
    .o_panes             (panes),
    .o_weight_sel        (weight_sel),
    .o_threshold         (threshold),
    .o_topk              (topk),
    .o_threshold_lowered (threshold_lowered),
    .i_init_done         (ctrl_init_done),
    .i_idle              (ctrl_idle),
    .i_drain_done        (drain_done),
    .i_has_data          (|has_data),
    .i_reporting         (reporting),
    .i_table_state       (table_state),
    .i_bounds            (bounds),
    .i_eff_wm            (eff_wm),
    .i_source_active     (source_active),
    .i_occupancy         (occupancy),
    .i_cnt_incr          (cnt_incr)
  );

  // Aggregate busy state and the oldest pane not yet handed to the reporter, counting one handed
  // over in this cycle
  // Every slot counts as data of both parities, so a skip or an idle block needs every slot clear.
  always_comb begin
    parity_busy = xbar_parity_busy;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      parity_busy |= queue_parity_busy[l];
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      parity_busy |= bank_parity_busy[b];
    end
    table_live = {2{|has_data}};
    pipeline_busy = tracker_busy | (|port_busy) | (|lane_busy) | (|parity_busy);
    ingest_stall = |port_backpressure;

    oldest_pane = bounds.cur_index;
    for (int unsigned p = 0; p < 2; p++) begin
      if (table_state[p] == TABLE_DRAINING) begin
        oldest_pane = parity_window[p];
      end
    end
    if (flush_start) begin
      oldest_pane = flush_window;
    end
  end

  // Sum counter increments
  always_comb begin
    cnt_incr = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cnt_incr[int'(HH_CNT_RECORDS_PORT0) + int'(p)] = CNT_INCR_W'(port_records[p]);
      cnt_incr[int'(HH_CNT_BACKPRESSURE_PORT0) + int'(p)] = CNT_INCR_W'(port_backpressure[p]);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      cnt_incr[HH_CNT_EVENTS_IN] += CNT_INCR_W'(lane_cnt_events_in[l]);
      cnt_incr[HH_CNT_EVENTS_LATE] += CNT_INCR_W'(lane_cnt_late[l]);
      cnt_incr[HH_CNT_EVENTS_EARLY] += CNT_INCR_W'(lane_cnt_early[l]);
      cnt_incr[HH_CNT_REJECT_VERSION] += CNT_INCR_W'(lane_cnt_rej_version[l]);
      cnt_incr[HH_CNT_REJECT_TYPE] += CNT_INCR_W'(lane_cnt_rej_type[l]);
      cnt_incr[HH_CNT_REJECT_RESERVED] += CNT_INCR_W'(lane_cnt_rej_reserved[l]);
      cnt_incr[HH_CNT_REJECT_KEEP] += CNT_INCR_W'(lane_cnt_rej_keep[l]);
      cnt_incr[HH_CNT_WM_IGNORED] += CNT_INCR_W'(lane_cnt_wm_ignored[l]);
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      cnt_incr[HH_CNT_EVENTS_COUNTED] += CNT_INCR_W'(bank_cnt_counted[b]);
      cnt_incr[HH_CNT_ADMISSIONS] += CNT_INCR_W'(bank_cnt_admitted[b]);
      cnt_incr[HH_CNT_REFUSALS] += CNT_INCR_W'(bank_cnt_refused[b]);
      cnt_incr[HH_CNT_EVICTIONS] += CNT_INCR_W'(bank_cnt_evicted[b]);
    end
    cnt_incr[HH_CNT_WM_REGRESSED] = CNT_INCR_W'(cnt_wm_regressed);
    cnt_incr[HH_CNT_WM_ACCEPTED] = CNT_INCR_W'(cnt_wm_accepted);
    cnt_incr[HH_CNT_PANES_CLOSED] = CNT_INCR_W'(cnt_closed) + CNT_INCR_W'(cnt_skip);
    cnt_incr[HH_CNT_FORCE_CLOSES] = CNT_INCR_W'(cnt_force);
    cnt_incr[HH_CNT_SKIP_AHEADS] = CNT_INCR_W'(cnt_skip);
    cnt_incr[HH_CNT_REPORTS] = CNT_INCR_W'(cnt_reports);
    cnt_incr[HH_CNT_RESULT_RECORDS] = CNT_INCR_W'(cnt_results);
    cnt_incr[HH_CNT_INCOMPLETE_REPORTS] = CNT_INCR_W'(cnt_incomplete);
  end

`ifndef SYNTHESIS
  a_one_probe_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(probe_go));
  a_one_probe_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(probe_valid));
  a_probe_go_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (probe_go & ~(probe_ready & probe_req)) == '0);
  a_tkeep_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_axis_tvalid |-> !$isunknown(o_m_axis_tdata));
`endif

endmodule
