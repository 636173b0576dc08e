// Distinct-user counter testbench classes

package gtw_du_tb_pkg;

  import gtw_tb_pkg::*;

  // Sizes of the full-size counter
  localparam int unsigned DU_CAMPAIGNS = 1024;
  localparam int unsigned DU_INDEX_BITS = 8;
  localparam int unsigned DU_M = 1 << DU_INDEX_BITS;
  localparam int unsigned DU_RANK_MAX = 65 - DU_INDEX_BITS;
  localparam int unsigned DU_REGS_PER_WORD = 8;
  localparam int unsigned DU_REGISTER_W = 6;
  localparam int unsigned DU_EXPORT_REGS = 37;
  localparam int unsigned DU_EXPORT_BEATS = 7;
  localparam int unsigned DU_RESULT_LAG = 8;
  localparam int unsigned DU_NUM_COUNTERS = 25;
  localparam longint unsigned DU_LC_SWITCH = 5 * DU_M / 2;

  // Limits stated by the specification
  localparam longint unsigned DU_INIT_LIMIT = 8_192 + 512;
  localparam longint unsigned DU_FLUSH_LIMIT = 8_320;
  localparam longint unsigned DU_EMPTY_FLUSH_LIMIT = 32;
  localparam longint unsigned DU_FLUSH_MARGIN = 8_600;
  localparam longint unsigned HANDOVER_LATENCY = 100;
  localparam longint unsigned DU_CLOSE_LATENCY = 232;
  localparam longint unsigned DRAIN_DONE_LIMIT = 100;
  localparam longint unsigned STATUS_LEAD = 2;
  localparam longint unsigned STATUS_LAG = 1;
  localparam longint unsigned IDLE_RECORD_CYCLES = 3;
  localparam int unsigned STATUS_ERRORS_SHOWN = 10;
  localparam int unsigned HEAD_WAIT_TOTAL_LIMIT = HEAD_WAIT_LIMIT;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Estimator constants as the specification states them, checked against the formula
  localparam bit [127:0] DU_A_FULL = 128'h16FC16CE33D64D257D1;
  localparam bit [127:0] DU_A_FORMAL = 128'h159F956BC7F6E91B05;

  // Register map, where it differs from Gigha-TWA
  localparam bit [11:0] REG_PARAMS_1 = 12'h00C;
  localparam bit [11:0] REG_TYPE_SEL = 12'h048;
  localparam bit [11:0] REG_EXPORT = 12'h04C;

  localparam bit [31:0] DU_ID_VALUE = 32'h4754_4455;
  localparam bit [31:0] DU_VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] DU_PARAMS_VALUE = {8'(DU_INDEX_BITS), 8'(QUEUE_DEPTH), 8'(NUM_SOURCES), 4'(NUM_BANKS),
                                           4'(NUM_PORTS)};
  localparam bit [31:0] DU_PARAMS_1_VALUE = {8'h0, 8'(DU_REGS_PER_WORD), 16'(DU_CAMPAIGNS)};

  localparam bit [31:0] STATUS_FLUSHING = 32'h800;
  localparam bit [31:0] STATUS_DATA = 32'h1000;
  localparam bit [31:0] STATUS_DEFINED = 32'h1FFF;
  localparam int unsigned STATUS_PARITY0_LSB = 4;
  localparam int unsigned REFUSE_TYPE_SEL = 5;

  // Counter indices
  localparam int unsigned DU_CNT_RECORDS_PORT0 = 0;
  localparam int unsigned DU_CNT_RECORDS_PORT1 = 1;
  localparam int unsigned DU_CNT_EVENTS_IN = 2;
  localparam int unsigned DU_CNT_EVENTS_COUNTED = 3;
  localparam int unsigned DU_CNT_EVENTS_LATE = 4;
  localparam int unsigned DU_CNT_EVENTS_EARLY = 5;
  localparam int unsigned DU_CNT_REJECT_VERSION = 6;
  localparam int unsigned DU_CNT_REJECT_TYPE = 7;
  localparam int unsigned DU_CNT_REJECT_RESERVED = 8;
  localparam int unsigned DU_CNT_REJECT_KEEP = 9;
  localparam int unsigned DU_CNT_NO_USER = 10;
  localparam int unsigned DU_CNT_CAMPAIGN_RANGE = 11;
  localparam int unsigned DU_CNT_FILTERED = 12;
  localparam int unsigned DU_CNT_WM_IGNORED = 13;
  localparam int unsigned DU_CNT_WM_REGRESSED = 14;
  localparam int unsigned DU_CNT_WM_ACCEPTED = 15;
  localparam int unsigned DU_CNT_WINDOWS_CLOSED = 16;
  localparam int unsigned DU_CNT_FORCE_CLOSES = 17;
  localparam int unsigned DU_CNT_SKIP_AHEADS = 18;
  localparam int unsigned DU_CNT_BACKPRESSURE_PORT0 = 19;
  localparam int unsigned DU_CNT_BACKPRESSURE_PORT1 = 20;
  localparam int unsigned DU_CNT_RESULT_RECORDS = 21;
  localparam int unsigned DU_CNT_EXPORT_BEATS = 22;
  localparam int unsigned DU_CNT_SATURATIONS = 23;
  localparam int unsigned DU_CNT_WINDOW_END_RECORDS = 24;

  // Output record kinds and flags
  localparam int unsigned KIND_DU_RESULT = 'h21;
  localparam int unsigned KIND_DU_WINDOW_END = 'h22;
  localparam int unsigned KIND_DU_EXPORT = 'h23;
  localparam int unsigned FLAG_DU_SATURATED = 1;
  localparam int unsigned FLAG_DU_LINEAR = 2;
  localparam int unsigned FLAG_DU_SKIP = 1;

  typedef longint unsigned du_counters_t[DU_NUM_COUNTERS];
  typedef bit [5:0] du_registers_t[DU_M];

  function automatic string du_counter_name(int unsigned index);
    string names[DU_NUM_COUNTERS] = '{
      "RECORDS_PORT0", "RECORDS_PORT1", "EVENTS_IN", "EVENTS_COUNTED", "EVENTS_LATE", "EVENTS_EARLY",
      "REJECT_VERSION", "REJECT_TYPE", "REJECT_RESERVED", "REJECT_KEEP", "NO_USER", "CAMPAIGN_RANGE", "FILTERED",
      "WM_IGNORED", "WM_REGRESSED", "WM_ACCEPTED", "WINDOWS_CLOSED", "FORCE_CLOSES", "SKIP_AHEADS",
      "BACKPRESSURE_PORT0", "BACKPRESSURE_PORT1", "RESULT_RECORDS", "EXPORT_BEATS", "SATURATIONS",
      "WINDOW_END_RECORDS"};
    if (index >= DU_NUM_COUNTERS) return "UNKNOWN";
    return names[index];
  endfunction

  // User hash
  function automatic bit [63:0] du_hash(bit [63:0] user);
    bit [63:0] x;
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

  function automatic bit [63:0] odd_inverse64(bit [63:0] value);
    bit [63:0] inverse = value;
    for (int step = 0; step < 6; step++) inverse = inverse * (64'd2 - value * inverse);
    return inverse;
  endfunction

  function automatic bit [63:0] undo_xorshift(bit [63:0] value, int unsigned shift);
    bit [63:0] result = value;
    for (int unsigned step = shift; step < 64; step += shift) result ^= value >> step;
    return result;
  endfunction

  // Inverse of the user hash, to make users with a chosen index and rank
  function automatic bit [63:0] du_unhash(bit [63:0] hash);
    bit [63:0] x = hash;
    x = undo_xorshift(x, 33);
    x = x * odd_inverse64(64'd1 + (64'd1 << 7) + (64'd1 << 26));
    x = undo_xorshift(x, 31);
    x = x * odd_inverse64(64'd1 + (64'd1 << 31));
    x = undo_xorshift(x, 28);
    x = x * odd_inverse64(64'd1 + (64'd1 << 2) + (64'd1 << 4));
    x = undo_xorshift(x, 14);
    x = x * odd_inverse64(64'd1 + (64'd1 << 3) + (64'd1 << 8));
    x = undo_xorshift(x, 24);
    return (x + 64'd1) * odd_inverse64((64'd1 << 21) - 64'd1);
  endfunction

  function automatic int unsigned du_index_of(bit [63:0] user);
    bit [63:0] hash = du_hash(user);
    return hash[63:64-DU_INDEX_BITS];
  endfunction

  function automatic int unsigned du_rank_of(bit [63:0] user);
    bit [63:0] hash = du_hash(user);
    bit [63-DU_INDEX_BITS:0] rest = hash[63-DU_INDEX_BITS:0];
    for (int position = 63 - DU_INDEX_BITS; position >= 0; position--)
      if (rest[position]) return 64 - DU_INDEX_BITS - position;
    return DU_RANK_MAX;
  endfunction

  function automatic int unsigned du_bank_of(bit [63:0] user);
    return du_index_of(user) % NUM_BANKS;
  endfunction

  // A user whose hash has register index j and rank rho
  function automatic bit [63:0] du_user_for(int unsigned index, int unsigned rank);
    bit [63:0] hash = {$urandom, $urandom};
    bit [63:0] user;
    hash[63:64-DU_INDEX_BITS] = DU_INDEX_BITS'(index);
    if (rank >= DU_RANK_MAX) begin
      hash[63-DU_INDEX_BITS:0] = '0;
    end else begin
      for (int unsigned position = 0; position < rank; position++) hash[63 - DU_INDEX_BITS - position] = 1'b0;
      hash[64 - DU_INDEX_BITS - rank] = 1'b1;
    end
    user = du_unhash(hash);
    if (du_index_of(user) != index || du_rank_of(user) != rank)
      tb_error($sformatf("user %h made for index %0d rank %0d has index %0d rank %0d", user, index, rank,
                         du_index_of(user), du_rank_of(user)));
    return user;
  endfunction

  // Estimator: A and the linear-counting table from their formulas
  function automatic bit [127:0] du_alpha_numerator(int unsigned index_bits);
    bit [127:0] m = 128'd1 << index_bits;
    return 128'd7213 * m * m * m * (128'd1 << (65 - index_bits));
  endfunction

  // A = round(0.7213 / (1 + 1.079 / m) * m^2 * 2^R) = round(7213 m^3 2^R / (10 (1000 m + 1079))), half up
  function automatic bit [127:0] du_alpha_scaled(int unsigned index_bits);
    bit [127:0] numerator = du_alpha_numerator(index_bits);
    bit [127:0] denominator = 128'd10 * (128'd1000 * (128'd1 << index_bits) + 128'd1079);
    return (2 * numerator + denominator) / (2 * denominator);
  endfunction

  function automatic int unsigned du_linear_count(int unsigned zeros);
    return int'($floor(real'(DU_M) * $ln(real'(DU_M) / real'(zeros)) + 0.5));
  endfunction

  // Zero registers and Z of a sketch
  function automatic void du_summary(input du_registers_t registers, output int unsigned zeros,
                                     output bit [127:0] z);
    zeros = 0;
    z = '0;
    for (int unsigned index = 0; index < DU_M; index++) begin
      if (registers[index] == 0) zeros++;
      z += 128'd1 << (DU_RANK_MAX - registers[index]);
    end
  endfunction

  // Estimate and flags of V and Z
  function automatic void du_estimate(int unsigned zeros, bit [127:0] z, output longint unsigned estimate,
                                      output int unsigned flags);
    bit [127:0] raw;
    flags = 0;
    if (z == 0) begin
      estimate = MAX32;
      flags = FLAG_DU_SATURATED;
      return;
    end
    raw = du_alpha_scaled(DU_INDEX_BITS) / z;
    if (zeros >= 1 && zeros < DU_M && raw <= DU_LC_SWITCH) begin
      estimate = du_linear_count(zeros);
      flags = FLAG_DU_LINEAR;
    end else if (raw >= 128'd1 << 32) begin
      estimate = MAX32;
      flags = FLAG_DU_SATURATED;
    end else begin
      estimate = longint'(raw[63:0]);
    end
  endfunction

  // Checks of the estimator constants and the hash against the examples of the specification
  function automatic void du_self_check();
    bit [63:0] hash;
    if (du_alpha_scaled(8) != DU_A_FULL)
      tb_error($sformatf("A from the formula is %h, the specification gives %h", du_alpha_scaled(8), DU_A_FULL));
    if (du_alpha_scaled(4) != DU_A_FORMAL)
      tb_error($sformatf("A at the formal size is %h, the specification gives %h", du_alpha_scaled(4), DU_A_FORMAL));
    if (du_linear_count(1) != 1420 || du_linear_count(255) != 1)
      tb_error($sformatf("LC[1] is %0d and LC[255] %0d", du_linear_count(1), du_linear_count(255)));
    for (int unsigned zeros = 1; zeros < DU_M; zeros++) begin
      real exact = real'(DU_M) * $ln(real'(DU_M) / real'(zeros));
      real fraction = exact - $floor(exact);
      if (fraction > 0.496 && fraction < 0.504) tb_error($sformatf("LC[%0d] lies near a tie", zeros));
    end
    hash = du_hash(64'h0);
    if (hash != 64'h181E_AB23_19C6_7A5C || du_index_of(64'h0) != 24 || du_rank_of(64'h0) != 4)
      tb_error($sformatf("hash of user 0 is %h", hash));
    hash = du_hash(64'h1234_5678_9ABC_DEF0);
    if (hash != 64'hD555_341F_7368_454F || du_index_of(64'h1234_5678_9ABC_DEF0) != 213 ||
        du_rank_of(64'h1234_5678_9ABC_DEF0) != 2)
      tb_error($sformatf("hash of user 123456789ABCDEF0 is %h", hash));
    for (int unsigned trial = 0; trial < 64; trial++) begin
      bit [63:0] user = {$urandom, $urandom};
      if (du_unhash(du_hash(user)) != user) tb_error($sformatf("the hash inverse fails for user %h", user));
    end
  endfunction

  // Input records of the counter
  function automatic bit [RECORD_W-1:0] make_du_event(int unsigned record_type, int unsigned source,
                                                      bit [15:0] campaign, bit [63:0] user,
                                                      longint unsigned time_ms);
    return with_version2(make_event(record_type, source, $urandom, time_ms, $urandom), campaign, user);
  endfunction

  function automatic bit [RECORD_W-1:0] make_du_watermark(int unsigned source, longint unsigned watermark);
    bit [RECORD_W-1:0] record = make_record(TYPE_WATERMARK, source, $urandom, watermark, $urandom);
    if ($urandom_range(1)) record = random_version2(record);
    return record;
  endfunction

  // Distinct random users, all in one bank when bank is below NUM_BANKS
  function automatic void make_users(int unsigned count, int unsigned bank, ref bit [63:0] users[$]);
    bit seen[bit [63:0]];
    foreach (users[index]) seen[users[index]] = 1;
    while (users.size() < count) begin
      bit [63:0] user = {$urandom, $urandom};
      if (seen.exists(user)) continue;
      if (bank < NUM_BANKS && du_bank_of(user) != bank) continue;
      seen[user] = 1;
      users.push_back(user);
    end
  endfunction

  // Zipf draw over ranks 0 to size-1
  class du_zipf;
    real cdf[$];

    function new(int unsigned size, real exponent);
      real total = 0.0;
      for (int unsigned rank = 0; rank < size; rank++) begin
        total += 1.0 / $pow(real'(rank + 1), exponent);
        cdf.push_back(total);
      end
      foreach (cdf[rank]) cdf[rank] = cdf[rank] / total;
    endfunction

    function int unsigned draw();
      real value = uniform_real();
      int low = 0;
      int high = cdf.size() - 1;
      while (low < high) begin
        int middle = (low + high) / 2;
        if (cdf[middle] < value) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction
  endclass

  // Configuration as software writes it
  class du_config extends gtw_config;
    int unsigned type_sel = 3;
    bit export_on = 0;

    function bit selected(int unsigned record_type);
      if (record_type == TYPE_IMPRESSION) return type_sel[0];
      if (record_type == TYPE_CLICK) return type_sel[1];
      return 0;
    endfunction
  endclass

  // Event stream of version 2 records in time order with periodic watermarks
  localparam int unsigned USERS_RANDOM = 0;
  localparam int unsigned USERS_POOL = 1;
  localparam int unsigned USERS_ZIPF = 2;
  localparam int unsigned USERS_SEQUENCE = 3;

  class du_stream_traffic extends gtw_stream_traffic;
    bit [15:0] campaigns[$];
    du_zipf campaign_zipf;
    int unsigned user_mode = USERS_RANDOM;
    bit [63:0] users[$];
    du_zipf user_zipf;
    int unsigned user_position = 0;
    int unsigned filtered_ppm = 0;
    int unsigned version1_ppm = 0;
    int unsigned range_ppm = 0;

    function bit [15:0] pick_campaign();
      if (campaign_zipf != null) return campaigns[campaign_zipf.draw()];
      if (campaigns.size() != 0) return campaigns[$urandom_range(campaigns.size() - 1)];
      return 16'($urandom_range(DU_CAMPAIGNS - 1));
    endfunction

    function bit [63:0] pick_user();
      case (user_mode)
        USERS_POOL: return users[$urandom_range(users.size() - 1)];
        USERS_ZIPF: return users[user_zipf.draw()];
        USERS_SEQUENCE: begin
          bit [63:0] user = users[user_position];
          user_position = (user_position + 1) % users.size();
          return user;
        end
        default: return {$urandom, $urandom};
      endcase
    endfunction

    virtual function void make_half(int unsigned lane, longint unsigned cycle, output bit [RECORD_W-1:0] record,
                                    output bit [RECORD_KEEP_W-1:0] keep);
      int unsigned record_type;
      longint unsigned time_ms;

      // Send a watermark that is due on this lane
      record = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      keep = '0;
      if (wm_enabled) begin
        for (int unsigned source = lane; source < wm_sources; source += NUM_LANES) begin
          if (wm_next[source] <= cycle) begin
            wm_next[source] += wm_interval;
            if (cycle >= wm_stop[source] && cycle < wm_resume[source]) continue;
            record = make_du_watermark(source, watermark_value(cycle, source));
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
      record = make_du_event(record_type, $urandom_range(event_sources - 1), pick_campaign(), pick_user(), time_ms);
      keep = '1;

      // Records that some check must drop
      if (roll_ppm(keep_fault_ppm)) begin
        do keep = $urandom; while (keep == '0 || keep == '1);
      end else if (roll_ppm(version_fault_ppm)) begin
        do record[7:0] = $urandom; while (record[7:0] inside {RECORD_VERSION_1, RECORD_VERSION_2});
      end else if (roll_ppm(reserved_fault_ppm)) begin
        record[8 * $urandom_range(23, 22) +: 8] = 8'($urandom_range(255, 1));
      end else if (roll_ppm(version1_ppm)) begin
        record[7:0] = RECORD_VERSION_1;
        record[255:160] = '0;
      end else if (roll_ppm(range_ppm)) begin
        record[175:160] = 16'($urandom_range(65535, DU_CAMPAIGNS));
      end else if (roll_ppm(filtered_ppm)) begin
        record[15:8] = 8'(TYPE_CLICK);
      end else begin
        events_left--;
        events_made++;
      end
    endfunction
  endclass

  // Records released lane by lane, each not before its cycle
  class du_lane_traffic extends gtw_traffic;
    bit [RECORD_W-1:0] lane_record[NUM_LANES][$];
    longint unsigned lane_release[NUM_LANES][$];

    function void push(int unsigned lane, bit [RECORD_W-1:0] record, longint unsigned not_before = 0);
      lane_record[lane].push_back(record);
      lane_release[lane].push_back(not_before);
    endfunction

    virtual function bit next_beat(int unsigned port, longint unsigned cycle, output bit [BEAT_W-1:0] data,
                                   output bit [KEEP_W-1:0] keep);
      bit any = 0;
      data = {16{$urandom}};
      keep = '0;
      for (int unsigned half = 0; half < 2; half++) begin
        int unsigned lane = 2 * port + half;
        if (lane_record[lane].size() == 0 || lane_release[lane][0] > cycle) continue;
        data[RECORD_W*half +: RECORD_W] = lane_record[lane].pop_front();
        void'(lane_release[lane].pop_front());
        keep[RECORD_KEEP_W*half +: RECORD_KEEP_W] = '1;
        any = 1;
      end
      return any;
    endfunction

    virtual function bit finished();
      foreach (lane_record[lane]) if (lane_record[lane].size() != 0) return 0;
      return 1;
    endfunction
  endclass

  // Accepted event as the model keeps it
  typedef struct {
    longint unsigned cycle;
    int unsigned port;
    int unsigned lane;
    int unsigned record_type;
    int unsigned campaign;
    bit [63:0] user;
    longint unsigned time_ms;
    longint window;
  } du_event_t;

  // Record checks, watermark tracker bound and window bound of the counter's ingest
  class du_ingest extends gtw_model;
    du_config du_cfg;
    longint unsigned no_user;
    longint unsigned campaign_range;
    longint unsigned filtered;
    du_event_t du_events[$];

    function void start_du_run(du_config config_in, longint unsigned cycle);
      du_cfg = config_in;
      start_run(config_in, cycle);
      no_user = 0;
      campaign_range = 0;
      filtered = 0;
      du_events.delete();
    endfunction

    function void accept_du_beat(longint unsigned cycle, int unsigned port, bit [BEAT_W-1:0] data,
                                 bit [KEEP_W-1:0] keep);
      for (int unsigned half = 0; half < 2; half++)
        accept_du_record(cycle, port, 2 * port + half, data[RECORD_W*half +: RECORD_W],
                         keep[RECORD_KEEP_W*half +: RECORD_KEEP_W]);
    endfunction

    // Checks in the order of the specification
    function void accept_du_record(longint unsigned cycle, int unsigned port, int unsigned lane,
                                   bit [RECORD_W-1:0] data, bit [RECORD_KEEP_W-1:0] keep);
      int unsigned record_type = data[15:8];
      int unsigned source = data[31:16];
      longint unsigned time_ms = data[111:64];
      du_event_t item;
      if (!active || keep == '0) return;
      records_port[port]++;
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
        end else if (time_ms < stored[source]) begin
          wm_regressed++;
        end else begin
          wm_accepted++;
          stored[source] = time_ms;
          wm_cycle[source] = cycle;
          update_eff(cycle);
        end
        return;
      end

      // Events that carry no countable user
      if (data[7:0] == RECORD_VERSION_1) begin
        no_user++;
        return;
      end
      if (data[175:160] >= DU_CAMPAIGNS) begin
        campaign_range++;
        return;
      end
      if (!du_cfg.selected(record_type)) begin
        filtered++;
        return;
      end

      // Events, of which a future one may force-close the window two before it
      events_in++;
      item.cycle = cycle;
      item.port = port;
      item.lane = lane;
      item.record_type = record_type;
      item.campaign = data[175:160];
      item.user = data[255:192];
      item.time_ms = time_ms;
      item.window = cfg.window_of(time_ms);
      du_events.push_back(item);
      if (item.window >= 2 && item.window - 2 <= cur_hi) raise_hi(item.window - 1, cycle);
    endfunction
  endclass

  // Lower and upper registers of one campaign in one window
  class du_sketch;
    du_registers_t low;
    du_registers_t high;
    int unsigned sure_events = 0;
    int unsigned maybe_events = 0;
    bit users[bit [63:0]];

    function new();
      foreach (low[index]) begin
        low[index] = 0;
        high[index] = 0;
      end
    endfunction

    function bit exact();
      foreach (low[index]) if (low[index] != high[index]) return 0;
      return 1;
    endfunction
  endclass

  // A hand-over seen at the observation points
  class du_handover;
    longint window;
    bit scan;
    longint unsigned cycle;
    longint unsigned done_cycle = NEVER;
    longint unsigned end_cycle = NEVER;
    bit held = 0;
    bit empty = 0;
    bit ended = 0;
    bit timed = 0;
  endclass

  // A STATUS read, with the earliest and latest cycle its value can come from
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    bit [31:0] value;
  } du_status_read_t;

  // An accepted CTRL write
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    bit [31:0] data;
  } du_ctrl_write_t;

  // A window-end record as it left the port
  typedef struct {
    longint window;
    bit skip;
    longint unsigned covered;
    longint unsigned results;
    longint unsigned events;
    longint unsigned cycle;
  } du_end_t;

  // Expected record of a flush
  typedef struct {
    int unsigned kind;
    int unsigned campaign;
    int unsigned beat;
    bit optional;
  } du_expected_t;

  // Reference model and checker of the counter at transaction level
  class du_model;
    du_config cfg;
    du_ingest ingest;
    int file_handle = 0;
    int unsigned run_index = 0;
    bit active = 0;
    longint unsigned run_cycle = 0;
    longint unsigned now = 0;

    // Current window at the observation point
    longint cur = 0;
    bit cur_synced = 0;
    longint unsigned cur_edge[$];
    longint cur_value[$];
    longint unsigned close_edge[longint];
    bit draining = 0;

    // Events by window, classified when their window is handed over
    int unsigned events_seen = 0;
    int unsigned window_events[longint][$];
    bit window_final[longint];
    du_sketch sketches[longint];
    longint unsigned counted_low[longint];
    longint unsigned counted_high[longint];
    int unsigned uncertain_campaigns[longint];
    longint unsigned late_sure;
    longint unsigned late_maybe;
    longint unsigned early_sure;
    longint unsigned early_maybe;
    longint unsigned dropped_maybe;
    longint unsigned future_maybe;

    // Hand-overs and the flush under check
    du_handover handovers[$];
    int unsigned ends_matched = 0;
    int unsigned dones_matched = 0;
    longint next_window = 0;
    du_expected_t expected[$];
    int unsigned expected_position = 0;
    bit flush_started = 0;
    bit order_broken = 0;
    int unsigned flush_results = 0;
    du_registers_t exported[int unsigned];
    longint unsigned last_not_ready = NEVER;
    bit held_logged = 0;

    // Observed output and figures
    longint unsigned out_results;
    longint unsigned out_exports;
    longint unsigned out_saturated;
    longint unsigned out_window_ends;
    longint unsigned out_skips;
    longint unsigned out_events;
    longint unsigned out_linear;
    longint unsigned exact_records;
    longint unsigned bounded_records;
    longint unsigned flush_cycles_max;
    longint unsigned empty_flush_cycles_max;
    longint unsigned handover_latency_max;
    int unsigned flushes_timed;
    int unsigned flushes_held;
    real error_sum;
    real error_square_sum;
    longint unsigned error_count;
    real raw_error_sum;
    real raw_error_square_sum;
    longint unsigned raw_error_count;
    longint unsigned results_of_window[longint];
    bit error_excluded[int unsigned];
    longint unsigned events_of_window[longint];
    du_end_t ends[$];

    // Drain and counter clear as software wrote them
    longint unsigned drain_cycle = NEVER;
    longint drain_hi = 0;
    longint unsigned count_clear_cycle = NEVER;
    longint unsigned cleared_counted_low;
    longint unsigned cleared_counted_high;
    du_counters_t counter_base;

    // STATUS reads and what shapes them
    du_status_read_t status_reads[$];
    du_ctrl_write_t ctrl_writes[$];
    longint unsigned beat_cycles[$];
    longint unsigned first_maybe[longint];
    bit refuse_unknown = 0;
    int unsigned status_checked;
    int unsigned status_errors;

    function new();
      cfg = new();
      ingest = new();
    endfunction

    // Event file for the NumPy checker, one item per line
    function void open_log(string path);
      file_handle = $fopen(path, "w");
      if (file_handle == 0) tb_error($sformatf("cannot open the event file %s", path));
    endfunction

    function void close_log();
      if (file_handle != 0) $fclose(file_handle);
      file_handle = 0;
    endfunction

    function void log_line(string line);
      if (file_handle != 0) $fdisplay(file_handle, "%s", line);
    endfunction

    function void note_reset(longint unsigned cycle);
      if (active) log_line("abort");
      active = 0;
      ingest.active = 0;
    endfunction

    // An enable from idle starts a new run at window 0
    function void start_run(du_config config_in, longint unsigned cycle);
      cfg = config_in;
      ingest.start_du_run(cfg, cycle);
      active = 1;
      run_index++;
      run_cycle = cycle;
      now = cycle;
      cur = 0;
      cur_synced = 0;
      cur_edge.delete();
      cur_value.delete();
      cur_edge.push_back(cycle);
      cur_value.push_back(0);
      close_edge.delete();
      draining = 0;
      events_seen = 0;
      window_events.delete();
      window_final.delete();
      sketches.delete();
      counted_low.delete();
      counted_high.delete();
      uncertain_campaigns.delete();
      late_sure = 0;
      late_maybe = 0;
      early_sure = 0;
      early_maybe = 0;
      dropped_maybe = 0;
      future_maybe = 0;
      handovers.delete();
      ends_matched = 0;
      dones_matched = 0;
      next_window = 0;
      expected.delete();
      expected_position = 0;
      flush_started = 0;
      order_broken = 0;
      flush_results = 0;
      exported.delete();
      last_not_ready = NEVER;
      held_logged = 0;
      out_results = 0;
      out_exports = 0;
      out_saturated = 0;
      out_window_ends = 0;
      out_skips = 0;
      out_events = 0;
      out_linear = 0;
      exact_records = 0;
      bounded_records = 0;
      flush_cycles_max = 0;
      empty_flush_cycles_max = 0;
      handover_latency_max = 0;
      flushes_timed = 0;
      flushes_held = 0;
      error_sum = 0.0;
      error_square_sum = 0.0;
      error_count = 0;
      raw_error_sum = 0.0;
      raw_error_square_sum = 0.0;
      raw_error_count = 0;
      results_of_window.delete();
      error_excluded.delete();
      events_of_window.delete();
      ends.delete();
      drain_cycle = NEVER;
      drain_hi = 0;
      count_clear_cycle = NEVER;
      cleared_counted_low = 0;
      cleared_counted_high = 0;
      foreach (counter_base[index]) counter_base[index] = 0;
      status_reads.delete();
      ctrl_writes.delete();
      beat_cycles.delete();
      first_maybe.delete();
      refuse_unknown = 0;
      status_checked = 0;
      status_errors = 0;
      log_line($sformatf("run %0d %0d %0d %0d %0d", cfg.origin, cfg.window_len, cfg.lateness, cfg.type_sel,
                         cfg.export_on));
    endfunction

    function longint cur_at(longint unsigned change_cycle);
      int low = 0;
      int high = cur_edge.size() - 1;
      if (cur_edge.size() == 0 || cur_edge[0] > change_cycle) return cur_value.size() == 0 ? 0 : cur_value[0];
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (cur_edge[middle] <= change_cycle) low = middle;
        else high = middle - 1;
      end
      return cur_value[low];
    endfunction

    // Accepted beat of one port: every record half that is not absent goes to the event file
    function void accept_beat(longint unsigned cycle, int unsigned port, bit [BEAT_W-1:0] data,
                              bit [KEEP_W-1:0] keep);
      if (!active) return;
      if (keep != '0) beat_cycles.push_back(cycle);
      for (int unsigned half = 0; half < 2; half++) begin
        if (keep[RECORD_KEEP_W*half +: RECORD_KEEP_W] == '0) continue;
        log_line($sformatf("input %0d %0d %h %h", cycle, port, keep[RECORD_KEEP_W*half +: RECORD_KEEP_W],
                           data[RECORD_W*half +: RECORD_W]));
      end
      ingest.accept_du_beat(cycle, port, data, keep);
      while (events_seen < ingest.du_events.size()) begin
        du_event_t item = ingest.du_events[events_seen];
        if (window_final.exists(item.window)) classify(events_seen);
        else window_events[item.window].push_back(events_seen);
        events_seen++;
      end
    endfunction

    function void note_cycle(longint unsigned cycle, bit stall0, bit stall1);
      now = cycle;
      if (!active) return;
      ingest.note_cycle(cycle, stall0, stall1);
    endfunction

    // Current window at the observation point, which a close moves by one and a skip by several
    function void note_cur(longint unsigned cycle, longint value);
      longint unsigned change_cycle = cycle - 1;
      if (!active) return;
      if (!cur_synced) begin
        if (value == 0) cur_synced = 1;
        else if (cycle == run_cycle + 16)
          tb_error($sformatf("cycle %0d: current window %0d after an enable from idle", cycle, value));
        return;
      end
      if (value == cur) return;
      if (value < cur) begin
        tb_error($sformatf("cycle %0d: current window moved back from %0d to %0d", cycle, cur, value));
        cur = value;
        return;
      end
      if (value > ingest.cur_hi)
        tb_error($sformatf("cycle %0d: window %0d is current before the close rule allowed it (bound %0d)", cycle,
                           value, ingest.cur_hi));
      for (longint window = cur; window < value; window++) begin
        close_edge[window] = change_cycle;
        log_line($sformatf("close %0d %0d", change_cycle, window));
      end
      cur = value;
      cur_edge.push_back(change_cycle);
      cur_value.push_back(value);
    endfunction

    function du_sketch sketch_of(longint window, int unsigned campaign);
      longint key = window * DU_CAMPAIGNS + campaign;
      if (!sketches.exists(key)) sketches[key] = new();
      return sketches[key];
    endfunction

    function bit has_sketch(longint window, int unsigned campaign);
      return sketches.exists(window * DU_CAMPAIGNS + campaign);
    endfunction

    // Cycles with the port held not ready in [first, last]. A lane moves in every other cycle.
    function longint unsigned stall_cycles(int unsigned port, longint unsigned first, longint unsigned last);
      longint index_first = longint'(first) - longint'(ingest.run_cycle) - 1;
      longint index_last = longint'(last) - longint'(ingest.run_cycle);
      longint unsigned count_first;
      longint unsigned count_last;
      if (ingest.stall_count[port].size() == 0) return 0;
      if (index_last >= ingest.stall_count[port].size()) index_last = ingest.stall_count[port].size() - 1;
      count_first = (index_first < 0) ? 0 : ingest.stall_count[port][index_first];
      count_last = (index_last < 0) ? 0 : ingest.stall_count[port][index_last];
      return count_last - count_first;
    endfunction

    // Classify one event against the observed closes. It leaves its lane within the close latency of its
    // acceptance, not counting the cycles its port was held, so it can be counted, late or early, or either.
    function void classify(int unsigned index);
      du_event_t item = ingest.du_events[index];
      longint window = item.window;
      longint unsigned accepted = item.cycle;
      longint unsigned closed = close_edge.exists(window) ? close_edge[window] : NEVER;
      longint unsigned horizon = accepted + DU_CLOSE_LATENCY;
      bit before_clear = count_clear_cycle != NEVER && accepted < count_clear_cycle;
      longint cur_first = cur_at(accepted);
      longint cur_last;
      bit can_late;
      bit can_early;
      bit sure;
      du_sketch sketch;
      int unsigned register_index;
      int unsigned rank;
      horizon += stall_cycles(item.port, accepted, now);
      if (horizon > now) horizon = now;
      cur_last = cur_at(horizon);
      if (cur_last < cur_first) cur_last = cur_first;

      // The counters restart at a clear, so events accepted before it are left out of the late and early counts
      if (accepted >= closed || window < cur_first) begin
        if (!before_clear) late_sure++;
        return;
      end
      if (window >= cur_last + 3) begin
        if (!before_clear) early_sure++;
        return;
      end
      can_early = window >= cur_first + 3;
      can_late = closed != NEVER && closed - accepted - stall_cycles(item.port, accepted, closed) <= DU_CLOSE_LATENCY;

      // A drain judges a window only once no record is left inside, so an event accepted before the drain
      // write cannot turn late by a close that no watermark or future event allowed before it. Without
      // source aging nothing else moves the watermark once ingest has stopped.
      if (can_late && accepted < drain_cycle && closed >= drain_cycle && window + 1 > drain_hi &&
          (cfg.idle_timeout == 0 || cfg.tick_period == 0))
        can_late = 0;
      if (!before_clear) begin
        if (can_early) early_maybe++;
        if (can_late) late_maybe++;
        if (can_early || can_late) dropped_maybe++;
        if (window >= cur_first + 2) future_maybe++;
      end
      sure = !can_early && !can_late;
      if (!first_maybe.exists(window) || accepted < first_maybe[window]) first_maybe[window] = accepted;
      if (before_clear && now >= count_clear_cycle) begin
        cleared_counted_high++;
        if (sure) cleared_counted_low++;
      end

      // Registers are maxima, so the order of the updates does not matter
      register_index = du_index_of(item.user);
      rank = du_rank_of(item.user);
      sketch = sketch_of(window, item.campaign);
      if (sketch.high[register_index] < rank) sketch.high[register_index] = 6'(rank);
      if (!counted_high.exists(window)) begin
        counted_high[window] = 0;
        counted_low[window] = 0;
      end
      counted_high[window]++;
      if (sure) begin
        if (sketch.low[register_index] < rank) sketch.low[register_index] = 6'(rank);
        sketch.sure_events++;
        sketch.users[item.user] = 1;
        counted_low[window]++;
      end else begin
        sketch.maybe_events++;
      end
    endfunction

    function void finalize_upto(longint last_window);
      longint windows[$];
      foreach (window_events[window]) if (window <= last_window && !window_final.exists(window)) windows.push_back(window);
      foreach (windows[index]) begin
        longint window = windows[index];
        int unsigned members[$] = window_events[window];
        window_final[window] = 1;
        foreach (members[position]) classify(members[position]);
        window_events.delete(window);
      end
    endfunction

    function bit data_sure(longint window);
      return counted_low.exists(window) && counted_low[window] != 0;
    endfunction

    function bit data_maybe(longint window);
      return counted_high.exists(window) && counted_high[window] != 0;
    endfunction

    // A hand-over at the observation points
    function void note_handover(longint unsigned cycle, longint window, bit scan);
      du_handover item = new();
      if (!active) return;
      log_line($sformatf("handover %0d %0d %0d", cycle, window, scan));
      held_logged = 0;
      if (handovers.size() > dones_matched)
        tb_error($sformatf("cycle %0d: hand-over of window %0d while the flush of window %0d runs", cycle, window,
                           handovers[dones_matched].window));
      if (scan && window >= cur)
        tb_error($sformatf("cycle %0d: hand-over of window %0d, which has not closed (current window %0d)", cycle,
                           window, cur));
      if (scan && close_edge.exists(window) && cycle - close_edge[window] > handover_latency_max)
        handover_latency_max = cycle - close_edge[window];
      item.window = window;
      item.scan = scan;
      item.cycle = cycle;
      handovers.push_back(item);
      if (scan) finalize_upto(window);
    endfunction

    function void note_done(longint unsigned cycle);
      du_handover item;
      if (!active) return;
      if (dones_matched >= handovers.size()) begin
        tb_error($sformatf("cycle %0d: flush done without a hand-over", cycle));
        return;
      end
      log_line($sformatf("done %0d", cycle));
      item = handovers[dones_matched++];
      item.done_cycle = cycle;
      item.held = last_not_ready != NEVER && last_not_ready >= item.cycle;
      if (item.scan && close_edge.exists(item.window + 1) && close_edge[item.window + 1] + 2 < cycle)
        tb_error($sformatf("cycle %0d: window %0d closed at cycle %0d, before the flush of window %0d had finished",
                           cycle, item.window + 1, close_edge[item.window + 1], item.window));
      if (item.ended) time_flush(item);
    endfunction

    // Flush duration, once both the done pulse and the window-end record are seen
    function void time_flush(du_handover item);
      longint unsigned duration;
      if (!item.scan || item.timed || item.done_cycle == NEVER) return;
      item.timed = 1;
      duration = item.done_cycle - item.cycle;
      if (item.held) begin
        flushes_held++;
        return;
      end
      flushes_timed++;
      if (item.empty) begin
        if (duration > empty_flush_cycles_max) empty_flush_cycles_max = duration;
        if (duration >= DU_EMPTY_FLUSH_LIMIT)
          tb_error($sformatf("the flush of window %0d without data took %0d cycles, %0d allowed", item.window,
                             duration, DU_EMPTY_FLUSH_LIMIT - 1));
      end else begin
        if (duration > flush_cycles_max) flush_cycles_max = duration;
        if (duration > DU_FLUSH_LIMIT)
          tb_error($sformatf("the flush of window %0d took %0d cycles from its hand-over, %0d allowed", item.window,
                             duration, DU_FLUSH_LIMIT));
      end
    endfunction

    // Output TREADY once per cycle: the first cycle it is low after each hand-over goes to the event file
    function void note_sink(longint unsigned cycle, bit ready);
      if (!active || ready) return;
      last_not_ready = cycle;
      if (held_logged) return;
      log_line($sformatf("held %0d", cycle));
      held_logged = 1;
    endfunction

    // A drain closes the current window for as long as it or the next one holds data. No event can count
    // beyond the window after the close bound, so the drain ends at most two windows past that bound.
    function void note_drain(longint unsigned cycle);
      draining = 1;
      drain_cycle = cycle;
      drain_hi = ingest.cur_hi;
      ingest.raise_hi(ingest.cur_hi + 2, cycle);
    endfunction

    // Expected records of the walk of one window in the exact order of the specification
    function void plan_walk(longint window);
      expected.delete();
      expected_position = 0;
      for (int unsigned step = 0; step < DU_CAMPAIGNS + DU_RESULT_LAG; step++) begin
        if (cfg.export_on && step >= DU_RESULT_LAG && step - DU_RESULT_LAG < DU_CAMPAIGNS)
          plan_result(window, step - DU_RESULT_LAG);
        if (cfg.export_on && step < DU_CAMPAIGNS)
          for (int unsigned beat = 0; beat < DU_EXPORT_BEATS; beat++)
            expected.push_back('{KIND_DU_EXPORT, step, beat, 1'b0});
        if (!cfg.export_on && step < DU_CAMPAIGNS) plan_result(window, step);
      end
    endfunction

    function void plan_result(longint window, int unsigned campaign);
      du_sketch sketch;
      int unsigned zeros_low;
      int unsigned zeros_high;
      bit [127:0] z;
      if (!has_sketch(window, campaign)) return;
      sketch = sketch_of(window, campaign);
      du_summary(sketch.low, zeros_low, z);
      du_summary(sketch.high, zeros_high, z);
      if (zeros_high == DU_M) return;
      expected.push_back('{KIND_DU_RESULT, campaign, 0, zeros_low == DU_M});
    endfunction

    // One output beat
    function void observe_output(longint unsigned cycle, bit [RECORD_W-1:0] data);
      int unsigned kind = data[7:0];
      if (!active) begin
        tb_error($sformatf("cycle %0d: output record of kind %0h outside a run", cycle, kind));
        return;
      end
      log_line($sformatf("record %0d %064h", cycle, data));
      if (kind == KIND_DU_WINDOW_END) begin
        check_window_end(cycle, data);
        return;
      end
      if (kind != KIND_DU_RESULT && kind != KIND_DU_EXPORT) begin
        tb_error($sformatf("cycle %0d: output record of unknown kind %0h", cycle, kind));
        return;
      end
      if (ends_matched >= handovers.size() || !handovers[ends_matched].scan) begin
        tb_error($sformatf("cycle %0d: record of kind %0h without a flush", cycle, kind));
        return;
      end
      if (longint'(data[63:32]) != handovers[ends_matched].window && kind == KIND_DU_RESULT)
        tb_error($sformatf("cycle %0d: result of window %0d during the flush of window %0d", cycle,
                           longint'(data[63:32]), handovers[ends_matched].window));
      if (!flush_started) begin
        flush_started = 1;
        if (!data_maybe(handovers[ends_matched].window))
          tb_error($sformatf("cycle %0d: the flush of window %0d writes records, but no event can be in it", cycle,
                             handovers[ends_matched].window));
        plan_walk(handovers[ends_matched].window);
      end
      match_expected(cycle, kind, data[31:16], (kind == KIND_DU_EXPORT) ? data[15:8] : 0);
      if (kind == KIND_DU_EXPORT) check_export(cycle, handovers[ends_matched].window, data);
      else check_result(cycle, handovers[ends_matched].window, data);
    endfunction

    // Step through the planned order, passing over results that may be absent
    function void match_expected(longint unsigned cycle, int unsigned kind, int unsigned campaign, int unsigned beat);
      int unsigned position = expected_position;
      while (position < expected.size() && expected[position].optional &&
             !(expected[position].kind == kind && expected[position].campaign == campaign &&
               expected[position].beat == beat))
        position++;
      if (position < expected.size() && expected[position].kind == kind && expected[position].campaign == campaign &&
          expected[position].beat == beat) begin
        expected_position = position + 1;
        return;
      end
      if (!order_broken) begin
        if (position < expected.size())
          tb_error($sformatf("cycle %0d: record of kind %0h campaign %0d beat %0d, expected kind %0h campaign %0d beat %0d",
                             cycle, kind, campaign, beat, expected[position].kind, expected[position].campaign,
                             expected[position].beat));
        else
          tb_error($sformatf("cycle %0d: record of kind %0h campaign %0d beat %0d after the last expected record",
                             cycle, kind, campaign, beat));
      end
      order_broken = 1;
      for (int unsigned later = position; later < expected.size(); later++) begin
        if (expected[later].kind == kind && expected[later].campaign == campaign && expected[later].beat == beat) begin
          expected_position = later + 1;
          return;
        end
      end
    endfunction

    function void check_export(longint unsigned cycle, longint window, bit [RECORD_W-1:0] data);
      int unsigned campaign = data[31:16];
      int unsigned beat = data[15:8];
      int unsigned count = (beat == DU_EXPORT_BEATS - 1) ? DU_M - DU_EXPORT_REGS * beat : DU_EXPORT_REGS;
      du_sketch sketch = has_sketch(window, campaign) ? sketch_of(window, campaign) : null;
      out_exports++;
      if (campaign >= DU_CAMPAIGNS || beat >= DU_EXPORT_BEATS) begin
        tb_error($sformatf("cycle %0d: export record of campaign %0d beat %0d", cycle, campaign, beat));
        return;
      end
      if ((data >> (32 + DU_REGISTER_W * count)) != '0)
        tb_error($sformatf("cycle %0d: export beat %0d of campaign %0d has nonzero bits above its registers", cycle,
                           beat, campaign));
      if (!exported.exists(campaign)) exported[campaign] = '{default: 0};
      for (int unsigned position = 0; position < count; position++) begin
        int unsigned index = DU_EXPORT_REGS * beat + position;
        int unsigned value = data[32 + DU_REGISTER_W * position +: DU_REGISTER_W];
        int unsigned low = (sketch == null) ? 0 : sketch.low[index];
        int unsigned high = (sketch == null) ? 0 : sketch.high[index];
        exported[campaign][index] = 6'(value);
        if (value < low || value > high)
          tb_error($sformatf("cycle %0d: window %0d campaign %0d exports register %0d as %0d, the model allows %0d to %0d",
                             cycle, window, campaign, index, value, low, high));
      end
    endfunction

    function void check_result(longint unsigned cycle, longint window, bit [RECORD_W-1:0] data);
      int unsigned campaign = data[31:16];
      int unsigned flags = data[15:8];
      longint unsigned estimate = data[95:64];
      int unsigned zeros = data[104:96];
      bit [127:0] z = 128'(data[193:128]);
      string name = $sformatf("result of window %0d campaign %0d", window, campaign);
      longint unsigned expected_estimate;
      int unsigned expected_flags;
      int unsigned zeros_low;
      int unsigned zeros_high;
      bit [127:0] z_low;
      bit [127:0] z_high;
      du_sketch sketch;
      out_results++;
      flush_results++;
      if (flags & FLAG_DU_SATURATED) out_saturated++;
      if (flags & FLAG_DU_LINEAR) out_linear++;
      if (data[127:105] != '0 || data[207:194] != '0) tb_error($sformatf("%s has nonzero unused bits", name));
      if (data[255:208] != 48'(cfg.start_of(window)))
        tb_error($sformatf("%s has start %0d, expected %0d", name, data[255:208], cfg.start_of(window)));
      if (campaign >= DU_CAMPAIGNS || !has_sketch(window, campaign)) begin
        tb_error($sformatf("%s names a campaign without events", name));
        return;
      end

      // The estimate follows from the record's own V and Z
      du_estimate(zeros, z, expected_estimate, expected_flags);
      if (zeros >= DU_M) tb_error($sformatf("%s has V %0d", name, zeros));
      if (estimate != expected_estimate || flags != expected_flags)
        tb_error($sformatf("%s has estimate %0d flags %0h, its V %0d and Z %0h give %0d flags %0h", name, estimate,
                           flags, zeros, z, expected_estimate, expected_flags));

      // V and Z lie between those of the upper and the lower registers
      sketch = sketch_of(window, campaign);
      du_summary(sketch.low, zeros_low, z_low);
      du_summary(sketch.high, zeros_high, z_high);
      if (zeros < zeros_high || zeros > zeros_low || z < z_high || z > z_low)
        tb_error($sformatf("%s has V %0d Z %0h, the model allows V %0d to %0d and Z %0h to %0h", name, zeros, z,
                           zeros_high, zeros_low, z_high, z_low));
      if (sketch.exact()) begin
        exact_records++;
        if (sketch.users.size() != 0 && !error_excluded.exists(campaign)) begin
          real error = (real'(estimate) - real'(sketch.users.size())) / real'(sketch.users.size());
          error_sum += error;
          error_square_sum += error * error;
          error_count++;

          // Estimates of the raw HyperLogLog range, neither linear counting nor saturated
          if (flags == 0) begin
            raw_error_sum += error;
            raw_error_square_sum += error * error;
            raw_error_count++;
          end
        end
      end else begin
        bounded_records++;
      end

      // With export on, V and Z are those of the registers just exported
      if (cfg.export_on) begin
        if (!exported.exists(campaign)) begin
          tb_error($sformatf("%s comes before its export records", name));
        end else begin
          int unsigned zeros_exported;
          bit [127:0] z_exported;
          du_registers_t registers = exported[campaign];
          du_summary(registers, zeros_exported, z_exported);
          if (zeros_exported != zeros || z_exported != z)
            tb_error($sformatf("%s has V %0d Z %0h, its exported registers give V %0d Z %0h", name, zeros, z,
                               zeros_exported, z_exported));
          exported.delete(campaign);
        end
      end
    endfunction

    function void check_window_end(longint unsigned cycle, bit [RECORD_W-1:0] data);
      int unsigned flags = data[15:8];
      longint window = longint'(data[63:32]);
      longint unsigned results = data[95:64];
      longint unsigned covered = data[127:96];
      longint unsigned events = data[175:128];
      bit skip = (flags & FLAG_DU_SKIP) != 0;
      string what = $sformatf("window-end of window %0d", window);
      du_handover handover;
      out_window_ends++;
      out_events += events;
      if (flags & ~FLAG_DU_SKIP) tb_error($sformatf("%s has flags %0h", what, flags));
      if (data[31:16] != '0 || data[207:176] != '0) tb_error($sformatf("%s has nonzero unused bits", what));
      if (window != next_window) tb_error($sformatf("cycle %0d: %s, expected window %0d next", cycle, what, next_window));
      if (data[255:208] != 48'(cfg.start_of(window)))
        tb_error($sformatf("%s has start %0d, expected %0d", what, data[255:208], cfg.start_of(window)));
      if (ends_matched >= handovers.size()) begin
        tb_error($sformatf("cycle %0d: %s without a hand-over", cycle, what));
        handover = new();
        handover.window = window;
        handover.scan = !skip;
      end else begin
        handover = handovers[ends_matched++];
      end
      if (handover.window != window || handover.scan == skip)
        tb_error($sformatf("%s (skip %0d) follows the hand-over of window %0d with scan %0d", what, skip,
                           handover.window, handover.scan));
      handover.ended = 1;
      handover.end_cycle = cycle;
      ends.push_back('{window, skip, covered, results, events, cycle});

      // Skip-ahead
      if (skip) begin
        longint after = window + longint'(covered);
        out_skips++;
        if (covered < 1) tb_error($sformatf("%s skips %0d windows", what, covered));
        if (results != 0 || events != 0) tb_error($sformatf("%s of a skip counts results or events", what));
        if (cur < after) tb_error($sformatf("%s skips to window %0d, the current window is %0d", what, after, cur));
        finalize_upto(after - 1);
        for (longint held = window; held < after; held++)
          if (data_sure(held)) tb_error($sformatf("%s skipped window %0d, which holds counted events", what, held));
        for (longint held = window; held < after; held++) release_window(held);
        next_window = after;
        flush_started = 0;
        return;
      end

      // Close of one window, with or without its walk
      if (covered != 1) tb_error($sformatf("%s covers %0d windows", what, covered));
      if (!flush_started) begin
        handover.empty = 1;
        if (data_sure(window))
          tb_error($sformatf("cycle %0d: %s ends a flush without records, but window %0d holds counted events", cycle,
                             what, window));
      end else begin
        int unsigned position = expected_position;
        while (position < expected.size() && expected[position].optional) position++;
        if (position < expected.size() && !order_broken)
          tb_error($sformatf("cycle %0d: %s comes before the record of kind %0h campaign %0d beat %0d", cycle, what,
                             expected[position].kind, expected[position].campaign, expected[position].beat));
      end
      if (results != flush_results)
        tb_error($sformatf("%s counts %0d results, %0d were written", what, results, flush_results));
      if (events < (counted_low.exists(window) ? counted_low[window] : 0) ||
          events > (counted_high.exists(window) ? counted_high[window] : 0))
        tb_error($sformatf("%s counts %0d events, the model allows %0d to %0d", what, events,
                           counted_low.exists(window) ? counted_low[window] : 0,
                           counted_high.exists(window) ? counted_high[window] : 0));
      foreach (exported[campaign]) begin
        int unsigned zeros;
        bit [127:0] z;
        du_summary(exported[campaign], zeros, z);
        if (zeros != DU_M)
          tb_error($sformatf("%s: campaign %0d exported %0d nonzero registers and has no result record", what,
                             campaign, DU_M - zeros));
      end
      results_of_window[window] = results;
      events_of_window[window] = events;
      release_window(window);
      next_window = window + 1;
      flush_started = 0;
      order_broken = 0;
      flush_results = 0;
      expected.delete();
      exported.delete();
      if (handover.done_cycle != NEVER) time_flush(handover);
    endfunction

    // Control writes and STATUS reads of the run, the reads judged when the run ends
    function void note_ctrl(longint unsigned accepted, longint unsigned answered, bit [31:0] data);
      if (!active) return;
      ctrl_writes.push_back('{accepted, answered, data});
      if (data & CTRL_CLEAR_COUNT) clear_counts(accepted);
    endfunction

    function void note_refused_enable();
      if (active) refuse_unknown = 1;
    endfunction

    function void note_status(longint unsigned accepted, longint unsigned answered, bit [31:0] value);
      if (!active) return;
      status_reads.push_back('{accepted - STATUS_LEAD, answered + STATUS_LAG, value});
    endfunction

    // Restart the expected counters. The model takes the clear as exact, so no record may be on its way.
    function void clear_counts(longint unsigned cycle);
      count_clear_cycle = cycle;
      foreach (ingest.records_port[port]) ingest.records_port[port] = 0;
      ingest.events_in = 0;
      ingest.reject_version = 0;
      ingest.reject_type = 0;
      ingest.reject_reserved = 0;
      ingest.reject_keep = 0;
      ingest.wm_ignored = 0;
      ingest.wm_regressed = 0;
      ingest.wm_accepted = 0;
      ingest.no_user = 0;
      ingest.campaign_range = 0;
      ingest.filtered = 0;
      out_results = 0;
      out_exports = 0;
      out_saturated = 0;
      out_window_ends = 0;
      out_skips = 0;
      out_events = 0;
    endfunction

    // Parity state in a cycle: draining from the close to the hand-over, flushing until the window-end record
    // has left the port, open again from the next cycle
    function int unsigned parity_state_at(int unsigned parity, longint unsigned cycle);
      foreach (handovers[index]) begin
        du_handover item = handovers[index];
        longint unsigned closed;
        if (!item.scan || int'(item.window % 2) != parity) continue;
        closed = close_edge.exists(item.window) ? close_edge[item.window] + 1 : item.cycle;
        if (cycle >= closed && cycle < item.cycle) return TABLE_STATE_DRAINING;
        if (cycle >= item.cycle && cycle <= item.end_cycle) return TABLE_STATE_FLUSHING;
      end
      return TABLE_STATE_OPEN;
    endfunction

    function bit flushing_at(longint unsigned cycle);
      foreach (handovers[index])
        if (cycle >= handovers[index].cycle && cycle <= handovers[index].end_cycle) return 1;
      return 0;
    endfunction

    // A parity surely holds data from its hand-over to its release when a sure event was counted in it
    function bit data_must(longint unsigned cycle);
      foreach (handovers[index]) begin
        du_handover item = handovers[index];
        if (item.scan && data_sure(item.window) && cycle >= item.cycle && cycle <= item.end_cycle) return 1;
      end
      return 0;
    endfunction

    // A parity can hold data from the first event that may count in its window until its release
    function bit data_may(longint unsigned cycle, longint unsigned window_end[longint]);
      foreach (first_maybe[window]) begin
        longint unsigned last = window_end.exists(window) ? window_end[window] + 1 : NEVER;
        if (cycle >= first_maybe[window] && cycle <= last) return 1;
      end
      return 0;
    endfunction

    // Last accepted beat at or before a cycle, NEVER when none
    function longint unsigned last_beat_before(longint unsigned cycle);
      int low = 0;
      int high = beat_cycles.size() - 1;
      if (beat_cycles.size() == 0 || beat_cycles[0] > cycle) return NEVER;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (beat_cycles[middle] <= cycle) low = middle;
        else high = middle - 1;
      end
      return beat_cycles[low];
    endfunction

    // Cycles after which every accepted record has surely left the ports, the hash, the lanes and the banks
    function bit records_settled(longint unsigned cycle);
      longint unsigned last = last_beat_before(cycle);
      if (last == NEVER) return 1;
      return last + DU_CLOSE_LATENCY + HANDOVER_LATENCY + stall_cycles(0, last, cycle) + stall_cycles(1, last, cycle) < cycle;
    endfunction

    function bit idle_may(longint unsigned cycle);
      longint unsigned last = last_beat_before(cycle - 1);
      if (parity_state_at(0, cycle) != TABLE_STATE_OPEN || parity_state_at(1, cycle) != TABLE_STATE_OPEN) return 0;
      if (data_must(cycle)) return 0;
      return last == NEVER || last + IDLE_RECORD_CYCLES < cycle;
    endfunction

    // IDLE must be set with every record settled, no close allowed but not taken, and nothing under way nearby
    function bit idle_must(longint unsigned cycle, longint unsigned window_end[longint]);
      if (!records_settled(cycle) || cur_at(cycle) != ingest.hi_at(cycle)) return 0;
      for (longint unsigned near = cycle - 4; near <= cycle + 4; near++)
        if (parity_state_at(0, near) != TABLE_STATE_OPEN || parity_state_at(1, near) != TABLE_STATE_OPEN ||
            flushing_at(near) || data_may(near, window_end))
          return 0;
      return 1;
    endfunction

    function bit [1:0] enabled_at(longint unsigned cycle);
      bit value = 1;
      foreach (ctrl_writes[index]) begin
        if (cycle < ctrl_writes[index].first) break;
        if (cycle <= ctrl_writes[index].last) return 2'b11;
        value = ctrl_writes[index].data[0];
      end
      return value ? 2'b10 : 2'b01;
    endfunction

    // DRAIN_DONE: cleared by the enable of the run and by each drain, set once the drain's last release is past
    function bit [1:0] drain_done_at(longint unsigned cycle, longint unsigned window_end[longint], output int clear_point);
      bit [1:0] allowed = 2'b01;
      bit enabled = 1;
      clear_point = -1;
      foreach (ctrl_writes[index]) begin
        du_ctrl_write_t write = ctrl_writes[index];
        bit clears = write.data[1] || (write.data[0] && !enabled);
        enabled = write.data[0];
        if (!clears) continue;
        if (cycle < write.first) break;
        clear_point = index;
        if (cycle <= write.last) begin
          allowed = 2'b11;
        end else if (!write.data[1]) begin
          allowed = 2'b01;
        end else begin
          // Low until the release of every window the drain closed; set at the latest a little after every
          // flush under way at the drain has also ended and every record has settled
          longint unsigned floor = write.last;
          longint unsigned ceiling = write.last;
          foreach (handovers[position]) begin
            du_handover item = handovers[position];
            if (item.end_cycle + 1 < write.first) continue;
            if (item.end_cycle + 1 > ceiling) ceiling = item.end_cycle + 1;
            if (item.scan && close_edge.exists(item.window) && close_edge[item.window] + 1 >= write.first &&
                item.end_cycle + 1 > floor)
              floor = item.end_cycle + 1;
          end
          if (cycle < floor) allowed = 2'b01;
          else if (cycle >= ceiling + DRAIN_DONE_LIMIT && records_settled(cycle - DRAIN_DONE_LIMIT)) allowed = 2'b10;
          else allowed = 2'b11;
        end
      end
      return allowed;
    endfunction

    // Judge every STATUS read of the run against the model
    function void check_status_reads();
      longint unsigned window_end[longint];
      int done_point = -2;
      longint unsigned done_seen_last = 0;
      foreach (handovers[index])
        if (handovers[index].scan) window_end[handovers[index].window] = handovers[index].end_cycle;
      foreach (status_reads[index]) begin
        du_status_read_t read = status_reads[index];
        bit [31:0] value = read.value;
        bit [3:0] parity_allowed[2] = '{4'b0, 4'b0};
        bit [1:0] flushing_allowed = 0;
        bit [1:0] data_allowed = 0;
        bit [1:0] idle_allowed = 0;
        bit [1:0] enabled_allowed = 0;
        bit [1:0] drain_allowed = 0;
        int point_first = -1;
        int point_last = -1;
        string what = $sformatf("STATUS %h read in cycles %0d to %0d", value, read.first, read.last);
        status_checked++;
        // Only the value read needs to be found allowed, which saves the costly searches
        for (longint unsigned cycle = read.first; cycle <= read.last; cycle++) begin
          int point;
          for (int unsigned parity = 0; parity < 2; parity++) parity_allowed[parity][parity_state_at(parity, cycle)] = 1;
          flushing_allowed[flushing_at(cycle)] = 1;
          if (value[12] && !data_allowed[1]) data_allowed[1] = data_may(cycle, window_end);
          if (!value[12] && !data_allowed[0]) data_allowed[0] = !data_must(cycle);
          if (value[2] && !idle_allowed[1]) idle_allowed[1] = idle_may(cycle);
          if (!value[2] && !idle_allowed[0]) idle_allowed[0] = !idle_must(cycle, window_end);
          enabled_allowed |= enabled_at(cycle);
          drain_allowed |= drain_done_at(cycle, window_end, point);
          if (cycle == read.first) point_first = point;
          point_last = point;
        end

        // Fields the run fixes
        if (!value[0]) status_error($sformatf("%s: INIT_DONE low during a run", what));
        if (!refuse_unknown && value[10:8] != 0) status_error($sformatf("%s: REFUSE %0d after an accepted enable", what,
                                                                        value[10:8]));
        if ((value & ~STATUS_DEFINED) != 0) status_error($sformatf("%s: bits above DATA set", what));

        // Fields that follow the windows, flushes and control writes
        for (int unsigned parity = 0; parity < 2; parity++) begin
          int unsigned state = value[STATUS_PARITY0_LSB + 2 * parity +: 2];
          if (!parity_allowed[parity][state])
            status_error($sformatf("%s: parity %0d reads state %0d, the model allows %b (bit per state)", what, parity,
                                   state, parity_allowed[parity]));
        end
        if (!flushing_allowed[value[11]])
          status_error($sformatf("%s: FLUSHING %0d, which the model rules out in those cycles", what, value[11]));
        if (!data_allowed[value[12]])
          status_error($sformatf("%s: DATA %0d, which the model rules out in those cycles", what, value[12]));
        if (!idle_allowed[value[2]])
          status_error($sformatf("%s: IDLE %0d, which the model rules out in those cycles", what, value[2]));
        if (value[2] && (value[12] || value[7:4] != 0))
          status_error($sformatf("%s: IDLE with a parity not open or holding data", what));

        // A drain ends only once neither open window holds data, and leaves the counter idle
        if (value[3] && (!value[2] || value[12] || value[11] || value[7:4] != 0))
          status_error($sformatf("%s: DRAIN_DONE on a counter that is not idle", what));
        if (!enabled_allowed[value[1]])
          status_error($sformatf("%s: ENABLED %0d, which the model rules out in those cycles", what, value[1]));
        if (!drain_allowed[value[3]])
          status_error($sformatf("%s: DRAIN_DONE %0d, which the model rules out in those cycles", what, value[3]));

        // Once DRAIN_DONE has been read set, it stays set until the next enable or drain
        if (point_first == point_last && point_first == done_point && read.first > done_seen_last && !value[3])
          status_error($sformatf("%s: DRAIN_DONE fell after it was read set", what));
        if (value[3] && point_first == point_last && point_first >= 0) begin
          done_point = point_first;
          done_seen_last = read.last;
        end
      end
      if (status_errors > STATUS_ERRORS_SHOWN)
        tb_error($sformatf("%0d STATUS errors in all, %0d shown", status_errors, STATUS_ERRORS_SHOWN));
      $display("run %0d: %0d STATUS reads checked against the model, %0d errors", run_index, status_checked,
               status_errors);
    endfunction

    function void status_error(string message);
      status_errors++;
      if (status_errors <= STATUS_ERRORS_SHOWN) tb_error(message);
    endfunction

    // Drop the registers of a window whose records are checked
    function void release_window(longint window);
      for (int unsigned campaign = 0; campaign < DU_CAMPAIGNS; campaign++)
        if (has_sketch(window, campaign)) sketches.delete(window * DU_CAMPAIGNS + campaign);
    endfunction

    // End of run: the counter is idle and its counters have been read
    function void final_check(du_counters_t counter);
      longint unsigned late_low;
      longint unsigned late_high;
      longint unsigned early_low;
      longint unsigned early_high;
      longint unsigned records_in;
      longint unsigned records_out;
      finalize_upto(64'sh7FFF_FFFF_FFFF_FFFF);

      if (ends_matched != handovers.size())
        tb_error($sformatf("%0d hand-overs without a window-end record", handovers.size() - ends_matched));
      if (dones_matched != handovers.size())
        tb_error($sformatf("%0d hand-overs without flush done", handovers.size() - dones_matched));
      if (flush_started) tb_error("records of a flush without its window-end record");
      foreach (counted_low[window])
        if (window >= next_window && counted_low[window] != 0)
          tb_error($sformatf("window %0d holds counted events, but the window-end records stop at window %0d", window,
                             next_window - 1));

      // Counters from the record checks
      check_counter(counter, DU_CNT_RECORDS_PORT0, ingest.records_port[0]);
      check_counter(counter, DU_CNT_RECORDS_PORT1, ingest.records_port[1]);
      check_counter(counter, DU_CNT_EVENTS_IN, ingest.events_in);
      check_counter(counter, DU_CNT_REJECT_VERSION, ingest.reject_version);
      check_counter(counter, DU_CNT_REJECT_TYPE, ingest.reject_type);
      check_counter(counter, DU_CNT_REJECT_RESERVED, ingest.reject_reserved);
      check_counter(counter, DU_CNT_REJECT_KEEP, ingest.reject_keep);
      check_counter(counter, DU_CNT_NO_USER, ingest.no_user);
      check_counter(counter, DU_CNT_CAMPAIGN_RANGE, ingest.campaign_range);
      check_counter(counter, DU_CNT_FILTERED, ingest.filtered);
      check_counter(counter, DU_CNT_WM_IGNORED, ingest.wm_ignored);
      check_counter(counter, DU_CNT_WM_REGRESSED, ingest.wm_regressed);
      check_counter(counter, DU_CNT_WM_ACCEPTED, ingest.wm_accepted);

      // Counters from the output
      check_counter(counter, DU_CNT_RESULT_RECORDS, out_results);
      check_counter(counter, DU_CNT_EXPORT_BEATS, out_exports);
      check_counter(counter, DU_CNT_SATURATIONS, out_saturated);
      check_counter(counter, DU_CNT_WINDOW_END_RECORDS, out_window_ends);
      check_counter(counter, DU_CNT_WINDOWS_CLOSED, out_window_ends);
      check_counter(counter, DU_CNT_SKIP_AHEADS, out_skips);
      if (counter[DU_CNT_EVENTS_COUNTED] + cleared_counted_low > out_events ||
          counter[DU_CNT_EVENTS_COUNTED] + cleared_counted_high < out_events)
        tb_error($sformatf("EVENTS_COUNTED reads %0d, the window-end records count %0d of which %0d to %0d came before the counter clear",
                           counter[DU_CNT_EVENTS_COUNTED], out_events, cleared_counted_low, cleared_counted_high));

      // Late and early events within the close latency rule
      late_low = late_sure;
      late_high = late_sure + late_maybe;
      early_low = early_sure;
      early_high = early_sure + early_maybe;
      if (counter[DU_CNT_EVENTS_LATE] < late_low || counter[DU_CNT_EVENTS_LATE] > late_high)
        tb_error($sformatf("EVENTS_LATE reads %0d, expected %0d to %0d", counter[DU_CNT_EVENTS_LATE], late_low,
                           late_high));
      if (counter[DU_CNT_EVENTS_EARLY] < early_low || counter[DU_CNT_EVENTS_EARLY] > early_high)
        tb_error($sformatf("EVENTS_EARLY reads %0d, expected %0d to %0d", counter[DU_CNT_EVENTS_EARLY], early_low,
                           early_high));
      if (counter[DU_CNT_EVENTS_LATE] + counter[DU_CNT_EVENTS_EARLY] > late_sure + early_sure + dropped_maybe)
        tb_error($sformatf("EVENTS_LATE + EVENTS_EARLY reads %0d, at most %0d events can have been dropped",
                           counter[DU_CNT_EVENTS_LATE] + counter[DU_CNT_EVENTS_EARLY],
                           late_sure + early_sure + dropped_maybe));
      if (counter[DU_CNT_FORCE_CLOSES] > future_maybe || counter[DU_CNT_FORCE_CLOSES] > out_window_ends)
        tb_error($sformatf("FORCE_CLOSES reads %0d, only %0d events could be two windows ahead",
                           counter[DU_CNT_FORCE_CLOSES], future_maybe));

      // Conservation on the idle counter
      records_in = counter[DU_CNT_RECORDS_PORT0] + counter[DU_CNT_RECORDS_PORT1];
      records_out = counter[DU_CNT_REJECT_KEEP] + counter[DU_CNT_REJECT_VERSION] + counter[DU_CNT_REJECT_TYPE] +
                    counter[DU_CNT_REJECT_RESERVED] + counter[DU_CNT_WM_IGNORED] + counter[DU_CNT_WM_REGRESSED] +
                    counter[DU_CNT_WM_ACCEPTED] + counter[DU_CNT_NO_USER] + counter[DU_CNT_CAMPAIGN_RANGE] +
                    counter[DU_CNT_FILTERED] + counter[DU_CNT_EVENTS_IN];
      if (records_in != records_out)
        tb_error($sformatf("records accepted %0d differ from the %0d records checked out", records_in, records_out));
      if (counter[DU_CNT_EVENTS_IN] != counter[DU_CNT_EVENTS_COUNTED] + counter[DU_CNT_EVENTS_LATE] +
                                       counter[DU_CNT_EVENTS_EARLY])
        tb_error($sformatf("EVENTS_IN %0d differs from EVENTS_COUNTED %0d + EVENTS_LATE %0d + EVENTS_EARLY %0d",
                           counter[DU_CNT_EVENTS_IN], counter[DU_CNT_EVENTS_COUNTED], counter[DU_CNT_EVENTS_LATE],
                           counter[DU_CNT_EVENTS_EARLY]));

      check_status_reads();

      // The event file holds the counts of the whole run, so the values read before a counter clear are added
      foreach (counter[index]) counter[index] += counter_base[index];
      log_line($sformatf("counters %s", counters_text(counter)));
      log_line("end");
      active = 0;
      ingest.active = 0;
    endfunction

    static function string counters_text(du_counters_t counter);
      string text = "";
      foreach (counter[index]) text = {text, (index == 0) ? "" : " ", $sformatf("%0d", counter[index])};
      return text;
    endfunction

    static function void check_counter(du_counters_t counter, int unsigned index, longint unsigned expected);
      if (counter[index] != expected)
        tb_error($sformatf("counter %s reads %0d, expected %0d", du_counter_name(index), counter[index], expected));
    endfunction
  endclass

  // Register map of the counter as software sees it
  class du_reg_model;
    bit [31:0] config_value[bit [11:0]];
    bit enabled;
    bit init_done;
    bit drain_done;
    int unsigned refuse;

    // State that follows the windows and the traffic, set from what the test did
    bit holds_data;
    longint unsigned cur_window;
    longint unsigned cur_start;
    longint unsigned eff_wm;
    bit [63:0] active;
    bit [31:0] queue_peak[NUM_LANES];
    longint unsigned counters[DU_NUM_COUNTERS];

    // One high-word latch serves every 48-bit value
    bit [15:0] latched_high;

    function new();
      reset();
    endfunction

    function void reset();
      config_value.delete();
      config_value[REG_WINDOW_LEN_LO] = 0;
      config_value[REG_WINDOW_LEN_HI] = 0;
      config_value[REG_ORIGIN_LO] = 0;
      config_value[REG_ORIGIN_HI] = 0;
      config_value[REG_LATENESS_LO] = 0;
      config_value[REG_LATENESS_HI] = 0;
      config_value[REG_TICK_PERIOD] = 32'h1000;
      config_value[REG_IDLE_TIMEOUT] = 32'h100;
      config_value[REG_SOURCE_ENABLE_0] = '1;
      config_value[REG_SOURCE_ENABLE_1] = '1;
      config_value[REG_TYPE_SEL] = 3;
      config_value[REG_EXPORT] = 0;
      enabled = 0;
      init_done = 0;
      drain_done = 0;
      refuse = REFUSE_NONE;
      holds_data = 0;
      cur_window = 0;
      cur_start = 0;
      eff_wm = 0;
      active = '1;
      foreach (queue_peak[lane]) queue_peak[lane] = 0;
      foreach (counters[index]) counters[index] = 0;
      latched_high = 0;
    endfunction

    // Address classes
    static function bit is_config(bit [11:0] address);
      return address >= REG_WINDOW_LEN_LO && address <= REG_EXPORT;
    endfunction

    static function bit is_read_only(bit [11:0] address);
      if (address inside {REG_ID, REG_VERSION, REG_PARAMS, REG_PARAMS_1, REG_STATUS, REG_SOURCE_ACTIVE_0,
                          REG_SOURCE_ACTIVE_1})
        return 1;
      if (address >= REG_CUR_WINDOW && address <= REG_EFF_WM_HI) return 1;
      if (address >= REG_QUEUE_PEAK && address < REG_QUEUE_PEAK + 4 * NUM_LANES) return 1;
      return address >= REG_COUNTER && address < REG_COUNTER + 8 * DU_NUM_COUNTERS;
    endfunction

    static function bit is_mapped(bit [11:0] address);
      address[1:0] = 0;
      return address == REG_CTRL || is_config(address) || is_read_only(address);
    endfunction

    // Bits of a configuration register that hold a value
    static function bit [31:0] field_mask(bit [11:0] address);
      case (address)
        REG_WINDOW_LEN_HI, REG_ORIGIN_HI, REG_LATENESS_HI, REG_TICK_PERIOD: return 32'h0000_FFFF;
        REG_IDLE_TIMEOUT: return 32'h0000_0FFF;
        REG_TYPE_SEL: return 32'h3;
        REG_EXPORT: return 32'h1;
        default: return '1;
      endcase
    endfunction

    function longint unsigned wide_config(bit [11:0] low_address);
      return {config_value[low_address + 4][15:0], config_value[low_address]};
    endfunction

    function bit [63:0] source_enable();
      return {config_value[REG_SOURCE_ENABLE_1], config_value[REG_SOURCE_ENABLE_0]};
    endfunction

    function bit idle();
      return init_done && !holds_data;
    endfunction

    // First reason in the order of the STATUS.REFUSE table
    function int unsigned refuse_reason();
      longint unsigned length = wide_config(REG_WINDOW_LEN_LO);
      longint unsigned origin = wide_config(REG_ORIGIN_LO);
      longint unsigned lateness = wide_config(REG_LATENESS_LO);
      if (length == 0) return REFUSE_LENGTH_ZERO;
      if (lateness >= length) return REFUSE_LATENESS;
      if (source_enable() == 0) return REFUSE_NO_SOURCE;
      if (origin + 4 * length > MAX48) return REFUSE_OVERFLOW;
      if (config_value[REG_TYPE_SEL][1:0] == 0) return REFUSE_TYPE_SEL;
      return REFUSE_NONE;
    endfunction

    function bit [31:0] status();
      bit [31:0] value = 0;
      value[0] = init_done;
      value[1] = enabled;
      value[2] = idle();
      value[3] = drain_done;
      if (!init_done) value[7:4] = 4'hF;
      value[10:8] = 3'(refuse);
      value[12] = holds_data;
      return value;
    endfunction

    // Response to a write, and its effect
    function bit [1:0] write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
      bit [31:0] byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      address[1:0] = 0;
      if (address == REG_CTRL) return write_ctrl(data, strobe[0]);
      if (!is_config(address)) return RESP_SLVERR;
      if (enabled || !idle()) return RESP_SLVERR;
      config_value[address] = ((config_value[address] & ~byte_mask) | (data & byte_mask)) & field_mask(address);
      return RESP_OKAY;
    endfunction

    function bit [1:0] write_ctrl(bit [31:0] data, bit low_byte);
      bit enable = low_byte ? data[0] : enabled;
      bit drain = low_byte && (data & CTRL_DRAIN) != 0;
      if (drain && (enabled || enable)) return RESP_SLVERR;
      if (enable && !enabled) begin
        int unsigned reason = refuse_reason();
        if (reason != REFUSE_NONE) begin
          refuse = reason;
          return RESP_SLVERR;
        end
        refuse = REFUSE_NONE;
        drain_done = 0;

        // An enable from idle starts at window 0 with every enabled source active at watermark zero
        if (idle()) begin
          cur_window = 0;
          cur_start = wide_config(REG_ORIGIN_LO);
          eff_wm = 0;
          active = '1;
        end
      end
      enabled = enable;
      if (low_byte && (data & CTRL_CLEAR_COUNT) != 0) foreach (counters[index]) counters[index] = 0;
      if (low_byte && (data & CTRL_CLEAR_PEAK) != 0) foreach (queue_peak[lane]) queue_peak[lane] = 0;
      if (drain) drain_done = 0;
      return RESP_OKAY;
    endfunction

    // Response and data of a read. Reading a low word latches its high word.
    function bit [1:0] read(bit [11:0] address, output bit [31:0] data);
      data = 0;
      address[1:0] = 0;
      if (is_config(address)) begin
        data = config_value[address];
        return RESP_OKAY;
      end
      if (address >= REG_QUEUE_PEAK && address < REG_QUEUE_PEAK + 4 * NUM_LANES) begin
        data = queue_peak[(address - REG_QUEUE_PEAK) / 4];
        return RESP_OKAY;
      end
      if (address >= REG_COUNTER && address < REG_COUNTER + 8 * DU_NUM_COUNTERS) begin
        longint unsigned value = counters[(address - REG_COUNTER) / 8];
        if (address[2] == 0) begin
          data = value[31:0];
          latched_high = value[47:32];
        end else begin
          data = 32'(latched_high);
        end
        return RESP_OKAY;
      end
      case (address)
        REG_ID: data = DU_ID_VALUE;
        REG_VERSION: data = DU_VERSION_VALUE;
        REG_PARAMS: data = DU_PARAMS_VALUE;
        REG_PARAMS_1: data = DU_PARAMS_1_VALUE;
        REG_CTRL: data = 32'(enabled);
        REG_STATUS: data = status();
        REG_CUR_WINDOW: data = cur_window[31:0];
        REG_CUR_START_LO: begin
          data = cur_start[31:0];
          latched_high = cur_start[47:32];
        end
        REG_EFF_WM_LO: begin
          data = eff_wm[31:0];
          latched_high = eff_wm[47:32];
        end
        REG_CUR_START_HI, REG_EFF_WM_HI: data = 32'(latched_high);
        REG_SOURCE_ACTIVE_0: data = config_value[REG_SOURCE_ENABLE_0] & active[31:0];
        REG_SOURCE_ACTIVE_1: data = config_value[REG_SOURCE_ENABLE_1] & active[63:32];
        default: return RESP_SLVERR;
      endcase
      return RESP_OKAY;
    endfunction

    // The writes of a run start as the testbench makes them: configuration, both clears, then the enable
    function void start_run(du_config cfg);
      bit [1:0] response = RESP_OKAY;
      response |= write(REG_WINDOW_LEN_LO, cfg.window_len[31:0], 4'hF);
      response |= write(REG_WINDOW_LEN_HI, 32'(cfg.window_len[47:32]), 4'hF);
      response |= write(REG_ORIGIN_LO, cfg.origin[31:0], 4'hF);
      response |= write(REG_ORIGIN_HI, 32'(cfg.origin[47:32]), 4'hF);
      response |= write(REG_LATENESS_LO, cfg.lateness[31:0], 4'hF);
      response |= write(REG_LATENESS_HI, 32'(cfg.lateness[47:32]), 4'hF);
      response |= write(REG_TICK_PERIOD, cfg.tick_period, 4'hF);
      response |= write(REG_IDLE_TIMEOUT, cfg.idle_timeout, 4'hF);
      response |= write(REG_SOURCE_ENABLE_0, cfg.source_enable[31:0], 4'hF);
      response |= write(REG_SOURCE_ENABLE_1, cfg.source_enable[63:32], 4'hF);
      response |= write(REG_TYPE_SEL, cfg.type_sel, 4'hF);
      response |= write(REG_EXPORT, 32'(cfg.export_on), 4'hF);
      response |= write(REG_CTRL, CTRL_CLEAR_COUNT | CTRL_CLEAR_PEAK, 4'hF);
      response |= write(REG_CTRL, CTRL_ENABLE, 4'hF);
      if (response != RESP_OKAY) tb_error("the register model refuses the start of a run");
    endfunction
  endclass

endpackage
