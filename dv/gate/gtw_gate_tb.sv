// Gate-level test of the layout-size block

`timescale 1ns / 1ps

module gtw_gate_tb;

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned BEAT_W = 2 * RECORD_W;
  localparam int unsigned OUT_W = 256;
  localparam int unsigned NUM_KEYS = 32;
  localparam int unsigned NUM_EVENTS = 160;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned RESET_SETTLE_CYCLES = 2;
  localparam int unsigned TIMEOUT_CYCLES = 20_000;
  localparam realtime CLOCK_PERIOD = 3.0ns;
  localparam realtime SAMPLE_DELAY = 0.5ns;

  // Run configuration
  localparam longint unsigned ORIGIN = 5_000;
  localparam longint unsigned WINDOW_LEN = 1_000;
  localparam longint unsigned LATENESS = 20;
  localparam logic [31:0] SOURCE_ENABLE = 32'h3;

  // Register map and record fields
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_WINDOW_LEN_LO = 12'h020;
  localparam logic [11:0] REG_ORIGIN_LO = 12'h028;
  localparam logic [11:0] REG_LATENESS_LO = 12'h030;
  localparam logic [11:0] REG_IDLE_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_SOURCE_ENABLE_0 = 12'h040;
  localparam logic [11:0] REG_CUR_WINDOW = 12'h050;
  localparam logic [11:0] REG_COUNTER = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4754_5741;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h1;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned CNT_EVENTS_IN = 2;
  localparam int unsigned CNT_EVENTS_COUNTED = 3;
  localparam int unsigned CNT_WINDOWS_CLOSED = 17;
  localparam int unsigned CNT_RESULT_RECORDS = 22;

  localparam logic [7:0] TYPE_IMPRESSION = 8'd1;
  localparam logic [7:0] TYPE_CLICK = 8'd2;
  localparam logic [7:0] TYPE_WATERMARK = 8'd3;
  localparam logic [7:0] KIND_RESULT = 8'd1;
  localparam logic [7:0] KIND_WINDOW_END = 8'd2;

  typedef struct {
    longint unsigned impressions;
    longint unsigned clicks;
    longint unsigned cost;
  } totals_t;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            reset_settled = 1'b0;
  logic                            out_of_reset = 1'b0;
  int unsigned                     cycle = 0;
  int unsigned                     errors = 0;

  logic [NUM_PORTS*BEAT_W-1:0]     s_tdata = '0;
  logic [NUM_PORTS*BEAT_W/8-1:0]   s_tkeep = '0;
  logic [NUM_PORTS-1:0]            s_tlast = '0;
  logic [NUM_PORTS-1:0]            s_tvalid = '0;
  logic [NUM_PORTS-1:0]            s_tready;
  logic [OUT_W-1:0]                m_tdata;
  logic [OUT_W/8-1:0]              m_tkeep;
  logic                            m_tlast;
  logic                            m_tvalid;
  logic                            m_tready = 1'b0;
  logic [11:0]                     axil_awaddr = '0;
  logic                            axil_awvalid = 1'b0;
  logic                            axil_awready;
  logic [31:0]                     axil_wdata = '0;
  logic [3:0]                      axil_wstrb = '0;
  logic                            axil_wvalid = 1'b0;
  logic                            axil_wready;
  logic [1:0]                      axil_bresp;
  logic                            axil_bvalid;
  logic                            axil_bready = 1'b0;
  logic [11:0]                     axil_araddr = '0;
  logic                            axil_arvalid = 1'b0;
  logic                            axil_arready;
  logic [31:0]                     axil_rdata;
  logic [1:0]                      axil_rresp;
  logic                            axil_rvalid;
  logic                            axil_rready = 1'b0;

  // Stimulus and results
  logic [BEAT_W-1:0]               beats[NUM_PORTS][$];
  logic [NUM_PORTS-1:0]            beat_taken = '0;
  logic [OUT_W-1:0]                received[$];
  logic [31:0]                     keys[NUM_KEYS];
  totals_t                         expected[logic [31:0]];

  gtw_layout_top u_dut (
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

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // Check that no port offers or takes a transfer once the reset has been seen
  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    if (reset_settled && !rst_n) begin
      if ({s_tready, m_tvalid, axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid} !== '0)
        fail("a ready or valid output is not low during reset");
    end
  end

  // Check control outputs every cycle from the end of reset on
  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    if (out_of_reset) begin
      if ($isunknown({s_tready, m_tvalid, m_tlast, m_tkeep, axil_awready, axil_wready, axil_bvalid,
                      axil_arready, axil_rvalid}))
        fail("a control output is unknown");
      if (m_tvalid && $isunknown(m_tdata)) fail("output TDATA is unknown while TVALID is high");
      if (m_tvalid && (m_tkeep !== '1 || m_tlast !== 1'b1)) fail("output TKEEP or TLAST is not all ones");
      if (axil_bvalid && $isunknown(axil_bresp)) fail("BRESP is unknown while BVALID is high");
      if (axil_rvalid && $isunknown({axil_rresp, axil_rdata})) fail("read data is unknown while RVALID is high");
    end
  end

  // Offer queued beats, dropping each one after the edge that took it
  always @(negedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (beat_taken[port]) void'(beats[port].pop_front());
      s_tvalid[port] = (beats[port].size() != 0);
      s_tkeep[port*BEAT_W/8+:BEAT_W/8] = s_tvalid[port] ? '1 : '0;
      s_tdata[port*BEAT_W+:BEAT_W] = s_tvalid[port] ? beats[port][0] : '0;
    end
    #(SAMPLE_DELAY);
    beat_taken = s_tvalid & s_tready;
  end

  // Collect output records
  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    if (rst_n && m_tvalid && m_tready) received.push_back(m_tdata);
  end

  function automatic logic [RECORD_W-1:0] make_record(logic [7:0] record_type, logic [15:0] source, logic [31:0] key,
                                                      longint unsigned time_ms, logic [31:0] cost);
    logic [RECORD_W-1:0] record = '0;
    record[7:0] = 8'h01;
    record[15:8] = record_type;
    record[31:16] = source;
    record[63:32] = key;
    record[111:64] = time_ms[47:0];
    record[159:128] = cost;
    return record;
  endfunction

  task automatic reg_write(logic [11:0] address, logic [31:0] data, logic [1:0] response = RESP_OKAY);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    @(negedge clk);
    axil_awaddr = address;
    axil_awvalid = 1'b1;
    axil_wdata = data;
    axil_wstrb = 4'hF;
    axil_wvalid = 1'b1;
    axil_bready = 1'b1;
    while (!(address_done && data_done)) begin
      #(SAMPLE_DELAY);
      if (axil_awvalid && axil_awready) address_done = 1;
      if (axil_wvalid && axil_wready) data_done = 1;
      @(negedge clk);
      if (address_done) axil_awvalid = 1'b0;
      if (data_done) axil_wvalid = 1'b0;
      if (++waited > 100) begin
        fail($sformatf("write of %h not accepted", address));
        return;
      end
    end
    forever begin
      #(SAMPLE_DELAY);
      if (axil_bvalid) break;
      @(negedge clk);
      if (++waited > 100) begin
        fail($sformatf("no write response for %h", address));
        return;
      end
    end
    if (axil_bresp !== response)
      fail($sformatf("write of %h got response %0d, expected %0d", address, axil_bresp, response));
    @(negedge clk);
    axil_bready = 1'b0;
  endtask

  task automatic reg_read(logic [11:0] address, output logic [31:0] data);
    int unsigned waited = 0;
    data = 'x;
    @(negedge clk);
    axil_araddr = address;
    axil_arvalid = 1'b1;
    axil_rready = 1'b1;
    forever begin
      #(SAMPLE_DELAY);
      if (axil_arready) break;
      @(negedge clk);
      if (++waited > 100) begin
        fail($sformatf("read of %h not accepted", address));
        return;
      end
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    forever begin
      #(SAMPLE_DELAY);
      if (axil_rvalid) break;
      @(negedge clk);
      if (++waited > 100) begin
        fail($sformatf("no read data for %h", address));
        return;
      end
    end
    data = axil_rdata;
    if (axil_rresp !== RESP_OKAY) fail($sformatf("read of %h got response %0d", address, axil_rresp));
    @(negedge clk);
    axil_rready = 1'b0;
  endtask

  task automatic expect_read(logic [11:0] address, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(address, data);
    if (data !== value) fail($sformatf("%s reads %h, expected %h", what, data, value));
  endtask

  task automatic expect_counter(int unsigned index, longint unsigned value, string what);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(REG_COUNTER + 12'(8 * index), low);
    reg_read(REG_COUNTER + 12'(8 * index + 4), high);
    if ({high[15:0], low} !== 48'(value)) fail($sformatf("counter %s reads %0d, expected %0d", what, {high[15:0], low}, value));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Pick distinct keys and random events inside window 0, two records a beat, with every key
  // in at least one event
  task automatic make_traffic();
    logic [RECORD_W-1:0] pair[2];
    for (int unsigned index = 0; index < NUM_KEYS; index++) begin
      do keys[index] = $urandom; while (expected.exists(keys[index]));
      expected[keys[index]] = '{impressions: 0, clicks: 0, cost: 0};
    end

    for (int unsigned index = 0; index < NUM_EVENTS; index++) begin
      logic [31:0] key = (index < NUM_KEYS) ? keys[index] : keys[$urandom_range(NUM_KEYS - 1)];
      logic [7:0] record_type = $urandom_range(1) ? TYPE_CLICK : TYPE_IMPRESSION;
      logic [31:0] cost = $urandom_range(1_000_000);
      longint unsigned time_ms = ORIGIN + $urandom_range(32'(WINDOW_LEN - 1));
      pair[index%2] = make_record(record_type, 16'($urandom_range(15)), key, time_ms, cost);
      if (record_type == TYPE_CLICK) expected[key].clicks++;
      else expected[key].impressions++;
      expected[key].cost += cost;
      if (index % 2 == 1) beats[(index / 2) % NUM_PORTS].push_back({pair[1], pair[0]});
    end
  endtask

  task automatic wait_beats_taken();
    int unsigned waited = 0;
    while (beats[0].size() != 0 || beats[1].size() != 0) begin
      @(negedge clk);
      if (++waited > TIMEOUT_CYCLES) begin
        fail("ingest beats not accepted");
        return;
      end
    end
  endtask

  task automatic wait_window_end();
    int unsigned waited = 0;
    forever begin
      @(negedge clk);
      #(SAMPLE_DELAY);
      if (received.size() != 0 && received[$][7:0] == KIND_WINDOW_END) return;
      if (++waited > TIMEOUT_CYCLES) begin
        fail("no window-end record");
        return;
      end
    end
  endtask

  task automatic check_results();
    int unsigned results = 0;
    bit seen[logic [31:0]];
    foreach (received[index]) begin
      logic [OUT_W-1:0] record = received[index];
      logic [31:0] key = record[95:64];
      if (record[7:0] == KIND_WINDOW_END) begin
        if (index != received.size() - 1) fail("window-end record is not the last record");
        if (record[63:32] !== 32'd0) fail($sformatf("window-end names window %0d", record[63:32]));
        if (record[95:64] !== 32'(NUM_KEYS)) fail($sformatf("window-end counts %0d results", record[95:64]));
        if (record[127:96] !== 32'd0) fail($sformatf("window-end counts %0d spilled events", record[127:96]));
        if (record[159:128] !== 32'd1) fail($sformatf("window-end covers %0d windows", record[159:128]));
        if (record[255:208] !== 48'(ORIGIN)) fail($sformatf("window-end starts at %0d", record[255:208]));
        continue;
      end
      if (record[7:0] !== KIND_RESULT) begin
        fail($sformatf("unexpected record kind %0d", record[7:0]));
        continue;
      end
      results++;
      if (!expected.exists(key) || seen.exists(key)) begin
        fail($sformatf("result for unexpected or repeated key %h", key));
        continue;
      end
      seen[key] = 1;
      if (record[15:8] !== 8'd0) fail($sformatf("key %h has flags %h", key, record[15:8]));
      if (record[63:32] !== 32'd0) fail($sformatf("key %h in window %0d", key, record[63:32]));
      if (record[127:96] !== 32'(expected[key].impressions))
        fail($sformatf("key %h has %0d impressions, expected %0d", key, record[127:96], expected[key].impressions));
      if (record[159:128] !== 32'(expected[key].clicks))
        fail($sformatf("key %h has %0d clicks, expected %0d", key, record[159:128], expected[key].clicks));
      if (record[207:160] !== 48'(expected[key].cost))
        fail($sformatf("key %h has cost %0d, expected %0d", key, record[207:160], expected[key].cost));
      if (record[255:208] !== 48'(ORIGIN)) fail($sformatf("key %h has window start %0d", key, record[255:208]));
    end
    if (results != NUM_KEYS) fail($sformatf("%0d result records, expected %0d", results, NUM_KEYS));
  endtask

  initial begin
    logic [31:0] status;
    int unsigned waited;

    // Reset from an unknown state
    $display("gate test: reset for %0d cycles", RESET_CYCLES);
    wait_cycles(RESET_SETTLE_CYCLES);
    reset_settled = 1'b1;
    wait_cycles(RESET_CYCLES - RESET_SETTLE_CYCLES);
    rst_n = 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;

    // Wait for the table clear
    expect_read(REG_ID, ID_VALUE, "ID");
    waited = 0;
    do begin
      reg_read(REG_STATUS, status);
      if (++waited > 200) begin
        fail("table clear did not finish");
        break;
      end
    end while (status[0] !== 1'b1);
    $display("gate test: table clear done at cycle %0d", cycle);

    // Refuse writes to an unmapped and a read-only register
    reg_write(REG_UNMAPPED, 32'hFFFF_FFFF, RESP_SLVERR);
    reg_write(REG_ID, 32'h0, RESP_SLVERR);
    expect_read(REG_ID, ID_VALUE, "ID after a refused write");

    // Configure and enable
    reg_write(REG_WINDOW_LEN_LO, 32'(WINDOW_LEN));
    reg_write(REG_ORIGIN_LO, 32'(ORIGIN));
    reg_write(REG_LATENESS_LO, 32'(LATENESS));
    reg_write(REG_IDLE_TIMEOUT, 32'd0);
    reg_write(REG_SOURCE_ENABLE_0, SOURCE_ENABLE);
    reg_write(REG_CTRL, CTRL_ENABLE);
    m_tready = 1'b1;

    // Refuse a configuration write while enabled, leaving the register as it was
    reg_write(REG_WINDOW_LEN_LO, 32'(2 * WINDOW_LEN), RESP_SLVERR);
    expect_read(REG_WINDOW_LEN_LO, 32'(WINDOW_LEN), "WINDOW_LEN_LO after a refused write");
    $display("gate test: enabled at cycle %0d", cycle);

    // Send events of window 0
    make_traffic();
    wait_beats_taken();
    $display("gate test: %0d events over %0d keys accepted by cycle %0d", NUM_EVENTS, NUM_KEYS, cycle);

    // Close window 0 by watermark from both enabled sources
    beats[0].push_back({make_record(TYPE_WATERMARK, 16'd1, '0, ORIGIN + WINDOW_LEN + LATENESS, '0),
                        make_record(TYPE_WATERMARK, 16'd0, '0, ORIGIN + WINDOW_LEN + LATENESS, '0)});
    wait_beats_taken();
    wait_window_end();
    $display("gate test: window-end after %0d records at cycle %0d", received.size(), cycle);

    // Check results and counters
    check_results();
    expect_read(REG_CUR_WINDOW, 32'd1, "CUR_WINDOW");
    expect_counter(CNT_EVENTS_IN, NUM_EVENTS, "EVENTS_IN");
    expect_counter(CNT_EVENTS_COUNTED, NUM_EVENTS, "EVENTS_COUNTED");
    expect_counter(CNT_WINDOWS_CLOSED, 1, "WINDOWS_CLOSED");
    expect_counter(CNT_RESULT_RECORDS, NUM_KEYS, "RESULT_RECORDS");
    wait_cycles(20);

    if (errors == 0) $display("gate test: pass");
    else $display("gate test: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    #(CLOCK_PERIOD * 100_000);
    $fatal(1, "gate test: time limit reached");
  end

endmodule
