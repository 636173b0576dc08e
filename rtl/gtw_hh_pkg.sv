// Heavy-hitter engine shared definitions

package gtw_hh_pkg;

  import gtw_pkg::*;

  // Full-size defaults
  localparam int unsigned HH_ROWS_DEF = 4;
  localparam int unsigned HH_CELLS_DEF = 512;
  localparam int unsigned HH_CANDIDATES_DEF = 32;
  localparam int unsigned HH_TOPK_MAX_DEF = 32;

  // Fixed sizes
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SLOT_COUNT_W = 32;
  localparam int unsigned ESTIMATE_W = 35;
  localparam int unsigned THRESHOLD_W = 32;
  localparam int unsigned PANES_W = 3;
  localparam int unsigned PANES_MAX = 6;
  localparam int unsigned TOPK_W = 6;
  localparam int unsigned WEIGHT_W = UPD_EVENTS_W;
  localparam int unsigned MARKS = 16;
  localparam int unsigned MARK_W = 4;

  // Row hash matrix: bit i of the cell index in row r is the parity of key & ROW_HASH_MATRIX[r][i].
  // The words are the first 32 bits of the fractional parts of the cube roots of the first 36
  // primes, nine per row.
  localparam int unsigned ROW_HASH_ROWS = 4;
  localparam int unsigned ROW_HASH_BITS = 9;

  localparam logic [KEY_W-1:0] ROW_HASH_MATRIX[ROW_HASH_ROWS][ROW_HASH_BITS] = '{
    '{32'h428A2F98, 32'h71374491, 32'hB5C0FBCF, 32'hE9B5DBA5, 32'h3956C25B,
      32'h59F111F1, 32'h923F82A4, 32'hAB1C5ED5, 32'hD807AA98},
    '{32'h12835B01, 32'h243185BE, 32'h550C7DC3, 32'h72BE5D74, 32'h80DEB1FE,
      32'h9BDC06A7, 32'hC19BF174, 32'hE49B69C1, 32'hEFBE4786},
    '{32'h0FC19DC6, 32'h240CA1CC, 32'h2DE92C6F, 32'h4A7484AA, 32'h5CB0A9DC,
      32'h76F988DA, 32'h983E5152, 32'hA831C66D, 32'hB00327C8},
    '{32'hBF597FC7, 32'hC6E00BF3, 32'hD5A79147, 32'h06CA6351, 32'h14292967,
      32'h27B70A85, 32'h2E1B2138, 32'h4D2C6DFC, 32'h53380D13}
  };

  // Only the low bits of the row number select a row.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROW_HASH_BITS-1:0] row_hash(input int unsigned row,
                                                        input logic [KEY_W-1:0] key);
    logic [ROW_HASH_BITS-1:0] index;
    for (int unsigned i = 0; i < ROW_HASH_BITS; i++) begin
      index[i] = ^(key & ROW_HASH_MATRIX[row][i]);
    end
    return index;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slots from pane P to pane P+COUNT-1, as a mask over the eight slots
  function automatic logic [SLOTS-1:0] pane_mask(input logic [SLOT_W-1:0] first_slot,
                                                 input logic [SLOT_W:0] count);
    logic [2*SLOTS-1:0] run;
    run = {SLOTS'(0), SLOTS'((9'd1 << count) - 9'd1)} << first_slot;
    return run[SLOTS-1:0] | run[2*SLOTS-1:SLOTS];
  endfunction

  // Weight select bits
  localparam int unsigned WEIGHT_IMPRESSIONS = 0;
  localparam int unsigned WEIGHT_CLICKS = 1;

  // Output record kinds and flags
  typedef enum logic [7:0] {
    HH_KIND_RESULT     = 8'h11,
    HH_KIND_REPORT_END = 8'h12
  } hh_kind_e;

  localparam int unsigned HH_FLAG_SATURATED = 0;
  localparam int unsigned HH_FLAG_SKIP = 0;
  localparam int unsigned HH_FLAG_INCOMPLETE = 1;

  // Result record
  typedef struct packed {
    logic [OUT_W-ESTIMATE_W-96-1:0] reserved;
    logic [ESTIMATE_W-1:0]          estimate;
    logic [KEY_W-1:0]               key;
    logic [WINDOW_W-1:0]            pane;
    logic [7:0]                     panes;
    logic [7:0]                     rank;
    logic [7:0]                     flags;
    logic [7:0]                     kind;
  } hh_result_t;

  // Report-end record over the same 256 bits
  typedef struct packed {
    logic [TIME_W-1:0]      pane_start;
    logic [47:0]            reserved;
    logic [THRESHOLD_W-1:0] threshold;
    logic [31:0]            panes_covered;
    logic [31:0]            above_threshold;
    logic [WINDOW_W-1:0]    pane;
    logic [7:0]             panes;
    logic [7:0]             results;
    logic [7:0]             flags;
    logic [7:0]             kind;
  } hh_report_end_t;

  // Probe result from a bank
  typedef struct packed {
    logic [KEY_W-1:0]      key;
    logic [ESTIMATE_W-1:0] estimate;
    logic                  saturated;
  } probe_result_t;

  // Enable refusal reasons, extending those of Gigha-TWA
  typedef enum logic [2:0] {
    HH_REFUSE_NONE      = 3'd0,
    HH_REFUSE_LEN_ZERO  = 3'd1,
    HH_REFUSE_LATENESS  = 3'd2,
    HH_REFUSE_NO_SOURCE = 3'd3,
    HH_REFUSE_OVERFLOW  = 3'd4,
    HH_REFUSE_PANES     = 3'd5,
    HH_REFUSE_WEIGHT    = 3'd6
  } hh_refuse_e;

  // Event counters, in register-map order
  typedef enum int unsigned {
    HH_CNT_RECORDS_PORT0 = 0,
    HH_CNT_RECORDS_PORT1,
    HH_CNT_EVENTS_IN,
    HH_CNT_EVENTS_COUNTED,
    HH_CNT_EVENTS_LATE,
    HH_CNT_EVENTS_EARLY,
    HH_CNT_REJECT_VERSION,
    HH_CNT_REJECT_TYPE,
    HH_CNT_REJECT_RESERVED,
    HH_CNT_REJECT_KEEP,
    HH_CNT_WM_IGNORED,
    HH_CNT_WM_REGRESSED,
    HH_CNT_WM_ACCEPTED,
    HH_CNT_PANES_CLOSED,
    HH_CNT_FORCE_CLOSES,
    HH_CNT_SKIP_AHEADS,
    HH_CNT_BACKPRESSURE_PORT0,
    HH_CNT_BACKPRESSURE_PORT1,
    HH_CNT_ADMISSIONS,
    HH_CNT_REFUSALS,
    HH_CNT_EVICTIONS,
    HH_CNT_REPORTS,
    HH_CNT_RESULT_RECORDS,
    HH_CNT_INCOMPLETE_REPORTS,
    HH_CNT_NUM
  } hh_counter_e;

endpackage
