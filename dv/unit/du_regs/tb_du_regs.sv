// Distinct-user counter register block unit test

module tb_du_regs_bench
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter int unsigned NUM_PORTS = NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned QUEUE_DEPTH = QUEUE_DEPTH_DEF,
  parameter int unsigned NUM_SOURCES = NUM_SOURCES_DEF,
  parameter int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter int unsigned REGS_PER_WORD = DU_REGS_PER_WORD_DEF,
  parameter int unsigned SEED = 1,
  parameter string NAME = "full"
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_errors
);

  localparam int unsigned NUM_LANES = 2 * NUM_PORTS;
  localparam int unsigned OCC_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COUNTERS = DU_CNT_NUM;
  localparam int unsigned TIMEOUT = 200;
  localparam logic [63:0] SOURCE_MASK = (NUM_SOURCES >= 64) ? '1 : (64'd1 << NUM_SOURCES) - 64'd1;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register map of the interface specification
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAMS = 12'h008;
  localparam logic [11:0] REG_PARAMS_1 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_WINDOW_LEN_LO = 12'h020;
  localparam logic [11:0] REG_WINDOW_LEN_HI = 12'h024;
  localparam logic [11:0] REG_ORIGIN_LO = 12'h028;
  localparam logic [11:0] REG_ORIGIN_HI = 12'h02C;
  localparam logic [11:0] REG_LATENESS_LO = 12'h030;
  localparam logic [11:0] REG_LATENESS_HI = 12'h034;
  localparam logic [11:0] REG_TICK_PERIOD = 12'h038;
  localparam logic [11:0] REG_IDLE_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_SOURCE_ENABLE_0 = 12'h040;
  localparam logic [11:0] REG_SOURCE_ENABLE_1 = 12'h044;
  localparam logic [11:0] REG_TYPE_SEL = 12'h048;
  localparam logic [11:0] REG_EXPORT = 12'h04C;
  localparam logic [11:0] REG_CUR_WINDOW = 12'h050;
  localparam logic [11:0] REG_CUR_START_LO = 12'h054;
  localparam logic [11:0] REG_CUR_START_HI = 12'h058;
  localparam logic [11:0] REG_EFF_WM_LO = 12'h05C;
  localparam logic [11:0] REG_EFF_WM_HI = 12'h060;
  localparam logic [11:0] REG_SOURCE_ACTIVE_0 = 12'h068;
  localparam logic [11:0] REG_SOURCE_ACTIVE_1 = 12'h06C;
  localparam logic [11:0] REG_QUEUE_PEAK = 12'h080;
  localparam logic [11:0] REG_COUNTER = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4754_4455;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] PARAMS_VALUE = {
    8'(INDEX_BITS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS), 4'(NUM_PORTS)
  };
  localparam logic [31:0] PARAMS_1_VALUE = {8'h00, 8'(REGS_PER_WORD), 16'(CAMPAIGNS)};

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_DRAIN = 32'h2;
  localparam logic [31:0] CTRL_CLEAR_COUNT = 32'h4;
  localparam logic [31:0] CTRL_CLEAR_PEAK = 32'h8;

  localparam logic [2:0] REFUSE_CODE_NONE = 3'd0;
  localparam logic [2:0] REFUSE_CODE_LEN = 3'd1;
  localparam logic [2:0] REFUSE_CODE_LATENESS = 3'd2;
  localparam logic [2:0] REFUSE_CODE_SOURCE = 3'd3;
  localparam logic [2:0] REFUSE_CODE_OVERFLOW = 3'd4;
  localparam logic [2:0] REFUSE_CODE_TYPE = 3'd5;

  // STATUS masks
  localparam logic [31:0] STATUS_ENABLED = 32'h0000_0002;
  localparam logic [31:0] STATUS_DRAIN_DONE = 32'h0000_0008;
  localparam logic [31:0] STATUS_ENABLED_REFUSE = 32'h0000_0702;
  localparam logic [31:0] STATUS_REFUSE = 32'h0000_0700;
  localparam logic [31:0] STATUS_DATA = 32'h0000_1000;

  // Counters placed near the word and wrap boundaries by force
  localparam int unsigned PRELOAD_A = 3;
  localparam int unsigned PRELOAD_B = 7;
  localparam int unsigned PRELOAD_C = DU_CNT_NUM - 1;
  localparam logic [47:0] PRELOAD_A_VALUE = 48'h0000_FFFF_FF00;
  localparam logic [47:0] PRELOAD_B_VALUE = 48'hFFFF_FFFF_FF40;
  localparam logic [47:0] PRELOAD_C_VALUE = 48'h1234_FFFF_FFFF;

  localparam int unsigned CONFIG_REGS = 12;
  localparam logic [11:0] RW_REGS[CONFIG_REGS] = '{
      REG_WINDOW_LEN_LO,
      REG_WINDOW_LEN_HI,
      REG_ORIGIN_LO,
      REG_ORIGIN_HI,
      REG_LATENESS_LO,
      REG_LATENESS_HI,
      REG_TICK_PERIOD,
      REG_IDLE_TIMEOUT,
      REG_SOURCE_ENABLE_0,
      REG_SOURCE_ENABLE_1,
      REG_TYPE_SEL,
      REG_EXPORT
  };

  // Bus and unit signals
  logic                                           rst_n;
  logic [11:0]                                    awaddr;
  logic                                           awvalid;
  logic                                           awready;
  logic [31:0]                                    wdata;
  logic [3:0]                                     wstrb;
  logic                                           wvalid;
  logic                                           wready;
  logic [1:0]                                     bresp;
  logic                                           bvalid;
  logic                                           bready;
  logic [11:0]                                    araddr;
  logic                                           arvalid;
  logic                                           arready;
  logic [31:0]                                    rdata;
  logic [1:0]                                     rresp;
  logic                                           rvalid;
  logic                                           rready;
  config_t                                        cfg;
  logic [NUM_SOURCES-1:0]                         source_enable;
  logic                                           enable;
  logic                                           enable_set;
  logic                                           drain_req;
  logic [1:0]                                     type_sel;
  logic                                           export_en;
  logic                                           init_done;
  logic                                           idle;
  logic                                           drain_done;
  logic                                           has_data;
  logic                                           drain_done_tb;
  logic                                           has_data_tb;
  logic                                           flushing;
  logic [1:0][1:0]                                table_state;
  bounds_t                                        bounds;
  logic [47:0]                                    eff_wm;
  logic [NUM_SOURCES-1:0]                         source_active;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] occupancy;
  logic [COUNTERS-1:0][CNT_INCR_W-1:0]            cnt_incr;

  gtw_du_regs #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_BANKS    (NUM_BANKS),
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .NUM_SOURCES  (NUM_SOURCES),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_awaddr       (awaddr),
    .i_awvalid      (awvalid),
    .o_awready      (awready),
    .i_wdata        (wdata),
    .i_wstrb        (wstrb),
    .i_wvalid       (wvalid),
    .o_wready       (wready),
    .o_bresp        (bresp),
    .o_bvalid       (bvalid),
    .i_bready       (bready),
    .i_araddr       (araddr),
    .i_arvalid      (arvalid),
    .o_arready      (arready),
    .o_rdata        (rdata),
    .o_rresp        (rresp),
    .o_rvalid       (rvalid),
    .i_rready       (rready),
    .o_cfg          (cfg),
    .o_source_enable(source_enable),
    .o_enable       (enable),
    .o_enable_set   (enable_set),
    .o_drain_req    (drain_req),
    .o_type_sel     (type_sel),
    .o_export       (export_en),
    .i_init_done    (init_done),
    .i_idle         (idle),
    .i_drain_done   (drain_done),
    .i_has_data     (has_data),
    .i_flushing     (flushing),
    .i_table_state  (table_state),
    .i_bounds       (bounds),
    .i_eff_wm       (eff_wm),
    .i_source_active(source_active),
    .i_occupancy    (occupancy),
    .i_cnt_incr     (cnt_incr)
  );

  // Test bookkeeping
  int                              errors = 0;
  int unsigned                     cycle = 0;
  int                              ready_pct = 100;
  int                              incr_mode = 0;
  int                              occ_mode = 0;
  int                              incr_only = 0;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] occ_hold = '0;

  // Reference register model
  logic [47:0]                     m_window_len;
  logic [47:0]                     m_origin;
  logic [47:0]                     m_lateness;
  logic [15:0]                     m_tick_period;
  logic [11:0]                     m_idle_timeout;
  logic [63:0]                     m_source_enable;
  logic [1:0]                      m_type_sel;
  logic                            m_export;
  logic                            m_enable;
  logic [2:0]                      m_refuse;
  logic [15:0]                     m_latch;
  logic                            m_latch_known;
  logic [47:0]                     m_count[COUNTERS];
  logic                            m_count_known;
  logic [7:0]                      m_peak[NUM_LANES][NUM_BANKS];
  logic                            m_peak_known;
  int                              m_enable_sets;
  int                              m_drains;
  logic                            now_drain_write;

  // Status inputs of the cycle before the sample, when a read response was formed
  typedef struct packed {
    logic            has_data;
    logic            flushing;
    logic [1:0][1:0] table_state;
    logic            drain_done;
    logic            idle;
    logic            init_done;
  } status_inputs_t;
  status_inputs_t                  status_prev = '0;

  // Window control model state
  logic                            wc_on = 1'b0;
  logic                            wc_data_after = 1'b0;
  int                              wc_max_delay = 1;
  int                              wc_delay = 0;
  int                              wc_requests = 0;
  int                              wc_finishes = 0;
  logic                            wc_done;
  logic                            wc_data;

  // The window control model takes over the drain inputs while it runs
  assign drain_done = wc_on ? wc_done : drain_done_tb;
  assign has_data = wc_on ? wc_data : has_data_tb;

  // Monitor state
  typedef struct {
    logic [11:0] addr;
    int unsigned cycle;
  } addr_event_t;
  typedef struct {
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned cycle;
  } data_event_t;

  addr_event_t                     aw_events[$];
  data_event_t                     w_events[$];
  addr_event_t                     ar_events[$];
  logic                            b_open = 1'b0;
  logic                            r_open = 1'b0;
  logic [COUNTERS-1:0][47:0]       total_now = '0;
  logic [COUNTERS-1:0][47:0]       total_log[$];
  int unsigned                     quiet_since = 0;
  int unsigned                     occ_stable_since = 0;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] occ_prev = '0;
  logic                            enable_prev = 1'b0;
  int                              seen_enable_sets = 0;
  int                              seen_drains = 0;
  int unsigned                     last_read_cycle = 0;
  logic [11:0]                     last_read_addr = '0;
  int                              collisions = 0;
  int unsigned                     clear_exec_cycle = 0;
  int                              reads_checked = 0;
  int                              writes_checked = 0;
  int                              write_latency_min = 1000;
  int                              write_latency_max = 0;
  int                              read_latency_min = 1000;
  int                              read_latency_max = 0;

  // Channel timing seen by the master tasks
  int unsigned                     aw_hs_cycle;
  int unsigned                     w_hs_cycle;
  int unsigned                     b_cycle;
  int unsigned                     ar_hs_cycle;
  int unsigned                     r_rise_cycle;

  assign o_errors = errors;

  function automatic void fail(input string message);
    errors++;
    $error("[%s] %s", NAME, message);
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [11:0] counter_lo(input int index);
    return REG_COUNTER + 12'(8 * index);
  endfunction

  function automatic logic [11:0] counter_hi(input int index);
    return REG_COUNTER + 12'(8 * index + 4);
  endfunction

  function automatic logic [11:0] peak_addr(input int lane);
    return REG_QUEUE_PEAK + 12'(4 * lane);
  endfunction

  // Reset values from the register table
  function automatic void model_reset();
    m_window_len = '0;
    m_origin = '0;
    m_lateness = '0;
    m_tick_period = 16'h1000;
    m_idle_timeout = 12'h100;
    m_source_enable = SOURCE_MASK;
    m_type_sel = 2'd3;
    m_export = 1'b0;
    m_enable = 1'b0;
    m_refuse = REFUSE_CODE_NONE;
    m_latch = '0;
    m_latch_known = 1'b1;
    for (int i = 0; i < COUNTERS; i++) begin
      m_count[i] = '0;
    end
    m_count_known = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        m_peak[l][b] = '0;
      end
    end
    m_peak_known = 1'b1;
    m_enable_sets = 0;
    m_drains = 0;
  endfunction

  // First enable refusal reason that applies
  function automatic logic [2:0] refusal();
    logic [51:0] far_end;
    far_end = 52'(m_origin) + 52'(m_window_len) * 4;
    if (m_window_len == '0) return REFUSE_CODE_LEN;
    if (m_lateness >= m_window_len) return REFUSE_CODE_LATENESS;
    if ((m_source_enable & SOURCE_MASK) == '0) return REFUSE_CODE_SOURCE;
    if (far_end > 52'h0_FFFF_FFFF_FFFF) return REFUSE_CODE_OVERFLOW;
    if (m_type_sel == 2'd0) return REFUSE_CODE_TYPE;
    return REFUSE_CODE_NONE;
  endfunction

  // Expected read response, updating the high-word latch
  function automatic void model_read(input logic [11:0] addr, input logic count_ok,
                                     input logic peak_ok, output logic [31:0] data,
                                     output logic [1:0] resp, output logic data_known);
    logic [11:0] word;
    logic [63:0] active;
    int index;
    word = {addr[11:2], 2'b00};
    data = '0;
    resp = OKAY;
    data_known = 1'b1;
    active = 64'(source_active) & m_source_enable;
    if (word >= REG_COUNTER && int'(word) < int'(REG_COUNTER) + 8 * COUNTERS) begin
      index = (int'(word) - int'(REG_COUNTER)) / 8;
      if (word[2]) begin
        data = 32'(m_latch);
        data_known = m_latch_known;
      end else begin
        data = m_count[index][31:0];
        data_known = count_ok;
        m_latch = m_count[index][47:32];
        m_latch_known = count_ok;
      end
    end else if (word >= REG_QUEUE_PEAK && int'(word) < int'(REG_QUEUE_PEAK) + 4 * NUM_LANES) begin
      index = (int'(word) - int'(REG_QUEUE_PEAK)) / 4;
      for (int b = 0; b < NUM_BANKS; b++) begin
        data[8*b+:8] = m_peak[index][b];
      end
      data_known = peak_ok;
    end else begin
      case (word)
        REG_ID: data = ID_VALUE;
        REG_VERSION: data = VERSION_VALUE;
        REG_PARAMS: data = PARAMS_VALUE;
        REG_PARAMS_1: data = PARAMS_1_VALUE;
        REG_CTRL: data = {31'b0, m_enable};
        REG_STATUS: begin
          data = {
            19'b0,
            status_prev.has_data,
            status_prev.flushing,
            m_refuse,
            status_prev.table_state[1],
            status_prev.table_state[0],
            status_prev.drain_done,
            status_prev.idle,
            m_enable,
            status_prev.init_done
          };
        end
        REG_WINDOW_LEN_LO: data = m_window_len[31:0];
        REG_WINDOW_LEN_HI: data = 32'(m_window_len[47:32]);
        REG_ORIGIN_LO: data = m_origin[31:0];
        REG_ORIGIN_HI: data = 32'(m_origin[47:32]);
        REG_LATENESS_LO: data = m_lateness[31:0];
        REG_LATENESS_HI: data = 32'(m_lateness[47:32]);
        REG_TICK_PERIOD: data = 32'(m_tick_period);
        REG_IDLE_TIMEOUT: data = 32'(m_idle_timeout);
        REG_SOURCE_ENABLE_0: data = m_source_enable[31:0];
        REG_SOURCE_ENABLE_1: data = m_source_enable[63:32];
        REG_TYPE_SEL: data = 32'(m_type_sel);
        REG_EXPORT: data = 32'(m_export);
        REG_CUR_WINDOW: data = bounds.cur_index;
        REG_CUR_START_LO: begin
          data = bounds.cur_start[31:0];
          m_latch = bounds.cur_start[47:32];
          m_latch_known = 1'b1;
        end
        REG_EFF_WM_LO: begin
          data = eff_wm[31:0];
          m_latch = eff_wm[47:32];
          m_latch_known = 1'b1;
        end
        REG_CUR_START_HI, REG_EFF_WM_HI: begin
          data = 32'(m_latch);
          data_known = m_latch_known;
        end
        REG_SOURCE_ACTIVE_0: data = active[31:0];
        REG_SOURCE_ACTIVE_1: data = active[63:32];
        default: resp = SLVERR;
      endcase
    end
  endfunction

  // Expected write response and effects
  function automatic void model_write(input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, output logic [1:0] resp,
                                      output logic set_pulse, output logic drain_pulse,
                                      output logic clear_count, output logic clear_peak);
    logic [11:0] word;
    logic [7:0] bits;
    word = {addr[11:2], 2'b00};
    resp = SLVERR;
    set_pulse = 1'b0;
    drain_pulse = 1'b0;
    clear_count = 1'b0;
    clear_peak = 1'b0;
    if (word == REG_CTRL) begin
      bits = strb[0] ? data[7:0] : {7'b0, m_enable};
      if (bits[1] && (m_enable || bits[0])) begin
        resp = SLVERR;
      end else if (bits[0] && !m_enable && refusal() != REFUSE_CODE_NONE) begin
        m_refuse = refusal();
      end else begin
        resp = OKAY;
        if (bits[0] && !m_enable) begin
          m_refuse = REFUSE_CODE_NONE;
          set_pulse = 1'b1;
        end
        m_enable = bits[0];
        drain_pulse = bits[1];
        clear_count = bits[2];
        clear_peak = bits[3];
      end
    end else if (word >= REG_WINDOW_LEN_LO && word <= REG_EXPORT) begin
      if (!m_enable && idle && init_done) begin
        resp = OKAY;
        case (word)
          REG_WINDOW_LEN_LO: m_window_len[31:0] = merge(m_window_len[31:0], data, strb);
          REG_WINDOW_LEN_HI: m_window_len[47:32] = 16'(merge(32'(m_window_len[47:32]), data, strb));
          REG_ORIGIN_LO: m_origin[31:0] = merge(m_origin[31:0], data, strb);
          REG_ORIGIN_HI: m_origin[47:32] = 16'(merge(32'(m_origin[47:32]), data, strb));
          REG_LATENESS_LO: m_lateness[31:0] = merge(m_lateness[31:0], data, strb);
          REG_LATENESS_HI: m_lateness[47:32] = 16'(merge(32'(m_lateness[47:32]), data, strb));
          REG_TICK_PERIOD: m_tick_period = 16'(merge(32'(m_tick_period), data, strb));
          REG_IDLE_TIMEOUT: m_idle_timeout = 12'(merge(32'(m_idle_timeout), data, strb));
          REG_SOURCE_ENABLE_0: begin
            m_source_enable[31:0] = merge(m_source_enable[31:0], data, strb) & SOURCE_MASK[31:0];
          end
          REG_SOURCE_ENABLE_1: begin
            m_source_enable[63:32] = merge(m_source_enable[63:32], data, strb) & SOURCE_MASK[63:32];
          end
          REG_TYPE_SEL: m_type_sel = 2'(merge(32'(m_type_sel), data, strb));
          REG_EXPORT: m_export = 1'(merge(32'(m_export), data, strb));
          default: ;
        endcase
      end
    end
  endfunction

  // Check a read response against the model
  function automatic void check_read_response(input addr_event_t request);
    logic [31:0] expected;
    logic [1:0] expected_resp;
    logic known;
    logic count_ok;
    logic peak_ok;
    count_ok = m_count_known && (quiet_since <= request.cycle);
    peak_ok = m_peak_known && (occ_stable_since <= request.cycle);
    model_read(request.addr, count_ok, peak_ok, expected, expected_resp, known);
    if (rresp !== expected_resp) begin
      fail($sformatf("read 0x%03h: response %0d, expected %0d", request.addr, rresp, expected_resp
           ));
    end
    if (known && rdata !== expected) begin
      fail($sformatf("read 0x%03h: data 0x%08h, expected 0x%08h", request.addr, rdata, expected));
    end
    if (known) begin
      reads_checked++;
    end
    read_latency_min = (int'(cycle - request.cycle) < read_latency_min) ?
        int'(cycle - request.cycle) : read_latency_min;
    read_latency_max = (int'(cycle - request.cycle) > read_latency_max) ?
        int'(cycle - request.cycle) : read_latency_max;
  endfunction

  // Check a write response and apply the write to the model
  function automatic void check_write_response(input addr_event_t request,
                                               input data_event_t payload);
    logic [1:0] expected_resp;
    logic set_pulse;
    logic drain_pulse;
    logic clear_count;
    logic clear_peak;
    int unsigned taken;
    taken = (request.cycle > payload.cycle) ? request.cycle : payload.cycle;
    model_write(request.addr, payload.data, payload.strb, expected_resp, set_pulse, drain_pulse,
                clear_count, clear_peak);
    if (bresp !== expected_resp) begin
      fail($sformatf(
           "write 0x%03h data 0x%08h strobe %b: response %0d, expected %0d",
           request.addr,
           payload.data,
           payload.strb,
           bresp,
           expected_resp
           ));
    end
    writes_checked++;
    m_enable_sets += int'(set_pulse);
    m_drains += int'(drain_pulse);
    now_drain_write = drain_pulse;
    if (clear_count) begin
      if (quiet_since <= taken) begin
        for (int i = 0; i < COUNTERS; i++) begin
          m_count[i] = '0;
        end
        m_count_known = 1'b1;
      end else begin
        m_count_known = 1'b0;
      end
    end
    if (clear_peak) begin
      if (occ_stable_since <= taken) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            m_peak[l][b] = 8'(occupancy[l][b]);
          end
        end
        m_peak_known = 1'b1;
      end else begin
        m_peak_known = 1'b0;
      end
    end
    if (last_read_cycle == cycle && last_read_addr[11:2] == request.addr[11:2]) begin
      collisions++;
    end
    write_latency_min = (int'(cycle - taken) < write_latency_min) ? int'(cycle - taken) :
        write_latency_min;
    write_latency_max = (int'(cycle - taken) > write_latency_max) ? int'(cycle - taken) :
        write_latency_max;
  endfunction

  // Compare the unit outputs with the model
  function automatic void check_outputs();
    if (enable !== m_enable) begin
      fail($sformatf("o_enable %b, expected %b", enable, m_enable));
    end
    if (cfg.window_len !== m_window_len || cfg.origin !== m_origin ||
        cfg.lateness !== m_lateness || cfg.tick_period !== m_tick_period ||
        cfg.idle_timeout !== m_idle_timeout) begin
      fail("o_cfg differs from the written configuration");
    end
    if (source_enable !== m_source_enable[NUM_SOURCES-1:0]) begin
      fail("o_source_enable differs from SOURCE_ENABLE");
    end
    if (enable_set !== (enable && !enable_prev)) begin
      fail("o_enable_set is not a pulse on the rise of o_enable");
    end
    if (type_sel !== m_type_sel || export_en !== m_export) begin
      fail($sformatf("o_type_sel %0d and o_export %b, expected %0d and %b", type_sel, export_en,
                     m_type_sel, m_export));
    end
  endfunction

  // Window control runs the whole drain, so every accepted drain write gives exactly one request
  function automatic void check_drain();
    if (drain_req !== now_drain_write) begin
      fail($sformatf("o_drain_req %b, expected %b", drain_req, now_drain_write));
    end
    if (drain_req && enable) begin
      fail("o_drain_req while enabled");
    end
  endfunction

  // Count cycles
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  // Watch the bus and the unit, one sample per cycle
  always @(posedge i_clk) begin : monitor
    addr_event_t request;
    data_event_t payload;
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) begin
        fail("ready or valid high during reset");
      end
      model_reset();
      aw_events.delete();
      w_events.delete();
      ar_events.delete();
      b_open = 1'b0;
      r_open = 1'b0;
      total_now = '0;
      total_log.push_back(total_now);
      quiet_since = cycle + 1;
      occ_stable_since = cycle + 1;
      occ_prev = occupancy;
      enable_prev = 1'b0;
      seen_enable_sets = 0;
      seen_drains = 0;
    end else begin
      now_drain_write = 1'b0;

      // Track increments and occupancy
      for (int i = 0; i < COUNTERS; i++) begin
        total_now[i] = total_now[i] + 48'(cnt_incr[i]);
        m_count[i] = m_count[i] + 48'(cnt_incr[i]);
      end
      total_log.push_back(total_now);
      if (cnt_incr != '0) begin
        quiet_since = cycle + 1;
      end
      if (occupancy != occ_prev) begin
        occ_stable_since = cycle;
      end
      occ_prev = occupancy;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (8'(occupancy[l][b]) > m_peak[l][b]) begin
            m_peak[l][b] = 8'(occupancy[l][b]);
          end
        end
      end

      // The ports do not show the cycle in which a clear executes, so take it from the unit
      if (u_dut.clear_count) begin
        clear_exec_cycle = cycle;
      end

      // Record handshakes
      if (awvalid && awready) begin
        aw_events.push_back('{addr: awaddr, cycle: cycle});
      end
      if (wvalid && wready) begin
        w_events.push_back('{data: wdata, strb: wstrb, cycle: cycle});
      end
      if (arvalid && arready) begin
        ar_events.push_back('{addr: araddr, cycle: cycle});
      end

      // Reads first, so a read and a write in one cycle see the old value
      if (rvalid && !r_open) begin
        r_open = 1'b1;
        if (ar_events.size() == 0) begin
          fail("read response without a read address");
        end else begin
          request = ar_events.pop_front();
          check_read_response(request);
          last_read_cycle = cycle;
          last_read_addr = request.addr;
        end
      end
      if (rvalid && rready) begin
        r_open = 1'b0;
      end

      if (bvalid && !b_open) begin
        b_open = 1'b1;
        if (aw_events.size() == 0 || w_events.size() == 0) begin
          fail("write response without address and data");
        end else begin
          request = aw_events.pop_front();
          payload = w_events.pop_front();
          check_write_response(request, payload);
        end
      end
      if (bvalid && bready) begin
        b_open = 1'b0;
      end

      // Pulses and outputs
      seen_enable_sets += int'(enable_set);
      seen_drains += int'(drain_req);
      check_outputs();
      check_drain();
      status_prev = '{
          has_data: has_data,
          flushing: flushing,
          table_state: table_state,
          drain_done: drain_done,
          idle: idle,
          init_done: init_done
      };
      if (aw_events.size() == 0 && w_events.size() == 0 &&
          (seen_enable_sets != m_enable_sets || seen_drains != m_drains)) begin
        fail($sformatf(
             "pulses: %0d enable sets and %0d drains, expected %0d and %0d",
             seen_enable_sets,
             seen_drains,
             m_enable_sets,
             m_drains
             ));
        seen_enable_sets = m_enable_sets;
        seen_drains = m_drains;
      end
      enable_prev = enable;
    end
  end

  // Drive increments and occupancy on the falling edge, so a mode set after a rising edge
  // takes effect in that same cycle in every simulator.
  always @(negedge i_clk) begin : stimulus
    logic [COUNTERS-1:0][CNT_INCR_W-1:0] incr;
    logic [NUM_LANES-1:0][NUM_BANKS-1:0][OCC_W-1:0] occ;
    incr = '0;
    for (int i = 0; i < COUNTERS; i++) begin
      case (incr_mode)
        1: incr[i] = ($urandom_range(0, 3) == 0) ? '0 : CNT_INCR_W'($urandom);
        2: incr[i] = CNT_INCR_W'($urandom_range(1, 255));
        3: begin
          if (i == PRELOAD_A || i == PRELOAD_B || i == PRELOAD_C) begin
            incr[i] = '1;
          end
        end
        4: begin
          if (i == incr_only) begin
            incr[i] = CNT_INCR_W'(i + 1);
          end
        end
        default: ;
      endcase
    end
    cnt_incr <= incr;
    occ = occ_hold;
    if (occ_mode == 1) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          occ[l][b] = OCC_W'($urandom_range(0, QUEUE_DEPTH));
        end
      end
    end
    occupancy <= occ;
  end

  // Window control model: a drain request drops the done flag in the next cycle, and the drain
  // raises it again after a random delay, leaving data behind when told to. An accepted enable
  // drops the flag as well.
  always @(posedge i_clk) begin : window_ctrl_model
    if (!wc_on) begin
      wc_done <= 1'b0;
      wc_data <= 1'b0;
      wc_delay = 0;
    end else if (rst_n) begin
      if (enable_set) begin
        wc_done <= 1'b0;
        wc_delay = 0;
      end else if (drain_req) begin
        wc_requests++;
        wc_done <= 1'b0;
        wc_delay = $urandom_range(1, wc_max_delay);
      end else if (wc_delay > 0) begin
        wc_delay--;
        if (wc_delay == 0) begin
          wc_done <= 1'b1;
          wc_data <= wc_data_after;
          wc_finishes++;
        end
      end
    end
  end

  // Bus master tasks
  function automatic logic coin();
    return $urandom_range(0, 99) < ready_pct;
  endfunction

  task automatic send_aw(input logic [11:0] addr, input int delay);
    int waited;
    repeat (delay) @(posedge i_clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT) begin
        fail("write address never accepted");
        break;
      end
    end while (!(awvalid && awready));
    aw_hs_cycle = cycle;
    awvalid <= 1'b0;
    awaddr  <= 12'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay);
    int waited;
    repeat (delay) @(posedge i_clk);
    wdata  <= data;
    wstrb  <= strb;
    wvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT) begin
        fail("write data never accepted");
        break;
      end
    end while (!(wvalid && wready));
    w_hs_cycle = cycle;
    wvalid <= 1'b0;
    wdata  <= $urandom;
  endtask

  task automatic take_b(output logic [1:0] resp);
    int waited;
    waited = 0;
    resp = OKAY;
    bready <= coin();
    forever begin
      @(posedge i_clk);
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
      bready <= coin();
      waited++;
      if (waited > TIMEOUT) begin
        fail("write response never arrived");
        break;
      end
    end
    b_cycle = cycle;
    bready <= 1'b0;
  endtask

  // Write with a random order of address and data
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int lead;
    int gap;
    lead = $urandom_range(0, 2);
    gap = $urandom_range(0, 3);
    case ($urandom_range(
        0, 2
    ))
      0: begin
        send_aw(addr, lead);
        send_w(data, strb, gap);
      end
      1: begin
        send_w(data, strb, lead);
        send_aw(addr, gap);
      end
      default: begin
        fork
          send_aw(addr, lead);
          send_w(data, strb, lead);
        join
      end
    endcase
    take_b(resp);
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
    int waited;
    logic risen;
    rready <= coin();
    risen = 1'b0;
    data = '0;
    resp = OKAY;
    waited = 0;
    forever begin
      @(posedge i_clk);
      if (rvalid && !risen) begin
        risen = 1'b1;
        r_rise_cycle = cycle;
      end
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
      rready <= coin();
      waited++;
      if (waited > TIMEOUT) begin
        fail("read response never arrived");
        break;
      end
    end
    rready <= 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int waited;
    repeat ($urandom_range(0, 2)) @(posedge i_clk);
    araddr  <= addr;
    arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT) begin
        fail("read address never accepted");
        break;
      end
    end while (!(arvalid && arready));
    ar_hs_cycle = cycle;
    arvalid <= 1'b0;
    araddr  <= 12'($urandom);
    take_r(data, resp);
  endtask

  // Directed checks on top of the model
  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] expected,
                              input string what);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    if (resp !== expected) begin
      fail($sformatf("%s: response %0d, expected %0d", what, resp, expected));
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] value,
                             input logic [31:0] mask, input string what);
    logic [31:0] data;
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== OKAY || (data & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s: read 0x%08h (response %0d), expected 0x%08h under mask 0x%08h",
           what,
           data,
           resp,
           value,
           mask
           ));
    end
  endtask

  task automatic read_any(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
  endtask

  task automatic write_any(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
  endtask

  task automatic write_config48(input logic [11:0] lo_addr, input logic [47:0] value);
    write_expect(lo_addr, value[31:0], 4'hF, OKAY, "configuration low word");
    write_expect(lo_addr + 12'h4, 32'(value[47:32]), 4'hF, OKAY, "configuration high word");
  endtask

  task automatic write_sources(input logic [63:0] mask);
    write_expect(REG_SOURCE_ENABLE_0, mask[31:0], 4'hF, OKAY, "SOURCE_ENABLE_0");
    write_expect(REG_SOURCE_ENABLE_1, mask[63:32], 4'hF, OKAY, "SOURCE_ENABLE_1");
  endtask

  task automatic expect_refuse(input logic [2:0] code, input string what);
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, SLVERR, what);
    read_expect(REG_STATUS, {21'b0, code, 8'b0}, STATUS_ENABLED_REFUSE, what);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic drive_idle_bus();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    awaddr  <= '0;
    wdata   <= '0;
    wstrb   <= '0;
    araddr  <= '0;
  endtask

  task automatic set_status_inputs(input logic init, input logic is_idle);
    init_done <= init;
    idle <= is_idle;
    @(posedge i_clk);
  endtask

  task automatic apply_reset(input int count);
    rst_n <= 1'b0;
    drive_idle_bus();
    wait_cycles(count);
  endtask

  // Present a write and a read together with the end of reset
  task automatic first_cycle_access(input logic [11:0] write_addr, input logic [31:0] write_data,
                                    input logic [11:0] read_addr, input string what,
                                    output logic [1:0] resp, output logic [31:0] data);
    int unsigned first;
    rst_n   <= 1'b1;
    awaddr  <= write_addr;
    awvalid <= 1'b1;
    wdata   <= write_data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= read_addr;
    arvalid <= 1'b1;
    first = cycle + 1;
    @(posedge i_clk);
    if (!(awready && wready && arready) || cycle !== first) begin
      fail($sformatf("%s: access not accepted in the first cycle after reset", what));
    end
    aw_hs_cycle = cycle;
    w_hs_cycle = cycle;
    ar_hs_cycle = cycle;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    fork
      take_b(resp);
      begin
        rready <= 1'b1;
        do @(posedge i_clk); while (!(rvalid && rready));
        data = rdata;
        rready <= 1'b0;
      end
    join
  endtask

  // Phases
  task automatic phase_first_cycle();
    logic [1:0] resp;
    logic [31:0] data;
    $display("[%s] reset and an access in the first cycle after it", NAME);
    set_status_inputs(1'b0, 1'b0);
    table_state <= 4'hF;
    apply_reset(4);
    first_cycle_access(REG_CTRL, CTRL_CLEAR_PEAK, REG_ID, "CTRL write and ID read", resp, data);
    if (resp !== OKAY || data !== ID_VALUE) begin
      fail("first-cycle CTRL write or ID read answered wrongly");
    end
    read_expect(REG_STATUS, 32'h0000_00F0, '1, "STATUS reset value with both parities clearing");
    table_state <= '0;
    wait_cycles(2);
  endtask

  task automatic phase_reset_values();
    logic [31:0] data;
    $display("[%s] reading every address at its reset value", NAME);
    for (int a = 0; a < 4096; a += 4) begin
      read_any(12'(a), data);
    end
    read_expect(REG_ID, 32'h4754_4455, '1, "ID");
    read_expect(REG_VERSION, 32'h0001_0000, '1, "VERSION");
    read_expect(REG_PARAMS, PARAMS_VALUE, '1, "PARAMS");
    read_expect(REG_PARAMS_1, PARAMS_1_VALUE, '1, "PARAMS_1");
    read_expect(REG_CTRL, 32'h0, '1, "CTRL reset");
    read_expect(REG_WINDOW_LEN_LO, 32'h0, '1, "WINDOW_LEN_LO reset");
    read_expect(REG_WINDOW_LEN_HI, 32'h0, '1, "WINDOW_LEN_HI reset");
    read_expect(REG_ORIGIN_LO, 32'h0, '1, "ORIGIN_LO reset");
    read_expect(REG_LATENESS_HI, 32'h0, '1, "LATENESS_HI reset");
    read_expect(REG_TICK_PERIOD, 32'h1000, '1, "TICK_PERIOD reset");
    read_expect(REG_IDLE_TIMEOUT, 32'h100, '1, "IDLE_TIMEOUT reset");
    read_expect(REG_SOURCE_ENABLE_0, SOURCE_MASK[31:0], '1, "SOURCE_ENABLE_0 reset");
    read_expect(REG_SOURCE_ENABLE_1, SOURCE_MASK[63:32], '1, "SOURCE_ENABLE_1 reset");
    read_expect(REG_TYPE_SEL, 32'd3, '1, "TYPE_SEL reset");
    read_expect(REG_EXPORT, 32'd0, '1, "EXPORT reset");
    for (int l = 0; l < NUM_LANES; l++) begin
      read_expect(peak_addr(l), 32'h0, '1, "QUEUE_PEAK reset");
    end
    for (int i = 0; i < COUNTERS; i++) begin
      read_expect(counter_lo(i), 32'h0, '1, "counter low word reset");
      read_expect(counter_hi(i), 32'h0, '1, "counter high word reset");
    end
    if (type_sel !== 2'd3 || export_en !== 1'b0) begin
      fail("o_type_sel or o_export not at the reset value");
    end
  endtask

  task automatic phase_read_only_writes();
    logic [11:0] word;
    $display("[%s] writing every read-only and unmapped address", NAME);
    set_status_inputs(1'b1, 1'b1);
    for (int a = 0; a < 4096; a += 4) begin
      word = 12'(a);
      if (word == REG_CTRL || (word >= REG_WINDOW_LEN_LO && word <= REG_EXPORT)) begin
        continue;
      end
      write_expect(word | 12'($urandom_range(0, 3)), $urandom, 4'($urandom), SLVERR, $sformatf(
                   "write to 0x%03h", word));
    end
    read_expect(REG_ID, ID_VALUE, '1, "ID after writes");
    read_expect(REG_PARAMS, PARAMS_VALUE, '1, "PARAMS after writes");
  endtask

  task automatic phase_rw_registers();
    int order[CONFIG_REGS];
    int pick;
    int swap;
    logic [31:0] data;
    $display("[%s] writing and reading every configuration register with random strobes", NAME);
    set_status_inputs(1'b1, 1'b1);
    for (int round = 0; round < 8; round++) begin
      for (int k = 0; k < CONFIG_REGS; k++) begin
        order[k] = k;
      end
      for (int k = CONFIG_REGS - 1; k > 0; k--) begin
        pick = $urandom_range(0, k);
        swap = order[k];
        order[k] = order[pick];
        order[pick] = swap;
      end
      ready_pct = (round % 2 == 0) ? 100 : 40;
      for (int k = 0; k < CONFIG_REGS; k++) begin
        write_expect(RW_REGS[order[k]] | 12'($urandom_range(0, 3)), $urandom,
                     (round == 0) ? 4'hF : 4'($urandom), OKAY, "configuration write");
        read_any(RW_REGS[order[k]], data);
      end
      for (int k = 0; k < CONFIG_REGS; k++) begin
        read_any(RW_REGS[k], data);
      end
    end
    ready_pct = 100;

    // Fields of TYPE_SEL and EXPORT by byte
    write_expect(REG_TYPE_SEL, 32'hFFFF_FFFE, 4'hF, OKAY, "TYPE_SEL with upper bits set");
    read_expect(REG_TYPE_SEL, 32'd2, '1, "TYPE_SEL keeps bits 1:0");
    write_expect(REG_TYPE_SEL, 32'h0000_0001, 4'hE, OKAY, "TYPE_SEL without byte 0");
    read_expect(REG_TYPE_SEL, 32'd2, '1, "TYPE_SEL unchanged without byte 0");
    write_expect(REG_TYPE_SEL, 32'hFFFF_FF01, 4'h1, OKAY, "TYPE_SEL by byte 0");
    read_expect(REG_TYPE_SEL, 32'd1, '1, "TYPE_SEL impressions only");
    write_expect(REG_EXPORT, 32'h0, 4'hF, OKAY, "EXPORT clear by word");
    write_expect(REG_EXPORT, 32'hFFFF_FFFF, 4'hE, OKAY, "EXPORT without byte 0");
    read_expect(REG_EXPORT, 32'd0, '1, "EXPORT unchanged without byte 0");
    write_expect(REG_EXPORT, 32'hFFFF_FF03, 4'h1, OKAY, "EXPORT by byte 0");
    read_expect(REG_EXPORT, 32'd1, '1, "EXPORT keeps bit 0");
    write_expect(REG_EXPORT, 32'h0000_0100, 4'h3, OKAY, "EXPORT cleared");
    read_expect(REG_EXPORT, 32'd0, '1, "EXPORT clear");
    write_expect(REG_TYPE_SEL, 32'd3, 4'hF, OKAY, "TYPE_SEL both");
  endtask

  task automatic set_valid_config();
    write_config48(REG_WINDOW_LEN_LO, 48'd60000);
    write_config48(REG_LATENESS_LO, 48'd5000);
    write_config48(REG_ORIGIN_LO, 48'h0123_4567_8000);
    write_sources(SOURCE_MASK);
    write_expect(REG_TYPE_SEL, 32'($urandom_range(1, 3)), 4'hF, OKAY, "TYPE_SEL");
    write_expect(REG_EXPORT, 32'($urandom_range(0, 1)), 4'hF, OKAY, "EXPORT");
  endtask

  task automatic phase_config_guards();
    logic [31:0] type_now;
    $display("[%s] configuration writes while not idle, before init and while enabled", NAME);
    set_status_inputs(1'b1, 1'b1);
    set_valid_config();
    write_expect(REG_TYPE_SEL, 32'd2, 4'hF, OKAY, "TYPE_SEL clicks");
    write_expect(REG_EXPORT, 32'd1, 4'hF, OKAY, "EXPORT on");
    set_status_inputs(1'b1, 1'b0);
    for (int k = 0; k < CONFIG_REGS; k++) begin
      write_expect(RW_REGS[k], $urandom, 4'hF, SLVERR, "configuration write while not idle");
    end
    read_expect(REG_WINDOW_LEN_LO, 32'd60000, '1, "WINDOW_LEN_LO kept");
    read_expect(REG_TYPE_SEL, 32'd2, '1, "TYPE_SEL kept while not idle");
    set_status_inputs(1'b0, 1'b1);
    for (int k = 0; k < CONFIG_REGS; k++) begin
      write_expect(RW_REGS[k], $urandom, 4'hF, SLVERR, "configuration write before init done");
    end
    write_expect(REG_EXPORT, 32'd0, 4'hF, SLVERR, "EXPORT write before init done");
    read_expect(REG_LATENESS_LO, 32'd5000, '1, "LATENESS_LO kept");
    read_expect(REG_EXPORT, 32'd1, '1, "EXPORT kept before init done");
    set_status_inputs(1'b0, 1'b0);
    write_expect(REG_TYPE_SEL, 32'd0, 4'hF, SLVERR, "TYPE_SEL write before init done, not idle");
    set_status_inputs(1'b1, 1'b1);
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, OKAY, "enable");
    for (int k = 0; k < CONFIG_REGS; k++) begin
      write_expect(RW_REGS[k], $urandom, 4'($urandom), SLVERR, "configuration write while enabled");
    end
    read_expect(REG_ORIGIN_HI, 32'h0123, '1, "ORIGIN_HI kept");
    read_expect(REG_TYPE_SEL, 32'd2, '1, "TYPE_SEL kept while enabled");
    read_expect(REG_EXPORT, 32'd1, '1, "EXPORT kept while enabled");
    write_expect(REG_CTRL, 32'h0, 4'hF, OKAY, "disable");
    write_expect(REG_TICK_PERIOD, 32'h55, 4'h1, OKAY, "configuration write after disable");
    read_expect(REG_TICK_PERIOD, 32'h55, 32'hFF, "TICK_PERIOD byte write");
    type_now = 32'($urandom_range(1, 3));
    write_expect(REG_TYPE_SEL, type_now, 4'hF, OKAY, "TYPE_SEL after disable");
    write_expect(REG_EXPORT, 32'd0, 4'hF, OKAY, "EXPORT after disable");
    read_expect(REG_TYPE_SEL, type_now, '1, "TYPE_SEL written after disable");
  endtask

  task automatic phase_enable_refusals();
    logic [47:0] length;
    int sets_before;
    $display("[%s] enable refusal reasons and their order", NAME);
    sets_before = m_enable_sets;
    set_status_inputs(1'b1, 1'b1);
    set_valid_config();

    // Every reason at once, then each removed in the order of the table
    length = 48'h0000_1234_5678;
    write_config48(REG_WINDOW_LEN_LO, 48'd0);
    write_config48(REG_LATENESS_LO, 48'd7);
    write_config48(REG_ORIGIN_LO, 48'hFFFF_FFFF_0000);
    write_sources(64'h0);
    write_expect(REG_TYPE_SEL, 32'd0, 4'hF, OKAY, "TYPE_SEL zero");
    expect_refuse(REFUSE_CODE_LEN, "refuse: length zero ahead of every other reason");
    write_config48(REG_WINDOW_LEN_LO, 48'd7);
    expect_refuse(REFUSE_CODE_LATENESS, "refuse: lateness equal to length, ahead of the rest");
    write_config48(REG_LATENESS_LO, 48'd6);
    expect_refuse(REFUSE_CODE_SOURCE, "refuse: no source, ahead of overflow and type select");
    write_sources(64'h1 << (NUM_SOURCES - 1));
    write_config48(REG_WINDOW_LEN_LO, length);
    expect_refuse(REFUSE_CODE_OVERFLOW, "refuse: overflow, ahead of type select");
    write_config48(REG_ORIGIN_LO, 48'(50'h0_FFFF_FFFF_FFFF - 50'(length) * 4));
    expect_refuse(REFUSE_CODE_TYPE, "refuse: type select zero");

    // Each reason alone
    write_expect(REG_TYPE_SEL, 32'd1, 4'hF, OKAY, "TYPE_SEL impressions");
    write_config48(REG_WINDOW_LEN_LO, 48'd0);
    expect_refuse(REFUSE_CODE_LEN, "refuse: length zero alone");
    write_config48(REG_WINDOW_LEN_LO, length);
    write_config48(REG_LATENESS_LO, 48'h0100_0000_0000);
    expect_refuse(REFUSE_CODE_LATENESS, "refuse: lateness above length");
    write_config48(REG_LATENESS_LO, 48'd99);
    write_sources(~SOURCE_MASK);
    expect_refuse(REFUSE_CODE_SOURCE, "refuse: no built source, bits above them set");
    write_sources(SOURCE_MASK);
    write_config48(REG_ORIGIN_LO, 48'(50'h1_0000_0000_0000 - 50'(length) * 4));
    expect_refuse(REFUSE_CODE_OVERFLOW, "refuse: far end at 2^48");
    write_config48(REG_WINDOW_LEN_LO, 48'h4000_0000_0000);
    write_config48(REG_ORIGIN_LO, 48'd0);
    expect_refuse(REFUSE_CODE_OVERFLOW, "refuse: four lengths past 48 bits");
    write_config48(REG_WINDOW_LEN_LO, length);
    write_config48(REG_ORIGIN_LO, 48'(50'h0_FFFF_FFFF_FFFF - 50'(length) * 4));
    write_expect(REG_TYPE_SEL, 32'hFFFF_FFFC, 4'hF, OKAY, "TYPE_SEL zero in bits 1:0");
    expect_refuse(REFUSE_CODE_TYPE, "refuse: type select zero in its own bits");
    write_expect(REG_EXPORT, 32'd1, 4'hF, OKAY, "EXPORT set");
    expect_refuse(REFUSE_CODE_TYPE, "refuse: EXPORT does not lift the type select");
    write_expect(REG_TYPE_SEL, 32'd2, 4'hF, OKAY, "TYPE_SEL clicks only");
    if (enable_set || enable) begin
      fail("enable changed by a refused write");
    end
    if (m_enable_sets !== sets_before) begin
      fail("a refused enable pulsed o_enable_set");
    end

    // Accepted enable clears REFUSE and pulses once
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, OKAY, "enable with the far end at 2^48 - 1");
    read_expect(REG_STATUS, 32'h0000_0002, STATUS_ENABLED_REFUSE, "REFUSE cleared by enable");
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, OKAY, "enable while enabled");
    write_expect(REG_CTRL, 32'h0, 4'h0, OKAY, "CTRL write without strobes");
    read_expect(REG_CTRL, 32'h1, '1, "still enabled");
    if (m_enable_sets !== sets_before + 1) begin
      fail($sformatf("%0d accepted enables, expected 1", m_enable_sets - sets_before));
    end
    write_expect(REG_CTRL, 32'h0, 4'hF, OKAY, "disable");

    // Refusals after a run report the first reason in force at each write
    write_expect(REG_TYPE_SEL, 32'd0, 4'hF, OKAY, "TYPE_SEL zero again");
    expect_refuse(REFUSE_CODE_TYPE, "refuse: type select zero after a run");
    write_config48(REG_LATENESS_LO, length);
    expect_refuse(REFUSE_CODE_LATENESS, "refuse: lateness ahead of type select");
    write_config48(REG_LATENESS_LO, 48'd99);
    write_expect(REG_TYPE_SEL, 32'd3, 4'hF, OKAY, "TYPE_SEL both");
  endtask

  task automatic phase_drain();
    int drains_before;
    int sets_before;
    $display("[%s] drain requests and their refusals", NAME);
    set_status_inputs(1'b1, 1'b1);
    set_valid_config();
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, OKAY, "enable");
    drains_before = m_drains;
    write_expect(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 4'hF, SLVERR, "drain while enabled");
    write_expect(REG_CTRL, CTRL_DRAIN | CTRL_CLEAR_PEAK, 4'hF, SLVERR,
                 "drain and disable while enabled");
    read_expect(REG_CTRL, 32'h1, '1, "refused drain leaves the block enabled");
    write_expect(REG_CTRL, 32'h0, 4'hF, OKAY, "disable");

    // Drain together with an enable has no effect, REFUSE included
    write_config48(REG_LATENESS_LO, 48'd70000);
    expect_refuse(REFUSE_CODE_LATENESS, "refuse before drain test");
    write_config48(REG_LATENESS_LO, 48'd10);
    sets_before = m_enable_sets;
    write_expect(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 4'hF, SLVERR, "drain with enable");
    read_expect(REG_STATUS, {21'b0, REFUSE_CODE_LATENESS, 8'h0}, STATUS_ENABLED_REFUSE,
                "drain with enable keeps REFUSE and the block disabled");
    write_expect(REG_TYPE_SEL, 32'd0, 4'hF, OKAY, "TYPE_SEL zero");
    write_expect(REG_CTRL, CTRL_ENABLE | CTRL_DRAIN, 4'hF, SLVERR,
                 "drain with a refused enable");
    read_expect(REG_STATUS, {21'b0, REFUSE_CODE_LATENESS, 8'h0}, STATUS_ENABLED_REFUSE,
                "drain with a refused enable does not judge the enable");
    write_expect(REG_TYPE_SEL, 32'd3, 4'hF, OKAY, "TYPE_SEL both");
    if (m_drains !== drains_before || m_enable_sets !== sets_before) begin
      fail("refused drain had an effect");
    end

    // Accepted drains
    write_expect(REG_CTRL, CTRL_DRAIN, 4'hF, OKAY, "drain while disabled");
    write_expect(REG_CTRL, CTRL_DRAIN, 4'hE, OKAY, "drain without the strobe of byte 0");
    write_expect(REG_CTRL, CTRL_DRAIN | CTRL_CLEAR_PEAK | CTRL_CLEAR_COUNT, 4'h1, OKAY,
                 "drain with clears");
    read_expect(REG_CTRL, 32'h0, '1, "CTRL reads only ENABLE");
    if (m_drains !== drains_before + 2) begin
      fail($sformatf("%0d accepted drains, expected 2", m_drains - drains_before));
    end
  endtask

  // Write with address and data together and the response taken at once
  task automatic write_fast(input logic [11:0] addr, input logic [31:0] data, input string what);
    logic [1:0] resp;
    ready_pct = 100;
    fork
      send_aw(addr, 0);
      send_w(data, 4'hF, 0);
    join
    take_b(resp);
    if (resp !== OKAY) begin
      fail($sformatf("%s: response %0d", what, resp));
    end
  endtask

  task automatic wait_drain_quiet(input int limit);
    int waited;
    waited = 0;
    wait_cycles(2);
    while (wc_delay != 0 && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    if (wc_delay !== 0) begin
      fail($sformatf("drain still running after %0d cycles", limit));
    end
  endtask

  task automatic phase_drain_done();
    int requests_before;
    int finishes_before;
    $display("[%s] drain answered by a window control model", NAME);
    set_status_inputs(1'b1, 1'b1);
    set_valid_config();
    wc_on = 1'b1;

    // One request per drain, even when data is left behind after the done flag rises
    requests_before = wc_requests;
    finishes_before = wc_finishes;
    wc_data_after = 1'b1;
    wc_max_delay = 6;
    write_expect(REG_CTRL, CTRL_DRAIN, 4'hF, OKAY, "drain");
    wait_drain_quiet(200);
    wait_cycles(40);
    if (wc_requests - requests_before !== 1 || wc_finishes - finishes_before !== 1) begin
      fail($sformatf("drain with data left: %0d requests and %0d finishes, expected 1 and 1",
                     wc_requests - requests_before, wc_finishes - finishes_before));
    end
    read_expect(REG_STATUS, STATUS_DRAIN_DONE | STATUS_DATA, STATUS_DRAIN_DONE | STATUS_DATA,
                "DRAIN_DONE and DATA after a drain that left data");
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, OKAY, "enable with data left by a drain");
    read_expect(REG_STATUS, STATUS_ENABLED | STATUS_DATA, STATUS_DRAIN_DONE | STATUS_DATA |
                STATUS_ENABLED, "enable clears DRAIN_DONE and keeps DATA");
    write_expect(REG_CTRL, 32'h0, 4'hF, OKAY, "disable");

    // A second drain is a new request that clears the flag until it ends
    wc_data_after = 1'b0;
    wc_max_delay = 60;
    requests_before = wc_requests;
    write_fast(REG_CTRL, CTRL_DRAIN, "second drain");
    read_expect(REG_STATUS, 32'h0, STATUS_DRAIN_DONE, "DRAIN_DONE low while a drain runs");
    wait_drain_quiet(200);
    read_expect(REG_STATUS, STATUS_DRAIN_DONE, STATUS_DRAIN_DONE | STATUS_DATA,
                "DRAIN_DONE after the second drain");
    if (wc_requests - requests_before !== 1) begin
      fail($sformatf("second drain: %0d requests", wc_requests - requests_before));
    end

    // Back-to-back drain writes with the fastest bus, each one request
    wc_max_delay = 1;
    requests_before = wc_requests;
    for (int n = 0; n < 8; n++) begin
      write_fast(REG_CTRL, CTRL_DRAIN | (($urandom_range(0, 1) == 0) ? 32'h0 : CTRL_CLEAR_PEAK),
                 "drain back to back");
      wait_cycles(n % 3);
    end
    wait_drain_quiet(200);
    if (wc_requests - requests_before !== 8) begin
      fail($sformatf("eight drain writes: %0d requests", wc_requests - requests_before));
    end

    // An enable during a drain stops the requests and clears DRAIN_DONE
    wc_max_delay = 40;
    write_fast(REG_CTRL, CTRL_DRAIN, "drain before an enable");
    wait_cycles(5);
    write_fast(REG_CTRL, CTRL_ENABLE, "enable during a drain");
    requests_before = wc_requests;
    wait_cycles(60);
    if (wc_requests !== requests_before) begin
      fail("drain requests after an enable");
    end
    read_expect(REG_STATUS, STATUS_ENABLED, STATUS_DRAIN_DONE | STATUS_ENABLED,
                "DRAIN_DONE cleared by an enable");
    write_expect(REG_CTRL, 32'h0, 4'hF, OKAY, "disable");
    wc_on = 1'b0;
    wc_data_after = 1'b0;
    wait_cycles(2);
  endtask

  task automatic phase_status_inputs();
    logic [31:0] data;
    $display("[%s] status and observation registers", NAME);
    set_status_inputs(1'b1, 1'b1);
    write_sources(rand64());
    for (int round = 0; round < 30; round++) begin
      init_done <= 1'($urandom);
      idle <= 1'($urandom);
      drain_done_tb <= 1'($urandom);
      has_data_tb <= 1'($urandom);
      flushing <= 1'($urandom);
      table_state <= 4'($urandom);
      bounds <= '{
          cur_index: $urandom,
          cur_start: 48'(rand64()),
          next_start: 48'(rand64()),
          next_end: 48'(rand64()),
          far_end: 48'(rand64())
      };
      eff_wm <= 48'(rand64());
      source_active <= NUM_SOURCES'(rand64());
      @(posedge i_clk);
      read_any(REG_STATUS, data);
      read_any(REG_STATUS, data);
      read_any(REG_CUR_WINDOW, data);
      read_any(REG_CUR_START_LO, data);
      read_any(REG_CUR_START_HI, data);
      read_any(REG_EFF_WM_LO, data);
      read_any(REG_EFF_WM_HI, data);
      read_any(REG_SOURCE_ACTIVE_0, data);
      read_any(REG_SOURCE_ACTIVE_1, data);
    end
    drain_done_tb <= 1'b0;
    has_data_tb <= 1'b0;
    flushing <= 1'b0;
    set_status_inputs(1'b1, 1'b1);
    write_sources(SOURCE_MASK);

    // One input at a time, against the bit positions of the STATUS table, INIT_DONE and IDLE high
    table_state <= '0;
    flushing <= 1'b1;
    @(posedge i_clk);
    read_expect(REG_STATUS, 32'h0000_0805, ~STATUS_REFUSE, "STATUS with FLUSHING alone");
    flushing <= 1'b0;
    has_data_tb <= 1'b1;
    @(posedge i_clk);
    read_expect(REG_STATUS, 32'h0000_1005, ~STATUS_REFUSE, "STATUS with DATA alone");
    has_data_tb <= 1'b0;
    drain_done_tb <= 1'b1;
    @(posedge i_clk);
    read_expect(REG_STATUS, 32'h0000_000D, ~STATUS_REFUSE, "STATUS with DRAIN_DONE alone");
    drain_done_tb <= 1'b0;
    table_state[0] <= 2'd2;
    table_state[1] <= 2'd1;
    @(posedge i_clk);
    read_expect(REG_STATUS, 32'h0000_0065, ~STATUS_REFUSE, "STATUS with parity 0 flushing, 1 draining");
    table_state <= '0;
    set_status_inputs(1'b0, 1'b0);
    read_expect(REG_STATUS, 32'h0000_0000, ~STATUS_REFUSE, "STATUS before INIT_DONE, not idle");
    set_status_inputs(1'b1, 1'b1);
  endtask

  task automatic phase_latches();
    logic [47:0] first_start;
    logic [47:0] first_wm;
    logic [31:0] data;
    $display("[%s] high-word latch of CUR_START, EFF_WM and the counters", NAME);
    first_start = 48'(rand64());
    first_wm = 48'(rand64());
    bounds.cur_start <= first_start;
    eff_wm <= first_wm;
    @(posedge i_clk);
    read_expect(REG_CUR_START_LO, 32'(first_start), '1, "CUR_START_LO");
    bounds.cur_start <= ~first_start;
    @(posedge i_clk);
    read_expect(REG_CUR_START_HI, 32'(first_start[47:32]), '1, "CUR_START_HI keeps the latch");
    read_expect(REG_EFF_WM_HI, 32'(first_start[47:32]), '1, "the latch is shared");
    read_expect(REG_EFF_WM_LO, 32'(first_wm), '1, "EFF_WM_LO");
    eff_wm <= ~first_wm;
    @(posedge i_clk);
    read_expect(REG_EFF_WM_HI, 32'(first_wm[47:32]), '1, "EFF_WM_HI keeps the latch");
    read_expect(counter_hi(0), 32'(first_wm[47:32]), '1, "counter high word is the latch");
    read_any(REG_CUR_START_LO, data);
  endtask

  task automatic read_all_counters();
    logic [31:0] data;
    for (int i = 0; i < COUNTERS; i++) begin
      read_any(counter_lo(i), data);
      read_any(counter_hi(i), data);
    end
  endtask

  task automatic phase_counters();
    logic [31:0] low;
    logic [31:0] high;
    logic [47:0] base[COUNTERS];
    logic [47:0] value[COUNTERS];
    logic [47:0] candidate;
    logic [47:0] found_value;
    int unsigned first_cycle;
    int unsigned last_cycle;
    int found;
    int explained;
    $display("[%s] counters: quiet clear and random increments", NAME);
    set_status_inputs(1'b1, 1'b1);
    incr_mode = 0;
    wait_cycles(4);
    write_expect(REG_CTRL, CTRL_CLEAR_COUNT, 4'hF, OKAY, "quiet counter clear");
    read_all_counters();

    // Step one counter at a time, so a counter read at the wrong index shows
    for (int k = 0; k < COUNTERS; k++) begin
      incr_only = k;
      incr_mode = 4;
      wait_cycles(k % 3 + 1);
      incr_mode = 0;
      wait_cycles(3);
      for (int i = 0; i < COUNTERS; i++) begin
        read_expect(counter_lo(i), (i <= k) ? 32'((i + 1) * (i % 3 + 1)) : 32'h0, '1,
                    $sformatf("counter %0d after counter %0d stepped", i, k));
      end
    end
    read_all_counters();
    incr_mode = 1;
    wait_cycles(300);
    incr_mode = 0;
    wait_cycles(4);
    read_all_counters();
    for (int i = 0; i < COUNTERS; i++) begin
      if (m_count[i] == '0) begin
        fail($sformatf("counter %0d saw no increment", i));
      end
    end

    // Read while the counters run: the value must be a running total of some cycle in the window
    $display("[%s] counters: reads while counting", NAME);
    for (int i = 0; i < COUNTERS; i++) begin
      base[i] = total_now[i] - m_count[i];
    end
    incr_mode = 1;
    for (int i = 0; i < COUNTERS; i++) begin
      read_any(counter_lo(i), low);
      first_cycle = ar_hs_cycle;
      last_cycle = r_rise_cycle;
      read_any(counter_hi(i), high);
      found = -1;
      for (int c = int'(first_cycle) - 3; c <= int'(last_cycle); c++) begin
        candidate = total_log[c][i] - base[i];
        if (found < 0 && candidate[31:0] == low) begin
          found = c;
          found_value = candidate;
        end
      end
      if (found < 0) begin
        fail($sformatf("counter %0d read 0x%08h while counting: no matching total", i, low));
      end else if (high !== 32'(found_value[47:32])) begin
        fail($sformatf("counter %0d high word 0x%04h after a running read", i, high));
      end
    end

    // Clear while every counter takes an increment in every cycle
    $display("[%s] counters: clear in the same cycle as increments", NAME);
    incr_mode = 2;
    wait_cycles(10);
    write_expect(REG_CTRL, CTRL_CLEAR_COUNT, 4'hF, OKAY, "clear while counting");
    first_cycle = (aw_hs_cycle < w_hs_cycle) ? aw_hs_cycle : w_hs_cycle;
    last_cycle = b_cycle;
    wait_cycles(12);
    incr_mode = 0;
    wait_cycles(4);
    for (int i = 0; i < COUNTERS; i++) begin
      read_any(counter_lo(i), low);
      read_any(counter_hi(i), high);
      value[i] = {high[15:0], low};
    end
    explained = 0;
    found = -1;
    for (int c = int'(first_cycle) - 3; c <= int'(last_cycle); c++) begin
      logic all_match;
      all_match = 1'b1;
      for (int i = 0; i < COUNTERS; i++) begin
        if (value[i] != total_now[i] - total_log[c][i]) begin
          all_match = 1'b0;
        end
      end
      if (all_match) begin
        explained++;
        found = c;
      end
    end
    // Increments are registered once before the add, so a clear in cycle E keeps those
    // presented from cycle E-1 on.
    if (explained !== 1) begin
      fail($sformatf("clear while counting: %0d cycles explain every counter, expected 1", explained
           ));
    end else if (found !== int'(clear_exec_cycle) - 2) begin
      fail($sformatf(
           "clear in cycle %0d kept the increments from cycle %0d, expected %0d",
           clear_exec_cycle,
           found + 1,
           clear_exec_cycle - 1
           ));
    end else begin
      $display("[%s]   clear in cycle %0d kept every increment from cycle %0d on", NAME,
               clear_exec_cycle, found + 1);
    end
    for (int i = 0; i < COUNTERS; i++) begin
      m_count[i] = value[i];
    end
    m_count_known = 1'b1;
    read_all_counters();

    // Carry into the high word and wrap at 2^48
    $display("[%s] counters: high word and wrap", NAME);
    write_expect(REG_CTRL, CTRL_CLEAR_COUNT, 4'hF, OKAY, "quiet counter clear");
    force u_dut.g_counter[PRELOAD_A].count_r = PRELOAD_A_VALUE;
    force u_dut.g_counter[PRELOAD_B].count_r = PRELOAD_B_VALUE;
    force u_dut.g_counter[PRELOAD_C].count_r = PRELOAD_C_VALUE;
    @(posedge i_clk);
    release u_dut.g_counter[PRELOAD_A].count_r;
    release u_dut.g_counter[PRELOAD_B].count_r;
    release u_dut.g_counter[PRELOAD_C].count_r;
    m_count[PRELOAD_A] = PRELOAD_A_VALUE;
    m_count[PRELOAD_B] = PRELOAD_B_VALUE;
    m_count[PRELOAD_C] = PRELOAD_C_VALUE;
    wait_cycles(2);
    read_all_counters();
    incr_mode = 3;
    wait_cycles(3);
    incr_mode = 0;
    wait_cycles(4);
    read_all_counters();
    read_expect(counter_lo(PRELOAD_A), 32'(PRELOAD_A_VALUE + 48'd765), '1, "counter carry, low");
    read_expect(counter_hi(PRELOAD_A), 32'h1, '1, "counter carry, high");
    read_expect(counter_lo(PRELOAD_B), 32'(PRELOAD_B_VALUE + 48'd765), '1, "counter wrap, low");
    read_expect(counter_hi(PRELOAD_B), 32'h0, '1, "counter wrap, high");
    read_expect(counter_lo(PRELOAD_C), 32'(PRELOAD_C_VALUE + 48'd765), '1, "counter C, low");
    read_expect(counter_hi(PRELOAD_B), 32'h1235, '1, "high word of another counter is the latch");
    read_expect(REG_CUR_START_HI, 32'h1235, '1, "CUR_START_HI returns the counter latch");
    write_expect(REG_CTRL, CTRL_CLEAR_COUNT, 4'hF, OKAY, "quiet counter clear");
    read_all_counters();
  endtask

  task automatic read_all_peaks();
    logic [31:0] data;
    for (int l = 0; l < NUM_LANES; l++) begin
      read_any(peak_addr(l), data);
    end
  endtask

  task automatic phase_peaks();
    logic [31:0] data;
    int nonzero;
    data = '0;
    $display("[%s] queue peaks", NAME);
    set_status_inputs(1'b1, 1'b1);
    occ_hold = '0;
    occ_mode = 0;
    wait_cycles(3);
    write_expect(REG_CTRL, CTRL_CLEAR_PEAK, 4'hF, OKAY, "quiet peak clear");
    read_all_peaks();
    occ_mode = 1;
    wait_cycles(200);
    occ_mode = 0;
    wait_cycles(3);
    read_all_peaks();
    nonzero = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        nonzero += int'(m_peak[l][b] == 8'(QUEUE_DEPTH));
      end
    end
    if (nonzero == 0) begin
      fail("no queue reached full occupancy in the random phase");
    end

    // Clear keeps the occupancy of the clear cycle
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        occ_hold[l][b] = OCC_W'($urandom_range(0, QUEUE_DEPTH));
      end
    end
    wait_cycles(3);
    write_expect(REG_CTRL, CTRL_CLEAR_PEAK, 4'hF, OKAY, "peak clear with occupied queues");
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        data[8*b+:8] = 8'(occ_hold[l][b]);
      end
      read_expect(peak_addr(l), data, (NUM_BANKS == 4) ? '1 : (32'd1 << (8 * NUM_BANKS)) - 1,
                  "peak after clear");
    end
    occ_hold = '0;
    wait_cycles(3);
    read_all_peaks();
    occ_hold[NUM_LANES-1][NUM_BANKS-1] = OCC_W'(QUEUE_DEPTH);
    wait_cycles(3);
    read_all_peaks();
    occ_hold = '0;

    // Clear while the occupancy moves, then a quiet clear
    occ_mode = 1;
    wait_cycles(5);
    write_expect(REG_CTRL, CTRL_CLEAR_PEAK, 4'hF, OKAY, "peak clear while moving");
    occ_mode = 0;
    wait_cycles(3);
    write_expect(REG_CTRL, CTRL_CLEAR_PEAK, 4'hF, OKAY, "quiet peak clear");
    read_all_peaks();
  endtask

  function automatic logic [11:0] pick_address();
    int choice;
    choice = $urandom_range(0, 99);
    if (choice < 25) return REG_CTRL;
    if (choice < 40) return REG_WINDOW_LEN_LO;
    if (choice < 60) return RW_REGS[$urandom_range(0, CONFIG_REGS - 1)];
    if (choice < 67) return REG_TYPE_SEL;
    if (choice < 72) return REG_EXPORT;
    if (choice < 80) return REG_STATUS;
    if (choice < 90) return counter_lo($urandom_range(0, COUNTERS - 1));
    return 12'($urandom) & 12'hFFC;
  endfunction

  function automatic logic [31:0] pick_ctrl();
    logic [31:0] bits;
    bits = 32'($urandom_range(0, 1));
    if ($urandom_range(0, 9) == 0) bits |= CTRL_DRAIN;
    if ($urandom_range(0, 4) == 0) bits |= CTRL_CLEAR_COUNT;
    if ($urandom_range(0, 4) == 0) bits |= CTRL_CLEAR_PEAK;
    return bits | ($urandom & 32'hFFFF_FFF0);
  endfunction

  // Write data that often lands near the limits of the target
  function automatic logic [31:0] pick_data(input logic [11:0] addr);
    if (addr == REG_CTRL) return pick_ctrl();
    if ((addr == REG_TYPE_SEL || addr == REG_EXPORT) && $urandom_range(0, 1) == 0) begin
      return 32'($urandom_range(0, 4));
    end
    return $urandom;
  endfunction

  task automatic phase_concurrent(input int operations);
    $display("[%s] reads and writes in parallel", NAME);
    set_status_inputs(1'b1, 1'b1);
    set_valid_config();
    fork
      begin
        logic [11:0] addr;
        for (int n = 0; n < operations; n++) begin
          addr = pick_address();
          ready_pct = $urandom_range(30, 100);
          write_any(addr, pick_data(addr), ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF);
          wait_cycles($urandom_range(0, 2));
        end
      end
      begin
        logic [31:0] data;
        for (int n = 0; n < operations; n++) begin
          read_any(pick_address(), data);
          wait_cycles($urandom_range(0, 2));
        end
      end
    join
    ready_pct = 100;
    write_expect(REG_CTRL, 32'h0, 4'hF, OKAY, "disable");
    if (collisions == 0) begin
      fail("no read and write of one register completed in the same cycle");
    end
  endtask

  // Present write address, write data and read address of one register in one cycle
  task automatic same_cycle_access(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    logic [31:0] value;
    int collisions_before;
    collisions_before = collisions;
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'($urandom) | 4'b0001;
    wvalid  <= 1'b1;
    araddr  <= addr;
    arvalid <= 1'b1;
    @(posedge i_clk);
    if (!(awready && wready && arready)) begin
      fail($sformatf("0x%03h: write and read not accepted together", addr));
    end
    aw_hs_cycle = cycle;
    w_hs_cycle = cycle;
    ar_hs_cycle = cycle;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    fork
      take_b(write_resp);
      take_r(value, read_resp);
    join
    @(posedge i_clk);
    if (collisions !== collisions_before + 1) begin
      fail($sformatf("0x%03h: could not make a read and a write complete in one cycle", addr));
    end
  endtask

  task automatic phase_same_cycle();
    $display("[%s] read and write of one register in the same cycle", NAME);
    set_status_inputs(1'b1, 1'b1);
    ready_pct = 100;
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < CONFIG_REGS; k++) begin
        same_cycle_access(RW_REGS[k], $urandom);
        wait_cycles(1);
      end
    end
    set_valid_config();
    same_cycle_access(REG_CTRL, CTRL_ENABLE);
    same_cycle_access(REG_CTRL, CTRL_CLEAR_PEAK);
    same_cycle_access(REG_WINDOW_LEN_LO, $urandom);
    same_cycle_access(REG_CTRL, 32'h0);
  endtask

  task automatic phase_reset_mid_traffic();
    logic [1:0] resp;
    logic [31:0] data;
    $display("[%s] reset with responses outstanding", NAME);
    set_status_inputs(1'b1, 1'b1);
    set_valid_config();
    write_expect(REG_CTRL, CTRL_ENABLE, 4'hF, OKAY, "enable before reset");
    incr_mode = 1;
    occ_mode = 1;

    // Leave a write response and a read response waiting
    fork
      send_aw(REG_CTRL, 0);
      send_w(32'h0, 4'hF, 0);
    join
    axil_read_hold(REG_WINDOW_LEN_LO);
    wait_cycles(3);
    if (!bvalid || !rvalid) begin
      fail("responses not waiting before reset");
    end
    apply_reset(1);
    incr_mode = 0;
    occ_mode = 0;
    occ_hold = '0;
    init_done <= 1'b0;
    first_cycle_access(REG_WINDOW_LEN_LO, 32'h1234, REG_CTRL, "config write before init done", resp,
                       data);
    if (resp !== SLVERR || data !== 32'h0) begin
      fail("first-cycle configuration write before init done not refused");
    end
    wait_cycles(4);
    for (int k = 0; k < CONFIG_REGS; k++) begin
      read_any(RW_REGS[k], data);
    end
    read_expect(REG_WINDOW_LEN_LO, 32'h0, '1, "WINDOW_LEN_LO after reset");
    read_expect(REG_STATUS, 32'h0, STATUS_ENABLED_REFUSE, "STATUS after reset");
    read_all_counters();
    read_all_peaks();

    // An address accepted before reset must not pair with data sent after it
    $display("[%s] reset with a write address held", NAME);
    init_done <= 1'b1;
    send_aw(REG_CTRL, 0);
    wait_cycles(2);
    apply_reset(2);
    rst_n <= 1'b1;
    @(posedge i_clk);
    send_w(CTRL_ENABLE, 4'hF, 0);
    wait_cycles(4);
    if (bvalid) begin
      fail("write data paired with an address from before reset");
    end
    send_aw(REG_ORIGIN_LO, 1);
    take_b(resp);
    if (resp !== OKAY) begin
      fail("write after reset refused");
    end
    read_expect(REG_CTRL, 32'h0, '1, "block stays disabled");
    read_expect(REG_ORIGIN_LO, CTRL_ENABLE, '1, "write after reset lands");

    // Data accepted before reset must not pair with an address sent after it
    $display("[%s] reset with write data held", NAME);
    send_w(32'd0, 4'hF, 0);
    wait_cycles(2);
    apply_reset(2);
    rst_n <= 1'b1;
    @(posedge i_clk);
    send_aw(REG_TYPE_SEL, 0);
    wait_cycles(4);
    if (bvalid) begin
      fail("write address paired with data from before reset");
    end
    send_w(32'd2, 4'hF, 1);
    take_b(resp);
    if (resp !== OKAY) begin
      fail("TYPE_SEL write after reset refused");
    end
    read_expect(REG_TYPE_SEL, 32'd2, '1, "TYPE_SEL write after reset lands");

    // Reset in the cycle in which a write executes
    $display("[%s] reset in the cycle a write executes", NAME);
    for (int round = 0; round < 2; round++) begin
      fork
        send_aw((round == 0) ? REG_TYPE_SEL : REG_WINDOW_LEN_LO, 0);
        send_w((round == 0) ? 32'd1 : 32'd100, 4'hF, 0);
      join
      #1;
      if (u_dut.write_exec !== 1'b1) begin
        fail("the write does not execute in the cycle after its handshakes");
      end
      apply_reset(1);
      rst_n <= 1'b1;
      wait_cycles(4);
      if (bvalid) begin
        fail("write response after a reset in its execution cycle");
      end
      read_expect(REG_TYPE_SEL, 32'd3, '1, "TYPE_SEL at its reset value after the reset");
      read_expect(REG_WINDOW_LEN_LO, 32'h0, '1, "WINDOW_LEN_LO at its reset value after the reset");
    end
  endtask

  task automatic axil_read_hold(input logic [11:0] addr);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge i_clk); while (!(arvalid && arready));
    ar_hs_cycle = cycle;
    arvalid <= 1'b0;
  endtask

  // Sequence
  initial begin
    void'($urandom(SEED));
    o_done = 1'b0;
    rst_n = 1'b0;
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    init_done = 1'b0;
    idle = 1'b0;
    drain_done_tb = 1'b0;
    has_data_tb = 1'b0;
    flushing = 1'b0;
    table_state = '0;
    bounds = '0;
    eff_wm = '0;
    source_active = '0;
    occupancy = '0;
    cnt_incr = '0;
    model_reset();

    phase_first_cycle();
    phase_reset_values();
    phase_read_only_writes();
    phase_rw_registers();
    phase_config_guards();
    phase_enable_refusals();
    phase_drain();
    phase_status_inputs();
    phase_drain_done();
    phase_latches();
    phase_counters();
    phase_peaks();
    phase_same_cycle();
    phase_concurrent(2000);
    phase_reset_mid_traffic();
    wait_cycles(4);

    $display("MEASURED %s write_response_latency_cycles min %0d max %0d", NAME, write_latency_min,
             write_latency_max);
    $display("MEASURED %s read_response_latency_cycles min %0d max %0d", NAME, read_latency_min,
             read_latency_max);
    $display("MEASURED %s same_cycle_read_write %0d", NAME, collisions);
    $display("MEASURED %s drain_requests %0d", NAME, wc_requests);
    $display("[%s] done: %0d writes and %0d reads checked against the model, %0d errors", NAME,
             writes_checked, reads_checked, errors);
    o_done = 1'b1;
  end

endmodule

module tb_du_regs;

  localparam int unsigned WATCHDOG_CYCLES = 300000;

  logic       clk;
  logic [2:0] done;
  int         errors[3];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_du_regs_bench #(
    .NUM_PORTS    (2),
    .NUM_BANKS    (4),
    .QUEUE_DEPTH  (8),
    .NUM_SOURCES  (64),
    .CAMPAIGNS    (1024),
    .INDEX_BITS   (8),
    .REGS_PER_WORD(8),
    .SEED         (1),
    .NAME         ("full")
  ) u_full (
    .i_clk   (clk),
    .o_done  (done[0]),
    .o_errors(errors[0])
  );

  tb_du_regs_bench #(
    .NUM_PORTS    (1),
    .NUM_BANKS    (2),
    .QUEUE_DEPTH  (2),
    .NUM_SOURCES  (2),
    .CAMPAIGNS    (2),
    .INDEX_BITS   (4),
    .REGS_PER_WORD(4),
    .SEED         (2),
    .NAME         ("small")
  ) u_small (
    .i_clk   (clk),
    .o_done  (done[1]),
    .o_errors(errors[1])
  );

  // Sizes that differ field by field, so a swapped PARAMS field shows
  tb_du_regs_bench #(
    .NUM_PORTS    (1),
    .NUM_BANKS    (4),
    .QUEUE_DEPTH  (4),
    .NUM_SOURCES  (40),
    .CAMPAIGNS    (300),
    .INDEX_BITS   (6),
    .REGS_PER_WORD(2),
    .SEED         (3),
    .NAME         ("mixed")
  ) u_mixed (
    .i_clk   (clk),
    .o_done  (done[2]),
    .o_errors(errors[2])
  );

  // Stop on completion or at the watchdog
  initial begin
    int cycles;
    cycles = 0;
    while (done !== 3'b111 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== 3'b111) begin
      $error("watchdog: the test did not finish in %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
    end else if (errors[0] + errors[1] + errors[2] != 0) begin
      $display("%0d errors", errors[0] + errors[1] + errors[2]);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
