// Heavy-hitter engine top-level testbench

module tb_hh_top;
  timeunit 1ns;
  timeprecision 1ps;

  import gtw_tb_pkg::*;
  import gtw_hh_tb_pkg::*;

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

  // Report port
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

  gtw_hh_top u_dut (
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
  logic [31:0] probe_cur_pane;
  logic probe_flush_start;
  logic [31:0] probe_flush_pane;
  logic probe_flush_scan;
  logic probe_report_done;
  logic [NUM_BANKS-1:0][HH_CANDIDATES-1:0] probe_cand_valid;

  assign probe_cur_pane = 32'(u_dut.bounds.cur_index);
  assign probe_flush_start = u_dut.flush_start;
  assign probe_flush_pane = 32'(u_dut.flush_window);
  assign probe_flush_scan = u_dut.flush_scan;
  assign probe_report_done = u_dut.report_done;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_probe
    assign probe_cand_valid[bank] = HH_CANDIDATES'(u_dut.g_bank[bank].u_bank.o_cand_valid);
  end

  // Lane queues, crossbar and bank holds
  localparam int unsigned QUEUE_ENTRY_W = 86;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] probe_head_valid;
  logic [NUM_LANES-1:0][NUM_BANKS-1:0] probe_pop;
  logic [QUEUE_ENTRY_W-1:0] probe_head[NUM_LANES][NUM_BANKS];
  int unsigned probe_occupancy[NUM_LANES][NUM_BANKS];
  logic [NUM_BANKS-1:0] probe_hold;

  assign probe_hold = NUM_BANKS'(u_dut.hold);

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
  bit head_checked = 0;
  bit [31:0] first_head_key = '0;
  int unsigned fair_spread_max = 0;
  int unsigned head_wait_max = 0;
  int unsigned head_total_max = 0;
  int unsigned fairness_errors = 0;
  longint unsigned fairness_cycles = 0;
  longint unsigned held_cycles[NUM_BANKS];
  longint unsigned busy_cycles[NUM_BANKS];
  longint unsigned backlog_cycles[NUM_BANKS];
  int unsigned occupancy_peak[NUM_LANES][NUM_BANKS];
  longint unsigned served_records[NUM_LANES][NUM_BANKS];
  int unsigned head_age[NUM_LANES][NUM_BANKS];
  int unsigned head_unheld_age[NUM_LANES][NUM_BANKS];
  longint pair_diff[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_max[NUM_BANKS][NUM_LANES][NUM_LANES];
  longint pair_min[NUM_BANKS][NUM_LANES][NUM_LANES];

  // A head entry holds the key in its top bits and the impressions and clicks at bits 36:33
  function automatic int unsigned head_records(bit [QUEUE_ENTRY_W-1:0] entry);
    return entry[36:35] + entry[34:33];
  endfunction

  function automatic bit [31:0] head_key(bit [QUEUE_ENTRY_W-1:0] entry);
    return entry[QUEUE_ENTRY_W-1-:32];
  endfunction

  function automatic void fairness_error(string message);
    fairness_errors++;
    if (fairness_errors <= 5) tb_error($sformatf("cycle %0d: %s", cycle + 1, message));
  endfunction

  function automatic void fairness_clear();
    fair_spread_max = 0;
    head_wait_max = 0;
    head_total_max = 0;
    fairness_cycles = 0;
    foreach (held_cycles[bank]) begin
      held_cycles[bank] = 0;
      busy_cycles[bank] = 0;
      backlog_cycles[bank] = 0;
    end
    foreach (served_records[lane, bank]) begin
      served_records[lane][bank] = 0;
      head_age[lane][bank] = 0;
      head_unheld_age[lane][bank] = 0;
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

    // Confirm the key position on the first served head
    if (!head_checked) begin
      foreach (served[lane, bank]) begin
        if (!head_checked && probe_pop[lane][bank] && probe_head_valid[lane][bank]) begin
          head_checked = 1;
          if (head_key(probe_head[lane][bank]) != first_head_key)
            tb_error($sformatf("queue head %h does not hold the key %h in its top bits", probe_head[lane][bank],
                               first_head_key));
        end
      end
      if (!head_checked) return;
    end
    fairness_cycles++;

    // Records served, held cycles and head wait, in all and without the held cycles
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      bit busy = 0;
      bit backlog = 0;
      if (probe_hold[bank]) held_cycles[bank]++;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        served[lane][bank] = 0;
        if (probe_pop[lane][bank]) busy = 1;
        if (probe_head_valid[lane][bank]) backlog = 1;
        if (probe_pop[lane][bank] && !probe_head_valid[lane][bank])
          fairness_error($sformatf("lane %0d bank %0d popped without a head", lane, bank));
        if (!probe_head_valid[lane][bank]) begin
          head_age[lane][bank] = 0;
          head_unheld_age[lane][bank] = 0;
        end else if (probe_pop[lane][bank]) begin
          served[lane][bank] = head_records(probe_head[lane][bank]);
          served_records[lane][bank] += served[lane][bank];
          if (head_unheld_age[lane][bank] > head_wait_max) head_wait_max = head_unheld_age[lane][bank];
          if (head_age[lane][bank] > head_total_max) head_total_max = head_age[lane][bank];
          head_age[lane][bank] = 0;
          head_unheld_age[lane][bank] = 0;
        end else begin
          head_age[lane][bank]++;
          if (!probe_hold[bank]) head_unheld_age[lane][bank]++;
          if (head_unheld_age[lane][bank] == HEAD_WAIT_LIMIT + 1)
            fairness_error($sformatf("the head of lane %0d bank %0d waits more than %0d unheld cycles", lane, bank,
                                     HEAD_WAIT_LIMIT));
          if (head_age[lane][bank] == HEAD_WAIT_TOTAL_LIMIT + 1)
            fairness_error($sformatf("the head of lane %0d bank %0d waits more than %0d cycles", lane, bank,
                                     HEAD_WAIT_TOTAL_LIMIT));
        end
      end
      if (busy) busy_cycles[bank]++;
      if (backlog) backlog_cycles[bank]++;
      if (busy && probe_hold[bank]) fairness_error($sformatf("bank %0d serves a queue head in a held cycle", bank));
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
  hh_model model;
  gtw_traffic traffic;
  longint unsigned deadline = 64'd50_000_000;
  counters_t last_counters;
  bit log_opened = 0;
  longint unsigned ready_cycles_max = 0;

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
  bit sink_fire = 0;
  longint unsigned last_output_cycle = 0;
  longint unsigned output_records = 0;

  // Candidate valid bits around a hand-over
  bit [NUM_BANKS-1:0][HH_CANDIDATES-1:0] valid_history[$];
  bit [NUM_BANKS-1:0][HH_CANDIDATES-1:0] copy_union;
  int copy_wait = -1;
  int unsigned valid_peak = 0;

  function automatic int unsigned count_valid(bit [NUM_BANKS-1:0][HH_CANDIDATES-1:0] valid);
    int unsigned total = 0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) total += $countones(valid[bank]);
    return total;
  endfunction

  // Hand-overs, closes and candidate tables at the observation points
  function automatic void observe_engine(longint unsigned tag);
    bit [NUM_BANKS-1:0][HH_CANDIDATES-1:0] valid = probe_cand_valid;
    if (!rst_n || $isunknown(probe_cur_pane)) return;
    model.note_cur(tag, longint'(probe_cur_pane));
    if (probe_report_done === 1'b1) model.note_report_done(tag);
    if (probe_flush_start === 1'b1) begin
      model.note_handover(tag, longint'(probe_flush_pane), probe_flush_scan);
      copy_union = '0;
      foreach (valid_history[index]) copy_union |= valid_history[index];
      copy_wait = 3;
    end
    if (copy_wait >= 0) begin
      copy_union |= valid;
      if (copy_wait == 0) model.note_copy_bound(int'(count_valid(copy_union)));
      copy_wait--;
    end
    valid_history.push_back(valid);
    if (valid_history.size() > 3) void'(valid_history.pop_front());
    if (count_valid(valid) > valid_peak) valid_peak = count_valid(valid);
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++)
      if (valid[bank] === '1) model.note_table_full(tag);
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

    // Drive the report sink
    if (sink_hold) begin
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
      if (m_tvalid !== 1'b0) tb_error($sformatf("cycle %0d: report TVALID high during reset", cycle));
      if (axil_awready === 1'b1 || axil_wready === 1'b1 || axil_arready === 1'b1)
        tb_error($sformatf("cycle %0d: register port ready during reset", cycle));
    end
    if (rst_n && ($isunknown(s_tready) || $isunknown(m_tvalid)))
      tb_error($sformatf("cycle %0d: TREADY or TVALID unknown after reset", cycle));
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
    if (sink_fire) begin
      last_output_cycle = cycle + 1;
      output_records++;
      if (m_tkeep !== '1) tb_error($sformatf("cycle %0d: report TKEEP is %h", cycle + 1, m_tkeep));
      if (m_tlast !== 1'b1) tb_error($sformatf("cycle %0d: report TLAST low", cycle + 1));
      model.observe_output(cycle + 1, m_tdata);
    end
    model.note_cycle(cycle + 1, ingest_on && !s_tready[0], ingest_on && !s_tready[1]);
    model.note_sink(cycle + 1, m_tready);
    observe_engine(cycle + 1);
    fairness_sample();
  end

  // Report TVALID and TDATA must hold until TREADY
  logic [OUT_W-1:0] held_tdata;
  bit held_valid = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 0;
    end else begin
      if (held_valid && !m_tvalid) tb_error($sformatf("cycle %0d: report TVALID fell before TREADY", cycle));
      if (held_valid && m_tvalid && m_tdata !== held_tdata)
        tb_error($sformatf("cycle %0d: report TDATA changed before TREADY", cycle));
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
  endtask

  task automatic reg_read(input bit [ADDR_W-1:0] address, output bit [31:0] data, output bit [1:0] response);
    int unsigned ticket = read_issued++;
    reg_answer_t answer;
    read_requests.push_back('{address, 32'h0, 4'h0, 1'b0});
    // Loop on the count as in reg_write_raw
    while (read_served <= ticket) @(read_served);
    answer = read_answers.pop_front();
    data = answer.data;
    response = answer.response;
  endtask

  // Back-to-back reads of one register with ARVALID and RREADY held high, for as long as the port
  // takes them. The queued master must be idle, because this drives the read channel itself.
  task automatic reg_read_burst(input bit [ADDR_W-1:0] address, input int unsigned count,
                                ref bit [31:0] values[$], ref longint unsigned accepted[$]);
    int unsigned issued = 0;
    int unsigned waited = 0;
    longint unsigned address_cycles[$];
    values.delete();
    accepted.delete();
    if (read_requests.size() != 0 || read_served != read_issued) tb_error("burst read while a read is queued");
    @(negedge clk);
    axil_araddr = address;
    axil_arvalid = 1'b1;
    while (values.size() < count && waited <= 1000) begin
      #(SAMPLE_DELAY);
      waited++;
      if (axil_arvalid && axil_arready) begin
        address_cycles.push_back(cycle + 1);
        issued++;
      end
      if (axil_rvalid && axil_rready) begin
        if (axil_rresp != RESP_OKAY) tb_error($sformatf("burst read of %h got response %0d", address, axil_rresp));
        values.push_back(axil_rdata);
        accepted.push_back(address_cycles.size() != 0 ? address_cycles.pop_front() : cycle + 1);
        waited = 0;
      end
      @(negedge clk);
      axil_arvalid = issued < count;
    end
    axil_arvalid = 1'b0;
    if (values.size() < count) tb_error($sformatf("burst read of %h ended after %0d of %0d reads", address,
                                                  values.size(), count));
    @(negedge clk);
  endtask

  // Sketch RAM preload, through the RAM model of the simulation
  typedef struct {
    int unsigned bank;
    int unsigned row;
    int unsigned cell_index;
    int unsigned slot;
    bit [31:0] value;
  } preload_t;

  preload_t preload_requests[$];
  int unsigned preload_written = 0;
  int unsigned preload_mismatches = 0;
  event preload_now;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_preload
    for (genvar row = 0; row < HH_ROWS; row++) begin : g_row
      always @(preload_now) begin
        foreach (preload_requests[index]) begin
          automatic preload_t request = preload_requests[index];
          if (request.bank == bank && request.row == row) begin
            u_dut.g_bank[bank].u_bank.g_row[row].u_ram.mem[request.cell_index][32*request.slot+:32] = request.value;
            if (u_dut.g_bank[bank].u_bank.g_row[row].u_ram.mem[request.cell_index][32*request.slot+:32] !==
                request.value)
              preload_mismatches++;
            preload_written++;
          end
        end
      end
    end
  end

  // Common steps live in a class so that the compiler keeps one copy of each instead of one per call
  class tb_steps;

    static function automatic longint unsigned merge_strobe(longint unsigned old_value, bit [31:0] data,
                                                           bit [3:0] strobe);
      bit [31:0] merged = 32'(old_value);
      for (int unsigned index = 0; index < 4; index++) if (strobe[index]) merged[8*index +: 8] = data[8*index +: 8];
      return merged;
    endfunction

    // Every write goes through here, so that THRESHOLD and TOP_K writes reach the model and the
    // event file, and their responses are checked against the value after the byte merge
    static task automatic reg_write_strobe(input bit [ADDR_W-1:0] address, input bit [31:0] data,
                                           input bit [3:0] strobe, output bit [1:0] response, input bit at_once = 0);
      reg_answer_t answer;
      bit [ADDR_W-1:0] word = address & ~ADDR_W'(3);
      longint unsigned merged = 0;
      int index = -1;
      if (word == REG_THRESHOLD) begin
        merged = merge_strobe(model.threshold_log.current(), data, strobe);
        if (merged != 0) index = model.threshold_log.begin_write(cycle, merged);
      end
      if (word == REG_TOP_K) begin
        merged = merge_strobe(model.top_k_log.current(), data, strobe);
        if (merged >= 1 && merged <= HH_TOPK_MAX) index = model.top_k_log.begin_write(cycle, merged);
      end
      reg_write_raw(address, data, strobe, answer, at_once);
      response = answer.response;
      if (word == REG_THRESHOLD) begin
        if (response != ((merged == 0) ? RESP_SLVERR : RESP_OKAY))
          tb_error($sformatf("THRESHOLD write of %0d got response %0d", merged, response));
        if (index >= 0 && response == RESP_OKAY) begin
          model.threshold_log.end_write(index, answer.accept_cycle, answer.done_cycle);
          model.note_threshold(index);
        end else if (index >= 0) begin
          model.threshold_log.cancel_write(index);
        end
      end
      if (word == REG_TOP_K) begin
        if (response != ((merged >= 1 && merged <= HH_TOPK_MAX) ? RESP_OKAY : RESP_SLVERR))
          tb_error($sformatf("TOP_K write of %0d got response %0d", merged, response));
        if (index >= 0 && response == RESP_OKAY) begin
          model.top_k_log.end_write(index, answer.accept_cycle, answer.done_cycle);
          model.note_top_k(index);
        end else if (index >= 0) begin
          model.top_k_log.cancel_write(index);
        end
      end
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

    static task automatic read_counters(output counters_t value);
      for (int unsigned index = 0; index < NUM_COUNTERS; index++)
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

    static task automatic read_cur_pane(output longint pane);
      bit [31:0] value;
      longint earlier = model.cur;
      reg_read_ok(REG_CUR_PANE, value);
      pane = longint'(value);
      if (model.active && model.cur_synced && (pane < earlier || pane > model.cur))
        tb_error($sformatf("CUR_PANE reads %0d, the current pane went from %0d to %0d meanwhile", pane, earlier,
                           model.cur));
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

    static task automatic wait_init();
      wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, HH_INIT_LIMIT, "sketch clear after reset");
    endtask

    static task automatic write_config(hh_config cfg);
      reg_write_ok(REG_PANE_LEN_LO, cfg.window_len[31:0]);
      reg_write_ok(REG_PANE_LEN_HI, 32'(cfg.window_len[47:32]));
      reg_write_ok(REG_ORIGIN_LO, cfg.origin[31:0]);
      reg_write_ok(REG_ORIGIN_HI, 32'(cfg.origin[47:32]));
      reg_write_ok(REG_LATENESS_LO, cfg.lateness[31:0]);
      reg_write_ok(REG_LATENESS_HI, 32'(cfg.lateness[47:32]));
      reg_write_ok(REG_TICK_PERIOD, cfg.tick_period);
      reg_write_ok(REG_IDLE_TIMEOUT, cfg.idle_timeout);
      reg_write_ok(REG_SOURCE_ENABLE_0, cfg.source_enable[31:0]);
      reg_write_ok(REG_SOURCE_ENABLE_1, cfg.source_enable[63:32]);
      reg_write_ok(REG_PANES, cfg.panes);
      reg_write_ok(REG_WEIGHT_SEL, cfg.weight_sel);
      if (model.threshold_log.current() != cfg.threshold) reg_write_ok(REG_THRESHOLD, 32'(cfg.threshold));
      if (model.top_k_log.current() != cfg.top_k) reg_write_ok(REG_TOP_K, 32'(cfg.top_k));
    endtask

    static task automatic start_run(hh_config cfg);
      bit [1:0] response;
      write_config(cfg);
      reg_write_ok(REG_CTRL, CTRL_CLEAR_COUNT | CTRL_CLEAR_PEAK);
      clear_measurements();
      if (!log_opened) begin
        model.open_log($sformatf("%s/hh_%s.events", out_dir, test_name));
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

    static task automatic wait_report(longint pane, longint unsigned limit);
      longint unsigned start = cycle;
      while (model.next_pane <= pane) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("no report-end for pane %0d within %0d cycles", pane, limit));
          return;
        end
      end
    endtask

    static task automatic wait_handover(longint pane, longint unsigned limit);
      longint unsigned start = cycle;
      forever begin
        foreach (model.handovers[index]) if (model.handovers[index].pane >= pane) return;
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error($sformatf("no hand-over of pane %0d within %0d cycles", pane, limit));
          return;
        end
      end
    endtask

    static task automatic wait_output_quiet(int unsigned quiet_cycles, longint unsigned limit);
      longint unsigned start = cycle;
      while (cycle - last_output_cycle < quiet_cycles || cycle - start < quiet_cycles) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          tb_error("report stream did not go quiet");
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
      counters_t counter;
      wait_status(STATUS_DRAIN_DONE | STATUS_IDLE | STATUS_DATA | STATUS_REPORTING, STATUS_DRAIN_DONE | STATUS_IDLE,
                  drain_limit, "drain");
      wait_output_quiet(SETTLE_CYCLES, drain_limit);
      read_counters(counter);
      if (counter[HH_CNT_BACKPRESSURE_PORT0] != backpressure_cycles[0] ||
          counter[HH_CNT_BACKPRESSURE_PORT1] != backpressure_cycles[1])
        tb_error($sformatf("BACKPRESSURE counters read %0d/%0d, the monitor saw %0d/%0d",
                           counter[HH_CNT_BACKPRESSURE_PORT0], counter[HH_CNT_BACKPRESSURE_PORT1],
                           backpressure_cycles[0], backpressure_cycles[1]));
      if (count_valid(probe_cand_valid) != 0)
        tb_error($sformatf("%0d candidate entries are valid on an idle engine", count_valid(probe_cand_valid)));
      model.final_check(counter);
      last_counters = counter;
      $display("run %0d checked at cycle %0d: %0d events in, %0d reports, %0d results, %0d incomplete",
               model.run_index, cycle, counter[HH_CNT_EVENTS_IN], counter[HH_CNT_REPORTS],
               counter[HH_CNT_RESULT_RECORDS], counter[HH_CNT_INCOMPLETE_REPORTS]);
      $display("run %0d: %0d estimates in range, %0d keys of the guarantee found (%0d ranked out), %0d copies bounded",
               model.run_index, model.checked_estimates, model.checked_guarantee, model.checked_ranked_out,
               model.checked_copies);
    endtask

    static task automatic finish_run(longint unsigned drain_limit);
      stop_run();
      drain_run();
      check_run(drain_limit);
    endtask

    static task automatic run_groupby();
      string path;
      string script = "dv/scripts/hh_groupby.py";
      int handle;
      int status;
      path = $sformatf("%s/hh_%s.events", out_dir, test_name);
      model.close_log();
      log_opened = 0;
      handle = $fopen(script, "r");
      if (handle == 0) begin
        tb_error($sformatf("group-by script %s is missing", script));
        return;
      end
      $fclose(handle);
      $display("running the group-by on %s", path);
      status = $system($sformatf("python3 %s %s", script, path));
      if (status != 0) tb_error($sformatf("group-by check failed with status %0d", status));
    endtask

    // Write a slot counter of every row of a key straight into the sketch RAM and tell the model
    static task automatic preload_key(bit [31:0] key, longint pane, longint unsigned value, bit [HH_ROWS-1:0] rows);
      int unsigned bank = bank_of(key);
      int unsigned count = 0;
      int unsigned written = preload_written;
      preload_requests.delete();
      for (int unsigned row = 0; row < HH_ROWS; row++) begin
        if (!rows[row]) continue;
        preload_requests.push_back('{bank, row, cell_of(row, key), int'(pane % HH_SLOTS), 32'(value)});
        count++;
      end
      @(negedge clk);
      ->preload_now;
      foreach (preload_requests[index])
        model.preload(cycle, pane, bank, preload_requests[index].row, preload_requests[index].cell_index, value);
      @(negedge clk);
      if (preload_written - written != count || preload_mismatches != 0)
        tb_error($sformatf("preload of ad %0d wrote %0d of %0d slots (%0d read back wrong)", key,
                           preload_written - written, count, preload_mismatches));
      preload_requests.delete();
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

  task automatic read_counters(output counters_t value);
    tb_steps::read_counters(value);
  endtask

  task automatic read_status(output bit [31:0] status);
    tb_steps::reg_read_ok(REG_STATUS, status);
  endtask

  // Poll STATUS until the masked bits take a value
  task automatic wait_status(bit [31:0] mask, bit [31:0] value, longint unsigned limit, string what);
    tb_steps::wait_status(mask, value, limit, what);
  endtask

  // Read CUR_PANE and hold it against the observed current pane
  task automatic read_cur_pane(output longint pane);
    tb_steps::read_cur_pane(pane);
  endtask

  function automatic void clear_measurements();
    foreach (backpressure_cycles[port]) begin
      backpressure_cycles[port] = 0;
      valid_cycles[port] = 0;
    end
    foreach (occupancy_peak[lane, bank]) occupancy_peak[lane][bank] = 0;
    valid_peak = 0;
  endfunction

  task automatic reset_dut(int unsigned cycles = 8);
    tb_steps::reset_dut(cycles);
  endtask

  task automatic wait_init();
    tb_steps::wait_init();
  endtask

  task automatic write_config(hh_config cfg);
    tb_steps::write_config(cfg);
  endtask

  // Configure, clear the counters, enable from idle and wait for the ingest ports
  task automatic start_run(hh_config cfg);
    tb_steps::start_run(cfg);
  endtask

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

  // Wait until the report-end of a pane (or a skip past it) has been checked
  task automatic wait_report(longint pane, longint unsigned limit);
    tb_steps::wait_report(pane, limit);
  endtask

  task automatic wait_handover(longint pane, longint unsigned limit);
    tb_steps::wait_handover(pane, limit);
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

  task automatic preload_key(bit [31:0] key, longint pane, longint unsigned value, bit [HH_ROWS-1:0] rows = '1);
    tb_steps::preload_key(key, pane, value, rows);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > deadline) begin
      tb_error($sformatf("test %s did not finish by cycle %0d", test_name, deadline));
      $display("TEST FAILED");
      $finish;
    end
    if (model != null && model.stopped) begin
      $display("TEST FAILED with %0d errors, stopped by the model", error_count);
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
