// Distinct-user counter top-level testbench

module tb_du_top;
  timeunit 1ns;
  timeprecision 1ps;

  import gtw_tb_pkg::*;
  import gtw_du_tb_pkg::*;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned OUT_W = 256;
  localparam realtime HALF_PERIOD = 1.5ns;
  localparam realtime SAMPLE_DELAY = 0.5ns;
  localparam longint unsigned SETTLE_CYCLES = 300;
  localparam longint unsigned ENABLE_READY_LIMIT = 8;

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

  gtw_du_top u_dut (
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

  // Observation points
  logic [31:0] probe_cur_window;
  logic probe_flush_start;
  logic [31:0] probe_flush_window;
  logic probe_flush_scan;
  logic probe_flush_done;
  logic [NUM_BANKS-1:0][1:0] probe_has_data;

  assign probe_cur_window = 32'(u_dut.bounds.cur_index);
  assign probe_flush_start = u_dut.flush_start;
  assign probe_flush_window = 32'(u_dut.flush_window);
  assign probe_flush_scan = u_dut.flush_scan;
  assign probe_flush_done = u_dut.flush_done;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_probe
    assign probe_has_data[bank] = 2'(u_dut.g_bank[bank].u_bank.o_has_data);
  end

  // Lane queues and crossbar
  localparam int unsigned QUEUE_ENTRY_W = 86;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] probe_head_valid;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] probe_pop;
  logic [QUEUE_ENTRY_W-1:0] probe_head[NUM_LANES][NUM_BANKS];
  int unsigned probe_occupancy[NUM_LANES][NUM_BANKS];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_queue_probe
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign probe_head_valid[lane][bank] = u_dut.g_lane[lane].u_queues.o_head_valid[bank];
      assign probe_pop[lane][bank] = u_dut.u_xbar.o_pop[lane][bank];
      always_comb probe_head[lane][bank] = QUEUE_ENTRY_W'(u_dut.g_lane[lane].u_queues.o_head[bank]);
      always_comb probe_occupancy[lane][bank] = int'(u_dut.g_lane[lane].u_queues.o_occupancy[bank]);
    end
  end

  // Fairness, head wait and queue occupancy at the observation points
  bit fairness_on = 0;
  int unsigned fair_spread_max = 0;
  int unsigned head_wait_max = 0;
  int unsigned fairness_errors = 0;
  longint unsigned fairness_cycles = 0;
  longint unsigned busy_cycles[NUM_BANKS];
  longint unsigned backlog_cycles[NUM_BANKS];
  int unsigned occupancy_peak[NUM_LANES][NUM_BANKS];
  longint unsigned served_records[NUM_LANES][NUM_BANKS];
  int unsigned head_age[NUM_LANES][NUM_BANKS];
  longint pair_diff[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_max[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_min[NUM_BANKS][NUM_LANES][NUM_LANES];

  // A head entry holds the update key in its top bits and the impressions and clicks at bits 36:33
  function automatic int unsigned head_records(bit [QUEUE_ENTRY_W-1:0] entry);
    return entry[36:35] + entry[34:33];
  endfunction

  function automatic void fairness_error(string message);
    fairness_errors++;
    if (fairness_errors <= 5) tb_error($sformatf("cycle %0d: %s", cycle + 1, message));
  endfunction

  function automatic void fairness_clear();
    fair_spread_max = 0;
    head_wait_max = 0;
    fairness_cycles = 0;
    foreach (busy_cycles[bank]) begin
      busy_cycles[bank] = 0;
      backlog_cycles[bank] = 0;
    end
    foreach (served_records[lane, bank]) begin
      served_records[lane][bank] = 0;
      head_age[lane][bank] = 0;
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
    foreach (occupancy_peak[lane, bank])
      if (probe_occupancy[lane][bank] > occupancy_peak[lane][bank])
        occupancy_peak[lane][bank] = probe_occupancy[lane][bank];
    if (!fairness_on) return;
    fairness_cycles++;

    // Records served and head wait
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      bit busy = 0;
      bit backlog = 0;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        served[lane][bank] = 0;
        if (probe_pop[lane][bank]) busy = 1;
        if (probe_head_valid[lane][bank]) backlog = 1;
        if (probe_pop[lane][bank] && !probe_head_valid[lane][bank])
          fairness_error($sformatf("lane %0d bank %0d popped without a head", lane, bank));
        if (!probe_head_valid[lane][bank]) begin
          head_age[lane][bank] = 0;
        end else if (probe_pop[lane][bank]) begin
          served[lane][bank] = head_records(probe_head[lane][bank]);
          served_records[lane][bank] += served[lane][bank];
          if (head_age[lane][bank] > head_wait_max) head_wait_max = head_age[lane][bank];
          head_age[lane][bank] = 0;
        end else begin
          head_age[lane][bank]++;
          if (head_age[lane][bank] == HEAD_WAIT_LIMIT + 1)
            fairness_error($sformatf("the head of lane %0d bank %0d waits more than %0d cycles", lane, bank,
                                     HEAD_WAIT_LIMIT));
        end
      end
      if (busy) busy_cycles[bank]++;
      if (backlog) backlog_cycles[bank]++;
    end

    // Spread between lanes that stay backlogged together; the largest difference over any
    // interval inside a common backlog is the running sum less its running minimum or maximum
    foreach (pair_diff[bank, first, second]) begin
      longint diff;
      int unsigned spread;
      if (second <= first) continue;
      if (!probe_head_valid[first][bank] || !probe_head_valid[second][bank]) begin
        pair_diff[bank][first][second] = 0;
        pair_max[bank][first][second] = 0;
        pair_min[bank][first][second] = 0;
        continue;
      end
      pair_diff[bank][first][second] += longint'(served[first][bank]) - longint'(served[second][bank]);
      diff = pair_diff[bank][first][second];
      if (diff > pair_max[bank][first][second]) pair_max[bank][first][second] = diff;
      if (diff < pair_min[bank][first][second]) pair_min[bank][first][second] = diff;
      spread = int'(diff - pair_min[bank][first][second]);
      if (pair_max[bank][first][second] - diff > longint'(spread)) spread = int'(pair_max[bank][first][second] - diff);
      if (spread > fair_spread_max) begin
        if (spread > FAIR_SPREAD_LIMIT && fair_spread_max <= FAIR_SPREAD_LIMIT)
          fairness_error($sformatf("lanes %0d and %0d of bank %0d differ by %0d records served", first, second, bank,
                                   spread));
        fair_spread_max = spread;
      end
    end
  endfunction

  // Test state
  string test_name = "";
  string out_dir = ".";
  du_model model;
  gtw_traffic traffic;
  longint unsigned deadline = 64'd50_000_000;
  du_counters_t last_counters;
  bit log_opened = 0;
  longint unsigned ready_cycles_max = 0;
  bit expect_not_ready = 0;

  // Ingest source settings and state
  real source_probability[NUM_PORTS] = '{0.5, 0.5};
  bit source_run = 0;
  bit ingest_on = 0;
  bit source_pending[NUM_PORTS] = '{0, 0};
  bit source_fire[NUM_PORTS] = '{0, 0};
  longint unsigned backpressure_cycles[NUM_PORTS] = '{0, 0};
  longint unsigned valid_cycles[NUM_PORTS] = '{0, 0};
  longint unsigned last_fire_cycle[NUM_PORTS] = '{0, 0};

  // Output sink settings and state
  real sink_probability = 1.0;
  int unsigned sink_stall_ppm = 0;
  int unsigned sink_stall_cycles = 0;
  int unsigned sink_stall_left = 0;
  bit sink_hold = 0;
  int sink_budget = -1;
  bit sink_fire = 0;
  longint unsigned last_output_cycle = 0;
  longint unsigned output_records = 0;
  longint unsigned sink_low_cycles = 0;

  // Closes, hand-overs and flush ends at the observation points
  function automatic void observe_counter(longint unsigned tag);
    if (!rst_n || $isunknown(probe_cur_window)) return;
    model.note_cur(tag, longint'(probe_cur_window));
    if (probe_flush_done === 1'b1) model.note_done(tag);
    if (probe_flush_start === 1'b1) model.note_handover(tag, longint'(probe_flush_window), probe_flush_scan);
  endfunction

  // Ingest sources, output sink and monitors. Inputs are driven on the falling edge and every
  // handshake is sampled half a nanosecond before the rising edge that completes it.
  always begin : bus_loop
    bit [BEAT_W-1:0] data;
    bit [KEEP_W-1:0] keep;

    @(negedge clk);

    // Drive the ingest sources
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (source_fire[port]) source_pending[port] = 0;
      if (!source_pending[port] && source_run && traffic != null && rst_n) begin
        if (uniform_real() < source_probability[port] && traffic.next_beat(port, cycle + 1, data, keep)) begin
          s_tdata[port] = data;
          s_tkeep[port] = keep;
          s_tlast[port] = 1'($urandom);
          s_tvalid[port] = 1'b1;
          source_pending[port] = 1;
        end
      end
      if (!source_pending[port]) begin
        s_tvalid[port] = 1'b0;
        s_tdata[port] = {16{$urandom}};
        s_tkeep[port] = {$urandom, $urandom};
        s_tlast[port] = 1'($urandom);
      end
    end

    // Drive the output sink, which takes at most sink_budget more records when that is not negative
    if (sink_hold || sink_budget == 0) begin
      m_tready = 1'b0;
    end else if (sink_stall_left > 0) begin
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
    if (expect_not_ready && rst_n && s_tready !== '0)
      tb_error($sformatf("cycle %0d: TREADY high before the counter is enabled", cycle));
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      source_fire[port] = s_tvalid[port] && s_tready[port];
      if (s_tvalid[port] && ingest_on) valid_cycles[port]++;
      if (s_tvalid[port] && !s_tready[port]) backpressure_cycles[port]++;
      if (source_fire[port]) begin
        last_fire_cycle[port] = cycle + 1;
        model.accept_beat(cycle + 1, port, s_tdata[port], s_tkeep[port]);
      end
    end
    sink_fire = m_tvalid && m_tready;
    if (!m_tready && rst_n) sink_low_cycles++;
    if (sink_fire) begin
      last_output_cycle = cycle + 1;
      output_records++;
      if (sink_budget > 0) sink_budget--;
      if (m_tkeep !== '1) tb_error($sformatf("cycle %0d: output TKEEP is %h", cycle + 1, m_tkeep));
      if (m_tlast !== 1'b1) tb_error($sformatf("cycle %0d: output TLAST low", cycle + 1));
      model.observe_output(cycle + 1, m_tdata);
    end
    model.note_cycle(cycle + 1, ingest_on && !s_tready[0], ingest_on && !s_tready[1]);
    model.note_sink(cycle + 1, m_tready);
    observe_counter(cycle + 1);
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
    bit at_once;
  } reg_request_t;

  typedef struct {
    bit [1:0] response;
    bit [31:0] data;
    longint unsigned accept_cycle;
    longint unsigned done_cycle;
  } reg_answer_t;

  reg_request_t write_requests[$];
  reg_request_t read_requests[$];
  int unsigned write_issued = 0;
  int unsigned write_served = 0;
  int unsigned read_issued = 0;
  int unsigned read_served = 0;
  reg_answer_t write_answers[$];
  reg_answer_t read_answers[$];

  always begin : write_master
    reg_request_t request;
    reg_answer_t answer;
    bit address_done;
    bit data_done;
    int unsigned waited;
    wait (write_requests.size() != 0);
    request = write_requests.pop_front();
    address_done = 0;
    data_done = 0;
    waited = 0;
    answer = '{RESP_SLVERR, 32'h0, 0, 0};

    // A request made just after a rising edge can be driven at once, to meet the next edge
    if (!request.at_once) @(negedge clk);
    axil_awaddr = request.address;
    axil_awvalid = 1'b1;
    axil_wdata = request.data;
    axil_wstrb = request.strobe;
    axil_wvalid = 1'b1;
    if (request.at_once) @(negedge clk);
    while (!(address_done && data_done) && waited <= 1000) begin
      #(SAMPLE_DELAY);
      if (axil_awvalid && axil_awready) address_done = 1;
      if (axil_wvalid && axil_wready) data_done = 1;
      if (address_done && data_done) answer.accept_cycle = cycle + 1;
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
          answer.response = axil_bresp;
          answer.done_cycle = cycle + 1;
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
    write_answers.push_back(answer);
    write_served++;
  end

  always begin : read_master
    reg_request_t request;
    reg_answer_t answer;
    int unsigned waited;
    bit taken;
    wait (read_requests.size() != 0);
    request = read_requests.pop_front();
    answer = '{RESP_SLVERR, 32'h0, 0, 0};
    waited = 0;
    taken = 0;
    @(negedge clk);
    axil_araddr = request.address;
    axil_arvalid = 1'b1;
    while (!taken && waited <= 1000) begin
      #(SAMPLE_DELAY);
      taken = axil_arready;
      if (taken) answer.accept_cycle = cycle + 1;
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
          answer.data = axil_rdata;
          answer.response = axil_rresp;
          answer.done_cycle = cycle + 1;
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
    read_answers.push_back(answer);
    read_served++;
  end

  task automatic reg_write_raw(input bit [ADDR_W-1:0] address, input bit [31:0] data, input bit [3:0] strobe,
                               output reg_answer_t answer, input bit at_once = 0);
    int unsigned ticket = write_issued++;
    write_requests.push_back('{address, data, strobe, at_once});
    // Loop on the count instead of a wait, because Verilator keeps a local of a wait condition in static storage
    // when it inlines this task into a class method, so that concurrent callers would share one ticket
    while (write_served <= ticket) @(write_served);
    answer = write_answers.pop_front();

    // Tell the model of control writes, and restart the back-pressure count with the counters
    if (address == REG_CTRL && answer.response == RESP_OKAY) begin
      model.note_ctrl(answer.accept_cycle, answer.done_cycle, data & {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}},
                                                                       {8{strobe[0]}}});
      if (strobe[0] && (data & CTRL_CLEAR_COUNT) != 0) foreach (backpressure_cycles[port]) backpressure_cycles[port] = 0;
    end
    if (address == REG_CTRL && answer.response != RESP_OKAY && strobe[0] && data[0]) model.note_refused_enable();
  endtask

  task automatic reg_read_raw(input bit [ADDR_W-1:0] address, output reg_answer_t answer);
    int unsigned ticket = read_issued++;
    read_requests.push_back('{address, 32'h0, 4'h0, 1'b0});
    // Loop on the count as in reg_write_raw
    while (read_served <= ticket) @(read_served);
    answer = read_answers.pop_front();
    if (address == REG_STATUS && answer.response == RESP_OKAY)
      model.note_status(answer.accept_cycle, answer.done_cycle, answer.data);
  endtask

  task automatic reg_read(input bit [ADDR_W-1:0] address, output bit [31:0] data, output bit [1:0] response);
    reg_answer_t answer;
    reg_read_raw(address, answer);
    data = answer.data;
    response = answer.response;
  endtask

  // Common steps live in a class so that the compiler keeps one copy of each instead of one per call
  class tb_steps;

    static task automatic reg_write_strobe(input bit [ADDR_W-1:0] address, input bit [31:0] data,
                                           input bit [3:0] strobe, output bit [1:0] response, input bit at_once = 0);
      reg_answer_t answer;
      reg_write_raw(address, data, strobe, answer, at_once);
      response = answer.response;
    endtask

    static task automatic reg_write_ok(input bit [ADDR_W-1:0] address, input bit [31:0] data);
      bit [1:0] response;
      reg_write_strobe(address, data, 4'hF, response);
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

    static task automatic read_counters(output du_counters_t value);
      for (int unsigned index = 0; index < DU_NUM_COUNTERS; index++)
        reg_read_wide(REG_COUNTER + 12'(8 * index), value[index]);
    endtask

    static task automatic wait_status(bit [31:0] mask, bit [31:0] value, longint unsigned limit, string what);
      bit [31:0] status;
      longint unsigned start = cycle;
      forever begin
        reg_read_ok(REG_STATUS, status);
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
      model.note_reset(cycle);
      source_run = 0;
      ingest_on = 0;
      foreach (source_pending[port]) begin
        source_pending[port] = 0;
        source_fire[port] = 0;
      end
      s_tvalid = '0;
      axil_awvalid = 1'b0;
      axil_wvalid = 1'b0;
      axil_arvalid = 1'b0;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
      clear_measurements();
    endtask

    static task automatic write_config(du_config cfg);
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
      reg_write_ok(REG_TYPE_SEL, cfg.type_sel);
      reg_write_ok(REG_EXPORT, 32'(cfg.export_on));
    endtask

    static task automatic start_run(du_config cfg);
      bit [1:0] response;
      write_config(cfg);
      reg_write_ok(REG_CTRL, CTRL_CLEAR_COUNT | CTRL_CLEAR_PEAK);
      clear_measurements();
      if (!log_opened) begin
        model.open_log($sformatf("%s/du_%s.events", out_dir, test_name));
        log_opened = 1;
      end
      reg_write_strobe(REG_CTRL, CTRL_ENABLE, 4'hF, response);
      if (response != RESP_OKAY) tb_error($sformatf("enable refused with response %0d", response));
      model.start_run(cfg, cycle);
      ingest_on = 1;
      wait_ingest_ready();
    endtask

    // The ports must be ready within 8 cycles of the enable response
    static task automatic wait_ingest_ready();
      longint unsigned start = cycle;
      forever begin
        #(SAMPLE_DELAY);
        if (s_tready === '1) break;
        @(negedge clk);
        if (cycle - start > 100) begin
          tb_error("TREADY did not rise after the enable");
          break;
        end
      end
      if (cycle + 1 - start > ready_cycles_max) ready_cycles_max = cycle + 1 - start;
      if (cycle + 1 - start > ENABLE_READY_LIMIT)
        tb_error($sformatf("TREADY rose %0d cycles after the enable response", cycle + 1 - start));
      @(negedge clk);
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
          foreach (source_pending[port]) source_pending[port] = 0;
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
      while (model.next_window <= window) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("no window-end record for window %0d within %0d cycles", window, limit));
          return;
        end
      end
    endtask

    static task automatic wait_handover(longint window, longint unsigned limit);
      longint unsigned start = cycle;
      forever begin
        foreach (model.handovers[index]) if (model.handovers[index].window >= window) return;
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("no hand-over of window %0d within %0d cycles", window, limit));
          return;
        end
      end
    endtask

    static task automatic wait_output_quiet(int unsigned quiet_cycles, longint unsigned limit);
      longint unsigned start = cycle;
      while (cycle - last_output_cycle < quiet_cycles || cycle - start < quiet_cycles) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error("output stream did not go quiet");
          return;
        end
      end
    endtask

    // Disable and let every accepted beat settle
    static task automatic stop_run();
      reg_write_ok(REG_CTRL, 0);
      ingest_on = 0;
      repeat (2) @(negedge clk);
      #(SAMPLE_DELAY);
      if (s_tready !== '0) tb_error("TREADY still high two cycles after the disable");
      repeat (SETTLE_CYCLES) @(negedge clk);
    endtask

    static task automatic drain_run();
      bit [1:0] response;
      model.note_drain(cycle);
      reg_write_strobe(REG_CTRL, CTRL_DRAIN, 4'hF, response);
      if (response != RESP_OKAY) tb_error($sformatf("drain refused with response %0d", response));
    endtask

    // Wait for the drain to end and check the whole run
    static task automatic check_run(longint unsigned drain_limit);
      du_counters_t counter;
      wait_status(STATUS_DRAIN_DONE | STATUS_IDLE | STATUS_DATA | STATUS_FLUSHING, STATUS_DRAIN_DONE | STATUS_IDLE,
                  drain_limit, "drain");
      wait_output_quiet(SETTLE_CYCLES, drain_limit);
      read_counters(counter);
      if (counter[DU_CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
          counter[DU_CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
        tb_error($sformatf("BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d",
                           counter[DU_CNT_BACKPRESSURE_PORT0], counter[DU_CNT_BACKPRESSURE_PORT1],
                           backpressure_cycles[0], backpressure_cycles[1]));
      if (probe_has_data !== '0)
        tb_error($sformatf("banks show data %b on an idle counter", probe_has_data));
      model.final_check(counter);
      last_counters = counter;
      $display("run %0d checked at cycle %0d: %0d events in, %0d counted, %0d window-ends, %0d results, %0d exports",
               model.run_index, cycle, counter[DU_CNT_EVENTS_IN], counter[DU_CNT_EVENTS_COUNTED],
               counter[DU_CNT_WINDOW_END_RECORDS], counter[DU_CNT_RESULT_RECORDS], counter[DU_CNT_EXPORT_BEATS]);
      $display("run %0d: %0d results exact, %0d within bounds, %0d linear counting, %0d saturated",
               model.run_index, model.exact_records, model.bounded_records, model.out_linear, model.out_saturated);
    endtask

    static task automatic finish_run(longint unsigned drain_limit);
      stop_run();
      drain_run();
      check_run(drain_limit);
    endtask

    // Run the NumPy checker on the event file, and fail when it cannot run
    static task automatic run_groupby();
      string path;
      string script = "dv/scripts/du_groupby.py";
      int handle;
      int status;
      path = $sformatf("%s/du_%s.events", out_dir, test_name);
      model.close_log();
      log_opened = 0;
      handle = $fopen(script, "r");
      if (handle == 0) begin
        tb_error($sformatf("group-by script %s is not in the tree", script));
        return;
      end
      $fclose(handle);
      $display("running the group-by on %s", path);
      status = $system($sformatf("python3 %s %s", script, path));
      if (status != 0) tb_error($sformatf("group-by check failed with status %0d", status));
    endtask
  endclass

  task automatic reg_write_strobe(input bit [ADDR_W-1:0] address, input bit [31:0] data, input bit [3:0] strobe,
                                  output bit [1:0] response, input bit at_once = 0);
    tb_steps::reg_write_strobe(address, data, strobe, response, at_once);
  endtask

  task automatic reg_write(input bit [ADDR_W-1:0] address, input bit [31:0] data, output bit [1:0] response);
    tb_steps::reg_write_strobe(address, data, 4'hF, response);
  endtask

  task automatic reg_write_ok(input bit [ADDR_W-1:0] address, input bit [31:0] data);
    tb_steps::reg_write_ok(address, data);
  endtask

  task automatic reg_read_ok(input bit [ADDR_W-1:0] address, output bit [31:0] data);
    tb_steps::reg_read_ok(address, data);
  endtask

  task automatic reg_read_wide(input bit [ADDR_W-1:0] address, output longint unsigned value);
    tb_steps::reg_read_wide(address, value);
  endtask

  task automatic read_counters(output du_counters_t value);
    tb_steps::read_counters(value);
  endtask

  task automatic read_status(output bit [31:0] status);
    tb_steps::reg_read_ok(REG_STATUS, status);
  endtask

  // Poll STATUS until the masked bits take a value
  task automatic wait_status(bit [31:0] mask, bit [31:0] value, longint unsigned limit, string what);
    tb_steps::wait_status(mask, value, limit, what);
  endtask

  function automatic void clear_measurements();
    foreach (backpressure_cycles[port]) begin
      backpressure_cycles[port] = 0;
      valid_cycles[port] = 0;
    end
    foreach (occupancy_peak[lane, bank]) occupancy_peak[lane][bank] = 0;
  endfunction

  task automatic reset_dut(int unsigned cycles = 8);
    tb_steps::reset_dut(cycles);
  endtask

  task automatic wait_init();
    tb_steps::wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, DU_INIT_LIMIT, "register clear after reset");
  endtask

  task automatic write_config(du_config cfg);
    tb_steps::write_config(cfg);
  endtask

  // Configure, clear the counters, enable from idle and wait for the ingest ports
  task automatic start_run(du_config cfg);
    tb_steps::start_run(cfg);
  endtask

  // Offer the traffic and wait until every beat is accepted
  task automatic run_traffic(gtw_traffic source_traffic, longint unsigned limit);
    tb_steps::run_traffic(source_traffic, limit);
  endtask

  // Offer the traffic for a number of cycles, then let the last beats complete
  task automatic run_traffic_for(gtw_traffic source_traffic, longint unsigned cycles);
    tb_steps::run_traffic_for(source_traffic, cycles);
  endtask

  // Wait until the window-end record of a window (or a skip past it) has been checked
  task automatic wait_window_end(longint window, longint unsigned limit);
    tb_steps::wait_window_end(window, limit);
  endtask

  task automatic wait_handover(longint window, longint unsigned limit);
    tb_steps::wait_handover(window, limit);
  endtask

  task automatic wait_output_quiet(int unsigned quiet_cycles, longint unsigned limit);
    tb_steps::wait_output_quiet(quiet_cycles, limit);
  endtask

  // Disable, drain and check every count of the run
  task automatic finish_run(longint unsigned drain_limit = 200_000);
    tb_steps::finish_run(drain_limit);
  endtask

  // The three steps of finish_run, for tests that act between them
  task automatic stop_run();
    tb_steps::stop_run();
  endtask

  task automatic drain_run();
    tb_steps::drain_run();
  endtask

  task automatic check_run(longint unsigned drain_limit = 200_000);
    tb_steps::check_run(drain_limit);
  endtask

  // Close the event file and run the group-by check on it
  task automatic run_groupby();
    tb_steps::run_groupby();
  endtask

  // STATUS poller, whose reads the model judges at the end of the run
  bit status_poll_on = 0;
  int unsigned status_poll_gap = 4;
  longint unsigned status_polls = 0;

  always begin : status_poller
    bit [31:0] value;
    wait (status_poll_on);
    tb_steps::reg_read_ok(REG_STATUS, value);
    status_polls++;
    repeat (status_poll_gap) @(negedge clk);
  end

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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("OUTDIR=%s", out_dir)) out_dir = ".";
    $display("test %s", test_name);
    du_self_check();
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
