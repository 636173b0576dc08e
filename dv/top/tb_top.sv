// Gigha-TWA top-level testbench

module tb_top;
  timeunit 1ns;
  timeprecision 1ps;

  import gtw_tb_pkg::*;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned OUT_W = 256;
  localparam int unsigned QUEUE_ENTRY_W = 86;
  localparam realtime HALF_PERIOD = 1.5ns;
  localparam realtime SAMPLE_DELAY = 0.5ns;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Ingest ports
  logic [NUM_PORTS-1:0][BEAT_W-1:0] s_tdata;
  logic [NUM_PORTS-1:0][KEEP_W-1:0] s_tkeep;
  logic [NUM_PORTS-1:0] s_tlast;
  logic [NUM_PORTS-1:0] s_tvalid;
  logic [NUM_PORTS-1:0] s_tready;

  // Output port
  logic [OUT_W-1:0] m_tdata;
  logic [OUT_W/8-1:0] m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic m_tready;

  // Register port
  logic [ADDR_W-1:0] axil_awaddr;
  logic axil_awvalid;
  logic axil_awready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [ADDR_W-1:0] axil_araddr;
  logic axil_arvalid;
  logic axil_arready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;

  gtw_top u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_s_axis_tdata   (s_tdata),
    .i_s_axis_tkeep   (s_tkeep),
    .i_s_axis_tlast   (s_tlast),
    .i_s_axis_tvalid  (s_tvalid),
    .o_s_axis_tready  (s_tready),
    .o_m_axis_tdata   (m_tdata),
    .o_m_axis_tkeep   (m_tkeep),
    .o_m_axis_tlast   (m_tlast),
    .o_m_axis_tvalid  (m_tvalid),
    .i_m_axis_tready  (m_tready),
    .i_s_axil_awaddr  (axil_awaddr),
    .i_s_axil_awvalid (axil_awvalid),
    .o_s_axil_awready (axil_awready),
    .i_s_axil_wdata   (axil_wdata),
    .i_s_axil_wstrb   (axil_wstrb),
    .i_s_axil_wvalid  (axil_wvalid),
    .o_s_axil_wready  (axil_wready),
    .o_s_axil_bresp   (axil_bresp),
    .o_s_axil_bvalid  (axil_bvalid),
    .i_s_axil_bready  (axil_bready),
    .i_s_axil_araddr  (axil_araddr),
    .i_s_axil_arvalid (axil_arvalid),
    .o_s_axil_arready (axil_arready),
    .o_s_axil_rdata   (axil_rdata),
    .o_s_axil_rresp   (axil_rresp),
    .o_s_axil_rvalid  (axil_rvalid),
    .i_s_axil_rready  (axil_rready)
  );

  // Test state
  string test_name = "";
  string out_dir = ".";
  gtw_model model;
  gtw_traffic traffic;
  longint unsigned deadline = 64'd50_000_000;
  counters_t last_counters;

  // Ingest source settings and state
  real source_probability[NUM_PORTS] = '{0.5, 0.5};
  bit source_datagram = 0;
  int unsigned datagram_beats = 23;
  int unsigned datagram_left[NUM_PORTS] = '{0, 0};
  bit source_run = 0;
  bit report_backpressure = 0;
  bit source_pending[NUM_PORTS] = '{0, 0};
  bit source_fire[NUM_PORTS] = '{0, 0};
  longint unsigned backpressure_cycles[NUM_PORTS] = '{0, 0};
  longint unsigned valid_cycles[NUM_PORTS] = '{0, 0};

  // Output sink settings and state
  real sink_probability = 1.0;
  int unsigned sink_stall_ppm = 0;
  int unsigned sink_stall_cycles = 0;
  int unsigned sink_stall_left = 0;
  bit sink_fire = 0;
  longint unsigned last_output_cycle = 0;

  // Ingest sources, output sink and monitors. Inputs are driven on the falling edge and every
  // handshake is sampled half a nanosecond before the rising edge that completes it.
  always begin : bus_loop
    bit [BEAT_W-1:0] data;
    bit [KEEP_W-1:0] keep;
    bit offer;

    @(negedge clk);

    // Drive the ingest sources
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (source_fire[port]) source_pending[port] = 0;
      if (!source_pending[port] && source_run && traffic != null && rst_n) begin
        if (source_datagram) begin
          if (datagram_left[port] == 0 && uniform_real() < 1.0 / real'(datagram_beats))
            datagram_left[port] = datagram_beats;
          offer = datagram_left[port] != 0;
        end else begin
          offer = uniform_real() < source_probability[port];
        end
        if (offer && traffic.next_beat(port, cycle + 1, data, keep)) begin
          s_tdata[port] = data;
          s_tkeep[port] = keep;
          s_tlast[port] = 1'($urandom);
          s_tvalid[port] = 1'b1;
          source_pending[port] = 1;
          if (source_datagram) datagram_left[port]--;
        end
      end
      if (!source_pending[port]) begin
        s_tvalid[port] = 1'b0;
        s_tdata[port] = {16{$urandom}};
        s_tkeep[port] = {$urandom, $urandom};
        s_tlast[port] = 1'($urandom);
      end
    end

    // Drive the output sink
    if (sink_stall_left > 0) begin
      sink_stall_left--;
      m_tready = 1'b0;
    end else if (roll_ppm(sink_stall_ppm)) begin
      sink_stall_left = sink_stall_cycles;
      m_tready = 1'b0;
    end else begin
      m_tready = (sink_probability >= 1.0) || (uniform_real() < sink_probability);
    end

    #(SAMPLE_DELAY);

    // Sample the handshakes of the coming rising edge
    if (!rst_n) begin
      if (s_tready !== '0) tb_error($sformatf("cycle %0d: TREADY high during reset", cycle));
      if (m_tvalid !== 1'b0) tb_error($sformatf("cycle %0d: output TVALID high during reset", cycle));
      if (axil_awready === 1'b1 || axil_wready === 1'b1 || axil_arready === 1'b1)
        tb_error($sformatf("cycle %0d: register port ready during reset", cycle));
    end
    if (rst_n && ($isunknown(s_tready) || $isunknown(m_tvalid)))
      tb_error($sformatf("cycle %0d: TREADY or TVALID unknown after reset", cycle));
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      source_fire[port] = s_tvalid[port] && s_tready[port];
      if (s_tvalid[port]) valid_cycles[port]++;
      if (s_tvalid[port] && !s_tready[port]) begin
        backpressure_cycles[port]++;
        if (report_backpressure && backpressure_cycles[port] <= 10)
          $display("back-pressure on port %0d at cycle %0d", port, cycle + 1);
      end
      if (source_fire[port]) begin
        if (model != null) model.accept_beat(cycle + 1, port, s_tdata[port], s_tkeep[port]);
      end
    end
    sink_fire = m_tvalid && m_tready;
    if (sink_fire) begin
      last_output_cycle = cycle + 1;
      if (m_tkeep !== '1) tb_error($sformatf("cycle %0d: output TKEEP is %h", cycle + 1, m_tkeep));
      if (m_tlast !== 1'b1) tb_error($sformatf("cycle %0d: output TLAST low", cycle + 1));
      if (model != null) model.observe_output(cycle + 1, m_tdata);
    end
    if (model != null) model.note_cycle(cycle + 1, !s_tready[0], !s_tready[1]);
    fairness_sample();
  end

  // Output TVALID and TDATA must hold until TREADY
  logic [OUT_W-1:0] held_tdata;
  bit held_valid = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 0;
    end else begin
      if (held_valid && !m_tvalid) tb_error($sformatf("cycle %0d: output TVALID fell before TREADY", cycle));
      if (held_valid && m_tvalid && m_tdata !== held_tdata)
        tb_error($sformatf("cycle %0d: output TDATA changed before TREADY", cycle));
      held_valid <= m_tvalid && !m_tready;
      held_tdata <= m_tdata;
    end
  end

  // Register port master. One process serves each AXI4-Lite direction from a queue, so that a test
  // only waits for its ticket and a read and a write can be in flight together.
  typedef struct {
    bit [ADDR_W-1:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
  } reg_request_t;

  reg_request_t write_requests[$];
  reg_request_t read_requests[$];
  int unsigned write_issued = 0;
  int unsigned write_served = 0;
  int unsigned read_issued = 0;
  int unsigned read_served = 0;
  bit [1:0] write_responses[$];
  bit [31:0] read_data_queue[$];
  bit [1:0] read_responses[$];
  longint unsigned write_done_cycle = 0;
  longint unsigned read_done_cycle = 0;

  always begin : write_master
    reg_request_t request;
    bit address_done;
    bit data_done;
    bit [1:0] response;
    int unsigned waited;
    wait (write_requests.size() != 0);
    request = write_requests.pop_front();
    address_done = 0;
    data_done = 0;
    waited = 0;
    response = RESP_SLVERR;
    @(negedge clk);
    axil_awaddr = request.address;
    axil_awvalid = 1'b1;
    axil_wdata = request.data;
    axil_wstrb = request.strobe;
    axil_wvalid = 1'b1;
    while (!(address_done && data_done) && waited <= 1000) begin
      #(SAMPLE_DELAY);
      if (axil_awvalid && axil_awready) address_done = 1;
      if (axil_wvalid && axil_wready) data_done = 1;
      @(negedge clk);
      if (address_done) axil_awvalid = 1'b0;
      if (data_done) axil_wvalid = 1'b0;
      waited++;
    end
    if (!(address_done && data_done)) begin
      tb_error($sformatf("register write to %h not accepted", request.address));
      axil_awvalid = 1'b0;
      axil_wvalid = 1'b0;
    end else begin
      waited = 0;
      forever begin
        #(SAMPLE_DELAY);
        if (axil_bvalid) begin
          response = axil_bresp;
          write_done_cycle = cycle + 1;
          break;
        end
        @(negedge clk);
        if (++waited > 1000) begin
          tb_error($sformatf("register write to %h got no response", request.address));
          break;
        end
      end
      @(negedge clk);
    end
    write_responses.push_back(response);
    write_served++;
  end

  always begin : read_master
    reg_request_t request;
    bit [31:0] data;
    bit [1:0] response;
    int unsigned waited;
    bit taken;
    wait (read_requests.size() != 0);
    request = read_requests.pop_front();
    data = '0;
    response = RESP_SLVERR;
    waited = 0;
    taken = 0;
    @(negedge clk);
    axil_araddr = request.address;
    axil_arvalid = 1'b1;
    while (!taken && waited <= 1000) begin
      #(SAMPLE_DELAY);
      taken = axil_arready;
      @(negedge clk);
      waited++;
    end
    axil_arvalid = 1'b0;
    if (!taken) begin
      tb_error($sformatf("register read of %h not accepted", request.address));
    end else begin
      waited = 0;
      forever begin
        #(SAMPLE_DELAY);
        if (axil_rvalid) begin
          data = axil_rdata;
          response = axil_rresp;
          read_done_cycle = cycle + 1;
          break;
        end
        @(negedge clk);
        if (++waited > 1000) begin
          tb_error($sformatf("register read of %h got no data", request.address));
          break;
        end
      end
      @(negedge clk);
    end
    read_data_queue.push_back(data);
    read_responses.push_back(response);
    read_served++;
  end

  task automatic reg_write_strobe(input bit [ADDR_W-1:0] address, input bit [31:0] data, input bit [3:0] strobe,
                                  output bit [1:0] response);
    int unsigned ticket = write_issued++;
    write_requests.push_back('{address, data, strobe});
    // Loop on the count instead of a wait, because Verilator keeps a local of a wait condition in static storage
    // when it inlines this task into a class method, so that concurrent callers would share one ticket
    while (write_served <= ticket) @(write_served);
    response = write_responses.pop_front();
  endtask

  task automatic reg_write(input bit [ADDR_W-1:0] address, input bit [31:0] data, output bit [1:0] response);
    reg_write_strobe(address, data, 4'hF, response);
  endtask

  task automatic reg_read(input bit [ADDR_W-1:0] address, output bit [31:0] data, output bit [1:0] response);
    int unsigned ticket = read_issued++;
    read_requests.push_back('{address, 32'h0, 4'h0});
    // Loop on the count as in reg_write_strobe
    while (read_served <= ticket) @(read_served);
    data = read_data_queue.pop_front();
    response = read_responses.pop_front();
  endtask

  // Common steps live in a class so that the compiler keeps one copy of each instead of one per call
  class tb_steps;

    static task automatic reg_write_ok(input bit [ADDR_W-1:0] address, input bit [31:0] data);
      bit [1:0] response;
      reg_write(address, data, response);
      if (response != RESP_OKAY) tb_error($sformatf("write of %h to %h got response %0d", data, address, response));
    endtask

    static task automatic reg_read_ok(input bit [ADDR_W-1:0] address, output bit [31:0] data);
      bit [1:0] response;
      reg_read(address, data, response);
      if (response != RESP_OKAY) tb_error($sformatf("read of %h got response %0d", address, response));
    endtask

    static task automatic reg_read_wide(input bit [ADDR_W-1:0] address, output longint unsigned value);
      bit [31:0] low;
      bit [31:0] high;
      reg_read_ok(address, low);
      reg_read_ok(address + 4, high);
      value = {high[15:0], low};
      if (high[31:16] != 0) tb_error($sformatf("high word of %h has bits above 15 set: %h", address, high));
    endtask

    static task automatic read_counters(output counters_t value);
      for (int unsigned index = 0; index < NUM_COUNTERS; index++)
        reg_read_wide(REG_COUNTER + 12'(8 * index), value[index]);
    endtask

    static task automatic read_status(output bit [31:0] status);
      longint covered_at_start = (model != null) ? model.covered_upto : 0;
      reg_read_ok(REG_STATUS, status);
      if (model != null && model.active) model.note_status(cycle, status, covered_at_start);
    endtask

    static task automatic read_cur_window(output longint window);
      bit [31:0] value;
      reg_read_ok(REG_CUR_WINDOW, value);
      window = longint'(value);
      if (model != null && model.active) model.note_cur_window(cycle, window);
    endtask

    static task automatic read_eff_wm(output longint unsigned value);
      reg_read_wide(REG_EFF_WM_LO, value);
      if (model != null && model.active) model.note_eff_wm(cycle, value);
    endtask

    static task automatic wait_status(bit [31:0] mask, bit [31:0] value, longint unsigned limit, string what);
      bit [31:0] status;
      longint unsigned start = cycle;
      forever begin
        read_status(status);
        if ((status & mask) == value) return;
        if (cycle - start > limit) begin
          tb_error($sformatf("%s did not happen within %0d cycles (STATUS %h)", what, limit, status));
          return;
        end
        repeat (16) @(negedge clk);
      end
    endtask

    static task automatic reset_dut(int unsigned cycles = 8);
      @(negedge clk);
      rst_n = 1'b0;
      source_run = 0;
      foreach (source_pending[port]) begin
        source_pending[port] = 0;
        source_fire[port] = 0;
        datagram_left[port] = 0;
      end
      s_tvalid = '0;
      axil_awvalid = 1'b0;
      axil_wvalid = 1'b0;
      axil_arvalid = 1'b0;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
      clear_measurements();
    endtask

    static task automatic wait_init();
      wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, 5000, "table clear after reset");
    endtask

    static task automatic write_config(gtw_config cfg);
      reg_write_ok(REG_WINDOW_LEN_LO, cfg.window_len[31:0]);
      reg_write_ok(REG_WINDOW_LEN_HI, 32'(cfg.window_len[47:32]));
      reg_write_ok(REG_ORIGIN_LO, cfg.origin[31:0]);
      reg_write_ok(REG_ORIGIN_HI, 32'(cfg.origin[47:32]));
      reg_write_ok(REG_LATENESS_LO, cfg.lateness[31:0]);
      reg_write_ok(REG_LATENESS_HI, 32'(cfg.lateness[47:32]));
      reg_write_ok(REG_TICK_PERIOD, cfg.tick_period);
      reg_write_ok(REG_IDLE_TIMEOUT, cfg.idle_timeout);
      reg_write_ok(REG_SOURCE_ENABLE_0, cfg.source_enable[31:0]);
      reg_write_ok(REG_SOURCE_ENABLE_1, cfg.source_enable[63:32]);
    endtask

    static task automatic start_run(gtw_config cfg);
      bit [1:0] response;
      write_config(cfg);
      reg_write_ok(REG_CTRL, CTRL_CLEAR_COUNT | CTRL_CLEAR_PEAK);
      clear_measurements();
      if (model.file_handle == 0) model.open_log($sformatf("%s/events_%s.txt", out_dir, test_name));
      reg_write(REG_CTRL, CTRL_ENABLE, response);
      if (response != RESP_OKAY) tb_error($sformatf("enable refused with response %0d", response));
      model.start_run(cfg, cycle);
      fairness_clear();
      wait_ingest_ready();
    endtask

    static task automatic wait_ingest_ready();
      longint unsigned start = cycle;
      forever begin
        @(negedge clk);
        #(SAMPLE_DELAY);
        if (s_tready === '1) break;
        if (cycle - start > 100) begin
          tb_error("TREADY did not rise after the enable");
          break;
        end
      end
      @(negedge clk);
      $display("ingest ready %0d cycles after the enable response", cycle - start);
    endtask

    static task automatic run_traffic(gtw_traffic source_traffic, longint unsigned limit);
      longint unsigned start = cycle;
      traffic = source_traffic;
      source_run = 1;
      forever begin
        @(negedge clk);
        if (traffic.finished() && !source_pending[0] && !source_pending[1]) break;
        if (cycle - start > limit) begin
          tb_error($sformatf("traffic not accepted within %0d cycles", limit));
          break;
        end
      end
      source_run = 0;
      repeat (2) @(negedge clk);
    endtask

    static task automatic run_traffic_for(gtw_traffic source_traffic, longint unsigned cycles);
      traffic = source_traffic;
      source_run = 1;
      repeat (cycles) @(negedge clk);
      source_run = 0;
      while (source_pending[0] || source_pending[1]) @(negedge clk);
      repeat (2) @(negedge clk);
    endtask

    static task automatic wait_window_end(longint window, longint unsigned limit);
      longint unsigned start = cycle;
      while (model.covered_upto <= window) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("no window-end record for window %0d within %0d cycles", window, limit));
          return;
        end
      end
    endtask

    static task automatic wait_output_quiet(int unsigned quiet_cycles, longint unsigned limit);
      longint unsigned start = cycle;
      while (cycle - last_output_cycle < quiet_cycles || cycle - start < quiet_cycles) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error("output did not go quiet");
          return;
        end
      end
    endtask

    static task automatic finish_run(longint unsigned drain_limit = 200_000);
      bit [1:0] response;
      counters_t counter;
      bit [31:0] value;
      reg_write_ok(REG_CTRL, 0);
      repeat (2) @(negedge clk);
      #(SAMPLE_DELAY);
      if (s_tready !== '0) tb_error("TREADY still high two cycles after the disable");
      model.note_drain(cycle);
      reg_write(REG_CTRL, CTRL_DRAIN, response);
      if (response != RESP_OKAY) tb_error($sformatf("drain refused with response %0d", response));
      wait_status(STATUS_DRAIN_DONE | STATUS_IDLE, STATUS_DRAIN_DONE | STATUS_IDLE, drain_limit, "drain");
      wait_output_quiet(300, drain_limit);
      reg_read_ok(REG_CUR_WINDOW, value);
      model.check_drained(longint'(value), "finish");
      read_counters(counter);
      if (counter[CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
          counter[CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
        tb_error($sformatf("BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d",
                           counter[CNT_BACKPRESSURE_PORT0], counter[CNT_BACKPRESSURE_PORT1], backpressure_cycles[0],
                           backpressure_cycles[1]));
      model.final_check(counter);
      last_counters = counter;
      $display("run %0d checked at cycle %0d: %0d events in, %0d results, %0d corrections, %0d windows closed",
               model.run_index, cycle, counter[CNT_EVENTS_IN], counter[CNT_RESULT_RECORDS],
               counter[CNT_CORRECTION_RECORDS], counter[CNT_WINDOWS_CLOSED]);
    endtask

    static task automatic run_groupby();
      string path;
      int status;
      path = $sformatf("%s/events_%s.txt", out_dir, test_name);
      model.close_log();
      if ($test$plusargs("NO_GROUPBY")) begin
        $display("group-by skipped");
        return;
      end
      $display("running the group-by on %s", path);
      status = $system($sformatf("python3 dv/scripts/groupby.py %s", path));
      if (status != 0) tb_error($sformatf("group-by check failed with status %0d", status));
    endtask

    static task automatic read_queue_peak(output int unsigned peak[NUM_LANES][NUM_BANKS]);
      bit [31:0] value;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        reg_read_ok(REG_QUEUE_PEAK + 12'(4 * lane), value);
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) peak[lane][bank] = value[8*bank +: 8];
      end
    endtask
  endclass

  task automatic reg_write_ok(input bit [ADDR_W-1:0] address, input bit [31:0] data);
    tb_steps::reg_write_ok(address, data);
  endtask

  task automatic reg_read_ok(input bit [ADDR_W-1:0] address, output bit [31:0] data);
    tb_steps::reg_read_ok(address, data);
  endtask

  task automatic reg_read_wide(input bit [ADDR_W-1:0] address, output longint unsigned value);
    tb_steps::reg_read_wide(address, value);
  endtask

  task automatic read_counters(output counters_t value);
    tb_steps::read_counters(value);
  endtask

  task automatic read_status(output bit [31:0] status);
    tb_steps::read_status(status);
  endtask

  task automatic read_cur_window(output longint window);
    tb_steps::read_cur_window(window);
  endtask

  task automatic read_eff_wm(output longint unsigned value);
    tb_steps::read_eff_wm(value);
  endtask

  // Poll STATUS until the masked bits take a value
  task automatic wait_status(bit [31:0] mask, bit [31:0] value, longint unsigned limit, string what);
    tb_steps::wait_status(mask, value, limit, what);
  endtask

  // Fairness and head wait at the observation points
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] probe_head_valid;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] probe_pop;
  logic [QUEUE_ENTRY_W-1:0] probe_head[NUM_LANES][NUM_BANKS];
  int unsigned probe_occupancy[NUM_LANES][NUM_BANKS];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_probe
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign probe_head_valid[lane][bank] = u_dut.g_lane[lane].u_queues.o_head_valid[bank];
      assign probe_pop[lane][bank] = u_dut.u_xbar.o_pop[lane][bank];
      always_comb probe_head[lane][bank] = QUEUE_ENTRY_W'(u_dut.g_lane[lane].u_queues.o_head[bank]);
      always_comb probe_occupancy[lane][bank] = int'(u_dut.g_lane[lane].u_queues.o_occupancy[bank]);
    end
  end

  bit fairness_on = 0;
  bit head_checked = 0;
  bit [31:0] first_head_key = '0;
  int unsigned fair_spread_max = 0;
  int unsigned head_wait_max = 0;
  int unsigned occupancy_peak[NUM_LANES][NUM_BANKS];
  longint unsigned served_records[NUM_LANES][NUM_BANKS];
  int unsigned head_age[NUM_LANES][NUM_BANKS];
  longint pair_diff[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_max[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_min[NUM_BANKS][NUM_LANES][NUM_LANES];

  // The queue entry holds the key in its top bits and the impression count, click count and cost
  // sum in its low 37 bits, in the order of the architecture; the storm test confirms the key position
  function automatic int unsigned head_records(bit [QUEUE_ENTRY_W-1:0] entry);
    return entry[36:35] + entry[34:33];
  endfunction

  function automatic bit [31:0] head_key(bit [QUEUE_ENTRY_W-1:0] entry);
    return entry[QUEUE_ENTRY_W-1 -: 32];
  endfunction

  function automatic void fairness_clear();
    fair_spread_max = 0;
    head_wait_max = 0;
    foreach (served_records[lane, bank]) begin
      served_records[lane][bank] = 0;
      head_age[lane][bank] = 0;
      occupancy_peak[lane][bank] = 0;
    end
    foreach (pair_diff[bank, first, second]) begin
      pair_diff[bank][first][second] = 0;
      pair_max[bank][first][second] = 0;
      pair_min[bank][first][second] = 0;
    end
  endfunction

  function automatic void fairness_sample();
    int unsigned served[NUM_LANES][NUM_BANKS];
    if (!rst_n) return;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (probe_occupancy[lane][bank] > occupancy_peak[lane][bank])
          occupancy_peak[lane][bank] = probe_occupancy[lane][bank];
      end
    end
    if (!fairness_on) return;

    // Confirm the key position on the first served head
    if (!head_checked) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          if (!head_checked && probe_pop[lane][bank] && probe_head_valid[lane][bank]) begin
            head_checked = 1;
            if (head_key(probe_head[lane][bank]) != first_head_key)
              tb_error($sformatf("queue head %h does not hold the key %h in its top bits", probe_head[lane][bank],
                                 first_head_key));
          end
        end
      end
      if (!head_checked) return;
    end

    // Records served and head wait
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        served[lane][bank] = 0;
        if (probe_pop[lane][bank] && !probe_head_valid[lane][bank])
          tb_error($sformatf("cycle %0d: lane %0d bank %0d popped without a head", cycle, lane, bank));
        if (probe_head_valid[lane][bank]) begin
          if (probe_pop[lane][bank]) begin
            served[lane][bank] = head_records(probe_head[lane][bank]);
            served_records[lane][bank] += served[lane][bank];
            if (head_age[lane][bank] > head_wait_max) head_wait_max = head_age[lane][bank];
            head_age[lane][bank] = 0;
          end else begin
            head_age[lane][bank]++;
          end
        end else begin
          head_age[lane][bank] = 0;
        end
      end
    end

    // Spread between lanes that stay backlogged together; the largest difference over any
    // interval inside a common backlog is the running sum less its running minimum or maximum
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned first = 0; first < NUM_LANES; first++) begin
        for (int unsigned second = first + 1; second < NUM_LANES; second++) begin
          if (probe_head_valid[first][bank] && probe_head_valid[second][bank]) begin
            longint diff;
            pair_diff[bank][first][second] += longint'(served[first][bank]) - longint'(served[second][bank]);
            diff = pair_diff[bank][first][second];
            if (diff > pair_max[bank][first][second]) pair_max[bank][first][second] = diff;
            if (diff < pair_min[bank][first][second]) pair_min[bank][first][second] = diff;
            if (diff - pair_min[bank][first][second] > longint'(fair_spread_max))
              fair_spread_max = int'(diff - pair_min[bank][first][second]);
            if (pair_max[bank][first][second] - diff > longint'(fair_spread_max))
              fair_spread_max = int'(pair_max[bank][first][second] - diff);
          end else begin
            pair_diff[bank][first][second] = 0;
            pair_max[bank][first][second] = 0;
            pair_min[bank][first][second] = 0;
          end
        end
      end
    end
  endfunction

  // Common test steps
  task automatic reset_dut(int unsigned cycles = 8);
    tb_steps::reset_dut(cycles);
  endtask

  function automatic void clear_measurements();
    foreach (backpressure_cycles[port]) begin
      backpressure_cycles[port] = 0;
      valid_cycles[port] = 0;
    end
  endfunction

  task automatic wait_init();
    tb_steps::wait_init();
  endtask

  task automatic write_config(gtw_config cfg);
    tb_steps::write_config(cfg);
  endtask

  // Configure, clear the counters and enable from idle
  task automatic start_run(gtw_config cfg);
    tb_steps::start_run(cfg);
  endtask

  // TREADY rises a few cycles after the enable; traffic starts once both ports are ready
  task automatic wait_ingest_ready();
    tb_steps::wait_ingest_ready();
  endtask

  // Offer the traffic and wait until every beat is accepted
  task automatic run_traffic(gtw_traffic source_traffic, longint unsigned limit);
    tb_steps::run_traffic(source_traffic, limit);
  endtask

  // Offer the traffic for a number of cycles, then let the last beats complete
  task automatic run_traffic_for(gtw_traffic source_traffic, longint unsigned cycles);
    tb_steps::run_traffic_for(source_traffic, cycles);
  endtask

  // Wait until the window-end records cover a window
  task automatic wait_window_end(longint window, longint unsigned limit);
    tb_steps::wait_window_end(window, limit);
  endtask

  task automatic wait_output_quiet(int unsigned quiet_cycles, longint unsigned limit);
    tb_steps::wait_output_quiet(quiet_cycles, limit);
  endtask

  // Disable, drain, check every count and run the group-by
  task automatic finish_run(longint unsigned drain_limit = 200_000);
    tb_steps::finish_run(drain_limit);
  endtask

  task automatic run_groupby();
    tb_steps::run_groupby();
  endtask

  task automatic read_queue_peak(output int unsigned peak[NUM_LANES][NUM_BANKS]);
    tb_steps::read_queue_peak(peak);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > deadline) begin
      tb_error($sformatf("test %s did not finish by cycle %0d", test_name, deadline));
      $display("TEST FAILED");
      $finish;
    end
  end

  `include "tests.svh"

  initial begin : main
    s_tvalid = '0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = '0;
    m_tready = 1'b0;
    axil_awaddr = '0;
    axil_awvalid = 1'b0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_wvalid = 1'b0;
    axil_bready = 1'b1;
    axil_araddr = '0;
    axil_arvalid = 1'b0;
    axil_rready = 1'b1;
    model = new();
    fairness_clear();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    $display("test %s", test_name);
    reset_dut();
    run_named_test(test_name);
    model.close_log();
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", error_count);
      $error("test %s failed", test_name);
    end
    $finish;
  end

endmodule
