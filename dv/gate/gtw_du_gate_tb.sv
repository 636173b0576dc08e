// Gate-level test of the layout-size distinct-user counter

`timescale 1ns / 1ps

module gtw_du_gate_tb;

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
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned NUM_SOURCES = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CAMPAIGNS = 32;
  localparam int unsigned INDEX_BITS = 8;
  localparam int unsigned REGS_PER_WORD = 8;

  // Sketch constants of the specification
  localparam int unsigned M = 1 << INDEX_BITS;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned REG_W = 6;
  localparam int unsigned EXPORT_REGS = 37;
  localparam int unsigned EXPORT_BEATS = (M + EXPORT_REGS - 1) / EXPORT_REGS;
  localparam int unsigned RESULT_LAG = 8;
  localparam logic [127:0] ALPHA_M2 = 128'h16FC16CE33D64D257D1;
  localparam longint unsigned LC_SWITCH = 5 * M / 2;

  // Run configuration
  localparam longint unsigned ORIGIN = 5_000;
  localparam longint unsigned WINDOW_LEN = 1_000;
  localparam longint unsigned LATENESS = 20;
  localparam logic [31:0] SOURCE_ENABLE = 32'h3;
  localparam int unsigned SMALL_CAMPAIGNS = 12;
  localparam int unsigned SMALL_USERS_MAX = 6;
  localparam int unsigned LARGE_USERS = 1_000;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAMS = 12'h008;
  localparam logic [11:0] REG_PARAMS_1 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_WINDOW_LEN_LO = 12'h020;
  localparam logic [11:0] REG_ORIGIN_LO = 12'h028;
  localparam logic [11:0] REG_LATENESS_LO = 12'h030;
  localparam logic [11:0] REG_IDLE_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_SOURCE_ENABLE_0 = 12'h040;
  localparam logic [11:0] REG_TYPE_SEL = 12'h048;
  localparam logic [11:0] REG_EXPORT = 12'h04C;
  localparam logic [11:0] REG_CUR_WINDOW = 12'h050;
  localparam logic [11:0] REG_COUNTER = 12'h100;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;
  localparam logic [31:0] ID_VALUE = 32'h4754_4455;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h1;
  localparam logic [31:0] STATUS_ENABLED = 32'h2;
  localparam logic [31:0] STATUS_IDLE = 32'h4;
  localparam int unsigned STATUS_REFUSE_LSB = 8;
  localparam logic [2:0] REFUSE_TYPE_SEL = 3'd5;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Counters
  localparam int unsigned CNT_RECORDS_PORT0 = 0;
  localparam int unsigned CNT_RECORDS_PORT1 = 1;
  localparam int unsigned CNT_EVENTS_IN = 2;
  localparam int unsigned CNT_EVENTS_COUNTED = 3;
  localparam int unsigned CNT_EVENTS_LATE = 4;
  localparam int unsigned CNT_EVENTS_EARLY = 5;
  localparam int unsigned CNT_REJECT_RESERVED = 8;
  localparam int unsigned CNT_NO_USER = 10;
  localparam int unsigned CNT_CAMPAIGN_RANGE = 11;
  localparam int unsigned CNT_WM_ACCEPTED = 15;
  localparam int unsigned CNT_WINDOWS_CLOSED = 16;
  localparam int unsigned CNT_FORCE_CLOSES = 17;
  localparam int unsigned CNT_RESULT_RECORDS = 21;
  localparam int unsigned CNT_EXPORT_BEATS = 22;
  localparam int unsigned CNT_SATURATIONS = 23;
  localparam int unsigned CNT_WINDOW_END_RECORDS = 24;

  // Record fields
  localparam logic [7:0] TYPE_IMPRESSION = 8'd1;
  localparam logic [7:0] TYPE_CLICK = 8'd2;
  localparam logic [7:0] TYPE_WATERMARK = 8'd3;
  localparam logic [7:0] KIND_RESULT = 8'h21;
  localparam logic [7:0] KIND_WINDOW_END = 8'h22;
  localparam logic [7:0] KIND_EXPORT = 8'h23;
  localparam int unsigned FLAG_SATURATED = 8;
  localparam int unsigned FLAG_LINEAR = 9;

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
  logic [RECORD_W-1:0]             records[$];
  logic [REG_W-1:0]                sketch[CAMPAIGNS][M];
  longint unsigned                 records_sent[NUM_PORTS] = '{0, 0};
  longint unsigned                 events_counted = 0;
  longint unsigned                 no_user_sent = 0;
  longint unsigned                 out_of_range_sent = 0;
  longint unsigned                 watermarks_sent = 0;
  longint unsigned                 results_expected = 0;
  longint unsigned                 linear_results = 0;
  longint unsigned                 direct_results = 0;
  logic [OUT_W-1:0]                expected[$];
  int unsigned                     lc_table[M];

  gtw_du_layout_top u_dut (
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

  // Stall the output in about one cycle of four, and collect records, checking that a stalled
  // record stays put
  always @(negedge clk) begin
    m_tready = m_throttle ? ($urandom_range(3) != 0) : 1'b1;
    #(SAMPLE_DELAY);
    if (rst_n && held && (m_tvalid !== 1'b1 || m_tdata !== held_data))
      fail("a stalled output record changed or was withdrawn");
    held = rst_n && m_tvalid && !m_tready;
    held_data = m_tdata;
    if (rst_n && m_tvalid && m_tready) received.push_back(m_tdata);
  end

  // User hash of the specification, in 64-bit wrapping arithmetic
  function automatic logic [63:0] user_hash(logic [63:0] user);
    logic [63:0] x;
    x = ~user + (user << 21);
    x = x ^ (x >> 24);
    x = x + (x << 3) + (x << 8);
    x = x ^ (x >> 14);
    x = x + (x << 2) + (x << 4);
    x = x ^ (x >> 28);
    x = x + (x << 31);
    x = x ^ (x >> 31);
    x = x + (x << 7) + (x << 26);
    return x ^ (x >> 33);
  endfunction

  function automatic int unsigned index_of(logic [63:0] hash);
    return int'(hash >> (64 - INDEX_BITS));
  endfunction

  // Leading zeros of the bits below the index, plus one
  function automatic int unsigned rank_of(logic [63:0] hash);
    logic [63:0] rest = hash << INDEX_BITS;
    for (int unsigned position = 0; position < 64 - INDEX_BITS; position++) begin
      if (rest[63 - position]) return position + 1;
    end
    return RANK_MAX;
  endfunction

  function automatic logic [RECORD_W-1:0] make_record(logic [7:0] version, logic [7:0] record_type,
                                                      logic [15:0] source, longint unsigned time_ms,
                                                      logic [15:0] campaign, logic [63:0] user);
    logic [RECORD_W-1:0] record = '0;
    record[7:0] = version;
    record[15:8] = record_type;
    record[31:16] = source;
    record[111:64] = time_ms[47:0];
    if (record_type != TYPE_WATERMARK) begin
      record[63:32] = $urandom;
      record[159:128] = $urandom;
    end
    if (version == 8'd2) begin
      record[175:160] = campaign;
      record[255:192] = user;
    end
    return record;
  endfunction

  function automatic longint unsigned event_time();
    return ORIGIN + $urandom_range(32'(WINDOW_LEN - 1));
  endfunction

  function automatic logic [63:0] random_user();
    return {$urandom, $urandom};
  endfunction

  // Fill the linear-counting table and check the model against the examples of the specification
  task automatic check_model();
    logic [63:0] hash;
    for (int unsigned zeros = 1; zeros < M; zeros++) begin
      lc_table[zeros] = int'($floor(real'(M) * $ln(real'(M) / real'(zeros)) + 0.5));
    end
    if (lc_table[1] != 1_420 || lc_table[M - 1] != 1) fail("linear-counting table of the model is wrong");
    hash = user_hash(64'h0);
    if (hash !== 64'h181E_AB23_19C6_7A5C || index_of(hash) != 24 || rank_of(hash) != 4)
      fail("user hash of the model is wrong for user 0");
    hash = user_hash(64'h1234_5678_9ABC_DEF0);
    if (hash !== 64'hD555_341F_7368_454F || index_of(hash) != 213 || rank_of(hash) != 2)
      fail("user hash of the model is wrong for user 0x123456789ABCDEF0");
  endtask

  // Queue one counted event and apply it to the model's sketch
  task automatic add_event(logic [15:0] campaign, logic [63:0] user);
    logic [63:0] hash = user_hash(user);
    int unsigned index = index_of(hash);
    int unsigned rank = rank_of(hash);
    logic [7:0] record_type = ($urandom_range(1) != 0) ? TYPE_CLICK : TYPE_IMPRESSION;
    records.push_back(make_record(8'd2, record_type, 16'($urandom_range(15)), event_time(), campaign, user));
    if (rank > sketch[campaign][index]) sketch[campaign][index] = REG_W'(rank);
    events_counted++;
  endtask

  // Send a few users in each of some campaigns, some of them twice, one user in all of them, a
  // thousand users in one campaign so that its estimate is past linear counting, and two events
  // that are not counted
  task automatic make_traffic();
    int unsigned chosen[$];
    int unsigned large_campaign;
    logic [63:0] shared_user = random_user();

    foreach (sketch[campaign, index]) sketch[campaign][index] = '0;
    for (int unsigned campaign = 1; campaign < CAMPAIGNS - 1; campaign++) chosen.push_back(campaign);
    chosen.shuffle();
    chosen = chosen[0:SMALL_CAMPAIGNS-3];
    chosen.push_back(0);
    chosen.push_back(CAMPAIGNS - 1);
    large_campaign = chosen[0];

    foreach (chosen[position]) begin
      int unsigned campaign = chosen[position];
      int unsigned users = (campaign == large_campaign) ? LARGE_USERS : $urandom_range(SMALL_USERS_MAX, 1);
      for (int unsigned user_number = 0; user_number < users; user_number++) begin
        logic [63:0] user = random_user();
        add_event(16'(campaign), user);
        if ($urandom_range(2) == 0) add_event(16'(campaign), user);
      end
      add_event(16'(campaign), shared_user);
    end

    records.push_back(make_record(8'd1, TYPE_IMPRESSION, 16'd0, event_time(), '0, '0));
    no_user_sent++;
    records.push_back(make_record(8'd2, TYPE_CLICK, 16'd0, event_time(), 16'(CAMPAIGNS), random_user()));
    out_of_range_sent++;
    if (records.size() % 2 != 0) add_event(16'(large_campaign), shared_user);
    records.shuffle();

    for (int unsigned index = 0; index < records.size(); index += 2) begin
      int unsigned port = (index / 2) % NUM_PORTS;
      beats[port].push_back({records[index+1], records[index]});
      records_sent[port] += 2;
    end
    $display("gate test: %0d events over %0d campaigns, %0d users in campaign %0d",
             events_counted, chosen.size(), LARGE_USERS, large_campaign);
  endtask

  // Result record of one campaign by the estimate rules of the specification
  function automatic logic [OUT_W-1:0] result_record(int unsigned campaign, output bit present);
    logic [OUT_W-1:0] record = '0;
    logic [127:0] z = '0;
    logic [127:0] estimate;
    int unsigned zeros = 0;
    for (int unsigned index = 0; index < M; index++) begin
      z += 128'(1) << (RANK_MAX - sketch[campaign][index]);
      if (sketch[campaign][index] == 0) zeros++;
    end
    present = (zeros != M);
    estimate = ALPHA_M2 / z;
    if (zeros >= 1 && estimate <= LC_SWITCH) begin
      estimate = 128'(lc_table[zeros]);
      record[FLAG_LINEAR] = 1'b1;
    end else if (estimate >= 128'(1) << 32) begin
      estimate = 128'hFFFF_FFFF;
      record[FLAG_SATURATED] = 1'b1;
    end
    record[7:0] = KIND_RESULT;
    record[31:16] = 16'(campaign);
    record[63:32] = 32'd0;
    record[95:64] = estimate[31:0];
    record[104:96] = 9'(zeros);
    record[193:128] = z[65:0];
    record[255:208] = 48'(ORIGIN);
    return record;
  endfunction

  function automatic logic [OUT_W-1:0] export_record(int unsigned campaign, int unsigned beat);
    logic [OUT_W-1:0] record = '0;
    record[7:0] = KIND_EXPORT;
    record[15:8] = 8'(beat);
    record[31:16] = 16'(campaign);
    for (int unsigned slot = 0; slot < EXPORT_REGS; slot++) begin
      int unsigned index = EXPORT_REGS * beat + slot;
      if (index < M) record[32 + REG_W * slot +: REG_W] = sketch[campaign][index];
    end
    return record;
  endfunction

  // Flush of window 0 with export: each result follows the export records of the campaign
  // RESULT_LAG - 1 later
  task automatic make_expected();
    logic [OUT_W-1:0] results[CAMPAIGNS];
    bit present[CAMPAIGNS];
    logic [OUT_W-1:0] record;

    for (int unsigned campaign = 0; campaign < CAMPAIGNS; campaign++) begin
      results[campaign] = result_record(campaign, present[campaign]);
      if (present[campaign]) begin
        results_expected++;
        if (results[campaign][FLAG_LINEAR]) linear_results++;
        else direct_results++;
      end
    end
    if (linear_results == 0 || direct_results == 0)
      fail("the traffic does not reach both estimate rules");

    for (int unsigned campaign = 0; campaign < CAMPAIGNS; campaign++) begin
      if (campaign >= RESULT_LAG && present[campaign - RESULT_LAG]) expected.push_back(results[campaign - RESULT_LAG]);
      for (int unsigned beat = 0; beat < EXPORT_BEATS; beat++) expected.push_back(export_record(campaign, beat));
    end
    for (int unsigned campaign = CAMPAIGNS - RESULT_LAG; campaign < CAMPAIGNS; campaign++) begin
      if (present[campaign]) expected.push_back(results[campaign]);
    end

    record = '0;
    record[7:0] = KIND_WINDOW_END;
    record[63:32] = 32'd0;
    record[95:64] = 32'(results_expected);
    record[127:96] = 32'd1;
    record[175:128] = 48'(events_counted);
    record[255:208] = 48'(ORIGIN);
    expected.push_back(record);
  endtask

  function automatic string field_diff(logic [OUT_W-1:0] seen, logic [OUT_W-1:0] want);
    string text = "";
    case (want[7:0])
      KIND_RESULT: begin
        if (seen[15:8] !== want[15:8]) text = {text, $sformatf(" flags %h/%h", seen[15:8], want[15:8])};
        if (seen[31:16] !== want[31:16]) text = {text, $sformatf(" campaign %0d/%0d", seen[31:16], want[31:16])};
        if (seen[63:32] !== want[63:32]) text = {text, $sformatf(" window %0d/%0d", seen[63:32], want[63:32])};
        if (seen[95:64] !== want[95:64]) text = {text, $sformatf(" estimate %0d/%0d", seen[95:64], want[95:64])};
        if (seen[104:96] !== want[104:96]) text = {text, $sformatf(" V %0d/%0d", seen[104:96], want[104:96])};
        if (seen[193:128] !== want[193:128]) text = {text, $sformatf(" Z %h/%h", seen[193:128], want[193:128])};
        if (seen[255:208] !== want[255:208]) text = {text, $sformatf(" start %0d/%0d", seen[255:208], want[255:208])};
      end
      KIND_EXPORT: begin
        if (seen[15:8] !== want[15:8]) text = {text, $sformatf(" beat %0d/%0d", seen[15:8], want[15:8])};
        if (seen[31:16] !== want[31:16]) text = {text, $sformatf(" campaign %0d/%0d", seen[31:16], want[31:16])};
        for (int unsigned slot = 0; slot < EXPORT_REGS; slot++) begin
          if (seen[32 + REG_W * slot +: REG_W] !== want[32 + REG_W * slot +: REG_W])
            text = {text, $sformatf(" register %0d %0d/%0d", EXPORT_REGS * want[15:8] + slot,
                                    seen[32 + REG_W * slot +: REG_W], want[32 + REG_W * slot +: REG_W])};
        end
      end
      KIND_WINDOW_END: begin
        if (seen[15:8] !== want[15:8]) text = {text, $sformatf(" flags %h/%h", seen[15:8], want[15:8])};
        if (seen[63:32] !== want[63:32]) text = {text, $sformatf(" window %0d/%0d", seen[63:32], want[63:32])};
        if (seen[95:64] !== want[95:64]) text = {text, $sformatf(" results %0d/%0d", seen[95:64], want[95:64])};
        if (seen[127:96] !== want[127:96]) text = {text, $sformatf(" covered %0d/%0d", seen[127:96], want[127:96])};
        if (seen[175:128] !== want[175:128]) text = {text, $sformatf(" events %0d/%0d", seen[175:128], want[175:128])};
        if (seen[255:208] !== want[255:208]) text = {text, $sformatf(" start %0d/%0d", seen[255:208], want[255:208])};
      end
      default: ;
    endcase
    if (seen[7:0] !== want[7:0]) text = {text, $sformatf(" kind %h/%h", seen[7:0], want[7:0])};
    if (text == "") text = " unused bits";
    return text;
  endfunction

  task automatic check_records();
    if (received.size() != expected.size())
      fail($sformatf("%0d output records, expected %0d", received.size(), expected.size()));
    foreach (expected[index]) begin
      if (index >= received.size()) break;
      if (received[index] !== expected[index])
        fail($sformatf("record %0d differs (seen/expected):%s", index, field_diff(received[index], expected[index])));
    end
    $display("gate test: %0d records checked, %0d results (%0d by linear counting, %0d by the raw estimate)",
             expected.size(), results_expected, linear_results, direct_results);
  endtask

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

  // Close window 0 by watermarks from both enabled sources and wait for its window-end record
  task automatic close_window();
    int unsigned waited = 0;
    longint unsigned mark = ORIGIN + WINDOW_LEN + LATENESS;
    beats[0].push_back({make_record(8'd2, TYPE_WATERMARK, 16'd1, mark, '0, '0),
                        make_record(8'd2, TYPE_WATERMARK, 16'd0, mark, '0, '0)});
    records_sent[0] += 2;
    watermarks_sent += 2;
    wait_beats_taken();
    forever begin
      @(negedge clk);
      #(SAMPLE_DELAY);
      if (received.size() != 0 && received[$][7:0] == KIND_WINDOW_END) break;
      if (++waited > TIMEOUT_CYCLES) begin
        fail("no window-end record for window 0");
        return;
      end
    end
    $display("gate test: flush of window 0 done with %0d records at cycle %0d", received.size(), cycle);
  endtask

  initial begin
    logic [31:0] status;
    int unsigned waited;

    check_model();

    // Reset from an unknown state
    $display("gate test: reset for %0d cycles", RESET_CYCLES);
    wait_cycles(RESET_SETTLE_CYCLES);
    reset_settled = 1'b1;
    wait_cycles(RESET_CYCLES - RESET_SETTLE_CYCLES);
    rst_n = 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;

    // Check the identity and sizes, and wait for the register clear
    expect_read(REG_ID, ID_VALUE, "ID");
    expect_read(REG_VERSION, VERSION_VALUE, "VERSION");
    expect_read(REG_PARAMS, {8'(INDEX_BITS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS), 4'(NUM_PORTS)}, "PARAMS");
    expect_read(REG_PARAMS_1, {8'd0, 8'(REGS_PER_WORD), 16'(CAMPAIGNS)}, "PARAMS_1");
    expect_read(REG_SOURCE_ENABLE_0, 32'((64'd1 << NUM_SOURCES) - 1), "SOURCE_ENABLE_0 after reset");
    waited = 0;
    do begin
      reg_read(REG_STATUS, status);
      if (++waited > 200) begin
        fail("register clear did not finish");
        break;
      end
    end while (status[0] !== 1'b1);
    $display("gate test: register clear done at cycle %0d", cycle);

    // Refuse writes to an unmapped and a read-only register
    reg_write(REG_UNMAPPED, 32'hFFFF_FFFF, RESP_SLVERR);
    reg_write(REG_ID, 32'h0, RESP_SLVERR);
    expect_read(REG_ID, ID_VALUE, "ID after a refused write");

    // Configure, and refuse an enable with no type selected
    reg_write(REG_WINDOW_LEN_LO, 32'(WINDOW_LEN));
    reg_write(REG_ORIGIN_LO, 32'(ORIGIN));
    reg_write(REG_LATENESS_LO, 32'(LATENESS));
    reg_write(REG_IDLE_TIMEOUT, 32'd0);
    reg_write(REG_SOURCE_ENABLE_0, SOURCE_ENABLE);
    reg_write(REG_EXPORT, 32'd1);
    reg_write(REG_TYPE_SEL, 32'd0);
    reg_write(REG_CTRL, CTRL_ENABLE, RESP_SLVERR);
    reg_read(REG_STATUS, status);
    if (status[1] !== 1'b0 || status[STATUS_REFUSE_LSB+:3] !== REFUSE_TYPE_SEL)
      fail($sformatf("STATUS after an enable without types reads %h", status));
    reg_write(REG_TYPE_SEL, 32'd3);
    expect_read(REG_SOURCE_ENABLE_0, SOURCE_ENABLE, "SOURCE_ENABLE_0");
    expect_read(REG_EXPORT, 32'd1, "EXPORT");
    reg_write(REG_CTRL, CTRL_ENABLE);
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE, "STATUS after the enable");
    m_throttle = 1'b1;

    // Refuse a configuration write while enabled, leaving the register as it was
    reg_write(REG_WINDOW_LEN_LO, 32'(2 * WINDOW_LEN), RESP_SLVERR);
    expect_read(REG_WINDOW_LEN_LO, 32'(WINDOW_LEN), "WINDOW_LEN_LO after a refused write");
    $display("gate test: enabled at cycle %0d", cycle);

    // Send the events of window 0
    make_traffic();
    make_expected();
    wait_beats_taken();
    $display("gate test: %0d records accepted by cycle %0d", records.size(), cycle);

    // Let every event reach its bank, then close window 0
    wait_cycles(QUIET_CYCLES);
    close_window();
    wait_cycles(20);

    // Check records, state and counters
    check_records();
    expect_read(REG_CUR_WINDOW, 32'd1, "CUR_WINDOW");
    expect_read(REG_STATUS, STATUS_INIT_DONE | STATUS_ENABLED | STATUS_IDLE, "STATUS after the flush");
    expect_counter(CNT_RECORDS_PORT0, records_sent[0], "RECORDS_PORT0");
    expect_counter(CNT_RECORDS_PORT1, records_sent[1], "RECORDS_PORT1");
    expect_counter(CNT_EVENTS_IN, events_counted, "EVENTS_IN");
    expect_counter(CNT_EVENTS_COUNTED, events_counted, "EVENTS_COUNTED");
    expect_counter(CNT_EVENTS_LATE, 0, "EVENTS_LATE");
    expect_counter(CNT_EVENTS_EARLY, 0, "EVENTS_EARLY");
    expect_counter(CNT_REJECT_RESERVED, 0, "REJECT_RESERVED");
    expect_counter(CNT_NO_USER, no_user_sent, "NO_USER");
    expect_counter(CNT_CAMPAIGN_RANGE, out_of_range_sent, "CAMPAIGN_RANGE");
    expect_counter(CNT_WM_ACCEPTED, watermarks_sent, "WM_ACCEPTED");
    expect_counter(CNT_WINDOWS_CLOSED, 1, "WINDOWS_CLOSED");
    expect_counter(CNT_FORCE_CLOSES, 0, "FORCE_CLOSES");
    expect_counter(CNT_RESULT_RECORDS, results_expected, "RESULT_RECORDS");
    expect_counter(CNT_EXPORT_BEATS, CAMPAIGNS * EXPORT_BEATS, "EXPORT_BEATS");
    expect_counter(CNT_SATURATIONS, 0, "SATURATIONS");
    expect_counter(CNT_WINDOW_END_RECORDS, 1, "WINDOW_END_RECORDS");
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
