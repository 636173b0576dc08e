// Gate-level test of the layout-size heavy-hitter engine

`timescale 1ns / 1ps

module gtw_hh_gate_tb;

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned BEAT_W = 2 * RECORD_W;
  localparam int unsigned OUT_W = 256;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned RESET_SETTLE_CYCLES = 2;
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned TIMEOUT_CYCLES = 20_000;
  localparam realtime CLOCK_PERIOD = 3.0ns;
  localparam realtime SAMPLE_DELAY = 0.5ns;

  // Sizes of the layout build
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_SOURCES = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned ROWS = 4;
  localparam int unsigned CELLS = 32;
  localparam int unsigned CELL_BITS = 5;
  localparam int unsigned CANDIDATES = 8;
  localparam int unsigned TOPK_MAX = 32;

  // Run configuration
  localparam longint unsigned ORIGIN = 5_000;
  localparam longint unsigned PANE_LEN = 1_000;
  localparam longint unsigned LATENESS = 20;
  localparam int unsigned PANES = 2;
  localparam int unsigned THRESHOLD = 8;
  localparam int unsigned TOP_K = 4;
  localparam logic [31:0] SOURCE_ENABLE = 32'h3;
  localparam logic [1:0] WEIGHT_IMPRESSIONS = 2'b01;
  localparam int unsigned REPORTED_PANES = 3;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAMS = 12'h008;
  localparam logic [11:0] REG_PARAMS_1 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_PANE_LEN_LO = 12'h020;
  localparam logic [11:0] REG_ORIGIN_LO = 12'h028;
  localparam logic [11:0] REG_LATENESS_LO = 12'h030;
  localparam logic [11:0] REG_IDLE_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_SOURCE_ENABLE_0 = 12'h040;
  localparam logic [11:0] REG_PANES = 12'h048;
  localparam logic [11:0] REG_WEIGHT_SEL = 12'h04C;
  localparam logic [11:0] REG_CUR_PANE = 12'h050;
  localparam logic [11:0] REG_THRESHOLD = 12'h070;
  localparam logic [11:0] REG_TOP_K = 12'h074;
  localparam logic [11:0] REG_COUNTER = 12'h100;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;
  localparam logic [31:0] ID_VALUE = 32'h4754_4848;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Counters
  localparam int unsigned CNT_RECORDS_PORT0 = 0;
  localparam int unsigned CNT_RECORDS_PORT1 = 1;
  localparam int unsigned CNT_EVENTS_IN = 2;
  localparam int unsigned CNT_EVENTS_COUNTED = 3;
  localparam int unsigned CNT_EVENTS_LATE = 4;
  localparam int unsigned CNT_WM_ACCEPTED = 12;
  localparam int unsigned CNT_PANES_CLOSED = 13;
  localparam int unsigned CNT_ADMISSIONS = 18;
  localparam int unsigned CNT_REFUSALS = 19;
  localparam int unsigned CNT_EVICTIONS = 20;
  localparam int unsigned CNT_REPORTS = 21;
  localparam int unsigned CNT_RESULT_RECORDS = 22;
  localparam int unsigned CNT_INCOMPLETE_REPORTS = 23;

  // Record fields
  localparam logic [7:0] TYPE_IMPRESSION = 8'd1;
  localparam logic [7:0] TYPE_CLICK = 8'd2;
  localparam logic [7:0] TYPE_WATERMARK = 8'd3;
  localparam logic [7:0] KIND_RESULT = 8'h11;
  localparam logic [7:0] KIND_REPORT_END = 8'h12;

  // Row hash constants of the specification, rows 0 to 3, index bits 0 to 4
  localparam logic [31:0] ROW_HASH[ROWS][CELL_BITS] = '{
    '{32'h428A2F98, 32'h71374491, 32'hB5C0FBCF, 32'hE9B5DBA5, 32'h3956C25B},
    '{32'h12835B01, 32'h243185BE, 32'h550C7DC3, 32'h72BE5D74, 32'h80DEB1FE},
    '{32'h0FC19DC6, 32'h240CA1CC, 32'h2DE92C6F, 32'h4A7484AA, 32'h5CB0A9DC},
    '{32'hBF597FC7, 32'hC6E00BF3, 32'hD5A79147, 32'h06CA6351, 32'h14292967}
  };

  // Impressions of each key in panes 0 and 1. With a threshold of 8, keys 0 to 3 are above it in
  // pane 0, keys 2 to 4 in pane 1, and keys 0 to 5 over both. Keys 0 and 1 tie in pane 0 and keys
  // 1 and 4 tie at the last place of the report of pane 1. Keys 6 and 7 stay just below.
  localparam int unsigned HOT_KEYS = 8;
  localparam int unsigned COLD_KEYS = 4;
  localparam int unsigned NUM_KEYS = HOT_KEYS + COLD_KEYS;
  localparam int unsigned NUM_PANES = 2;
  localparam int unsigned HOT_COUNTS[HOT_KEYS][NUM_PANES] = '{
    '{11, 2}, '{11, 0}, '{9, 10}, '{8, 12}, '{2, 9}, '{4, 4}, '{3, 4}, '{7, 0}
  };
  localparam int unsigned CLICKS_PER_KEY = 2;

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
  logic                            m_throttle = 1'b0;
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

  // Stimulus, model and results
  logic [BEAT_W-1:0]               beats[NUM_PORTS][$];
  logic [NUM_PORTS-1:0]            beat_taken = '0;
  logic [OUT_W-1:0]                received[$];
  logic [OUT_W-1:0]                held_data;
  logic                            held = 1'b0;
  logic [31:0]                     keys[NUM_KEYS];
  int unsigned                     counts[NUM_KEYS][NUM_PANES];
  longint unsigned                 records_sent[NUM_PORTS] = '{0, 0};
  longint unsigned                 events_sent = 0;
  longint unsigned                 watermarks_sent = 0;
  logic [OUT_W-1:0]                expected[$];
  longint unsigned                 expected_admissions = 0;
  longint unsigned                 expected_evictions = 0;

  gtw_hh_layout_top u_dut (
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

  // Check that every control output is known and idle once the reset has been seen
  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    if (reset_settled && !rst_n) begin
      if ($isunknown({s_tready, m_tvalid, m_tlast, m_tkeep, axil_awready, axil_wready, axil_bvalid,
                      axil_arready, axil_rvalid}))
        fail("a control output is unknown during reset");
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

  // Stall the report stream in about one cycle of four, and collect records, checking that a
  // stalled record stays put
  always @(negedge clk) begin
    m_tready = m_throttle ? ($urandom_range(3) != 0) : 1'b1;
    #(SAMPLE_DELAY);
    if (rst_n && held && (m_tvalid !== 1'b1 || m_tdata !== held_data))
      fail("a stalled output record changed or was withdrawn");
    held = rst_n && m_tvalid && !m_tready;
    held_data = m_tdata;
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

  function automatic logic [CELL_BITS-1:0] cell_of(int unsigned row, logic [31:0] key);
    logic [CELL_BITS-1:0] index;
    for (int unsigned bit_index = 0; bit_index < CELL_BITS; bit_index++) index[bit_index] = ^(key & ROW_HASH[row][bit_index]);
    return index;
  endfunction

  function automatic longint unsigned pane_start(longint pane);
    return ORIGIN + longint'(pane) * PANE_LEN;
  endfunction

  // Impressions of a key over panes FIRST to LAST, none outside panes 0 and 1
  function automatic int unsigned span_count(int unsigned key_index, int first, int last);
    int unsigned total = 0;
    for (int pane = first; pane <= last; pane++) begin
      if (pane >= 0 && pane < int'(NUM_PANES)) total += counts[key_index][pane];
    end
    return total;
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

  // Pick keys that share no cell with each other in any row, so that every estimate is the key's
  // own count
  task automatic make_keys();
    bit used[ROWS][CELLS];
    for (int unsigned index = 0; index < NUM_KEYS; index++) begin
      bit clash;
      do begin
        keys[index] = $urandom;
        clash = 0;
        for (int unsigned row = 0; row < ROWS; row++) clash |= used[row][cell_of(row, keys[index])];
      end while (clash);
      for (int unsigned row = 0; row < ROWS; row++) used[row][cell_of(row, keys[index])] = 1;
    end

    for (int unsigned index = 0; index < NUM_KEYS; index++) begin
      for (int unsigned pane = 0; pane < NUM_PANES; pane++) begin
        counts[index][pane] = (index < HOT_KEYS) ? HOT_COUNTS[index][pane] : $urandom_range(3, 1);
      end
    end
  endtask

  // Send the impressions of both panes and a few clicks, which weigh nothing, in random order,
  // two records a beat on alternate ports
  task automatic make_traffic();
    logic [RECORD_W-1:0] records[$];
    for (int unsigned index = 0; index < NUM_KEYS; index++) begin
      for (int unsigned pane = 0; pane < NUM_PANES; pane++) begin
        for (int unsigned count = 0; count < counts[index][pane]; count++) begin
          records.push_back(make_record(TYPE_IMPRESSION, 16'($urandom_range(15)), keys[index],
                                        pane_start(pane) + $urandom_range(32'(PANE_LEN - 1)), $urandom));
        end
      end
      for (int unsigned count = 0; count < CLICKS_PER_KEY; count++) begin
        records.push_back(make_record(TYPE_CLICK, 16'($urandom_range(15)), keys[index],
                                      pane_start($urandom_range(NUM_PANES - 1)) + $urandom_range(32'(PANE_LEN - 1)),
                                      $urandom));
      end
    end
    records.shuffle();
    if (records.size() % 2 != 0) records.push_back(make_record(TYPE_CLICK, 16'd0, keys[0], pane_start(1), 0));
    events_sent = records.size();

    for (int unsigned index = 0; index < records.size(); index += 2) begin
      int unsigned port = (index / 2) % NUM_PORTS;
      beats[port].push_back({records[index+1], records[index]});
      records_sent[port] += 2;
    end
  endtask

  // Form the records of the reports of panes 0 to 2. The sketch holds exact counts, so a report
  // lists the keys whose count over its window reaches the threshold, every such key being a
  // candidate at the hand-over. A key is admitted once its count over panes 0 and 1, which every
  // admission window covers here, reaches the threshold, and evicted at the first report whose
  // keep window holds less.
  task automatic make_expected();
    bit candidate[NUM_KEYS];
    for (int unsigned index = 0; index < NUM_KEYS; index++) begin
      candidate[index] = (span_count(index, 0, 1) >= THRESHOLD);
      if (candidate[index]) expected_admissions++;
    end

    for (int pane = 0; pane < int'(REPORTED_PANES); pane++) begin
      int unsigned ranked[$];
      int unsigned written;
      logic [OUT_W-1:0] record;

      for (int unsigned index = 0; index < NUM_KEYS; index++) begin
        if (span_count(index, pane - int'(PANES) + 1, pane) >= THRESHOLD) ranked.push_back(index);
      end
      for (int unsigned first = 0; first < ranked.size(); first++) begin
        for (int unsigned second = first + 1; second < ranked.size(); second++) begin
          int unsigned first_count = span_count(ranked[first], pane - int'(PANES) + 1, pane);
          int unsigned second_count = span_count(ranked[second], pane - int'(PANES) + 1, pane);
          if (second_count > first_count || (second_count == first_count && keys[ranked[second]] < keys[ranked[first]])) begin
            int unsigned swap = ranked[first];
            ranked[first] = ranked[second];
            ranked[second] = swap;
          end
        end
      end

      written = (ranked.size() < TOP_K) ? ranked.size() : TOP_K;
      for (int unsigned rank = 0; rank < written; rank++) begin
        record = '0;
        record[7:0] = KIND_RESULT;
        record[23:16] = 8'(rank + 1);
        record[31:24] = 8'(PANES);
        record[63:32] = 32'(pane);
        record[95:64] = keys[ranked[rank]];
        record[130:96] = 35'(span_count(ranked[rank], pane - int'(PANES) + 1, pane));
        expected.push_back(record);
      end
      record = '0;
      record[7:0] = KIND_REPORT_END;
      record[23:16] = 8'(written);
      record[31:24] = 8'(PANES);
      record[63:32] = 32'(pane);
      record[95:64] = 32'(ranked.size());
      record[127:96] = 32'd1;
      record[159:128] = 32'(THRESHOLD);
      record[255:208] = 48'(pane_start(pane));
      expected.push_back(record);

      for (int unsigned index = 0; index < NUM_KEYS; index++) begin
        if (candidate[index] && span_count(index, pane - int'(PANES) + 2, pane + 2) < THRESHOLD) begin
          candidate[index] = 0;
          expected_evictions++;
        end
      end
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

  // Close a pane by watermarks from both enabled sources, one on each port, and wait for its
  // report-end record
  task automatic close_pane(int pane);
    int unsigned waited = 0;
    longint unsigned mark = pane_start(pane + 1) + LATENESS;
    beats[pane % NUM_PORTS].push_back({make_record(TYPE_WATERMARK, 16'd1, '0, mark, '0),
                                       make_record(TYPE_WATERMARK, 16'd0, '0, mark, '0)});
    records_sent[pane % NUM_PORTS] += 2;
    watermarks_sent += 2;
    wait_beats_taken();
    forever begin
      @(negedge clk);
      #(SAMPLE_DELAY);
      if (received.size() != 0 && received[$][7:0] == KIND_REPORT_END && received[$][63:32] == 32'(pane)) break;
      if (++waited > TIMEOUT_CYCLES) begin
        fail($sformatf("no report-end record for pane %0d", pane));
        return;
      end
    end
    $display("gate test: report of pane %0d done with %0d records in all at cycle %0d", pane, received.size(), cycle);
  endtask

  task automatic check_reports();
    if (received.size() != expected.size())
      fail($sformatf("%0d report records, expected %0d", received.size(), expected.size()));
    foreach (expected[index]) begin
      if (index >= received.size()) break;
      if (received[index] !== expected[index])
        fail($sformatf("record %0d is %h, expected %h", index, received[index], expected[index]));
    end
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

    // Check the identity and sizes, and wait for the sketch clear
    expect_read(REG_ID, ID_VALUE, "ID");
    expect_read(REG_PARAMS, {8'(ROWS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS), 4'(NUM_PORTS)}, "PARAMS");
    expect_read(REG_PARAMS_1, {8'(TOPK_MAX), 8'(CANDIDATES), 16'(CELLS)}, "PARAMS_1");
    waited = 0;
    do begin
      reg_read(REG_STATUS, status);
      if (++waited > 200) begin
        fail("sketch clear did not finish");
        break;
      end
    end while (status[0] !== 1'b1);
    $display("gate test: sketch clear done at cycle %0d", cycle);

    // Refuse writes to an unmapped and a read-only register, and a threshold of zero
    reg_write(REG_UNMAPPED, 32'hFFFF_FFFF, RESP_SLVERR);
    reg_write(REG_ID, 32'h0, RESP_SLVERR);
    reg_write(REG_THRESHOLD, 32'h0, RESP_SLVERR);
    expect_read(REG_ID, ID_VALUE, "ID after a refused write");

    // Configure and enable
    reg_write(REG_PANE_LEN_LO, 32'(PANE_LEN));
    reg_write(REG_ORIGIN_LO, 32'(ORIGIN));
    reg_write(REG_LATENESS_LO, 32'(LATENESS));
    reg_write(REG_IDLE_TIMEOUT, 32'd0);
    reg_write(REG_SOURCE_ENABLE_0, SOURCE_ENABLE);
    reg_write(REG_PANES, 32'(PANES));
    reg_write(REG_WEIGHT_SEL, 32'(WEIGHT_IMPRESSIONS));
    reg_write(REG_THRESHOLD, 32'(THRESHOLD));
    reg_write(REG_TOP_K, 32'(TOP_K));
    expect_read(REG_THRESHOLD, 32'(THRESHOLD), "THRESHOLD");
    reg_write(REG_CTRL, CTRL_ENABLE);
    m_throttle = 1'b1;

    // Refuse a configuration write while enabled, leaving the register as it was
    reg_write(REG_PANE_LEN_LO, 32'(2 * PANE_LEN), RESP_SLVERR);
    expect_read(REG_PANE_LEN_LO, 32'(PANE_LEN), "PANE_LEN_LO after a refused write");
    $display("gate test: enabled at cycle %0d", cycle);

    // Send events of panes 0 and 1
    make_keys();
    make_traffic();
    make_expected();
    wait_beats_taken();
    $display("gate test: %0d events over %0d keys accepted by cycle %0d", events_sent, NUM_KEYS, cycle);

    // Let every event reach its bank, then close panes 0, 1 and 2 one at a time
    wait_cycles(QUIET_CYCLES);
    for (int pane = 0; pane < int'(REPORTED_PANES); pane++) close_pane(pane);
    wait_cycles(20);

    // Check reports and counters
    check_reports();
    expect_read(REG_CUR_PANE, 32'(REPORTED_PANES), "CUR_PANE");
    expect_counter(CNT_RECORDS_PORT0, records_sent[0], "RECORDS_PORT0");
    expect_counter(CNT_RECORDS_PORT1, records_sent[1], "RECORDS_PORT1");
    expect_counter(CNT_EVENTS_IN, events_sent, "EVENTS_IN");
    expect_counter(CNT_EVENTS_COUNTED, events_sent, "EVENTS_COUNTED");
    expect_counter(CNT_EVENTS_LATE, 0, "EVENTS_LATE");
    expect_counter(CNT_WM_ACCEPTED, watermarks_sent, "WM_ACCEPTED");
    expect_counter(CNT_PANES_CLOSED, REPORTED_PANES, "PANES_CLOSED");
    expect_counter(CNT_ADMISSIONS, expected_admissions, "ADMISSIONS");
    expect_counter(CNT_REFUSALS, 0, "REFUSALS");
    expect_counter(CNT_EVICTIONS, expected_evictions, "EVICTIONS");
    expect_counter(CNT_REPORTS, REPORTED_PANES, "REPORTS");
    expect_counter(CNT_RESULT_RECORDS, expected.size() - REPORTED_PANES, "RESULT_RECORDS");
    expect_counter(CNT_INCOMPLETE_REPORTS, 0, "INCOMPLETE_REPORTS");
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
