// Heavy-hitter engine register block

module gtw_hh_regs
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
  parameter int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
  parameter int unsigned ROWS = HH_ROWS_DEF,
  parameter int unsigned CELLS = HH_CELLS_DEF,
  parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF,
  parameter int unsigned TOPK_MAX = HH_TOPK_MAX_DEF,
  localparam int unsigned NUM_LANES = 2 * NUM_PORTS,
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1),
  localparam int unsigned AXIL_ADDR_W = 12,
  localparam int unsigned COUNTERS = HH_CNT_NUM
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,

  // AXI4-Lite slave
  // The low two address bits are ignored because every register is word aligned.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [AXIL_ADDR_W-1:0]                         i_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                           i_awvalid,
  output logic                                           o_awready,
  input  logic [31:0]                                    i_wdata,
  input  logic [3:0]                                     i_wstrb,
  input  logic                                           i_wvalid,
  output logic                                           o_wready,
  output logic [1:0]                                     o_bresp,
  output logic                                           o_bvalid,
  input  logic                                           i_bready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [AXIL_ADDR_W-1:0]                         i_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                           i_arvalid,
  output logic                                           o_arready,
  output logic [31:0]                                    o_rdata,
  output logic [1:0]                                     o_rresp,
  output logic                                           o_rvalid,
  input  logic                                           i_rready,

  // Configuration and control
  output config_t                                        o_cfg,
  output logic [NUM_SOURCES-1:0]                         o_source_enable,
  output logic                                           o_enable,
  output logic                                           o_enable_set,
  output logic                                           o_drain_req,
  output logic [PANES_W-1:0]                             o_panes,
  output logic [1:0]                                     o_weight_sel,
  output logic [THRESHOLD_W-1:0]                         o_threshold,
  output logic [TOPK_W-1:0]                              o_topk,
  output logic                                           o_threshold_lowered,

  // Status and observation
  input  logic                                           i_init_done,
  input  logic                                           i_idle,
  input  logic                                           i_drain_done,
  input  logic                                           i_has_data,
  input  logic                                           i_reporting,
  input  logic [1:0][1:0]                                i_table_state,
  // Only the current index and start are visible in the map.
  /* verilator lint_off UNUSEDSIGNAL */
  input  bounds_t                                        i_bounds,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [TIME_W-1:0]                              i_eff_wm,
  input  logic [NUM_SOURCES-1:0]                         i_source_active,
  input  logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] i_occupancy,
  input  logic [COUNTERS-1:0][CNT_INCR_W-1:0]            i_cnt_incr
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned HIGH_W = TIME_W - DATA_W;
  localparam int unsigned SUM_W = TIME_W + 1;
  localparam int unsigned SPAN_W = TIME_W + 2;
  localparam int unsigned SOURCE_VIEW_W = 2 * DATA_W;
  localparam int unsigned TICK_PERIOD_W = 16;
  localparam int unsigned IDLE_TIMEOUT_W = 12;
  localparam int unsigned WEIGHT_SEL_W = 2;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned LANE_INDEX_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned PEAK_BYTES = DATA_W / 8;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PARAMS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PARAMS_1 = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PANE_LEN_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PANE_LEN_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ORIGIN_LO = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ORIGIN_HI = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LATENESS_LO = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LATENESS_HI = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TICK_PERIOD = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IDLE_TIMEOUT = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ENABLE_0 = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ENABLE_1 = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_PANES = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_WEIGHT_SEL = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CUR_PANE = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CUR_START_LO = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CUR_START_HI = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EFF_WM_LO = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EFF_WM_HI = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ACTIVE_0 = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ACTIVE_1 = 12'h06C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_THRESHOLD = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TOP_K = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_QUEUE_PEAK = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COUNTER = 12'h100;
  localparam int unsigned PEAK_STRIDE = 4;
  localparam int unsigned COUNTER_STRIDE = 8;

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4754_4848;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [DATA_W-1:0] PARAMS_VALUE = {
    8'(ROWS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS), 4'(NUM_PORTS)
  };
  localparam logic [DATA_W-1:0] PARAMS_1_VALUE = {8'(TOPK_MAX), 8'(CANDIDATES), 16'(CELLS)};
  localparam logic [TICK_PERIOD_W-1:0] TICK_PERIOD_RESET = 16'h1000;
  localparam logic [IDLE_TIMEOUT_W-1:0] IDLE_TIMEOUT_RESET = 12'h100;
  localparam logic [PANES_W-1:0] PANES_RESET = PANES_W'(1);
  localparam logic [WEIGHT_SEL_W-1:0] WEIGHT_SEL_RESET = 2'b11;
  localparam logic [THRESHOLD_W-1:0] THRESHOLD_RESET = 32'h100;
  localparam logic [TOPK_W-1:0] TOPK_RESET = TOPK_W'(TOPK_MAX);

  // CTRL bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_DRAIN = 1;
  localparam int unsigned CTRL_CLEAR_COUNT = 2;
  localparam int unsigned CTRL_CLEAR_PEAK = 3;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_ENABLED = 1;
  localparam int unsigned STATUS_IDLE = 2;
  localparam int unsigned STATUS_DRAIN_DONE = 3;
  localparam int unsigned STATUS_PARITY0_LSB = 4;
  localparam int unsigned STATUS_PARITY1_LSB = 6;
  localparam int unsigned STATUS_REFUSE_LSB = 8;
  localparam int unsigned STATUS_REPORTING = 11;
  localparam int unsigned STATUS_DATA = 12;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Reject builds that the register map cannot describe
  if (NUM_PORTS > 15 || NUM_BANKS > PEAK_BYTES || NUM_SOURCES == 0 ||
      NUM_SOURCES > SOURCE_VIEW_W || OCC_W > 8 || NUM_LANES * PEAK_STRIDE > 128 ||
      COUNTERS * COUNTER_STRIDE > 256 || ROWS > 255 || CELLS > 65535 || CANDIDATES > 255 ||
      TOPK_MAX == 0 || TOPK_MAX >= (1 << TOPK_W)) begin : g_bad_size
    $error("gtw_hh_regs: parameters do not fit the register map");
  end

  function automatic logic [DATA_W-1:0] merge_bytes(input logic [DATA_W-1:0] old_value,
                                                    input logic [DATA_W-1:0] new_value,
                                                    input logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Channel state
  logic                                    aw_held_r;
  logic [AXIL_ADDR_W-1:0]                  aw_addr_r;
  logic                                    w_held_r;
  logic [DATA_W-1:0]                       w_data_r;
  logic [STRB_W-1:0]                       w_strb_r;
  logic                                    bvalid_r;
  logic [1:0]                              bresp_r;
  logic                                    ar_held_r;
  logic [AXIL_ADDR_W-1:0]                  ar_addr_r;
  logic                                    rvalid_r;
  logic [1:0]                              rresp_r;
  logic [DATA_W-1:0]                       rdata_r;
  logic                                    aw_take;
  logic                                    w_take;
  logic                                    ar_take;
  logic                                    write_exec;
  logic                                    read_exec;

  // Configuration and control state
  logic [TIME_W-1:0]                       pane_len_r;
  logic [TIME_W-1:0]                       pane_len_nxt;
  logic [TIME_W-1:0]                       origin_r;
  logic [TIME_W-1:0]                       origin_nxt;
  logic [TIME_W-1:0]                       lateness_r;
  logic [TIME_W-1:0]                       lateness_nxt;
  logic [TICK_PERIOD_W-1:0]                tick_period_r;
  logic [TICK_PERIOD_W-1:0]                tick_period_nxt;
  logic [IDLE_TIMEOUT_W-1:0]               idle_timeout_r;
  logic [IDLE_TIMEOUT_W-1:0]               idle_timeout_nxt;
  logic [NUM_SOURCES-1:0]                  source_enable_r;
  logic [NUM_SOURCES-1:0]                  source_enable_nxt;
  logic [SOURCE_VIEW_W-1:0]                source_merged;
  logic [PANES_W-1:0]                      panes_r;
  logic [PANES_W-1:0]                      panes_nxt;
  logic [WEIGHT_SEL_W-1:0]                 weight_sel_r;
  logic [WEIGHT_SEL_W-1:0]                 weight_sel_nxt;
  logic                                    enable_r;
  logic                                    enable_set_r;
  logic                                    drain_req_r;
  hh_refuse_e                              refuse_r;

  // Threshold and top-K state
  logic [THRESHOLD_W-1:0]                  threshold_r;
  logic [TOPK_W-1:0]                       topk_r;
  logic                                    threshold_lowered_r;
  logic [DATA_W-1:0]                       threshold_merged;
  logic [DATA_W-1:0]                       topk_merged;
  logic                                    threshold_zero;
  logic                                    topk_bad;
  logic                                    threshold_accept;
  logic                                    topk_accept;

  // Drain state
  logic                                    drain_active_r;
  logic                                    drain_done_r;
  logic                                    drain_write;
  logic                                    drain_seen;
  logic                                    drain_repeat;
  logic                                    drain_finish;

  // Enable checks
  logic [SPAN_W-1:0]                       span_len_r;
  logic [SUM_W-1:0]                        far_end_sum;
  logic                                    len_zero_r;
  logic                                    lateness_high_r;
  logic                                    no_source_r;
  logic                                    overflow_r;
  logic                                    panes_bad_r;
  logic                                    weight_zero_r;
  hh_refuse_e                              refuse_reason;

  // Write decode
  logic                                    ctrl_target;
  logic                                    config_target;
  logic                                    threshold_target;
  logic                                    topk_target;
  logic                                    config_open;
  logic                                    config_accept;
  logic [7:0]                              ctrl_byte;
  logic                                    enable_request;
  logic                                    enable_rise;
  logic                                    drain_refused;
  logic                                    enable_refused;
  logic                                    ctrl_accept;
  logic                                    enable_accept;
  logic                                    write_error;
  logic                                    clear_count;
  logic                                    clear_peak;

  // Read decode
  logic [DATA_W-1:0]                       read_data;
  logic                                    read_error;
  logic                                    read_latch;
  logic [HIGH_W-1:0]                       read_high;
  logic [HIGH_W-1:0]                       high_latch_r;
  logic [SOURCE_VIEW_W-1:0]                active_view;
  logic [SOURCE_VIEW_W-1:0]                enable_view;
  logic                                    ar_is_counter;
  logic                                    ar_is_peak;
  logic [COUNTER_INDEX_W-1:0]              ar_counter;
  logic [LANE_INDEX_W-1:0]                 ar_lane;

  // Counters and peaks
  logic [COUNTERS-1:0][CNT_INCR_W-1:0]     incr_r;
  logic [COUNTERS-1:0][CNT_W-1:0]          count_value;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] peak_r;
  logic [NUM_LANES-1:0][DATA_W-1:0]        peak_word;

  // Handshakes
  assign o_awready = i_rst_n && !aw_held_r && !bvalid_r;
  assign o_wready = i_rst_n && !w_held_r && !bvalid_r;
  assign o_arready = i_rst_n && !ar_held_r && !rvalid_r;
  assign aw_take = i_awvalid && o_awready;
  assign w_take = i_wvalid && o_wready;
  assign ar_take = i_arvalid && o_arready;

  // The enable checks lag a configuration write by two cycles. The next write cannot execute
  // sooner than three cycles after it, because its address waits for the B channel to clear.
  assign write_exec = aw_held_r && w_held_r;
  assign read_exec = ar_held_r;

  // Write channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end else if (write_exec) begin
        aw_held_r <= 1'b0;
      end

      if (w_take) begin
        w_held_r <= 1'b1;
      end else if (write_exec) begin
        w_held_r <= 1'b0;
      end

      if (write_exec) begin
        bvalid_r <= 1'b1;
        bresp_r  <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (o_bvalid && i_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= {i_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    end
    if (w_take) begin
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
    end
  end

  // Read channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r    <= 1'b0;
      rvalid_r     <= 1'b0;
      rresp_r      <= RESP_OKAY;
      rdata_r      <= '0;
      high_latch_r <= '0;
    end else begin
      if (ar_take) begin
        ar_held_r <= 1'b1;
      end else if (read_exec) begin
        ar_held_r <= 1'b0;
      end

      if (read_exec) begin
        rvalid_r <= 1'b1;
        rresp_r  <= read_error ? RESP_SLVERR : RESP_OKAY;
        rdata_r  <= read_data;
        if (read_latch) begin
          high_latch_r <= read_high;
        end
      end else if (o_rvalid && i_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r <= {i_araddr[AXIL_ADDR_W-1:2], 2'b00};
    end
  end

  // Gate the valids with reset: the flops keep their old value in the first reset cycle.
  assign o_bvalid = bvalid_r && i_rst_n;
  assign o_bresp = bresp_r;
  assign o_rvalid = rvalid_r && i_rst_n;
  assign o_rresp = rresp_r;
  assign o_rdata = rdata_r;

  // Decode the write target
  assign ctrl_target = (aw_addr_r == ADDR_CTRL);
  assign config_target = (aw_addr_r >= ADDR_PANE_LEN_LO) && (aw_addr_r <= ADDR_WEIGHT_SEL);
  assign threshold_target = (aw_addr_r == ADDR_THRESHOLD);
  assign topk_target = (aw_addr_r == ADDR_TOP_K);
  assign config_open = !enable_r && i_idle && i_init_done;
  assign config_accept = write_exec && config_target && config_open;

  // Judge THRESHOLD and TOP_K writes on the merged word
  always_comb begin
    threshold_merged = merge_bytes(threshold_r, w_data_r, w_strb_r);
    topk_merged = merge_bytes(DATA_W'(topk_r), w_data_r, w_strb_r);
    threshold_zero = (threshold_merged == '0);
    topk_bad = (topk_merged == '0) || (topk_merged > TOPK_MAX);
    threshold_accept = write_exec && threshold_target && !threshold_zero;
    topk_accept = write_exec && topk_target && !topk_bad;
  end

  // Pick the first refusal reason
  always_comb begin
    if (len_zero_r) begin
      refuse_reason = HH_REFUSE_LEN_ZERO;
    end else if (lateness_high_r) begin
      refuse_reason = HH_REFUSE_LATENESS;
    end else if (no_source_r) begin
      refuse_reason = HH_REFUSE_NO_SOURCE;
    end else if (overflow_r) begin
      refuse_reason = HH_REFUSE_OVERFLOW;
    end else if (panes_bad_r) begin
      refuse_reason = HH_REFUSE_PANES;
    end else if (weight_zero_r) begin
      refuse_reason = HH_REFUSE_WEIGHT;
    end else begin
      refuse_reason = HH_REFUSE_NONE;
    end
  end

  // Judge a CTRL write
  always_comb begin
    ctrl_byte = w_strb_r[0] ? w_data_r[7:0] : 8'(enable_r);
    enable_request = ctrl_byte[CTRL_ENABLE];
    enable_rise = enable_request && !enable_r;
    drain_refused = ctrl_byte[CTRL_DRAIN] && (enable_r || enable_request);
    enable_refused = enable_rise && (refuse_reason != HH_REFUSE_NONE);
    ctrl_accept = write_exec && ctrl_target && !drain_refused && !enable_refused;
    enable_accept = ctrl_accept && enable_rise;
    drain_write = ctrl_accept && ctrl_byte[CTRL_DRAIN];
    clear_count = ctrl_accept && ctrl_byte[CTRL_CLEAR_COUNT];
    clear_peak = ctrl_accept && ctrl_byte[CTRL_CLEAR_PEAK];
    write_error = !(ctrl_target || config_target || threshold_target || topk_target) ||
        (config_target && !config_open) || (ctrl_target && (drain_refused || enable_refused)) ||
        (threshold_target && threshold_zero) || (topk_target && topk_bad);
  end

  // Follow the drain through window control's passes
  // Window control drops its done flag the cycle after a request, so skip the cycle in which a
  // request is out to avoid asking twice on one done.
  always_comb begin
    drain_seen = drain_active_r && i_drain_done && !drain_req_r && !enable_accept;
    drain_repeat = drain_seen && i_has_data;
    drain_finish = drain_seen && !i_has_data;
  end

  // Control bits and pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      enable_set_r   <= 1'b0;
      drain_req_r    <= 1'b0;
      drain_active_r <= 1'b0;
      drain_done_r   <= 1'b0;
      refuse_r       <= HH_REFUSE_NONE;
    end else begin
      enable_set_r <= enable_accept;
      drain_req_r  <= drain_write || drain_repeat;
      if (ctrl_accept) begin
        enable_r <= enable_request;
      end
      if (write_exec && ctrl_target && enable_rise && !drain_refused) begin
        refuse_r <= refuse_reason;
      end

      // Let a drain write outrank a finish in the same cycle, because its request is already out.
      if (enable_accept) begin
        drain_active_r <= 1'b0;
      end else if (drain_write) begin
        drain_active_r <= 1'b1;
      end else if (drain_finish) begin
        drain_active_r <= 1'b0;
      end

      if (enable_accept || drain_write) begin
        drain_done_r <= 1'b0;
      end else if (drain_finish) begin
        drain_done_r <= 1'b1;
      end
    end
  end

  // Take THRESHOLD and TOP_K, flagging a lower threshold in the cycle it lands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r         <= THRESHOLD_RESET;
      topk_r              <= TOPK_RESET;
      threshold_lowered_r <= 1'b0;
    end else begin
      threshold_lowered_r <= threshold_accept && (threshold_merged < threshold_r);
      if (threshold_accept) begin
        threshold_r <= threshold_merged;
      end
      if (topk_accept) begin
        topk_r <= TOPK_W'(topk_merged);
      end
    end
  end

  // Merge a configuration write
  always_comb begin
    pane_len_nxt = pane_len_r;
    origin_nxt = origin_r;
    lateness_nxt = lateness_r;
    tick_period_nxt = tick_period_r;
    idle_timeout_nxt = idle_timeout_r;
    panes_nxt = panes_r;
    weight_sel_nxt = weight_sel_r;
    source_merged = '0;
    source_merged[NUM_SOURCES-1:0] = source_enable_r;
    if (config_accept) begin
      case (aw_addr_r)
        ADDR_PANE_LEN_LO: begin
          pane_len_nxt[DATA_W-1:0] = merge_bytes(pane_len_r[DATA_W-1:0], w_data_r, w_strb_r);
        end
        ADDR_PANE_LEN_HI: begin
          pane_len_nxt[TIME_W-1:DATA_W] =
              HIGH_W'(merge_bytes(DATA_W'(pane_len_r[TIME_W-1:DATA_W]), w_data_r, w_strb_r));
        end
        ADDR_ORIGIN_LO: begin
          origin_nxt[DATA_W-1:0] = merge_bytes(origin_r[DATA_W-1:0], w_data_r, w_strb_r);
        end
        ADDR_ORIGIN_HI: begin
          origin_nxt[TIME_W-1:DATA_W] =
              HIGH_W'(merge_bytes(DATA_W'(origin_r[TIME_W-1:DATA_W]), w_data_r, w_strb_r));
        end
        ADDR_LATENESS_LO: begin
          lateness_nxt[DATA_W-1:0] = merge_bytes(lateness_r[DATA_W-1:0], w_data_r, w_strb_r);
        end
        ADDR_LATENESS_HI: begin
          lateness_nxt[TIME_W-1:DATA_W] =
              HIGH_W'(merge_bytes(DATA_W'(lateness_r[TIME_W-1:DATA_W]), w_data_r, w_strb_r));
        end
        ADDR_TICK_PERIOD: begin
          tick_period_nxt = TICK_PERIOD_W'(merge_bytes(DATA_W'(tick_period_r), w_data_r, w_strb_r));
        end
        ADDR_IDLE_TIMEOUT: begin
          idle_timeout_nxt =
              IDLE_TIMEOUT_W'(merge_bytes(DATA_W'(idle_timeout_r), w_data_r, w_strb_r));
        end
        ADDR_SOURCE_ENABLE_0: begin
          source_merged[DATA_W-1:0] = merge_bytes(source_merged[DATA_W-1:0], w_data_r, w_strb_r);
        end
        ADDR_SOURCE_ENABLE_1: begin
          source_merged[SOURCE_VIEW_W-1:DATA_W] =
              merge_bytes(source_merged[SOURCE_VIEW_W-1:DATA_W], w_data_r, w_strb_r);
        end
        ADDR_PANES: begin
          panes_nxt = PANES_W'(merge_bytes(DATA_W'(panes_r), w_data_r, w_strb_r));
        end
        ADDR_WEIGHT_SEL: begin
          weight_sel_nxt = WEIGHT_SEL_W'(merge_bytes(DATA_W'(weight_sel_r), w_data_r, w_strb_r));
        end
        default: ;
      endcase
    end
    source_enable_nxt = source_merged[NUM_SOURCES-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pane_len_r      <= '0;
      origin_r        <= '0;
      lateness_r      <= '0;
      tick_period_r   <= TICK_PERIOD_RESET;
      idle_timeout_r  <= IDLE_TIMEOUT_RESET;
      source_enable_r <= '1;
      panes_r         <= PANES_RESET;
      weight_sel_r    <= WEIGHT_SEL_RESET;
    end else begin
      pane_len_r      <= pane_len_nxt;
      origin_r        <= origin_nxt;
      lateness_r      <= lateness_nxt;
      tick_period_r   <= tick_period_nxt;
      idle_timeout_r  <= idle_timeout_nxt;
      source_enable_r <= source_enable_nxt;
      panes_r         <= panes_nxt;
      weight_sel_r    <= weight_sel_nxt;
    end
  end

  assign o_cfg = '{
      window_len: pane_len_r,
      origin: origin_r,
      lateness: lateness_r,
      tick_period: tick_period_r,
      idle_timeout: idle_timeout_r
  };
  assign o_source_enable = source_enable_r;
  assign o_enable = enable_r;
  assign o_enable_set = enable_set_r;
  assign o_drain_req = drain_req_r;
  assign o_panes = panes_r;
  assign o_weight_sel = weight_sel_r;
  assign o_threshold = threshold_r;
  assign o_topk = topk_r;
  assign o_threshold_lowered = threshold_lowered_r;

  // Precompute the enable checks, one wide add per stage, reset to the checks of the reset values.
  // Window control keeps the boundary four lengths ahead, so that one must fit in 48 bits.
  assign far_end_sum = SUM_W'(origin_r) + SUM_W'(span_len_r[TIME_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_len_r      <= '0;
      len_zero_r      <= 1'b1;
      lateness_high_r <= 1'b1;
      no_source_r     <= 1'b0;
      overflow_r      <= 1'b0;
      panes_bad_r     <= 1'b0;
      weight_zero_r   <= 1'b0;
    end else begin
      span_len_r      <= {pane_len_r, 2'b00};
      len_zero_r      <= (pane_len_r == '0);
      lateness_high_r <= (lateness_r >= pane_len_r);
      no_source_r     <= (source_enable_r == '0);
      overflow_r      <= far_end_sum[TIME_W] || (span_len_r[SPAN_W-1:TIME_W] != '0);
      panes_bad_r     <= (panes_r == '0) || (panes_r > PANES_W'(PANES_MAX));
      weight_zero_r   <= (weight_sel_r == '0);
    end
  end

  // Register the increments before the wide add
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      incr_r <= '0;
    end else begin
      incr_r <= i_cnt_incr;
    end
  end

  // Event counters
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [CNT_W-1:0] count_r;

    // Restart from this cycle's increment on a clear, so no event is lost
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else if (clear_count) begin
        count_r <= CNT_W'(incr_r[i]);
      end else begin
        count_r <= count_r + CNT_W'(incr_r[i]);
      end
    end

    assign count_value[i] = count_r;
  end

  // Queue occupancy peaks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (clear_peak || (i_occupancy[l][b] > peak_r[l][b])) begin
            peak_r[l][b] <= i_occupancy[l][b];
          end
        end
      end
    end
  end

  always_comb begin
    peak_word = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        peak_word[l][8*b+:8] = 8'(peak_r[l][b]);
      end
    end
  end

  // Decode the read address
  assign ar_is_counter = (ar_addr_r >= ADDR_COUNTER) &&
      (32'(ar_addr_r) < 32'(ADDR_COUNTER) + COUNTER_STRIDE * COUNTERS);
  assign ar_is_peak = (ar_addr_r >= ADDR_QUEUE_PEAK) &&
      (32'(ar_addr_r) < 32'(ADDR_QUEUE_PEAK) + PEAK_STRIDE * NUM_LANES);
  assign ar_counter = ar_addr_r[$clog2(COUNTER_STRIDE)+:COUNTER_INDEX_W];
  assign ar_lane = ar_addr_r[$clog2(PEAK_STRIDE)+:LANE_INDEX_W];

  // Widen the source masks to two words
  always_comb begin
    enable_view = '0;
    enable_view[NUM_SOURCES-1:0] = source_enable_r;
    active_view = '0;
    active_view[NUM_SOURCES-1:0] = i_source_active & source_enable_r;
  end

  // Select read data
  always_comb begin
    read_data = '0;
    read_error = 1'b0;
    read_latch = 1'b0;
    read_high = '0;
    if (ar_is_counter) begin
      if (ar_addr_r[2]) begin
        read_data = DATA_W'(high_latch_r);
      end else begin
        read_data = count_value[ar_counter][DATA_W-1:0];
        read_high = count_value[ar_counter][CNT_W-1:DATA_W];
        read_latch = 1'b1;
      end
    end else if (ar_is_peak) begin
      read_data = peak_word[ar_lane];
    end else begin
      case (ar_addr_r)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_VERSION: read_data = VERSION_VALUE;
        ADDR_PARAMS: read_data = PARAMS_VALUE;
        ADDR_PARAMS_1: read_data = PARAMS_1_VALUE;
        ADDR_CTRL: read_data[CTRL_ENABLE] = enable_r;
        ADDR_STATUS: begin
          read_data[STATUS_INIT_DONE] = i_init_done;
          read_data[STATUS_ENABLED] = enable_r;
          read_data[STATUS_IDLE] = i_idle;
          read_data[STATUS_DRAIN_DONE] = drain_done_r;
          read_data[STATUS_PARITY0_LSB+:2] = i_table_state[0];
          read_data[STATUS_PARITY1_LSB+:2] = i_table_state[1];
          read_data[STATUS_REFUSE_LSB+:3] = refuse_r;
          read_data[STATUS_REPORTING] = i_reporting;
          read_data[STATUS_DATA] = i_has_data;
        end
        ADDR_PANE_LEN_LO: read_data = pane_len_r[DATA_W-1:0];
        ADDR_PANE_LEN_HI: read_data = DATA_W'(pane_len_r[TIME_W-1:DATA_W]);
        ADDR_ORIGIN_LO: read_data = origin_r[DATA_W-1:0];
        ADDR_ORIGIN_HI: read_data = DATA_W'(origin_r[TIME_W-1:DATA_W]);
        ADDR_LATENESS_LO: read_data = lateness_r[DATA_W-1:0];
        ADDR_LATENESS_HI: read_data = DATA_W'(lateness_r[TIME_W-1:DATA_W]);
        ADDR_TICK_PERIOD: read_data = DATA_W'(tick_period_r);
        ADDR_IDLE_TIMEOUT: read_data = DATA_W'(idle_timeout_r);
        ADDR_SOURCE_ENABLE_0: read_data = enable_view[DATA_W-1:0];
        ADDR_SOURCE_ENABLE_1: read_data = enable_view[SOURCE_VIEW_W-1:DATA_W];
        ADDR_PANES: read_data = DATA_W'(panes_r);
        ADDR_WEIGHT_SEL: read_data = DATA_W'(weight_sel_r);
        ADDR_CUR_PANE: read_data = i_bounds.cur_index;
        ADDR_CUR_START_LO: begin
          read_data = i_bounds.cur_start[DATA_W-1:0];
          read_high = i_bounds.cur_start[TIME_W-1:DATA_W];
          read_latch = 1'b1;
        end
        ADDR_EFF_WM_LO: begin
          read_data = i_eff_wm[DATA_W-1:0];
          read_high = i_eff_wm[TIME_W-1:DATA_W];
          read_latch = 1'b1;
        end
        ADDR_CUR_START_HI, ADDR_EFF_WM_HI: read_data = DATA_W'(high_latch_r);
        ADDR_SOURCE_ACTIVE_0: read_data = active_view[DATA_W-1:0];
        ADDR_SOURCE_ACTIVE_1: read_data = active_view[SOURCE_VIEW_W-1:DATA_W];
        ADDR_THRESHOLD: read_data = threshold_r;
        ADDR_TOP_K: read_data = DATA_W'(topk_r);
        default: read_error = 1'b1;
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [SUM_W:0] far_end_check;
  logic [SUM_W+1:0] far_end_now;
  assign far_end_check = (SUM_W + 1)'(o_cfg.origin) + 3 * (SUM_W + 1)'(o_cfg.window_len);
  assign far_end_now = (SUM_W + 2)'(origin_r) + 4 * (SUM_W + 2)'(pane_len_r);

  // Master side of the handshakes
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_awvalid && !o_awready |=> i_awvalid && $stable(
      i_awaddr
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && !o_wready |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
  ));

  // Responses held until taken
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ));
  a_b_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid |-> (o_bresp == RESP_OKAY) || (o_bresp == RESP_SLVERR));
  a_r_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid |-> (o_rresp == RESP_OKAY) || (o_rresp == RESP_SLVERR));
  a_r_error_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && (o_rresp == RESP_SLVERR) |-> (o_rdata == '0));

  // One transaction per channel
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (aw_held_r || w_held_r) |-> !bvalid_r);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_held_r |-> !rvalid_r);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_awready && !o_wready && !o_arready && !o_bvalid && !o_rvalid);

  // Control invariants
  a_config_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enable |=> $stable(
      o_cfg
  ) && $stable(
      o_source_enable
  ) && $stable(
      o_panes
  ) && $stable(
      o_weight_sel
  ));
  a_enable_set_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enable_set |-> o_enable && !$past(
      o_enable
  ));
  a_enable_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enable_set |-> (o_cfg.window_len != '0) && (o_cfg.lateness < o_cfg.window_len) &&
      (o_source_enable != '0) && (far_end_check <= (SUM_W + 1)'({TIME_W{1'b1}})) &&
      (o_panes != '0) && (o_panes <= PANES_W'(PANES_MAX)) && (o_weight_sel != '0));
  a_drain_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_req |-> !o_enable);
  a_drain_active_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_active_r |-> !o_enable);
  a_drain_done_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_done_r |-> !drain_active_r);
  a_refuse_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_r <= HH_REFUSE_WEIGHT);
  a_checks_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_exec && ctrl_target |-> (len_zero_r == (pane_len_r == '0)) &&
      (lateness_high_r == (lateness_r >= pane_len_r)) &&
      (no_source_r == (source_enable_r == '0)) &&
      (overflow_r == (far_end_now > (SUM_W + 2)'({TIME_W{1'b1}}))) &&
      (panes_bad_r == ((panes_r == '0) || (panes_r > PANES_W'(PANES_MAX)))) &&
      (weight_zero_r == (weight_sel_r == '0)));

  // Threshold and top-K stay in range
  a_threshold_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_threshold != '0);
  a_topk_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_topk != '0) && (o_topk <= TOPK_W'(TOPK_MAX)));
  a_lowered_only_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $changed(o_threshold) |->
      (o_threshold_lowered == (o_threshold < $past(o_threshold))));
  a_lowered_with_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_threshold_lowered |-> $changed(o_threshold));
`endif

endmodule
