// Distinct-user counter definitions

package gtw_du_pkg;

  import gtw_pkg::*;

  // Full-size defaults
  localparam int unsigned DU_CAMPAIGNS_DEF = 1024;
  localparam int unsigned DU_INDEX_BITS_DEF = 8;
  localparam int unsigned DU_REGS_PER_WORD_DEF = 8;
  localparam int unsigned DU_RESULT_LAG_DEF = 8;

  // Fixed widths
  localparam int unsigned DU_REG_W = 6;
  localparam int unsigned DU_HASH_W = 64;
  localparam int unsigned DU_ESTIMATE_W = 32;
  localparam int unsigned DU_Z_W = 66;
  localparam int unsigned DU_V_W = 9;
  localparam int unsigned DU_EVENTS_W = 48;

  // Update key: rank, register index and campaign from bit 0 up
  localparam int unsigned DU_KEY_INDEX_LSB = DU_REG_W;

  // Registers per export beat, after a 32-bit header
  localparam int unsigned DU_EXPORT_REGS = 37;

  // Output record kinds and flags
  localparam logic [7:0] DU_KIND_RESULT = 8'h21;
  localparam logic [7:0] DU_KIND_WINDOW_END = 8'h22;
  localparam logic [7:0] DU_KIND_EXPORT = 8'h23;

  localparam int unsigned DU_FLAG_SATURATED = 0;
  localparam int unsigned DU_FLAG_LINEAR = 1;
  localparam int unsigned DU_FLAG_SKIP = 0;

  // Result record
  typedef struct packed {
    logic [TIME_W-1:0]        window_start;
    logic [13:0]              reserved1;
    logic [DU_Z_W-1:0]        z;
    logic [22:0]              reserved0;
    logic [DU_V_W-1:0]        v;
    logic [DU_ESTIMATE_W-1:0] estimate;
    logic [WINDOW_W-1:0]      window;
    logic [15:0]              campaign;
    logic [7:0]               flags;
    logic [7:0]               kind;
  } du_result_t;

  // Window-end record
  typedef struct packed {
    logic [TIME_W-1:0]      window_start;
    logic [31:0]            reserved1;
    logic [DU_EVENTS_W-1:0] events;
    logic [31:0]            windows_covered;
    logic [31:0]            campaigns;
    logic [WINDOW_W-1:0]    window;
    logic [15:0]            reserved0;
    logic [7:0]             flags;
    logic [7:0]             kind;
  } du_window_end_t;

  // Export beat
  typedef struct packed {
    logic [1:0]                             reserved;
    logic [DU_EXPORT_REGS*DU_REG_W-1:0]     registers;
    logic [15:0]                            campaign;
    logic [7:0]                             beat;
    logic [7:0]                             kind;
  } du_export_t;

  // Type select bits
  localparam int unsigned DU_TYPE_IMPRESSIONS = 0;
  localparam int unsigned DU_TYPE_CLICKS = 1;

  // Enable refusal beyond the shared reasons
  localparam logic [2:0] DU_REFUSE_TYPE_SEL = 3'd5;

  // Event counters, in register-map order
  typedef enum int unsigned {
    DU_CNT_RECORDS_PORT0 = 0,
    DU_CNT_RECORDS_PORT1,
    DU_CNT_EVENTS_IN,
    DU_CNT_EVENTS_COUNTED,
    DU_CNT_EVENTS_LATE,
    DU_CNT_EVENTS_EARLY,
    DU_CNT_REJECT_VERSION,
    DU_CNT_REJECT_TYPE,
    DU_CNT_REJECT_RESERVED,
    DU_CNT_REJECT_KEEP,
    DU_CNT_NO_USER,
    DU_CNT_CAMPAIGN_RANGE,
    DU_CNT_FILTERED,
    DU_CNT_WM_IGNORED,
    DU_CNT_WM_REGRESSED,
    DU_CNT_WM_ACCEPTED,
    DU_CNT_WINDOWS_CLOSED,
    DU_CNT_FORCE_CLOSES,
    DU_CNT_SKIP_AHEADS,
    DU_CNT_BACKPRESSURE_PORT0,
    DU_CNT_BACKPRESSURE_PORT1,
    DU_CNT_RESULT_RECORDS,
    DU_CNT_EXPORT_BEATS,
    DU_CNT_SATURATIONS,
    DU_CNT_WINDOW_END_RECORDS,
    DU_CNT_NUM
  } du_counter_e;

  // Build the update key of one register
  function automatic logic [KEY_W-1:0] du_key(input int unsigned index_bits,
                                              input logic [15:0] campaign,
                                              input logic [DU_INDEX_BITS_DEF-1:0] index,
                                              input logic [DU_REG_W-1:0] rank);
    logic [KEY_W-1:0] key;
    key = KEY_W'(rank);
    key |= KEY_W'(index) << DU_KEY_INDEX_LSB;
    key |= KEY_W'(campaign) << (DU_KEY_INDEX_LSB + index_bits);
    return key;
  endfunction

endpackage
