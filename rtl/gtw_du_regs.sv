// Distinct-user counter registers

module gtw_du_regs
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter  int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter  int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter  int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  parameter  int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
  parameter  int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter  int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter  int unsigned REGS_PER_WORD = DU_REGS_PER_WORD_DEF,
  localparam int unsigned NUM_LANES = 2 * NUM_PORTS,
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1),
  localparam int unsigned AXIL_ADDR_W = 12,
  localparam int unsigned COUNTERS = DU_CNT_NUM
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
  output logic [1:0]                                     o_type_sel,
  output logic                                           o_export,

  // Status and observation
  input  logic                                           i_init_done,
  input  logic                                           i_idle,
  input  logic                                           i_drain_done,
  input  logic                                           i_has_data,
  input  logic                                           i_flushing,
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
  localparam int unsigned TYPE_SEL_W = 2;
  localparam int unsigned REFUSE_W = 3;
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
  localparam logic [AXIL_ADDR_W-1:0] ADDR_WINDOW_LEN_LO = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_WINDOW_LEN_HI = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ORIGIN_LO = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ORIGIN_HI = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LATENESS_LO = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LATENESS_HI = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TICK_PERIOD = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IDLE_TIMEOUT = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ENABLE_0 = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ENABLE_1 = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_TYPE_SEL = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EXPORT = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CUR_WINDOW = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CUR_START_LO = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CUR_START_HI = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EFF_WM_LO = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_EFF_WM_HI = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ACTIVE_0 = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_SOURCE_ACTIVE_1 = 12'h06C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_QUEUE_PEAK = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_COUNTER = 12'h100;
  localparam int unsigned PEAK_STRIDE = 4;
  localparam int unsigned COUNTER_STRIDE = 8;

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4754_4455;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [DATA_W-1:0] PARAMS_VALUE = {
    8'(INDEX_BITS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS), 4'(NUM_PORTS)
  };
  localparam logic [DATA_W-1:0] PARAMS_1_VALUE = {8'h00, 8'(REGS_PER_WORD), 16'(CAMPAIGNS)};
  localparam logic [TICK_PERIOD_W-1:0] TICK_PERIOD_RESET = 16'h1000;
  localparam logic [IDLE_TIMEOUT_W-1:0] IDLE_TIMEOUT_RESET = 12'h100;
  localparam logic [TYPE_SEL_W-1:0] TYPE_SEL_RESET = 2'b11;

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
  localparam int unsigned STATUS_FLUSHING = 11;
  localparam int unsigned STATUS_DATA = 12;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Reject builds that the register map cannot describe
  if (NUM_PORTS > 15 || NUM_BANKS > PEAK_BYTES || NUM_SOURCES == 0 ||
      NUM_SOURCES > SOURCE_VIEW_W || OCC_W > 8 || NUM_LANES * PEAK_STRIDE > 128 ||
      COUNTERS * COUNTER_STRIDE > 256 || INDEX_BITS > 255 || CAMPAIGNS > 65535 ||
      REGS_PER_WORD > 255) begin : g_bad_size
    $error("gtw_du_regs: parameters do not fit the register map");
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
  logic [TIME_W-1:0]                       window_len_r;
  logic [TIME_W-1:0]                       window_len_nxt;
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
  logic [TYPE_SEL_W-1:0]                   type_sel_r;
  logic [TYPE_SEL_W-1:0]                   type_sel_nxt;
  logic                                    export_r;
  logic                                    export_nxt;
  logic                                    enable_r;
  logic                                    enable_set_r;
  logic                                    drain_req_r;
  logic [REFUSE_W-1:0]                     refuse_r;

  // Enable checks
  logic [SPAN_W-1:0]                       span_len_r;
  logic [SUM_W-1:0]                        far_end_sum;
  logic                                    len_zero_r;
  logic                                    lateness_high_r;
  logic                                    no_source_r;
  logic                                    overflow_r;
  logic                                    type_zero_r;
  logic [REFUSE_W-1:0]                     refuse_reason;

  // Write decode
  logic                                    ctrl_target;
  logic                                    config_target;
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
  assign config_target = (aw_addr_r >= ADDR_WINDOW_LEN_LO) && (aw_addr_r <= ADDR_EXPORT);
  assign config_open = !enable_r && i_idle && i_init_done;
  assign config_accept = write_exec && config_target && config_open;

  // Pick the first refusal reason
  always_comb begin
    if (len_zero_r) begin
      refuse_reason = REFUSE_LEN_ZERO;
    end else if (lateness_high_r) begin
      refuse_reason = REFUSE_LATENESS;
    end else if (no_source_r) begin
      refuse_reason = REFUSE_NO_SOURCE;
    end else if (overflow_r) begin
      refuse_reason = REFUSE_OVERFLOW;
    end else if (type_zero_r) begin
      refuse_reason = DU_REFUSE_TYPE_SEL;
    end else begin
      refuse_reason = REFUSE_NONE;
    end
  end

  // Judge a CTRL write
  always_comb begin
    ctrl_byte = w_strb_r[0] ? w_data_r[7:0] : 8'(enable_r);
    enable_request = ctrl_byte[CTRL_ENABLE];
    enable_rise = enable_request && !enable_r;
    drain_refused = ctrl_byte[CTRL_DRAIN] && (enable_r || enable_request);
    enable_refused = enable_rise && (refuse_reason != REFUSE_NONE);
    ctrl_accept = write_exec && ctrl_target && !drain_refused && !enable_refused;
    enable_accept = ctrl_accept && enable_rise;
    clear_count = ctrl_accept && ctrl_byte[CTRL_CLEAR_COUNT];
    clear_peak = ctrl_accept && ctrl_byte[CTRL_CLEAR_PEAK];
    write_error = !(ctrl_target || config_target) || (config_target && !config_open) ||
        (ctrl_target && (drain_refused || enable_refused));
  end

  // Control bits and pulses
  // Window control runs the whole drain and keeps its done flag, so one request suffices.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      enable_set_r <= 1'b0;
      drain_req_r  <= 1'b0;
      refuse_r     <= REFUSE_NONE;
    end else begin
      enable_set_r <= enable_accept;
      drain_req_r  <= ctrl_accept && ctrl_byte[CTRL_DRAIN];
      if (ctrl_accept) begin
        enable_r <= enable_request;
      end
      if (write_exec && ctrl_target && enable_rise && !drain_refused) begin
        refuse_r <= refuse_reason;
      end
    end
  end

  // Merge a configuration write
  always_comb begin
    window_len_nxt = window_len_r;
    origin_nxt = origin_r;
    lateness_nxt = lateness_r;
    tick_period_nxt = tick_period_r;
    idle_timeout_nxt = idle_timeout_r;
    type_sel_nxt = type_sel_r;
    export_nxt = export_r;
    source_merged = '0;
    source_merged[NUM_SOURCES-1:0] = source_enable_r;
    if (config_accept) begin
      case (aw_addr_r)
        ADDR_WINDOW_LEN_LO: begin
          window_len_nxt[DATA_W-1:0] = merge_bytes(window_len_r[DATA_W-1:0], w_data_r, w_strb_r);
        end
        ADDR_WINDOW_LEN_HI: begin
          window_len_nxt[TIME_W-1:DATA_W] =
              HIGH_W'(merge_bytes(DATA_W'(window_len_r[TIME_W-1:DATA_W]), w_data_r, w_strb_r));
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
        ADDR_TYPE_SEL: begin
          type_sel_nxt = TYPE_SEL_W'(merge_bytes(DATA_W'(type_sel_r), w_data_r, w_strb_r));
        end
        ADDR_EXPORT: begin
          export_nxt = w_strb_r[0] ? w_data_r[0] : export_r;
        end
        default: ;
      endcase
    end
    source_enable_nxt = source_merged[NUM_SOURCES-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_len_r    <= '0;
      origin_r        <= '0;
      lateness_r      <= '0;
      tick_period_r   <= TICK_PERIOD_RESET;
      idle_timeout_r  <= IDLE_TIMEOUT_RESET;
      source_enable_r <= '1;
      type_sel_r      <= TYPE_SEL_RESET;
      export_r        <= 1'b0;
    end else begin
      window_len_r    <= window_len_nxt;
      origin_r        <= origin_nxt;
      lateness_r      <= lateness_nxt;
      tick_period_r   <= tick_period_nxt;
      idle_timeout_r  <= idle_timeout_nxt;
      source_enable_r <= source_enable_nxt;
      type_sel_r      <= type_sel_nxt;
      export_r        <= export_nxt;
    end
  end

  assign o_cfg = '{
      window_len: window_len_r,
      origin: origin_r,
      lateness: lateness_r,
      tick_period: tick_period_r,
      idle_timeout: idle_timeout_r
  };
  assign o_source_enable = source_enable_r;
  assign o_enable = enable_r;
  assign o_enable_set = enable_set_r;
  assign o_drain_req = drain_req_r;
  assign o_type_sel = type_sel_r;
  assign o_export = export_r;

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
      type_zero_r     <= 1'b0;
    end else begin
      span_len_r      <= {window_len_r, 2'b00};
      len_zero_r      <= (window_len_r == '0);
      lateness_high_r <= (lateness_r >= window_len_r);
      no_source_r     <= (source_enable_r == '0);
      overflow_r      <= far_end_sum[TIME_W] || (span_len_r[SPAN_W-1:TIME_W] != '0);
      type_zero_r     <= (type_sel_r == '0);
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
          read_data[STATUS_DRAIN_DONE] = i_drain_done;
          read_data[STATUS_PARITY0_LSB+:2] = i_table_state[0];
          read_data[STATUS_PARITY1_LSB+:2] = i_table_state[1];
          read_data[STATUS_REFUSE_LSB+:REFUSE_W] = refuse_r;
          read_data[STATUS_FLUSHING] = i_flushing;
          read_data[STATUS_DATA] = i_has_data;
        end
        ADDR_WINDOW_LEN_LO: read_data = window_len_r[DATA_W-1:0];
        ADDR_WINDOW_LEN_HI: read_data = DATA_W'(window_len_r[TIME_W-1:DATA_W]);
        ADDR_ORIGIN_LO: read_data = origin_r[DATA_W-1:0];
        ADDR_ORIGIN_HI: read_data = DATA_W'(origin_r[TIME_W-1:DATA_W]);
        ADDR_LATENESS_LO: read_data = lateness_r[DATA_W-1:0];
        ADDR_LATENESS_HI: read_data = DATA_W'(lateness_r[TIME_W-1:DATA_W]);
        ADDR_TICK_PERIOD: read_data = DATA_W'(tick_period_r);
        ADDR_IDLE_TIMEOUT: read_data = DATA_W'(idle_timeout_r);
        ADDR_SOURCE_ENABLE_0: read_data = enable_view[DATA_W-1:0];
        ADDR_SOURCE_ENABLE_1: read_data = enable_view[SOURCE_VIEW_W-1:DATA_W];
        ADDR_TYPE_SEL: read_data = DATA_W'(type_sel_r);
        ADDR_EXPORT: read_data = DATA_W'(export_r);
        ADDR_CUR_WINDOW: read_data = i_bounds.cur_index;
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
        default: read_error = 1'b1;
      endcase
    end
  end

`ifndef SYNTHESIS
  logic [SUM_W:0] far_end_check;
  logic [SUM_W+1:0] far_end_now;
  assign far_end_check = (SUM_W + 1)'(o_cfg.origin) + 3 * (SUM_W + 1)'(o_cfg.window_len);
  assign far_end_now = (SUM_W + 2)'(origin_r) + 4 * (SUM_W + 2)'(window_len_r);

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
      o_type_sel
  ) && $stable(
      o_export
  ));
  a_config_only_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !config_open |=> $stable(o_cfg) && $stable(o_source_enable) && $stable(o_type_sel) &&
      $stable(o_export));
  a_enable_set_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enable_set |-> o_enable && !$past(
      o_enable
  ));
  a_enable_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enable_set |-> (o_cfg.window_len != '0) && (o_cfg.lateness < o_cfg.window_len) &&
      (o_source_enable != '0) && (far_end_check <= (SUM_W + 1)'({TIME_W{1'b1}})) &&
      (o_type_sel != '0));
  a_drain_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_req |-> !o_enable);
  a_refuse_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_r <= DU_REFUSE_TYPE_SEL);
  a_checks_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_exec && ctrl_target |-> (len_zero_r == (window_len_r == '0)) &&
      (lateness_high_r == (lateness_r >= window_len_r)) &&
      (no_source_r == (source_enable_r == '0)) &&
      (overflow_r == (far_end_now > (SUM_W + 2)'({TIME_W{1'b1}}))) &&
      (type_zero_r == (type_sel_r == '0)));
`endif

endmodule
