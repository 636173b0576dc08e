// Gigha-TWA shared definitions

package gtw_pkg;

  // Full-size defaults
  localparam int unsigned NUM_PORTS_DEF = 2;
  localparam int unsigned NUM_BANKS_DEF = 4;
  localparam int unsigned QUEUE_DEPTH_DEF = 8;
  localparam int unsigned WM_FIFO_DEPTH_DEF = 12;
  localparam int unsigned BUCKETS_DEF = 256;
  localparam int unsigned WAYS_DEF = 8;
  localparam int unsigned NUM_SOURCES_DEF = 64;
  localparam int unsigned RING_COLUMNS_DEF = 4;
  localparam int unsigned RING_COL_DEPTH_DEF = 256;
  localparam int unsigned FLUSH_FIFO_DEPTH_DEF = 32;

  // Fixed widths
  localparam int unsigned RECORD_W = 256;
  localparam int unsigned BEAT_W = 2 * RECORD_W;
  localparam int unsigned KEEP_HALF_W = RECORD_W / 8;
  localparam int unsigned OUT_W = 256;
  localparam int unsigned TIME_W = 48;
  localparam int unsigned KEY_W = 32;
  localparam int unsigned SOURCE_W = 16;
  localparam int unsigned COST_IN_W = 32;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned COST_W = 48;
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned HASH_W = 32;
  localparam int unsigned BUCKET_FIELD_W = 8;
  localparam int unsigned CNT_W = 48;
  localparam int unsigned CNT_INCR_W = 8;

  // Hash field positions
  localparam int unsigned HASH_BUCKET0_LSB = 2;
  localparam int unsigned HASH_BUCKET1_LSB = 10;

  // Input record reserved fields
  localparam int unsigned REC_RSVD0_W = 16;
  localparam int unsigned REC_RSVD1_W = 96;

  localparam logic [7:0] RECORD_VERSION = 8'h01;
  localparam logic [7:0] RECORD_VERSION_2 = 8'h02;

  // Version 2 fields over the reserved bytes 20 to 31 of version 1
  localparam int unsigned CAMPAIGN_FIELD_W = 16;
  localparam int unsigned USER_W = 64;

  typedef struct packed {
    logic [USER_W-1:0]           user;
    logic [15:0]                 reserved2;
    logic [CAMPAIGN_FIELD_W-1:0] campaign;
  } v2_fields_t;

  // Reasons for which a companion block leaves a valid event uncounted, one bit each
  localparam int unsigned EXCLUDE_W = 3;
  localparam int unsigned EXCLUDE_NO_USER = 0;
  localparam int unsigned EXCLUDE_CAMPAIGN = 1;
  localparam int unsigned EXCLUDE_FILTERED = 2;

  typedef enum logic [7:0] {
    REC_TYPE_IMPRESSION = 8'd1,
    REC_TYPE_CLICK      = 8'd2,
    REC_TYPE_WATERMARK  = 8'd3
  } rec_type_e;

  typedef struct packed {
    logic [REC_RSVD1_W-1:0] reserved1;
    logic [COST_IN_W-1:0]   cost;
    logic [REC_RSVD0_W-1:0] reserved0;
    logic [TIME_W-1:0]      time_ms;
    logic [KEY_W-1:0]       ad_id;
    logic [SOURCE_W-1:0]    source;
    logic [7:0]             rec_type;
    logic [7:0]             version;
  } in_record_t;

  // Version and reserved bytes of a record, as the shared checks judge them. Each check reads only
  // its own fields of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic record_version_ok(input in_record_t record);
    return (record.version == RECORD_VERSION) || (record.version == RECORD_VERSION_2);
  endfunction

  function automatic logic record_reserved_ok(input in_record_t record);
    v2_fields_t fields;
    fields = v2_fields_t'(record.reserved1);
    if (record.reserved0 != '0) begin
      return 1'b0;
    end
    if (record.version == RECORD_VERSION_2) begin
      return fields.reserved2 == '0;
    end
    return record.reserved1 == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Output record kinds and flags
  typedef enum logic [7:0] {
    OUT_KIND_RESULT     = 8'd1,
    OUT_KIND_WINDOW_END = 8'd2,
    OUT_KIND_LATE       = 8'd3,
    OUT_KIND_EARLY      = 8'd4,
    OUT_KIND_SPILL      = 8'd5
  } out_kind_e;

  localparam int unsigned FLAG_SAT_IMPRESSIONS = 0;
  localparam int unsigned FLAG_SAT_CLICKS = 1;
  localparam int unsigned FLAG_SAT_COST = 2;
  localparam int unsigned FLAG_SKIP = 0;

  // Result, late, early and spill corrections share this layout
  typedef struct packed {
    logic [TIME_W-1:0]   time_ms;
    logic [COST_W-1:0]   cost;
    logic [COUNT_W-1:0]  clicks;
    logic [COUNT_W-1:0]  impressions;
    logic [KEY_W-1:0]    key;
    logic [WINDOW_W-1:0] window;
    logic [SOURCE_W-1:0] source;
    logic [7:0]          flags;
    logic [7:0]          kind;
  } out_record_t;

  // Window-end layout over the same 256 bits
  typedef struct packed {
    logic [TIME_W-1:0]   window_start;
    logic [COST_W-1:0]   reserved1;
    logic [31:0]         windows_covered;
    logic [31:0]         spilled_events;
    logic [31:0]         result_records;
    logic [WINDOW_W-1:0] window;
    logic [15:0]         reserved0;
    logic [7:0]          flags;
    logic [7:0]          kind;
  } out_window_end_t;

  // Window classes
  typedef enum logic [2:0] {
    CLASS_LATE    = 3'd0,
    CLASS_CURRENT = 3'd1,
    CLASS_NEXT    = 3'd2,
    CLASS_FUTURE  = 3'd3,
    CLASS_EARLY   = 3'd4
  } window_class_e;

  // Live window boundaries, driven by window control
  typedef struct packed {
    logic [WINDOW_W-1:0] cur_index;
    logic [TIME_W-1:0]   cur_start;
    logic [TIME_W-1:0]   next_start;
    logic [TIME_W-1:0]   next_end;
    logic [TIME_W-1:0]   far_end;
  } bounds_t;

  // Lane queue entry (one or two records of one key)
  typedef struct packed {
    logic [KEY_W-1:0]            key;
    logic                        parity;
    logic [BUCKET_FIELD_W-1:0]   bucket1;
    logic [BUCKET_FIELD_W-1:0]   bucket0;
    logic [1:0]                  impressions;
    logic [1:0]                  clicks;
    logic [COST_IN_W:0]          cost;
  } queue_entry_t;

  // Per-lane counts carried from the crossbar to a bank
  typedef struct packed {
    logic [1:0]         impressions;
    logic [1:0]         clicks;
    logic [COST_IN_W:0] cost;
  } lane_counts_t;

  // Key, parity and buckets of a granted update
  typedef struct packed {
    logic [KEY_W-1:0]          key;
    logic                      parity;
    logic [BUCKET_FIELD_W-1:0] bucket1;
    logic [BUCKET_FIELD_W-1:0] bucket0;
  } update_tag_t;

  // Merged update counts (up to four lanes of two records)
  localparam int unsigned UPD_EVENTS_W = 4;
  localparam int unsigned UPD_COST_W = COST_IN_W + 3;

  // Counter table entry, in use while it holds an impression or a click
  typedef struct packed {
    logic [KEY_W-1:0]     key;
    logic [COUNT_W-1:0]   impressions;
    logic [COUNT_W-1:0]   clicks;
    logic [COST_W-1:0]    cost;
  } table_entry_t;

  localparam int unsigned TABLE_ENTRY_W = $bits(table_entry_t);

  // The key and cost of the entry play no part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_in_use(input table_entry_t entry);
    return (entry.impressions != '0) || (entry.clicks != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Side ring entry
  typedef enum logic [1:0] {
    SIDE_LATE  = 2'd1,
    SIDE_EARLY = 2'd2,
    SIDE_SPILL = 2'd3
  } side_kind_e;

  typedef struct packed {
    logic [1:0]              kind;
    logic [SOURCE_W-1:0]     source;
    logic [KEY_W-1:0]        key;
    logic [UPD_EVENTS_W-1:0] impressions;
    logic [UPD_EVENTS_W-1:0] clicks;
    logic [UPD_COST_W-1:0]   cost;
    logic [TIME_W-1:0]       stamp;
  } side_entry_t;

  localparam int unsigned SIDE_ENTRY_W = $bits(side_entry_t);

  // Spill leaving a bank
  typedef struct packed {
    logic [KEY_W-1:0]        key;
    logic                    parity;
    logic [UPD_EVENTS_W-1:0] impressions;
    logic [UPD_EVENTS_W-1:0] clicks;
    logic [UPD_COST_W-1:0]   cost;
  } spill_t;

  // Configuration held by the registers
  typedef struct packed {
    logic [TIME_W-1:0] window_len;
    logic [TIME_W-1:0] origin;
    logic [TIME_W-1:0] lateness;
    logic [15:0]       tick_period;
    logic [11:0]       idle_timeout;
  } config_t;

  // Table states
  typedef enum logic [1:0] {
    TABLE_OPEN     = 2'd0,
    TABLE_DRAINING = 2'd1,
    TABLE_FLUSHING = 2'd2,
    TABLE_CLEARING = 2'd3
  } table_state_e;

  // Enable refusal reasons
  typedef enum logic [2:0] {
    REFUSE_NONE       = 3'd0,
    REFUSE_LEN_ZERO   = 3'd1,
    REFUSE_LATENESS   = 3'd2,
    REFUSE_NO_SOURCE  = 3'd3,
    REFUSE_OVERFLOW   = 3'd4
  } refuse_e;

  // Event counters, in register-map order
  typedef enum int unsigned {
    CNT_RECORDS_PORT0 = 0,
    CNT_RECORDS_PORT1,
    CNT_EVENTS_IN,
    CNT_EVENTS_COUNTED,
    CNT_EVENTS_LATE,
    CNT_EVENTS_EARLY,
    CNT_EVENTS_SPILLED,
    CNT_EVENTS_CORRECTED,
    CNT_DROPPED_LATE,
    CNT_DROPPED_SPILL,
    CNT_REJECT_VERSION,
    CNT_REJECT_TYPE,
    CNT_REJECT_RESERVED,
    CNT_REJECT_KEEP,
    CNT_WM_IGNORED,
    CNT_WM_REGRESSED,
    CNT_WM_ACCEPTED,
    CNT_WINDOWS_CLOSED,
    CNT_FORCE_CLOSES,
    CNT_SKIP_AHEADS,
    CNT_BACKPRESSURE_PORT0,
    CNT_BACKPRESSURE_PORT1,
    CNT_RESULT_RECORDS,
    CNT_CORRECTION_RECORDS,
    CNT_NUM
  } counter_e;

  // Nonlinear 32-bit key mixer in three pipeline steps
  function automatic logic [HASH_W-1:0] hash_step0(input logic [HASH_W-1:0] value);
    logic [HASH_W-1:0] mixed;
    mixed = value ^ (value >> 16);
    return mixed * 32'h85EB_CA6B;
  endfunction

  function automatic logic [HASH_W-1:0] hash_step1(input logic [HASH_W-1:0] value);
    logic [HASH_W-1:0] mixed;
    mixed = value ^ (value >> 13);
    return mixed * 32'hC2B2_AE35;
  endfunction

  function automatic logic [HASH_W-1:0] hash_step2(input logic [HASH_W-1:0] value);
    return value ^ (value >> 16);
  endfunction

  function automatic logic [HASH_W-1:0] key_hash(input logic [KEY_W-1:0] key);
    return hash_step2(hash_step1(hash_step0(key)));
  endfunction

endpackage
