// Top-level testbench classes

package gtw_tb_pkg;

  // Sizes
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned BEAT_W = 512;
  localparam int unsigned KEEP_W = BEAT_W / 8;
  localparam int unsigned RECORD_KEEP_W = RECORD_W / 8;
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned NUM_SOURCES = 64;
  localparam int unsigned WAYS = 8;
  localparam int unsigned BUCKETS = 256;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned TABLE_KEYS = 2 * BUCKETS * WAYS * NUM_BANKS;
  localparam int unsigned NUM_COUNTERS = 24;

  // Limits stated by the specification
  localparam longint unsigned CLOSE_LATENCY = 224;
  localparam int unsigned FAIR_SPREAD_LIMIT = 4;
  localparam int unsigned HEAD_WAIT_LIMIT = 8;
  localparam longint unsigned MAX32 = 64'hFFFF_FFFF;
  localparam longint unsigned MAX48 = 64'hFFFF_FFFF_FFFF;
  localparam int unsigned RING_ENTRIES = 1024;
  localparam int unsigned RING_TAKE = 4;
  localparam int unsigned STAGE_ENTRIES = 2;
  localparam int unsigned RING_TO_OUTPUT = 3;
  localparam int unsigned OUTPUT_STAGE = 2;

  // Input record types
  localparam int unsigned TYPE_IMPRESSION = 1;
  localparam int unsigned TYPE_CLICK = 2;
  localparam int unsigned TYPE_WATERMARK = 3;

  // Record versions
  localparam bit [7:0] RECORD_VERSION_1 = 8'd1;
  localparam bit [7:0] RECORD_VERSION_2 = 8'd2;

  // Output record kinds and flags
  localparam int unsigned KIND_RESULT = 1;
  localparam int unsigned KIND_WINDOW_END = 2;
  localparam int unsigned KIND_LATE = 3;
  localparam int unsigned KIND_EARLY = 4;
  localparam int unsigned KIND_SPILL = 5;
  localparam int unsigned FLAG_IMPRESSIONS_SAT = 1;
  localparam int unsigned FLAG_CLICKS_SAT = 2;
  localparam int unsigned FLAG_COST_SAT = 4;
  localparam int unsigned FLAG_SKIP = 1;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_PARAMS = 12'h008;
  localparam bit [11:0] REG_CTRL = 12'h010;
  localparam bit [11:0] REG_STATUS = 12'h014;
  localparam bit [11:0] REG_WINDOW_LEN_LO = 12'h020;
  localparam bit [11:0] REG_WINDOW_LEN_HI = 12'h024;
  localparam bit [11:0] REG_ORIGIN_LO = 12'h028;
  localparam bit [11:0] REG_ORIGIN_HI = 12'h02C;
  localparam bit [11:0] REG_LATENESS_LO = 12'h030;
  localparam bit [11:0] REG_LATENESS_HI = 12'h034;
  localparam bit [11:0] REG_TICK_PERIOD = 12'h038;
  localparam bit [11:0] REG_IDLE_TIMEOUT = 12'h03C;
  localparam bit [11:0] REG_SOURCE_ENABLE_0 = 12'h040;
  localparam bit [11:0] REG_SOURCE_ENABLE_1 = 12'h044;
  localparam bit [11:0] REG_CUR_WINDOW = 12'h050;
  localparam bit [11:0] REG_CUR_START_LO = 12'h054;
  localparam bit [11:0] REG_CUR_START_HI = 12'h058;
  localparam bit [11:0] REG_EFF_WM_LO = 12'h05C;
  localparam bit [11:0] REG_EFF_WM_HI = 12'h060;
  localparam bit [11:0] REG_SOURCE_ACTIVE_0 = 12'h068;
  localparam bit [11:0] REG_SOURCE_ACTIVE_1 = 12'h06C;
  localparam bit [11:0] REG_QUEUE_PEAK = 12'h080;
  localparam bit [11:0] REG_COUNTER = 12'h100;

  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_DRAIN = 32'h2;
  localparam bit [31:0] CTRL_CLEAR_COUNT = 32'h4;
  localparam bit [31:0] CTRL_CLEAR_PEAK = 32'h8;

  localparam bit [31:0] STATUS_INIT_DONE = 32'h1;
  localparam bit [31:0] STATUS_ENABLED = 32'h2;
  localparam bit [31:0] STATUS_IDLE = 32'h4;
  localparam bit [31:0] STATUS_DRAIN_DONE = 32'h8;
  localparam int unsigned STATUS_TABLE0_LSB = 4;
  localparam int unsigned STATUS_REFUSE_LSB = 8;

  localparam int unsigned TABLE_STATE_OPEN = 0;
  localparam int unsigned TABLE_STATE_DRAINING = 1;
  localparam int unsigned TABLE_STATE_FLUSHING = 2;
  localparam int unsigned TABLE_STATE_CLEARING = 3;

  localparam int unsigned REFUSE_NONE = 0;
  localparam int unsigned REFUSE_LENGTH_ZERO = 1;
  localparam int unsigned REFUSE_LATENESS = 2;
  localparam int unsigned REFUSE_NO_SOURCE = 3;
  localparam int unsigned REFUSE_OVERFLOW = 4;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam bit [31:0] ID_VALUE = 32'h4754_5741;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam bit [31:0] PARAMS_VALUE = {8'(WAYS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS), 4'(NUM_PORTS)};

  // Counter indices
  localparam int unsigned CNT_RECORDS_PORT0 = 0;
  localparam int unsigned CNT_RECORDS_PORT1 = 1;
  localparam int unsigned CNT_EVENTS_IN = 2;
  localparam int unsigned CNT_EVENTS_COUNTED = 3;
  localparam int unsigned CNT_EVENTS_LATE = 4;
  localparam int unsigned CNT_EVENTS_EARLY = 5;
  localparam int unsigned CNT_EVENTS_SPILLED = 6;
  localparam int unsigned CNT_EVENTS_CORRECTED = 7;
  localparam int unsigned CNT_DROPPED_LATE = 8;
  localparam int unsigned CNT_DROPPED_SPILL = 9;
  localparam int unsigned CNT_REJECT_VERSION = 10;
  localparam int unsigned CNT_REJECT_TYPE = 11;
  localparam int unsigned CNT_REJECT_RESERVED = 12;
  localparam int unsigned CNT_REJECT_KEEP = 13;
  localparam int unsigned CNT_WM_IGNORED = 14;
  localparam int unsigned CNT_WM_REGRESSED = 15;
  localparam int unsigned CNT_WM_ACCEPTED = 16;
  localparam int unsigned CNT_WINDOWS_CLOSED = 17;
  localparam int unsigned CNT_FORCE_CLOSES = 18;
  localparam int unsigned CNT_SKIP_AHEADS = 19;
  localparam int unsigned CNT_BACKPRESSURE_PORT0 = 20;
  localparam int unsigned CNT_BACKPRESSURE_PORT1 = 21;
  localparam int unsigned CNT_RESULT_RECORDS = 22;
  localparam int unsigned CNT_CORRECTION_RECORDS = 23;

  // Key distributions
  localparam int unsigned KEYS_UNIFORM = 0;
  localparam int unsigned KEYS_ZIPF = 1;
  localparam int unsigned KEYS_SEQUENCE = 2;

  // Event status in the model
  localparam byte STATUS_PENDING = 0;
  localparam byte STATUS_LATE = 1;
  localparam byte STATUS_EARLY = 2;

  typedef longint unsigned counters_t[NUM_COUNTERS];

  // Error reporting
  int unsigned error_count = 0;
  int unsigned error_print_limit = 40;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $error("%s", message);
    else if (error_count == error_print_limit + 1) $display("further errors are counted but not printed");
  endfunction

  function automatic string counter_name(int unsigned index);
    case (index)
      CNT_RECORDS_PORT0: return "RECORDS_PORT0";
      CNT_RECORDS_PORT1: return "RECORDS_PORT1";
      CNT_EVENTS_IN: return "EVENTS_IN";
      CNT_EVENTS_COUNTED: return "EVENTS_COUNTED";
      CNT_EVENTS_LATE: return "EVENTS_LATE";
      CNT_EVENTS_EARLY: return "EVENTS_EARLY";
      CNT_EVENTS_SPILLED: return "EVENTS_SPILLED";
      CNT_EVENTS_CORRECTED: return "EVENTS_CORRECTED";
      CNT_DROPPED_LATE: return "DROPPED_LATE";
      CNT_DROPPED_SPILL: return "DROPPED_SPILL";
      CNT_REJECT_VERSION: return "REJECT_VERSION";
      CNT_REJECT_TYPE: return "REJECT_TYPE";
      CNT_REJECT_RESERVED: return "REJECT_RESERVED";
      CNT_REJECT_KEEP: return "REJECT_KEEP";
      CNT_WM_IGNORED: return "WM_IGNORED";
      CNT_WM_REGRESSED: return "WM_REGRESSED";
      CNT_WM_ACCEPTED: return "WM_ACCEPTED";
      CNT_WINDOWS_CLOSED: return "WINDOWS_CLOSED";
      CNT_FORCE_CLOSES: return "FORCE_CLOSES";
      CNT_SKIP_AHEADS: return "SKIP_AHEADS";
      CNT_BACKPRESSURE_PORT0: return "BACKPRESSURE_PORT0";
      CNT_BACKPRESSURE_PORT1: return "BACKPRESSURE_PORT1";
      CNT_RESULT_RECORDS: return "RESULT_RECORDS";
      CNT_CORRECTION_RECORDS: return "CORRECTION_RECORDS";
      default: return "UNKNOWN";
    endcase
  endfunction

  // Key hash and its inverse
  function automatic bit [31:0] key_hash(bit [31:0] key);
    bit [31:0] hash;
    hash = key ^ (key >> 16);
    hash = hash * 32'h85EB_CA6B;
    hash = hash ^ (hash >> 13);
    hash = hash * 32'hC2B2_AE35;
    hash = hash ^ (hash >> 16);
    return hash;
  endfunction

  // Invert an odd multiplier modulo 2^32 by Newton steps
  function automatic bit [31:0] odd_inverse(bit [31:0] value);
    bit [31:0] inverse = value;
    for (int step = 0; step < 5; step++) inverse = inverse * (32'd2 - value * inverse);
    return inverse;
  endfunction

  function automatic bit [31:0] key_from_hash(bit [31:0] hash);
    bit [31:0] value = hash;
    value = value ^ (value >> 16);
    value = value * odd_inverse(32'hC2B2_AE35);
    value = value ^ (value >> 13) ^ (value >> 26);
    value = value * odd_inverse(32'h85EB_CA6B);
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic int unsigned bank_of(bit [31:0] key);
    bit [31:0] hash = key_hash(key);
    return hash[1:0];
  endfunction

  function automatic int unsigned bucket0_of(bit [31:0] key);
    bit [31:0] hash = key_hash(key);
    return hash[9:2];
  endfunction

  function automatic int unsigned bucket1_of(bit [31:0] key);
    bit [31:0] hash = key_hash(key);
    return hash[17:10];
  endfunction

  // Input record layout
  function automatic bit [RECORD_W-1:0] make_record(int unsigned record_type, int unsigned source, bit [31:0] ad,
                                                     longint unsigned time_ms, bit [31:0] cost);
    bit [RECORD_W-1:0] record = '0;
    record[7:0] = RECORD_VERSION_1;
    record[15:8] = 8'(record_type);
    record[31:16] = 16'(source);
    record[63:32] = ad;
    record[111:64] = 48'(time_ms);
    record[159:128] = cost;
    return record;
  endfunction

  function automatic bit [RECORD_W-1:0] make_event(int unsigned record_type, int unsigned source, bit [31:0] ad,
                                                    longint unsigned time_ms, bit [31:0] cost);
    return make_record(record_type, source, ad, time_ms, cost);
  endfunction

  function automatic bit [RECORD_W-1:0] make_watermark(int unsigned source, longint unsigned watermark);
    return make_record(TYPE_WATERMARK, source, $urandom, watermark, $urandom);
  endfunction

  // Version 2 keeps every field of version 1 and adds the campaign (bytes 20-21) and the user (bytes 24-31).
  // Bytes 22-23 stay reserved.
  function automatic bit [RECORD_W-1:0] with_version2(bit [RECORD_W-1:0] record, bit [15:0] campaign,
                                                       bit [63:0] user);
    record[7:0] = RECORD_VERSION_2;
    record[175:160] = campaign;
    record[191:176] = '0;
    record[255:192] = user;
    return record;
  endfunction

  // Random campaign, and a user that is never zero so that the record is a reserved fault as version 1
  function automatic bit [RECORD_W-1:0] random_version2(bit [RECORD_W-1:0] record);
    bit [63:0] user = {$urandom, $urandom};
    if (user == '0) user = 64'h1;
    return with_version2(record, 16'($urandom), user);
  endfunction

  // Reserved bytes of a record: 14-15 in both versions, 20-31 in version 1 and 22-23 in version 2
  function automatic bit reserved_clear(bit [RECORD_W-1:0] record);
    if (record[127:112] != '0) return 0;
    if (record[7:0] == RECORD_VERSION_2) return record[191:176] == '0;
    return record[255:160] == '0;
  endfunction

  // Output record fields
  typedef struct {
    int unsigned kind;
    int unsigned flags;
    int unsigned source;
    bit [31:0] window;
    bit [31:0] ad;
    longint unsigned impressions;
    longint unsigned clicks;
    longint unsigned cost;
    longint unsigned time_field;
  } out_record_t;

  function automatic out_record_t decode_output(bit [RECORD_W-1:0] data);
    out_record_t record;
    record.kind = data[7:0];
    record.flags = data[15:8];
    record.source = data[31:16];
    record.window = data[63:32];
    record.ad = data[95:64];
    record.impressions = data[127:96];
    record.clicks = data[159:128];
    record.cost = data[207:160];
    record.time_field = data[255:208];
    return record;
  endfunction

  // Accepted event as the model keeps it
  typedef struct {
    longint unsigned cycle;
    int unsigned port;
    int unsigned lane;
    int unsigned record_type;
    int unsigned source;
    bit [31:0] ad;
    longint unsigned time_ms;
    longint unsigned cost;
    longint window;
    byte status;
  } event_t;

  // Sums per window and ad ID
  typedef struct {
    longint unsigned impressions;
    longint unsigned clicks;
    longint unsigned cost;
    int unsigned results;
    int unsigned result_flags;
    longint unsigned result_impressions;
    longint unsigned result_clicks;
    longint unsigned result_cost;
    longint unsigned fix_impressions;
    longint unsigned fix_clicks;
    longint unsigned fix_cost;
    longint unsigned spill_events;
  } tally_t;

  function automatic longint unsigned tally_key(longint window, bit [31:0] ad);
    bit [63:0] key;
    key[63:32] = window[31:0];
    key[31:0] = ad;
    return key;
  endfunction

  function automatic real uniform_real();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic bit roll_ppm(int unsigned ppm);
    if (ppm == 0) return 0;
    return $urandom_range(999_999) < ppm;
  endfunction

  // Configuration as software writes it
  class gtw_config;
    longint unsigned window_len = 1000;
    longint unsigned origin = 0;
    longint unsigned lateness = 0;
    int unsigned tick_period = 'h1000;
    int unsigned idle_timeout = 'h100;
    bit [63:0] source_enable = '1;

    function longint window_of(longint unsigned time_ms);
      if (time_ms >= origin) return longint'((time_ms - origin) / window_len);
      return -longint'((origin - time_ms + window_len - 1) / window_len);
    endfunction

    function longint unsigned start_of(longint window);
      if (window < 0) return origin - longint'(-window) * window_len;
      return origin + longint'(window) * window_len;
    endfunction

    function bit source_enabled(int unsigned source);
      if (source >= NUM_SOURCES) return 0;
      return source_enable[source];
    endfunction
  endclass

  // Traffic that the ingest sources draw beats from
  virtual class gtw_traffic;
    pure virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                        output bit [KEEP_W-1:0] keep);
    pure virtual function bit finished();
  endclass

  // Beats written out by a directed test
  class gtw_script_traffic extends gtw_traffic;
    bit [BEAT_W-1:0] beat_data[NUM_PORTS][$];
    bit [KEEP_W-1:0] beat_keep[NUM_PORTS][$];

    function void push_beat(int unsigned port, bit [BEAT_W-1:0] data, bit [KEEP_W-1:0] keep);
      beat_data[port].push_back(data);
      beat_keep[port].push_back(keep);
    endfunction

    function void push_pair(int unsigned port, bit [RECORD_W-1:0] record0, bit [RECORD_W-1:0] record1,
                            bit [RECORD_KEEP_W-1:0] keep0 = '1, bit [RECORD_KEEP_W-1:0] keep1 = '1);
      push_beat(port, {record1, record0}, {keep1, keep0});
    endfunction

    // Pair the records in random order, two per beat on a random port. An odd record goes with an absent half.
    function void push_shuffled(bit [RECORD_W-1:0] records[$], bit [RECORD_KEEP_W-1:0] keeps[$]);
      int unsigned order[$];
      foreach (records[index]) order.push_back(index);
      order.shuffle();
      while (order.size() >= 2) begin
        int unsigned first = order.pop_front();
        int unsigned second = order.pop_front();
        push_pair($urandom_range(1), records[first], records[second], keeps[first], keeps[second]);
      end
      if (order.size() == 1)
        push_pair($urandom_range(1), records[order[0]], {8{$urandom}}, keeps[order[0]], '0);
    endfunction

    // Put one record on a lane with the other half of the beat absent
    function void push_lane(int unsigned lane, bit [RECORD_W-1:0] record);
      bit [RECORD_W-1:0] filler = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (lane % 2 == 0) push_pair(lane / 2, record, filler, '1, '0);
      else push_pair(lane / 2, filler, record, '0, '1);
    endfunction

    virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                   output bit [KEEP_W-1:0] keep);
      data = '0;
      keep = '0;
      if (beat_data[port].size() == 0) return 0;
      data = beat_data[port].pop_front();
      keep = beat_keep[port].pop_front();
      return 1;
    endfunction

    virtual function bit finished();
      return beat_data[0].size() == 0 && beat_data[1].size() == 0;
    endfunction
  endclass

  // Reasons of rejection, in the order of the checks
  localparam int unsigned REASON_KEEP = 0;
  localparam int unsigned REASON_VERSION = 1;
  localparam int unsigned REASON_TYPE = 2;
  localparam int unsigned REASON_RESERVED = 3;
  localparam int unsigned NUM_REASONS = 4;

  // Records that the checks must reject, each counted under the reason it must land in
  class gtw_reject_set;
    bit [RECORD_W-1:0] records[$];
    bit [RECORD_KEEP_W-1:0] keeps[$];
    longint unsigned count[NUM_REASONS];

    function void add(bit [RECORD_W-1:0] record, int unsigned reason, bit [RECORD_KEEP_W-1:0] keep = '1);
      records.push_back(record);
      keeps.push_back(keep);
      count[reason]++;
    endfunction

    function longint unsigned total();
      return count.sum();
    endfunction

    static function bit [7:0] nonzero_byte();
      return 8'($urandom_range(255, 1));
    endfunction

    static function bit [RECORD_W-1:0] random_event(longint unsigned time_ms);
      return make_event($urandom_range(TYPE_CLICK, TYPE_IMPRESSION), $urandom_range(15), $urandom, time_ms, $urandom);
    endfunction

    // One set of rejects around an event time. Its watermarks for sources 0 to sources-1 carry
    // high_watermark, so a window closes if one of them is taken.
    function void build(longint unsigned time_ms, longint unsigned high_watermark, int unsigned sources);
      bit [RECORD_W-1:0] record;
      bit [7:0] bad_versions[3] = '{8'd0, 8'd3, 8'd255};

      // Version 2 with a nonzero byte 22 or 23
      for (int unsigned index = 0; index < 16; index++) begin
        record = random_version2(random_event(time_ms));
        record[8 * (22 + index % 2) +: 8] = nonzero_byte();
        add(record, REASON_RESERVED);
      end

      // Version 1 with a nonzero byte in 20 to 31, each byte once, and with the fields of version 2
      for (int unsigned byte_index = 20; byte_index < 32; byte_index++) begin
        record = random_event(time_ms);
        record[8 * byte_index +: 8] = nonzero_byte();
        add(record, REASON_RESERVED);
      end
      for (int unsigned index = 0; index < 4; index++) begin
        record = random_version2(random_event(time_ms));
        record[7:0] = RECORD_VERSION_1;
        add(record, REASON_RESERVED);
      end

      // Bytes 14 and 15 in both versions
      for (int unsigned index = 0; index < 4; index++) begin
        record = random_event(time_ms);
        if (index >= 2) record = random_version2(record);
        record[8 * (14 + index % 2) +: 8] = nonzero_byte();
        add(record, REASON_RESERVED);
      end

      // Versions 0, 3 and 255, half of them with the fields of version 2
      foreach (bad_versions[position]) begin
        for (int unsigned index = 0; index < 4; index++) begin
          record = random_event(time_ms);
          if (index % 2 == 1) record = random_version2(record);
          record[7:0] = bad_versions[position];
          add(record, REASON_VERSION);
        end
      end

      // Records with two faults count under the first check that fails
      record = random_event(time_ms);
      record[7:0] = 8'd3;
      record[15:8] = 8'd9;
      add(record, REASON_VERSION);
      record = random_event(time_ms);
      record[7:0] = 8'd255;
      record[8 * 14 +: 8] = nonzero_byte();
      add(record, REASON_VERSION);
      record = random_version2(random_event(time_ms));
      record[15:8] = 8'd0;
      record[8 * 22 +: 8] = nonzero_byte();
      add(record, REASON_TYPE);
      record = random_event(time_ms);
      record[15:8] = 8'd4;
      record[8 * 30 +: 8] = nonzero_byte();
      add(record, REASON_TYPE);
      record = random_event(time_ms);
      record[7:0] = 8'd3;
      add(record, REASON_KEEP, 32'h0000_FFFF);
      record = random_version2(random_event(time_ms));
      record[8 * 23 +: 8] = nonzero_byte();
      add(record, REASON_KEEP, 32'hFFFF_FFFE);

      // Watermarks with a reserved byte set, which must not close a window
      for (int unsigned source = 0; source < sources; source++) begin
        record = random_version2(make_watermark(source, high_watermark));
        record[8 * (22 + source % 2) +: 8] = nonzero_byte();
        add(record, REASON_RESERVED);
        record = make_watermark(source, high_watermark);
        record[8 * $urandom_range(31, 20) +: 8] = nonzero_byte();
        add(record, REASON_RESERVED);
      end
    endfunction
  endclass

  // Event stream in time order with periodic watermarks and injected faults
  class gtw_stream_traffic extends gtw_traffic;
    longint unsigned events_left = 0;
    longint unsigned events_made = 0;
    int unsigned key_mode = KEYS_UNIFORM;
    bit [31:0] keys[$];
    real zipf_cdf[$];
    int unsigned sequence_position = 0;

    // Event time is time_base plus rate ms per cycle since cycle_base, less a random jitter
    longint unsigned time_base = 0;
    longint unsigned cycle_base = 0;
    longint unsigned rate = 1;
    longint unsigned jitter = 0;
    longint unsigned time_spread = 0;

    // Watermarks from sources 0 to wm_sources-1, source s on lane s mod 4
    bit wm_enabled = 0;
    int unsigned wm_sources = 0;
    longint unsigned wm_interval = 256;
    longint unsigned wm_lag = 0;
    longint unsigned wm_next[NUM_SOURCES];
    longint unsigned wm_skew[NUM_SOURCES];
    longint unsigned wm_stop[NUM_SOURCES];
    longint unsigned wm_resume[NUM_SOURCES];

    // Content
    int unsigned event_sources = 16;
    int unsigned click_ppm = 100_000;
    bit cost_max = 0;
    int unsigned absent_ppm = 0;
    int unsigned keep_fault_ppm = 0;
    int unsigned version_fault_ppm = 0;
    int unsigned type_fault_ppm = 0;
    int unsigned reserved_fault_ppm = 0;
    int unsigned version2_ppm = 0;
    longint unsigned version2_made[NUM_PORTS];
    int unsigned late_ppm = 0;
    int unsigned early_ppm = 0;
    longint unsigned late_offset = 0;
    longint unsigned early_offset = 0;

    function void start_watermarks(int unsigned sources, longint unsigned interval, longint unsigned first_cycle);
      wm_enabled = 1;
      wm_sources = sources;
      wm_interval = interval;
      foreach (wm_next[source]) begin
        wm_next[source] = first_cycle;
        wm_skew[source] = 0;
        wm_stop[source] = '1;
        wm_resume[source] = '1;
      end
    endfunction

    function void make_zipf(real exponent);
      real total = 0.0;
      zipf_cdf.delete();
      for (int rank = 0; rank < keys.size(); rank++) begin
        total += 1.0 / $pow(real'(rank + 1), exponent);
        zipf_cdf.push_back(total);
      end
      foreach (zipf_cdf[rank]) zipf_cdf[rank] = zipf_cdf[rank] / total;
      key_mode = KEYS_ZIPF;
    endfunction

    virtual function bit [31:0] pick_key(longint unsigned cycle);
      case (key_mode)
        KEYS_ZIPF: begin
          real draw = uniform_real();
          int low = 0;
          int high = zipf_cdf.size() - 1;
          while (low < high) begin
            int middle = (low + high) / 2;
            if (zipf_cdf[middle] < draw) low = middle + 1;
            else high = middle;
          end
          return keys[low];
        end
        KEYS_SEQUENCE: begin
          bit [31:0] key = keys[sequence_position];
          sequence_position = (sequence_position + 1) % keys.size();
          return key;
        end
        default: return keys[$urandom_range(keys.size() - 1)];
      endcase
    endfunction

    virtual function longint unsigned stream_time(longint unsigned cycle);
      longint unsigned now = time_base;
      if (cycle > cycle_base) now += (cycle - cycle_base) * rate;
      return now;
    endfunction

    virtual function longint unsigned event_time(longint unsigned cycle);
      longint unsigned now = stream_time(cycle);
      if (time_spread != 0) now += $urandom_range(32'(time_spread - 1));
      if (jitter != 0) begin
        longint unsigned back = $urandom_range(32'(jitter));
        now = (now > back) ? now - back : 0;
      end
      return now;
    endfunction

    function longint unsigned watermark_value(longint unsigned cycle, int unsigned source = 0);
      longint unsigned now = stream_time(cycle);
      longint unsigned back = jitter + wm_lag + wm_skew[source] + 1;
      return (now > back) ? now - back : 0;
    endfunction

    virtual function void make_half(int unsigned lane, longint unsigned cycle, output bit [RECORD_W-1:0] record,
                                    output bit [RECORD_KEEP_W-1:0] keep);
      bit [31:0] ad;
      longint unsigned time_ms;
      int unsigned record_type;

      // Send a watermark that is due on this lane
      record = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      keep = '0;
      if (wm_enabled) begin
        for (int unsigned source = lane; source < wm_sources; source += NUM_LANES) begin
          if (wm_next[source] <= cycle) begin
            wm_next[source] += wm_interval;
            if (cycle >= wm_stop[source] && cycle < wm_resume[source]) continue;
            record = make_watermark(source, watermark_value(cycle, source));
            if (roll_ppm(version2_ppm)) begin
              record = random_version2(record);
              version2_made[lane / 2]++;
            end
            keep = '1;
            return;
          end
        end
      end
      if (events_left == 0 || roll_ppm(absent_ppm)) return;

      // Build one event
      record_type = roll_ppm(click_ppm) ? TYPE_CLICK : TYPE_IMPRESSION;
      time_ms = event_time(cycle);
      if (roll_ppm(late_ppm) && time_ms > late_offset) time_ms -= late_offset;
      else if (roll_ppm(early_ppm)) time_ms += early_offset;
      ad = pick_key(cycle);
      record = make_event(record_type, $urandom_range(event_sources - 1), ad, time_ms,
                          cost_max ? 32'hFFFF_FFFF : $urandom);
      if (roll_ppm(version2_ppm)) record = random_version2(record);
      keep = '1;

      // Inject faults that make the record a reject
      if (roll_ppm(keep_fault_ppm)) begin
        do keep = $urandom; while (keep == '0 || keep == '1);
      end else if (roll_ppm(version_fault_ppm)) begin
        do record[7:0] = $urandom; while (record[7:0] inside {RECORD_VERSION_1, RECORD_VERSION_2});
      end else if (roll_ppm(type_fault_ppm)) begin
        do record[15:8] = $urandom; while (record[15:8] inside {8'd1, 8'd2, 8'd3});
      end else if (roll_ppm(reserved_fault_ppm)) begin
        int unsigned byte_index;
        if (record[7:0] == RECORD_VERSION_2) begin
          byte_index = $urandom_range(3);
          byte_index = (byte_index < 2) ? 14 + byte_index : 20 + byte_index;
        end else begin
          byte_index = $urandom_range(13);
          byte_index = (byte_index < 2) ? 14 + byte_index : 18 + byte_index;
        end
        record[8*byte_index +: 8] = 8'($urandom_range(255, 1));
      end else begin
        events_left--;
        events_made++;
        if (record[7:0] == RECORD_VERSION_2) version2_made[lane / 2]++;
      end
    endfunction

    virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                   output bit [KEEP_W-1:0] keep);
      bit [RECORD_W-1:0] record;
      bit [RECORD_KEEP_W-1:0] half_keep;
      data = '0;
      keep = '0;
      if (finished()) return 0;
      for (int unsigned half = 0; half < 2; half++) begin
        make_half(2 * port + half, cycle, record, half_keep);
        data[RECORD_W*half +: RECORD_W] = record;
        keep[RECORD_KEEP_W*half +: RECORD_KEEP_W] = half_keep;
      end
      return 1;
    endfunction

    virtual function bit finished();
      return events_left == 0;
    endfunction
  endclass

  // Reference model of the block at transaction level
  class gtw_model;
    gtw_config cfg;
    int file_handle = 0;
    bit log_records = 0;
    int unsigned run_index = 0;
    bit active = 0;
    longint unsigned run_cycle = 0;
    longint unsigned last_cycle = 0;

    // Expected counters from the accepted records
    longint unsigned records_port[NUM_PORTS];
    longint unsigned events_in;
    longint unsigned reject_version;
    longint unsigned reject_type;
    longint unsigned reject_reserved;
    longint unsigned reject_keep;
    longint unsigned wm_ignored;
    longint unsigned wm_regressed;
    longint unsigned wm_accepted;

    // Watermark tracker bound
    longint unsigned stored[NUM_SOURCES];
    longint unsigned wm_cycle[NUM_SOURCES];
    longint unsigned eff_hi;
    longint unsigned eff_read;

    // Window bounds: hi_time[w] is the first cycle the rule allowed window w to be current,
    // lo_time[w] the first cycle the output proved it current
    longint cur_hi;
    longint cur_lo;

    // Highest window that the close rule alone let be current, and where the last drain left the block
    longint rule_hi;
    longint drained_at;
    longint unsigned hi_time[$];
    longint unsigned lo_time[$];
    longint covered_upto;

    // Port stalls, cumulative per cycle since the run started
    int unsigned stall_count[NUM_PORTS][$];

    // Events and their sums
    event_t events[$];
    int unsigned match_index[longint unsigned][$];
    tally_t tally[longint unsigned];
    longint unsigned window_results[longint];
    longint unsigned window_spill_events[longint];
    longint unsigned window_end_spilled[longint];
    longint unsigned window_end_cycle[longint];
    longint unsigned window_end_beat[longint];
    longint last_read_window;
    longint unsigned close_latency_max;
    int unsigned bucket_keys[longint unsigned];
    int unsigned spilled_keys[longint unsigned];

    // Observed output
    longint unsigned out_results;
    longint unsigned out_corrections;
    longint unsigned out_result_events;
    longint unsigned out_correction_events;
    longint unsigned out_late_events;
    longint unsigned out_early_events;
    longint unsigned out_spill_events;
    longint unsigned out_window_ends;
    longint unsigned out_beats;
    longint unsigned side_out_cycles[$];

    // Flush of each table seen under way by a STATUS read, and the output count when it next read open
    longint flush_seen_window[2];
    bit flush_open_seen[2];
    longint unsigned flush_open_beats[2];
    longint unsigned out_skips;
    longint unsigned out_spilled_keys;
    bit saturated;

    // Set by a test whose events can wait in a lane behind a held event without stopping the port. Such an event is
    // classified when it leaves the lane, so a late correction is not judged against the close latency.
    bit lane_waits = 0;

    function new();
      cfg = new();
    endfunction

    function void open_log(string path);
      file_handle = $fopen(path, "w");
      if (file_handle == 0) tb_error($sformatf("cannot open the event file %s", path));
    endfunction

    function void close_log();
      if (file_handle != 0) $fclose(file_handle);
      file_handle = 0;
    endfunction

    // Start a run as an enable from idle does
    function void start_run(gtw_config config_in, longint unsigned cycle);
      cfg = config_in;
      active = 1;
      run_index++;
      run_cycle = cycle;
      last_cycle = cycle;
      foreach (records_port[port]) records_port[port] = 0;
      events_in = 0;
      reject_version = 0;
      reject_type = 0;
      reject_reserved = 0;
      reject_keep = 0;
      wm_ignored = 0;
      wm_regressed = 0;
      wm_accepted = 0;
      foreach (stored[source]) begin
        stored[source] = 0;
        wm_cycle[source] = cycle;
      end
      eff_hi = 0;
      eff_read = 0;
      cur_hi = 0;
      cur_lo = 0;
      rule_hi = 0;
      drained_at = 0;
      hi_time.delete();
      lo_time.delete();
      hi_time.push_back(cycle);
      lo_time.push_back(cycle);
      covered_upto = 0;
      foreach (stall_count[port]) stall_count[port].delete();
      events.delete();
      match_index.delete();
      tally.delete();
      window_results.delete();
      window_spill_events.delete();
      window_end_spilled.delete();
      window_end_cycle.delete();
      window_end_beat.delete();
      last_read_window = 0;
      close_latency_max = 0;
      bucket_keys.delete();
      spilled_keys.delete();
      out_results = 0;
      out_corrections = 0;
      out_result_events = 0;
      out_correction_events = 0;
      out_late_events = 0;
      out_early_events = 0;
      out_spill_events = 0;
      out_window_ends = 0;
      out_beats = 0;
      side_out_cycles.delete();
      foreach (flush_seen_window[parity]) begin
        flush_seen_window[parity] = -1;
        flush_open_seen[parity] = 0;
        flush_open_beats[parity] = 0;
      end
      out_skips = 0;
      out_spilled_keys = 0;
      saturated = 0;
      if (file_handle != 0)
        $fdisplay(file_handle, "C %0d %0d %0d %0d", run_index, cfg.origin, cfg.window_len, cfg.lateness);
    endfunction

    // A reset ends the run without results
    function void abort_run();
      if (active && file_handle != 0) $fdisplay(file_handle, "A %0d", run_index);
      active = 0;
    endfunction

    // Window bounds
    function void raise_hi(longint window, longint unsigned cycle);
      while (cur_hi < window) begin
        cur_hi++;
        hi_time.push_back(cycle);
      end
    endfunction

    function void raise_rule(longint window, longint unsigned cycle);
      if (window > rule_hi) rule_hi = window;
      raise_hi(window, cycle);
    endfunction

    function void raise_lo(longint window, longint unsigned cycle);
      while (cur_lo < window) begin
        cur_lo++;
        lo_time.push_back(cycle);
      end
      if (cur_lo > cur_hi)
        tb_error($sformatf("cycle %0d: window %0d is current before the close rule allowed it (bound %0d)",
                           cycle, cur_lo, cur_hi));
    endfunction

    function longint window_at(longint unsigned times[$], longint unsigned cycle);
      int low = 0;
      int high = times.size() - 1;
      if (times.size() == 0 || times[0] > cycle) return 0;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (times[middle] <= cycle) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    function longint hi_at(longint unsigned cycle);
      return window_at(hi_time, cycle);
    endfunction

    function longint lo_at(longint unsigned cycle);
      return window_at(lo_time, cycle);
    endfunction

    function bit stalled_between(int unsigned port, longint unsigned first, longint unsigned last);
      longint index_first;
      longint index_last;
      int unsigned count_first;
      int unsigned count_last;
      if (stall_count[port].size() == 0) return 0;
      index_first = longint'(first) - longint'(run_cycle) - 1;
      index_last = longint'(last) - longint'(run_cycle);
      if (index_last >= stall_count[port].size()) index_last = stall_count[port].size() - 1;
      count_first = (index_first < 0) ? 0 : stall_count[port][index_first];
      count_last = (index_last < 0) ? 0 : stall_count[port][index_last];
      return count_last != count_first;
    endfunction

    // Effective watermark upper bound
    function bit maybe_idle(int unsigned source, longint unsigned cycle);
      if (cfg.idle_timeout == 0 || cfg.tick_period == 0) return 0;
      return cycle - wm_cycle[source] >= longint'(cfg.idle_timeout - 1) * cfg.tick_period;
    endfunction

    function void update_eff(longint unsigned cycle);
      bit any_sure = 0;
      bit any_maybe = 0;
      longint unsigned sure_min = '1;
      longint unsigned maybe_max = 0;
      longint unsigned candidate;
      for (int unsigned source = 0; source < NUM_SOURCES; source++) begin
        if (!cfg.source_enabled(source)) continue;
        if (maybe_idle(source, cycle)) begin
          any_maybe = 1;
          if (stored[source] > maybe_max) maybe_max = stored[source];
        end else begin
          any_sure = 1;
          if (stored[source] < sure_min) sure_min = stored[source];
        end
      end
      if (any_sure) candidate = sure_min;
      else if (any_maybe) candidate = maybe_max;
      else candidate = eff_hi;
      if (candidate > eff_hi) eff_hi = candidate;
      if (eff_hi >= cfg.origin + cfg.lateness) raise_rule(cfg.window_of(eff_hi - cfg.lateness), cycle);
    endfunction

    // Called once per cycle with the ports' TREADY state
    function void note_cycle(longint unsigned cycle, bit stall0, bit stall1);
      int unsigned previous0;
      int unsigned previous1;
      if (!active) return;
      previous0 = (stall_count[0].size() == 0) ? 0 : stall_count[0][$];
      previous1 = (stall_count[1].size() == 0) ? 0 : stall_count[1][$];
      while (run_cycle + stall_count[0].size() < cycle) begin
        stall_count[0].push_back(previous0);
        stall_count[1].push_back(previous1);
      end
      stall_count[0].push_back(previous0 + stall0);
      stall_count[1].push_back(previous1 + stall1);
      last_cycle = cycle;
      if (cfg.idle_timeout != 0 && cycle % 64 == 0) update_eff(cycle);
    endfunction

    function void note_drain(longint unsigned cycle);
      raise_hi(cur_hi + 2, cycle);
    endfunction

    // CUR_WINDOW read after DRAIN_DONE with the output quiet. The drain closes the current window as long as
    // it or the next one holds data, records released by a close included, so it stops at the window after the
    // last one with data. With no data left open it closes nothing, and the block stays where the close rule
    // or the previous drain left it.
    function void check_drained(longint window, string label);
      longint last_data = -1;

      // Windows with results or spills
      foreach (tally[key]) begin
        bit [63:0] key_bits = key;
        longint data_window = longint'($signed(key_bits[63:32]));
        if ((tally[key].results > 0 || tally[key].spill_events > 0) && data_window > last_data)
          last_data = data_window;
      end

      // Events with no correction that could be neither late nor early, including those that never came out
      foreach (events[index]) begin
        event_t item = events[index];
        if (item.status == STATUS_PENDING && item.window >= rule_hi && item.window <= lo_at(item.cycle) + 2 &&
            item.window > last_data)
          last_data = item.window;
      end
      if (window != covered_upto)
        tb_error($sformatf("%s: CUR_WINDOW reads %0d after the drain, the window-end records cover up to %0d", label,
                           window, covered_upto));
      if (window <= last_data)
        tb_error($sformatf("%s: CUR_WINDOW reads %0d after the drain, window %0d holds data", label, window,
                           last_data));
      else if (window > last_data + 1 && window > rule_hi && window > drained_at)
        tb_error($sformatf("%s: the drain left window %0d current, past %0d after the last data and past %0d of the close rule",
                           label, window, last_data + 1, rule_hi > drained_at ? rule_hi : drained_at));
      drained_at = window;
    endfunction

    function void note_cur_window(longint unsigned cycle, longint window);
      if (window > cur_hi) tb_error($sformatf("CUR_WINDOW reads %0d, above the bound %0d that the close rule allows",
                                              window, cur_hi));
      raise_lo(window, cycle);
    endfunction

    // A window read as current at a cycle must not have outstayed the close latency: the rule let it
    // close at hi_time, and the flush of the window before it had ended when its window-end came out.
    // Closes whose rule time falls between skip_from and skip_to are not judged.
    function void check_close_due(longint unsigned cycle, longint window, longint unsigned skip_from,
                                  longint unsigned skip_to, longint unsigned slack);
      longint unsigned due;

      // Measure the latency of the closes seen since the last read
      for (longint closed = last_read_window; closed < window; closed++) begin
        if (closed + 1 > cur_hi || (closed >= 1 && !window_end_cycle.exists(closed - 1))) continue;
        due = hi_time[closed + 1];
        if (closed >= 1 && window_end_cycle[closed - 1] > due) due = window_end_cycle[closed - 1];
        if ((due < skip_from || due > skip_to) && cycle - due > close_latency_max) close_latency_max = cycle - due;
      end
      if (window > last_read_window) last_read_window = window;

      if (window + 1 > cur_hi) return;
      due = hi_time[window + 1];
      if (window >= 1) begin
        if (!window_end_cycle.exists(window - 1)) return;
        if (window_end_cycle[window - 1] > due) due = window_end_cycle[window - 1];
      end
      if (due >= skip_from && due <= skip_to) return;
      if (cycle > due + CLOSE_LATENCY + slack && !stalled_between(0, due, cycle) && !stalled_between(1, due, cycle))
        tb_error($sformatf("cycle %0d: window %0d is still current, although the rule let it close at cycle %0d",
                           cycle, window, due));
    endfunction

    function void note_eff_wm(longint unsigned cycle, longint unsigned value);
      if (value > eff_hi)
        tb_error($sformatf("EFF_WM reads %0d, above the minimum %0d of the enabled active sources", value, eff_hi));
      if (value < eff_read) tb_error($sformatf("EFF_WM fell from %0d to %0d", eff_read, value));
      eff_read = value;
    endfunction

    // STATUS read during a run: the flush of one window at a time, IDLE only with both tables open, and a
    // table read open only once the window-end record of its flush is within two records of the port.
    // covered_at_start is covered_upto when the read was issued.
    function void note_status(longint unsigned cycle, bit [31:0] status, longint covered_at_start);
      int unsigned state[2];
      for (int unsigned parity = 0; parity < 2; parity++) begin
        state[parity] = status[STATUS_TABLE0_LSB + 2 * parity +: 2];
        if (state[parity] == TABLE_STATE_CLEARING)
          tb_error($sformatf("cycle %0d: table %0d reads clearing during a run (STATUS %h)", cycle, parity, status));
      end
      if (state[0] inside {TABLE_STATE_DRAINING, TABLE_STATE_FLUSHING} &&
          state[1] inside {TABLE_STATE_DRAINING, TABLE_STATE_FLUSHING})
        tb_error($sformatf("cycle %0d: both tables read draining or flushing (STATUS %h)", cycle, status));
      if ((status & STATUS_IDLE) != 0 && (state[0] != TABLE_STATE_OPEN || state[1] != TABLE_STATE_OPEN))
        tb_error($sformatf("cycle %0d: STATUS reads idle with a table not open (STATUS %h)", cycle, status));

      // Name the window of a flush under way only where one window of the parity can be it. It has closed,
      // so it lies below cur_hi, and its window-end record had not left the port when the read was issued.
      for (int unsigned parity = 0; parity < 2; parity++) begin
        longint first = covered_at_start;
        if ((first & 1) != longint'(parity)) first++;
        if (state[parity] inside {TABLE_STATE_DRAINING, TABLE_STATE_FLUSHING}) begin
          if (first < cur_hi && first + 2 >= cur_hi && first >= covered_upto) begin
            if (flush_seen_window[parity] == first && flush_open_seen[parity])
              tb_error($sformatf("cycle %0d: table %0d reads busy again after the flush of window %0d ended",
                                 cycle, parity, first));
            flush_seen_window[parity] = first;
            flush_open_seen[parity] = 0;
          end
        end else if (state[parity] == TABLE_STATE_OPEN && flush_seen_window[parity] >= 0 && !flush_open_seen[parity])
        begin
          flush_open_seen[parity] = 1;
          flush_open_beats[parity] = out_beats;
        end
      end
    endfunction

    // Window-end record of a flush seen under way: at most two records after the table read open
    function void check_flush_end(longint unsigned cycle, longint window, longint unsigned covered);
      for (int unsigned parity = 0; parity < 2; parity++) begin
        longint seen = flush_seen_window[parity];
        if (seen < window || seen >= window + longint'(covered)) continue;
        if (flush_open_seen[parity] && out_beats > flush_open_beats[parity] + OUTPUT_STAGE)
          tb_error($sformatf("cycle %0d: window-end of window %0d is record %0d, table %0d read open after record %0d",
                             cycle, seen, out_beats, parity, flush_open_beats[parity]));
        flush_seen_window[parity] = -1;
        flush_open_seen[parity] = 0;
      end
    endfunction

    // Most late and early events waiting at once between the port and the output. The ring holds at
    // most this many, because a dropped event never enters it.
    function longint unsigned side_waiting_peak();
      longint unsigned peak = 0;
      longint unsigned accepted = 0;
      int unsigned out_index = 0;
      foreach (events[index]) begin
        if (!(events[index].status inside {STATUS_LATE, STATUS_EARLY})) continue;
        accepted++;
        while (out_index < side_out_cycles.size() && side_out_cycles[out_index] < events[index].cycle) out_index++;
        if (accepted - out_index > peak) peak = accepted - out_index;
      end
      return peak;
    endfunction

    // Accepted beat of one port
    function void accept_beat(longint unsigned cycle, int unsigned port, bit [BEAT_W-1:0] data,
                              bit [KEEP_W-1:0] keep);
      for (int unsigned half = 0; half < 2; half++)
        accept_record(cycle, port, 2 * port + half, data[RECORD_W*half +: RECORD_W],
                      keep[RECORD_KEEP_W*half +: RECORD_KEEP_W]);
    endfunction

    function void accept_record(longint unsigned cycle, int unsigned port, int unsigned lane,
                                bit [RECORD_W-1:0] data, bit [RECORD_KEEP_W-1:0] keep);
      int unsigned record_type = data[15:8];
      int unsigned source = data[31:16];
      longint unsigned time_ms = data[111:64];
      if (!active) return;
      if (keep == '0) return;
      records_port[port]++;
      if (log_records && file_handle != 0)
        $fdisplay(file_handle, "R %0d %0d %0d %h %h", cycle, port, lane, keep, data);

      // Checks in the order of the specification
      if (keep != '1) begin
        reject_keep++;
        return;
      end
      if (!(data[7:0] inside {RECORD_VERSION_1, RECORD_VERSION_2})) begin
        reject_version++;
        return;
      end
      if (!(record_type inside {TYPE_IMPRESSION, TYPE_CLICK, TYPE_WATERMARK})) begin
        reject_type++;
        return;
      end
      if (!reserved_clear(data)) begin
        reject_reserved++;
        return;
      end

      // Watermarks
      if (record_type == TYPE_WATERMARK) begin
        if (!cfg.source_enabled(source)) begin
          wm_ignored++;
          if (file_handle != 0) $fdisplay(file_handle, "M %0d %0d %0d %0d %0d ignored", cycle, port, lane, source, time_ms);
          return;
        end
        if (time_ms < stored[source]) begin
          wm_regressed++;
          if (file_handle != 0) $fdisplay(file_handle, "M %0d %0d %0d %0d %0d regressed", cycle, port, lane, source, time_ms);
          return;
        end
        wm_accepted++;
        stored[source] = time_ms;
        wm_cycle[source] = cycle;
        if (file_handle != 0) $fdisplay(file_handle, "M %0d %0d %0d %0d %0d stored", cycle, port, lane, source, time_ms);
        update_eff(cycle);
        return;
      end

      // Events
      begin
        event_t item;
        longint unsigned key;
        longint unsigned match;
        item.cycle = cycle;
        item.port = port;
        item.lane = lane;
        item.record_type = record_type;
        item.source = source;
        item.ad = data[63:32];
        item.time_ms = time_ms;
        item.cost = data[159:128];
        item.window = cfg.window_of(time_ms);
        item.status = STATUS_PENDING;
        events_in++;
        match = {item.ad, 32'(item.cost)};
        match_index[match].push_back(events.size());
        events.push_back(item);
        key = tally_key(item.window, item.ad);
        if (!tally.exists(key)) tally[key] = '{default: 0};
        if (record_type == TYPE_IMPRESSION) tally[key].impressions++;
        else tally[key].clicks++;
        tally[key].cost += item.cost;

        // A future event may force-close the window before it
        if (item.window >= 2 && item.window - 2 <= cur_hi) raise_rule(item.window - 1, cycle);
        if (file_handle != 0)
          $fdisplay(file_handle, "E %0d %0d %0d %0d %0d %0d %0d %0d", cycle, port, lane, record_type, source,
                    item.ad, time_ms, item.cost);
      end
    endfunction

    // Find the accepted event that a late or early correction carries
    function int find_event(out_record_t record, int unsigned record_type);
      longint unsigned match = {record.ad, 32'(record.cost)};
      if (!match_index.exists(match)) return -1;
      for (int position = 0; position < match_index[match].size(); position++) begin
        int unsigned index = match_index[match][position];
        if (events[index].status == STATUS_PENDING && events[index].time_ms == record.time_field &&
            events[index].source == record.source && events[index].record_type == record_type) begin
          match_index[match].delete(position);
          return index;
        end
      end
      return -1;
    endfunction

    // One output beat
    function void observe_output(longint unsigned cycle, bit [RECORD_W-1:0] data);
      out_record_t record = decode_output(data);
      longint window = longint'(signed'(record.window));
      longint unsigned key;
      if (!active) begin
        tb_error($sformatf("cycle %0d: output record of kind %0d outside a run", cycle, record.kind));
        return;
      end
      out_beats++;
      if (file_handle != 0)
        $fdisplay(file_handle, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, record.kind, record.flags,
                  record.source, window, record.ad, record.impressions, record.clicks, record.cost,
                  record.time_field);
      case (record.kind)
        KIND_RESULT: check_result(cycle, record, window);
        KIND_WINDOW_END: check_window_end(cycle, record, data, window);
        KIND_LATE, KIND_EARLY: check_correction(cycle, record);
        KIND_SPILL: check_spill(cycle, record, window);
        default: tb_error($sformatf("cycle %0d: output record of unknown kind %0d", cycle, record.kind));
      endcase
    endfunction

    function void check_result(longint unsigned cycle, out_record_t record, longint window);
      longint unsigned key = tally_key(window, record.ad);
      int unsigned expected_flags = 0;
      int unsigned bank = bank_of(record.ad);
      out_results++;
      out_result_events += record.impressions + record.clicks;
      if (record.source != 0) tb_error($sformatf("result of ad %0d has source field %0d", record.ad, record.source));
      if (record.time_field != cfg.start_of(window))
        tb_error($sformatf("result of window %0d has start %0d, expected %0d", window, record.time_field,
                           cfg.start_of(window)));
      if (record.impressions == MAX32) expected_flags |= FLAG_IMPRESSIONS_SAT;
      if (record.clicks == MAX32) expected_flags |= FLAG_CLICKS_SAT;
      if (record.cost == MAX48) expected_flags |= FLAG_COST_SAT;
      if (record.flags != expected_flags)
        tb_error($sformatf("result of ad %0d window %0d has flags %0h, expected %0h", record.ad, window, record.flags,
                           expected_flags));
      if (expected_flags != 0) saturated = 1;
      if (record.impressions + record.clicks == 0) tb_error($sformatf("result of ad %0d window %0d is empty",
                                                                      record.ad, window));

      // Order and close rule
      if (window != covered_upto)
        tb_error($sformatf("cycle %0d: result of window %0d while the window-end records cover up to %0d", cycle,
                           window, covered_upto));
      if (window + 1 > cur_hi)
        tb_error($sformatf("cycle %0d: result of window %0d before the close rule allowed its close", cycle,
                           window));
      raise_lo(window + 1, cycle);

      // Sums
      if (!tally.exists(key)) begin
        tb_error($sformatf("result of ad %0d window %0d has no accepted event", record.ad, window));
        tally[key] = '{default: 0};
      end
      tally[key].results++;
      if (tally[key].results > 1) tb_error($sformatf("second result of ad %0d window %0d", record.ad, window));
      tally[key].result_flags = record.flags;
      tally[key].result_impressions += record.impressions;
      tally[key].result_clicks += record.clicks;
      tally[key].result_cost += record.cost;
      if (!window_results.exists(window)) window_results[window] = 0;
      window_results[window]++;

      // Bucket candidates for the spill check
      begin
        longint unsigned slot0 = {window[31:0], 2'b00, 6'(bank), 24'(bucket0_of(record.ad))};
        longint unsigned slot1 = {window[31:0], 2'b01, 6'(bank), 24'(bucket1_of(record.ad))};
        longint unsigned both = {window[31:0], 2'b10, 6'(bank), 8'(bucket0_of(record.ad)),
                                 16'(bucket1_of(record.ad))};
        bucket_keys[slot0] = bucket_keys.exists(slot0) ? bucket_keys[slot0] + 1 : 1;
        bucket_keys[slot1] = bucket_keys.exists(slot1) ? bucket_keys[slot1] + 1 : 1;
        bucket_keys[both] = bucket_keys.exists(both) ? bucket_keys[both] + 1 : 1;
      end
    endfunction

    function void check_window_end(longint unsigned cycle, out_record_t record, bit [RECORD_W-1:0] data,
                                   longint window);
      longint unsigned covered = record.clicks;
      longint unsigned results_field = record.ad;
      longint unsigned spilled_field = record.impressions;
      bit skip = (record.flags & FLAG_SKIP) != 0;
      longint unsigned seen_results = window_results.exists(window) ? window_results[window] : 0;
      out_window_ends++;
      if (skip) out_skips++;
      if (data[31:16] != '0 || data[207:160] != '0 || (record.flags & ~FLAG_SKIP) != 0)
        tb_error($sformatf("window-end of window %0d has nonzero unused bits", window));
      if (window != covered_upto)
        tb_error($sformatf("cycle %0d: window-end for window %0d, expected window %0d next", cycle, window,
                           covered_upto));
      if (covered == 0) tb_error($sformatf("window-end of window %0d covers no window", window));
      if (covered > 1 && !skip) tb_error($sformatf("window-end of window %0d covers %0d windows without the skip flag",
                                                   window, covered));
      if (skip && (results_field != 0 || seen_results != 0))
        tb_error($sformatf("skip window-end of window %0d covers a window with results", window));
      if (record.time_field != cfg.start_of(window))
        tb_error($sformatf("window-end of window %0d has start %0d, expected %0d", window, record.time_field,
                           cfg.start_of(window)));
      if (results_field != seen_results)
        tb_error($sformatf("window-end of window %0d counts %0d results, %0d were written", window, results_field,
                           seen_results));
      if (window + longint'(covered) > cur_hi)
        tb_error($sformatf("cycle %0d: window %0d closed before the close rule allowed it (bound %0d)", cycle,
                           window + longint'(covered) - 1, cur_hi));
      check_flush_end(cycle, window, covered);
      window_end_spilled[window] = spilled_field;
      for (longint covered_window = window; covered_window < window + longint'(covered); covered_window++) begin
        window_end_cycle[covered_window] = cycle;
        window_end_beat[covered_window] = out_beats;
      end
      covered_upto = window + longint'(covered);
      raise_lo(covered_upto, cycle);
    endfunction

    function void check_correction(longint unsigned cycle, out_record_t record);
      int unsigned record_type;
      int index;
      longint window;
      longint unsigned key;
      out_corrections++;
      out_correction_events += record.impressions + record.clicks;
      if (record.flags != 0 || record.window != 0)
        tb_error($sformatf("correction of ad %0d has nonzero unused fields", record.ad));
      if (record.impressions + record.clicks != 1) begin
        tb_error($sformatf("correction of kind %0d for ad %0d carries %0d events", record.kind, record.ad,
                           record.impressions + record.clicks));
        return;
      end
      record_type = (record.impressions == 1) ? TYPE_IMPRESSION : TYPE_CLICK;
      index = find_event(record, record_type);
      if (index < 0) begin
        tb_error($sformatf("cycle %0d: correction of kind %0d (ad %0d time %0d source %0d) matches no accepted event",
                           cycle, record.kind, record.ad, record.time_field, record.source));
        return;
      end
      window = events[index].window;
      side_out_cycles.push_back(cycle);
      key = tally_key(window, record.ad);
      tally[key].fix_impressions += record.impressions;
      tally[key].fix_clicks += record.clicks;
      tally[key].fix_cost += record.cost;
      if (record.kind == KIND_LATE) begin
        events[index].status = STATUS_LATE;
        out_late_events++;
        if (window + 1 > cur_hi)
          tb_error($sformatf("cycle %0d: late correction for window %0d, which the close rule had not let close",
                             cycle, window));
        else if (!lane_waits && window + 1 > 0 && hi_time[window + 1] > events[index].cycle + CLOSE_LATENCY &&
                 !stalled_between(events[index].port, events[index].cycle, events[index].cycle + CLOSE_LATENCY))
          tb_error($sformatf("event of ad %0d accepted at cycle %0d left late, but window %0d could not close before cycle %0d",
                             record.ad, events[index].cycle, window, hi_time[window + 1]));
        raise_lo(window + 1, cycle);
      end else begin
        events[index].status = STATUS_EARLY;
        out_early_events++;
        if (window < lo_at(events[index].cycle) + 3)
          tb_error($sformatf("event of ad %0d window %0d left early, but window %0d was already current at its arrival",
                             record.ad, window, lo_at(events[index].cycle)));
      end
    endfunction

    function void check_spill(longint unsigned cycle, out_record_t record, longint window);
      longint unsigned key = tally_key(window, record.ad);
      longint unsigned count = record.impressions + record.clicks;
      out_corrections++;
      out_correction_events += count;
      out_spill_events += count;
      if (record.flags != 0 || record.source != 0 || record.time_field != 0)
        tb_error($sformatf("spill correction of ad %0d has nonzero unused fields", record.ad));
      if (count == 0) tb_error($sformatf("spill correction of ad %0d carries no event", record.ad));
      if (window > cur_hi + 1)
        tb_error($sformatf("cycle %0d: spill for window %0d, which cannot be open yet", cycle, window));
      if (!tally.exists(key)) begin
        tb_error($sformatf("spill correction of ad %0d window %0d has no accepted event", record.ad, window));
        tally[key] = '{default: 0};
      end
      if (tally[key].spill_events == 0) out_spilled_keys++;
      tally[key].fix_impressions += record.impressions;
      tally[key].fix_clicks += record.clicks;
      tally[key].fix_cost += record.cost;
      tally[key].spill_events += count;
      spilled_keys[key] = 1;
      if (!window_spill_events.exists(window)) window_spill_events[window] = 0;
      window_spill_events[window] += count;
    endfunction

    // End of run: the block is idle and its counters have been read
    function void final_check(counters_t counter);
      longint unsigned dropped = counter[CNT_DROPPED_LATE] + counter[CNT_DROPPED_SPILL];
      longint unsigned missing = 0;
      longint unsigned sure_late_missing = 0;
      longint unsigned sure_early_missing = 0;
      longint unsigned spill_bucket_faults = 0;

      // Sums per window and ad ID
      foreach (tally[key]) begin
        tally_t entry = tally[key];
        longint unsigned seen_impressions = entry.result_impressions + entry.fix_impressions;
        longint unsigned seen_clicks = entry.result_clicks + entry.fix_clicks;
        longint unsigned seen_cost = entry.result_cost + entry.fix_cost;
        bit [63:0] key_bits = key;
        bit cost_saturated = (entry.result_flags & FLAG_COST_SAT) != 0;
        if (entry.results > 0 && entry.spill_events > 0)
          tb_error($sformatf("ad %0d window %0d has both a result and a spill", key_bits[31:0],
                             $signed(key_bits[63:32])));
        if (seen_impressions > entry.impressions || seen_clicks > entry.clicks) begin
          tb_error($sformatf("ad %0d window %0d: output holds %0d/%0d impressions/clicks, %0d/%0d were accepted",
                             key_bits[31:0], $signed(key_bits[63:32]), seen_impressions, seen_clicks,
                             entry.impressions, entry.clicks));
          continue;
        end
        missing += (entry.impressions - seen_impressions) + (entry.clicks - seen_clicks);
        if (dropped == 0 && (seen_impressions != entry.impressions || seen_clicks != entry.clicks))
          tb_error($sformatf("ad %0d window %0d: output holds %0d/%0d impressions/clicks, %0d/%0d were accepted",
                             key_bits[31:0], $signed(key_bits[63:32]), seen_impressions, seen_clicks,
                             entry.impressions, entry.clicks));
        else if (cost_saturated) begin
          if (entry.cost - entry.fix_cost < MAX48)
            tb_error($sformatf("ad %0d window %0d: cost flagged saturated below the maximum", key_bits[31:0],
                               $signed(key_bits[63:32])));
        end else if (seen_impressions == entry.impressions && seen_clicks == entry.clicks &&
                     seen_cost != entry.cost)
          tb_error($sformatf("ad %0d window %0d: output cost %0d, accepted cost %0d", key_bits[31:0],
                             $signed(key_bits[63:32]), seen_cost, entry.cost));
      end
      if (missing != dropped)
        tb_error($sformatf("events missing from the output: %0d, dropped counters: %0d", missing, dropped));

      // Events whose class was certain
      foreach (events[index]) begin
        event_t item = events[index];
        longint unsigned horizon = item.cycle + CLOSE_LATENCY;
        if (item.status != STATUS_PENDING) continue;
        if (item.window < lo_at(item.cycle)) sure_late_missing++;
        if (stalled_between(item.port, item.cycle, horizon)) horizon = last_cycle;
        if (item.window >= hi_at(horizon) + 3) sure_early_missing++;
      end
      if (sure_late_missing + sure_early_missing > counter[CNT_DROPPED_LATE])
        tb_error($sformatf("%0d certainly late and %0d certainly early events left no correction (%0d dropped)",
                           sure_late_missing, sure_early_missing, counter[CNT_DROPPED_LATE]));

      // Without spills only the four lanes deliver to the ring, so nothing may drop while it keeps four entries free
      if (counter[CNT_EVENTS_SPILLED] == 0 && counter[CNT_DROPPED_LATE] != 0 &&
          side_waiting_peak() <= RING_ENTRIES - RING_TAKE)
        tb_error($sformatf("%0d late or early events dropped, but at most %0d were ever waiting for the output",
                           counter[CNT_DROPPED_LATE], side_waiting_peak()));

      // Spilled keys found both of their buckets full
      foreach (spilled_keys[key]) begin
        bit [63:0] key_bits = key;
        bit [31:0] ad = key_bits[31:0];
        bit [31:0] window_bits = key_bits[63:32];
        int unsigned bank = bank_of(ad);
        longint unsigned slot0 = {window_bits, 2'b00, 6'(bank), 24'(bucket0_of(ad))};
        longint unsigned slot1 = {window_bits, 2'b01, 6'(bank), 24'(bucket1_of(ad))};
        longint unsigned both = {window_bits, 2'b10, 6'(bank), 8'(bucket0_of(ad)), 16'(bucket1_of(ad))};
        int unsigned count0 = bucket_keys.exists(slot0) ? bucket_keys[slot0] : 0;
        int unsigned count1 = bucket_keys.exists(slot1) ? bucket_keys[slot1] : 0;
        int unsigned count_both = bucket_keys.exists(both) ? bucket_keys[both] : 0;
        if (count0 < WAYS || count1 < WAYS || count0 + count1 - count_both < 2 * WAYS) begin
          spill_bucket_faults++;
          if (spill_bucket_faults <= 5)
            tb_error($sformatf("ad %0d spilled in window %0d, but only %0d and %0d result keys can sit in its buckets",
                               ad, $signed(window_bits), count0, count1));
        end
      end
      if (spill_bucket_faults > 5) tb_error($sformatf("%0d spilled keys in all had a free way", spill_bucket_faults));

      // Window-end spill counts
      foreach (window_end_spilled[window]) begin
        longint unsigned seen = window_spill_events.exists(window) ? window_spill_events[window] : 0;
        if (counter[CNT_DROPPED_SPILL] == 0 && window_end_spilled[window] != seen)
          tb_error($sformatf("window-end of window %0d counts %0d spilled events, spill corrections carry %0d",
                             window, window_end_spilled[window], seen));
      end
      foreach (window_spill_events[window])
        if (window >= covered_upto)
          tb_error($sformatf("window %0d has spills but no window-end record", window));
      foreach (tally[key]) begin
        bit [63:0] key_bits = key;
        longint window = longint'($signed(key_bits[63:32]));
        if (tally[key].results > 0 && window >= covered_upto)
          tb_error($sformatf("window %0d has results but no window-end record", window));
      end

      // Counters
      check_counter(counter, CNT_RECORDS_PORT0, records_port[0]);
      check_counter(counter, CNT_RECORDS_PORT1, records_port[1]);
      check_counter(counter, CNT_EVENTS_IN, events_in);
      check_counter(counter, CNT_REJECT_VERSION, reject_version);
      check_counter(counter, CNT_REJECT_TYPE, reject_type);
      check_counter(counter, CNT_REJECT_RESERVED, reject_reserved);
      check_counter(counter, CNT_REJECT_KEEP, reject_keep);
      check_counter(counter, CNT_WM_IGNORED, wm_ignored);
      check_counter(counter, CNT_WM_REGRESSED, wm_regressed);
      check_counter(counter, CNT_WM_ACCEPTED, wm_accepted);
      check_counter(counter, CNT_RESULT_RECORDS, out_results);
      check_counter(counter, CNT_CORRECTION_RECORDS, out_corrections);
      check_counter(counter, CNT_EVENTS_CORRECTED, out_correction_events);
      check_counter(counter, CNT_WINDOWS_CLOSED, out_window_ends);
      check_counter(counter, CNT_SKIP_AHEADS, out_skips);
      if (!saturated) check_counter(counter, CNT_EVENTS_COUNTED, out_result_events);
      check_counter(counter, CNT_EVENTS_SPILLED, out_spill_events + counter[CNT_DROPPED_SPILL]);
      if (counter[CNT_EVENTS_LATE] + counter[CNT_EVENTS_EARLY] !=
          out_late_events + out_early_events + counter[CNT_DROPPED_LATE])
        tb_error($sformatf("EVENTS_LATE + EVENTS_EARLY = %0d, corrections carry %0d and DROPPED_LATE is %0d",
                           counter[CNT_EVENTS_LATE] + counter[CNT_EVENTS_EARLY], out_late_events + out_early_events,
                           counter[CNT_DROPPED_LATE]));
      if (counter[CNT_DROPPED_LATE] == 0) begin
        check_counter(counter, CNT_EVENTS_LATE, out_late_events);
        check_counter(counter, CNT_EVENTS_EARLY, out_early_events);
      end
      if (counter[CNT_EVENTS_IN] != counter[CNT_EVENTS_COUNTED] + counter[CNT_EVENTS_LATE] +
                                    counter[CNT_EVENTS_EARLY] + counter[CNT_EVENTS_SPILLED])
        tb_error("EVENTS_IN differs from EVENTS_COUNTED + EVENTS_LATE + EVENTS_EARLY + EVENTS_SPILLED");
      if (counter[CNT_EVENTS_LATE] + counter[CNT_EVENTS_EARLY] + counter[CNT_EVENTS_SPILLED] !=
          counter[CNT_EVENTS_CORRECTED] + counter[CNT_DROPPED_LATE] + counter[CNT_DROPPED_SPILL])
        tb_error("EVENTS_LATE + EVENTS_EARLY + EVENTS_SPILLED differs from EVENTS_CORRECTED + DROPPED_LATE + DROPPED_SPILL");

      if (file_handle != 0) begin
        $fwrite(file_handle, "D");
        for (int unsigned index = 0; index < NUM_COUNTERS; index++) $fwrite(file_handle, " %0d", counter[index]);
        $fwrite(file_handle, "\n");
      end
      active = 0;
    endfunction

    function void check_counter(counters_t counter, int unsigned index, longint unsigned expected);
      if (counter[index] != expected)
        tb_error($sformatf("counter %s reads %0d, expected %0d", counter_name(index), counter[index], expected));
    endfunction
  endclass

endpackage
