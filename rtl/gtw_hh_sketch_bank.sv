// Sketch bank

module gtw_hh_sketch_bank
  import gtw_pkg::*;
  import gtw_hh_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
    parameter int unsigned ROWS = HH_ROWS_DEF,
    parameter int unsigned CELLS = HH_CELLS_DEF,
    parameter int unsigned CANDIDATES = HH_CANDIDATES_DEF,
    localparam int unsigned CAND_W = (CANDIDATES > 1) ? $clog2(CANDIDATES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Updates from the crossbar
    // The bank hashes the key itself, so the bucket fields and the cost go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         i_upd_valid,
    input  update_tag_t                  i_upd_tag,
    input  logic         [NUM_LANES-1:0] i_upd_mask,
    input  lane_counts_t [NUM_LANES-1:0] i_upd_counts,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_hold,

    // Configuration
    input logic [            1:0]               i_weight_sel,
    input logic [    PANES_W-1:0]               i_panes,
    input logic [THRESHOLD_W-1:0]               i_threshold,
    input logic [            1:0][WINDOW_W-1:0] i_parity_window,

    // Probes
    input  logic                            i_probe_req,
    input  logic          [     CAND_W-1:0] i_probe_entry,
    input  logic                            i_probe_go,
    output logic                            o_probe_ready,
    input  logic          [      SLOTS-1:0] i_report_mask,
    input  logic          [      SLOTS-1:0] i_keep_mask,
    input  logic          [THRESHOLD_W-1:0] i_report_threshold,
    output logic                            o_probe_valid,
    output probe_result_t                   o_probe_result,

    // Slot clears
    input  logic             i_clear_start,
    input  logic [SLOTS-1:0] i_clear_slots,
    output logic             o_clear_done,

    // State and events
    output logic [  CANDIDATES-1:0] o_cand_valid,
    output logic [       SLOTS-1:0] o_slot_written,
    output logic                    o_refuse_valid,
    output logic [    WINDOW_W-1:0] o_refuse_pane,
    output logic [             1:0] o_parity_busy,
    output logic [UPD_EVENTS_W-1:0] o_cnt_counted,
    output logic                    o_cnt_admitted,
    output logic                    o_cnt_refused,
    output logic                    o_cnt_evicted
);

  localparam int unsigned CELL_W = (CELLS > 1) ? $clog2(CELLS) : 1;
  localparam int unsigned CELL_BITS = SLOTS * SLOT_COUNT_W;
  localparam int unsigned PAIRS = SLOTS / 2;
  localparam int unsigned QUADS = SLOTS / 4;
  localparam int unsigned PAIR_W = SLOT_COUNT_W + 1;
  localparam int unsigned QUAD_W = SLOT_COUNT_W + 2;
  localparam int unsigned MIN_ROWS = 4;
  localparam int unsigned MAX_LANES = 4;
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] WAIT_HOLD = WAIT_W'(2);

  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,
    OP_PROBE  = 2'd1,
    OP_CLEAR  = 2'd2
  } op_e;

  // Operation tag
  typedef struct packed {
    op_e               kind;
    logic [KEY_W-1:0]  key;
    logic              parity;
    logic              write;
    logic              saturated;
    logic [CAND_W-1:0] entry;
  } tag_t;

  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [ESTIMATE_W-1:0] estimate_t;

  // Parameter checks
  if ((ROWS < 1) || (ROWS > ROW_HASH_ROWS)) begin : g_bad_rows
    $error("ROWS must be 1 to 4");
  end
  if ((CELLS < 2) || (CELLS > (1 << ROW_HASH_BITS)) || ((CELLS & (CELLS - 1)) != 0)) begin : g_bad_cells
    $error("CELLS must be a power of two from 2 to 512");
  end
  if ((NUM_LANES < 1) || (NUM_LANES > MAX_LANES)) begin : g_bad_lanes
    $error("NUM_LANES must be 1 to 4, so that an update carries at most 8 events");
  end

  function automatic slot_count_t add_weight(input slot_count_t base,
                                             input logic [WEIGHT_W-1:0] weight);
    logic [SLOT_COUNT_W:0] sum;
    sum = {1'b0, base} + (SLOT_COUNT_W + 1)'(weight);
    return sum[SLOT_COUNT_W] ? '1 : sum[SLOT_COUNT_W-1:0];
  endfunction

  function automatic estimate_t smaller(input estimate_t first, input estimate_t second);
    return (second < first) ? second : first;
  endfunction

  // Candidate table
  logic          [  CANDIDATES-1:0]                            cand_valid_r;
  logic          [  CANDIDATES-1:0]                            cand_valid_nxt;
  logic          [       KEY_W-1:0]                            cand_key_r         [CANDIDATES];
  logic          [  CANDIDATES-1:0]                            cand_match;
  logic          [  CANDIDATES-1:0]                            cand_lowest_free;
  logic                                                        table_insert;
  logic                                                        table_refuse;
  logic                                                        table_evict;

  // Panes and admission masks
  logic          [             1:0][ WINDOW_W-1:0]             pane_r;
  logic          [             1:0][    SLOTS-1:0]             admit_mask_r;
  logic          [             1:0][    SLOTS-1:0]             admit_mask_nxt;

  // Clear walk and hold
  logic                                                        clear_active_r;
  logic          [      CELL_W-1:0]                            clear_cell_r;
  logic          [       SLOTS-1:0]                            clear_slots_r;
  logic                                                        clear_go;
  logic                                                        clear_done_r;
  logic          [      WAIT_W-1:0]                            wait_r;
  logic          [      WAIT_W-1:0]                            wait_nxt;
  logic                                                        waiting;
  logic                                                        hold_r;

  // Stage 0: select, hash and read
  logic          [       KEY_W-1:0]                            s0_key;
  logic          [       SLOTS-1:0]                            s0_own;
  logic          [    WEIGHT_W-1:0]                            s0_weight;
  logic          [UPD_EVENTS_W-1:0]                            s0_events;

  // Stage 1: merge, own slot add and pair sums
  logic                                                        s1_valid_r;
  logic                                                        s1_valid_nxt;
  tag_t                                                        s1_tag_r;
  tag_t                                                        s1_tag_nxt;
  logic          [        ROWS-1:0][   CELL_W-1:0]             s1_cell_r;
  logic          [        ROWS-1:0][   CELL_W-1:0]             s1_cell_nxt;
  logic          [       SLOTS-1:0]                            s1_first_mask_r;
  logic          [       SLOTS-1:0]                            s1_first_mask_nxt;
  logic          [       SLOTS-1:0]                            s1_second_mask_r;
  logic          [       SLOTS-1:0]                            s1_second_mask_nxt;
  logic          [       SLOTS-1:0]                            s1_own_r;
  logic          [       SLOTS-1:0]                            s1_write_slots_r;
  logic          [       SLOTS-1:0]                            s1_write_slots_nxt;
  logic          [        ROWS-1:0]                            s1_near_r;
  logic          [        ROWS-1:0]                            s1_near_nxt;
  logic          [        ROWS-1:0]                            s1_far_r;
  logic          [        ROWS-1:0]                            s1_far_nxt;
  logic          [    WEIGHT_W-1:0]                            s1_weight_r;
  logic          [UPD_EVENTS_W-1:0]                            s1_events_r;
  logic                                                        s1_last_r;
  logic          [        ROWS-1:0][CELL_BITS-1:0]             ram_rd_data;
  slot_count_t   [        ROWS-1:0][    SLOTS-1:0]             s1_view;
  slot_count_t   [        ROWS-1:0]                            s1_own_new;
  logic                                                        s1_saturated;

  // Stage 2: RAM write
  logic                                                        s2_valid_r;
  tag_t                                                        s2_tag_r;
  tag_t                                                        s2_tag_nxt;
  logic          [        ROWS-1:0][   CELL_W-1:0]             s2_cell_r;
  logic          [       SLOTS-1:0]                            s2_write_slots_r;
  logic                                                        s2_last_r;
  logic          [        ROWS-1:0][    PAIRS-1:0][PAIR_W-1:0] s2_first_r;
  logic          [        ROWS-1:0][    PAIRS-1:0][PAIR_W-1:0] s2_second_r;
  logic          [        ROWS-1:0][    PAIRS-1:0][PAIR_W-1:0] s2_first_nxt;
  logic          [        ROWS-1:0][    PAIRS-1:0][PAIR_W-1:0] s2_second_nxt;
  slot_count_t   [        ROWS-1:0]                            s2_data;
  slot_count_t   [        ROWS-1:0]                            s2_write_data_r;
  slot_count_t   [        ROWS-1:0]                            s2_write_data_nxt;

  // Write log
  logic          [       SLOTS-1:0]                            log_slots_r;
  slot_count_t   [        ROWS-1:0]                            log_data_r;

  // Stage 3: sums of four slots
  logic                                                        s3_valid_r;
  tag_t                                                        s3_tag_r;
  logic          [        ROWS-1:0][    QUADS-1:0][QUAD_W-1:0] s3_first_r;
  logic          [        ROWS-1:0][    QUADS-1:0][QUAD_W-1:0] s3_second_r;

  // Stage 4: sums of eight slots
  logic                                                        s4_valid_r;
  tag_t                                                        s4_tag_r;
  estimate_t     [        ROWS-1:0]                            s4_first_r;
  estimate_t     [        ROWS-1:0]                            s4_second_r;

  // Stage 5: row sums
  logic                                                        s5_valid_r;
  tag_t                                                        s5_tag_r;
  estimate_t     [        ROWS-1:0]                            s5_first_r;
  estimate_t     [        ROWS-1:0]                            s5_second_r;
  estimate_t     [    MIN_ROWS-1:0]                            s5_row_first;
  estimate_t     [             1:0]                            s6_low_nxt;

  // Stage 6: candidate table
  logic                                                        s6_valid_r;
  tag_t                                                        s6_tag_r;
  estimate_t     [             1:0]                            s6_low_r;
  logic                                                        s6_reach_r;
  logic                                                        s6_below_r;
  logic                                                        s6_reach_nxt;
  logic                                                        s6_below_nxt;
  estimate_t                                                   s6_estimate;

  // Table stage results
  logic                                                        out_update_r;
  logic                                                        out_parity_r;
  logic                                                        probe_valid_r;
  probe_result_t                                               probe_result_r;
  logic                                                        admitted_r;
  logic                                                        refused_r;
  logic                                                        evicted_r;
  logic          [    WINDOW_W-1:0]                            refuse_pane_r;

  // Update parities inside
  logic          [             1:0]                            parity_inside;

  // Register panes and admission masks
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      admit_mask_nxt[p] = pane_mask(
        i_parity_window[p][SLOT_W-1:0] - i_panes + SLOT_W'(1'b1),
        (SLOT_W + 1)'(i_panes) + (SLOT_W + 1)'(1'b1)
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pane_r <= '0;
      admit_mask_r <= '0;
    end else begin
      pane_r <= i_parity_window;
      admit_mask_r <= admit_mask_nxt;
    end
  end

  // Step the clear walk
  assign clear_go = clear_active_r && !i_upd_valid && !i_probe_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b0;
      clear_cell_r   <= '0;
      clear_slots_r  <= '0;
    end else if (i_clear_start) begin
      clear_active_r <= 1'b1;
      clear_cell_r   <= '0;
      clear_slots_r  <= i_clear_slots;
    end else if (clear_go) begin
      clear_active_r <= (32'(clear_cell_r) != CELLS - 1);
      clear_cell_r   <= clear_cell_r + 1'b1;
    end
  end

  // Count waiting cycles
  always_comb begin
    waiting = (i_probe_req && !i_probe_go) || (clear_active_r && !clear_go);
    if (!waiting || i_probe_go || clear_go) begin
      wait_nxt = '0;
    end else if (wait_r >= WAIT_HOLD) begin
      wait_nxt = WAIT_HOLD;
    end else begin
      wait_nxt = wait_r + 1'b1;
    end
  end

  // Hold once, in the cycle after the second waiting cycle. The hold comes from a register, so the
  // crossbar's grant sees no logic of the bank, and it is raised even if that cycle turns out idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      hold_r <= 1'b0;
    end else begin
      wait_r <= wait_nxt;
      hold_r <= waiting && !i_probe_go && !clear_go && (wait_nxt == WAIT_HOLD) && (wait_r != WAIT_HOLD);
    end
  end

  assign o_hold = hold_r;
  assign o_probe_ready = !i_upd_valid;

  // Sum weight and events
  always_comb begin
    s0_weight = '0;
    s0_events = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_upd_mask[l]) begin
        s0_events += UPD_EVENTS_W'(i_upd_counts[l].impressions) +
            UPD_EVENTS_W'(i_upd_counts[l].clicks);
        if (i_weight_sel[WEIGHT_IMPRESSIONS]) begin
          s0_weight += WEIGHT_W'(i_upd_counts[l].impressions);
        end
        if (i_weight_sel[WEIGHT_CLICKS]) begin
          s0_weight += WEIGHT_W'(i_upd_counts[l].clicks);
        end
      end
    end
  end

  // Select the stage 0 operation
  always_comb begin
    s0_key = i_upd_valid ? i_upd_tag.key : cand_key_r[i_probe_entry];
    s0_own = SLOTS'(1'b1) << pane_r[i_upd_tag.parity][SLOT_W-1:0];
    s1_valid_nxt = i_upd_valid || i_probe_go || clear_go;

    s1_tag_nxt = '0;
    s1_tag_nxt.key = s0_key;
    s1_tag_nxt.parity = i_upd_tag.parity;
    s1_tag_nxt.entry = i_probe_entry;
    for (int unsigned r = 0; r < ROWS; r++) begin
      // A build with fewer cells uses the low bits of the index.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ROW_HASH_BITS-1:0] index;
      /* verilator lint_on UNUSEDSIGNAL */
      index = row_hash(r, s0_key);
      s1_cell_nxt[r] = index[CELL_W-1:0];
    end
    s1_first_mask_nxt  = '0;
    s1_second_mask_nxt = '0;
    s1_write_slots_nxt = '0;

    if (i_upd_valid) begin
      s1_tag_nxt.kind = OP_UPDATE;
      s1_tag_nxt.write = (s0_weight != '0);
      s1_first_mask_nxt = admit_mask_r[i_upd_tag.parity] & ~s0_own;
      s1_write_slots_nxt = (s0_weight != '0) ? s0_own : '0;
    end else if (i_probe_go) begin
      s1_tag_nxt.kind = OP_PROBE;
      s1_first_mask_nxt = i_report_mask;
      s1_second_mask_nxt = i_keep_mask;
    end else begin
      s1_tag_nxt.kind = OP_CLEAR;
      s1_write_slots_nxt = clear_slots_r;
      for (int unsigned r = 0; r < ROWS; r++) begin
        s1_cell_nxt[r] = clear_cell_r;
      end
    end
  end

  // Match the cells of the two operations ahead, row by row, a cycle early. In stage 1 the first
  // is in stage 2 and the second in the write log, whose slots are empty when it holds no write.
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      s1_near_nxt[r] = s1_valid_r && (s1_cell_nxt[r] == s1_cell_r[r]);
      s1_far_nxt[r]  = (s1_cell_nxt[r] == s2_cell_r[r]);
    end
  end

  // Stage 1 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_nxt) begin
      s1_tag_r <= s1_tag_nxt;
      s1_cell_r <= s1_cell_nxt;
      s1_first_mask_r <= s1_first_mask_nxt;
      s1_second_mask_r <= s1_second_mask_nxt;
      s1_own_r <= s0_own;
      s1_near_r <= s1_near_nxt;
      s1_far_r <= s1_far_nxt;
      s1_write_slots_r <= s1_write_slots_nxt;
      s1_weight_r <= s0_weight;
      s1_events_r <= s0_events;
      s1_last_r <= (32'(clear_cell_r) == CELLS - 1);
    end
  end

  // An operation reads its cells at the edge that ends its stage 0 cycle c, and the RAM returns
  // the old word for a write at that same edge. The writes driven in cycles c and c+1 are
  // therefore missing. In stage 1 (cycle c+1) the write log holds the first and stage 2 drives
  // the second, and both are merged per slot, the newer last. A clear is merged like an update
  // write, with zeros in its slots.
  always_comb begin
    s1_saturated = 1'b0;
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        s1_view[r][s] = ram_rd_data[r][s*SLOT_COUNT_W+:SLOT_COUNT_W];
        if (s1_far_r[r] && log_slots_r[s]) begin
          s1_view[r][s] = log_data_r[r];
        end
        if (s1_near_r[r] && s2_write_slots_r[s]) begin
          s1_view[r][s] = s2_data[r];
        end
        if (s1_first_mask_r[s] && (s1_view[r][s] == '1)) begin
          s1_saturated = 1'b1;
        end
      end
    end
  end

  // Add the weight to the own slot, and sum the masked slots in pairs. The own slot leaves the
  // admission sum here and travels alone as the first pair of the second sum.
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      slot_count_t own_old;
      own_old = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        own_old |= s1_own_r[s] ? s1_view[r][s] : '0;
      end
      s1_own_new[r] = add_weight(own_old, s1_weight_r);

      for (int unsigned k = 0; k < PAIRS; k++) begin
        s2_first_nxt[r][k] =
            PAIR_W'(s1_first_mask_r[2*k] ? s1_view[r][2*k] : '0) +
            PAIR_W'(s1_first_mask_r[2*k+1] ? s1_view[r][2*k+1] : '0);
        s2_second_nxt[r][k] =
            PAIR_W'(s1_second_mask_r[2*k] ? s1_view[r][2*k] : '0) +
            PAIR_W'(s1_second_mask_r[2*k+1] ? s1_view[r][2*k+1] : '0);
      end
      s2_write_data_nxt[r] = '0;
      if (s1_tag_r.kind == OP_UPDATE) begin
        s2_second_nxt[r][0]  = PAIR_W'(s1_own_new[r]);
        s2_write_data_nxt[r] = s1_own_new[r];
      end
    end
  end

  // Stage 2 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_tag_r <= s2_tag_nxt;
      s2_cell_r <= s1_cell_r;
      s2_write_slots_r <= s1_write_slots_r;
      s2_last_r <= s1_last_r;
      s2_first_r <= s2_first_nxt;
      s2_second_r <= s2_second_nxt;
      s2_write_data_r <= s2_write_data_nxt;
    end
  end

  always_comb begin
    s2_tag_nxt = s1_tag_r;
    s2_tag_nxt.saturated = s1_saturated;
  end

  // The merge takes an update's write value from the first pair of its second sum, and a clear's
  // is zero. The RAMs take a copy of their own, which keeps the merge path off their many inputs.
  always_comb begin
    for (int unsigned r = 0; r < ROWS; r++) begin
      s2_data[r] = s2_second_r[r][0][SLOT_COUNT_W-1:0];
    end
  end

  // Log the stage 2 write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_slots_r <= '0;
    end else begin
      log_slots_r <= s2_valid_r ? s2_write_slots_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      log_data_r <= s2_data;
    end
  end

  // One RAM per row
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic                 rd_en;
    logic [   CELL_W-1:0] rd_addr;
    logic [CELL_BITS-1:0] rd_data;
    logic [    SLOTS-1:0] wr_en;
    logic [   CELL_W-1:0] wr_addr;
    logic [CELL_BITS-1:0] wr_data;

    assign rd_en   = i_upd_valid || i_probe_go;
    assign rd_addr = s1_cell_nxt[r];
    assign wr_en   = s2_valid_r ? s2_write_slots_r : '0;
    assign wr_addr = s2_cell_r[r];
    assign wr_data = {SLOTS{s2_write_data_r[r]}};

    gtw_ram_1r1w #(
        .DEPTH   (CELLS),
        .WIDTH   (CELL_BITS),
        .SEGMENTS(SLOTS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );

    assign ram_rd_data[r] = rd_data;
  end

  // Stage 3 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_tag_r <= s2_tag_r;
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned j = 0; j < QUADS; j++) begin
          s3_first_r[r][j]  <= QUAD_W'(s2_first_r[r][2*j]) + QUAD_W'(s2_first_r[r][2*j+1]);
          s3_second_r[r][j] <= QUAD_W'(s2_second_r[r][2*j]) + QUAD_W'(s2_second_r[r][2*j+1]);
        end
      end
    end
  end

  // Stage 4 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_tag_r <= s3_tag_r;
      for (int unsigned r = 0; r < ROWS; r++) begin
        s4_first_r[r]  <= ESTIMATE_W'(s3_first_r[r][0]) + ESTIMATE_W'(s3_first_r[r][1]);
        s4_second_r[r] <= ESTIMATE_W'(s3_second_r[r][0]) + ESTIMATE_W'(s3_second_r[r][1]);
      end
    end
  end

  // Stage 5 register. An update adds its own slot, the only slot of its second sum. Seven other
  // slots and the own slot stay below 2^35, so the sum needs no wider word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_tag_r <= s4_tag_r;
      for (int unsigned r = 0; r < ROWS; r++) begin
        s5_first_r[r]  <= s4_first_r[r] + ((s4_tag_r.kind == OP_UPDATE) ? s4_second_r[r] : '0);
        s5_second_r[r] <= s4_second_r[r];
      end
    end
  end

  // Compare every row with the thresholds, and take the smaller of each pair of rows. The
  // estimate reaches a threshold exactly when every row does, so no compare waits for the
  // minimum. Rows past ROWS count as the largest sum.
  always_comb begin
    s6_reach_nxt = 1'b1;
    s6_below_nxt = 1'b0;
    s5_row_first = '1;
    for (int unsigned r = 0; r < ROWS; r++) begin
      s5_row_first[r] = s5_first_r[r];
      s6_reach_nxt &= (s5_first_r[r] >= ESTIMATE_W'(i_threshold));
      s6_below_nxt |= (s5_second_r[r] < ESTIMATE_W'(i_report_threshold));
    end
    for (int unsigned j = 0; j < 2; j++) begin
      s6_low_nxt[j] = smaller(s5_row_first[2*j], s5_row_first[2*j+1]);
    end
  end

  // Stage 6 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_tag_r   <= s5_tag_r;
      s6_low_r   <= s6_low_nxt;
      s6_reach_r <= s6_reach_nxt;
      s6_below_r <= s6_below_nxt;
    end
  end

  assign s6_estimate = smaller(s6_low_r[0], s6_low_r[1]);

  // Look up key and free entry
  always_comb begin
    logic found;
    found = 1'b0;
    cand_lowest_free = '0;
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      cand_match[e] = cand_valid_r[e] && (cand_key_r[e] == s6_tag_r.key);
      if (!cand_valid_r[e] && !found) begin
        cand_lowest_free[e] = 1'b1;
        found = 1'b1;
      end
    end
  end

  // Admit, refuse or evict, in pipeline order
  always_comb begin
    logic admit;
    admit = s6_valid_r && (s6_tag_r.kind == OP_UPDATE) && s6_tag_r.write && s6_reach_r &&
        !(|cand_match);
    table_insert = admit && (|cand_lowest_free);
    table_refuse = admit && !(|cand_lowest_free);
    table_evict = s6_valid_r && (s6_tag_r.kind == OP_PROBE) && s6_below_r;

    cand_valid_nxt = cand_valid_r;
    if (table_insert) begin
      cand_valid_nxt |= cand_lowest_free;
    end
    if (table_evict) begin
      cand_valid_nxt[s6_tag_r.entry] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      cand_valid_r <= cand_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < CANDIDATES; e++) begin
      if (table_insert && cand_lowest_free[e]) begin
        cand_key_r[e] <= s6_tag_r.key;
      end
    end
  end

  // Register table stage results. A probe result leaves seven cycles after its stage 0 cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_update_r <= 1'b0;
      probe_valid_r <= 1'b0;
      admitted_r <= 1'b0;
      refused_r <= 1'b0;
      evicted_r <= 1'b0;
      clear_done_r <= 1'b0;
    end else begin
      out_update_r <= s6_valid_r && (s6_tag_r.kind == OP_UPDATE);
      probe_valid_r <= s6_valid_r && (s6_tag_r.kind == OP_PROBE);
      admitted_r <= table_insert;
      refused_r <= table_refuse;
      evicted_r <= table_evict;
      clear_done_r <= s2_valid_r && (s2_tag_r.kind == OP_CLEAR) && s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s6_valid_r) begin
      out_parity_r <= s6_tag_r.parity;
      probe_result_r.key <= s6_tag_r.key;
      probe_result_r.estimate <= s6_estimate;
      probe_result_r.saturated <= s6_tag_r.saturated;
      refuse_pane_r <= pane_r[s6_tag_r.parity];
    end
  end

  // Report busy parities. The results register counts too, so that a refusal reaches the
  // reporter before window control can hand its pane over.
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      parity_inside[p] = (i_upd_valid && (i_upd_tag.parity == 1'(p))) ||
          (s1_valid_r && (s1_tag_r.kind == OP_UPDATE) && (s1_tag_r.parity == 1'(p))) ||
          (s2_valid_r && (s2_tag_r.kind == OP_UPDATE) && (s2_tag_r.parity == 1'(p))) ||
          (s3_valid_r && (s3_tag_r.kind == OP_UPDATE) && (s3_tag_r.parity == 1'(p))) ||
          (s4_valid_r && (s4_tag_r.kind == OP_UPDATE) && (s4_tag_r.parity == 1'(p))) ||
          (s5_valid_r && (s5_tag_r.kind == OP_UPDATE) && (s5_tag_r.parity == 1'(p))) ||
          (s6_valid_r && (s6_tag_r.kind == OP_UPDATE) && (s6_tag_r.parity == 1'(p)));
      o_parity_busy[p] = parity_inside[p] || (out_update_r && (out_parity_r == 1'(p)));
    end
  end

  // Drive outputs
  assign o_cand_valid   = cand_valid_r;
  assign o_slot_written = (s2_valid_r && (s2_tag_r.kind == OP_UPDATE)) ? s2_write_slots_r : '0;
  assign o_refuse_valid = refused_r;
  assign o_refuse_pane  = refuse_pane_r;
  assign o_cnt_counted  = (s1_valid_r && (s1_tag_r.kind == OP_UPDATE)) ? s1_events_r : '0;
  assign o_cnt_admitted = admitted_r;
  assign o_cnt_refused  = refused_r;
  assign o_cnt_evicted  = evicted_r;
  assign o_probe_valid  = probe_valid_r;
  assign o_probe_result = probe_result_r;
  assign o_clear_done   = clear_done_r;

`ifndef SYNTHESIS
  function automatic logic keys_unique(input logic [CANDIDATES-1:0] valid,
                                       input logic [KEY_W-1:0] keys[CANDIDATES]);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int unsigned i = 0; i < CANDIDATES; i++) begin
      for (int unsigned j = i + 1; j < CANDIDATES; j++) begin
        unique_keys &= !(valid[i] && valid[j] && (keys[i] == keys[j]));
      end
    end
    return unique_keys;
  endfunction

  // Input contract
  a_upd_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> (i_upd_mask != '0));
  a_probe_go_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_go |-> (i_probe_req && o_probe_ready));
  a_probe_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_probe_go |-> cand_valid_r[i_probe_entry]);
  a_hold_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |=> !i_upd_valid);
  a_clear_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_start |-> !clear_active_r);

  // Steady panes
  for (genvar p = 0; p < 2; p++) begin : g_pane_check
    a_pane_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_parity_window[p] != pane_r[p]) || (admit_mask_nxt[p] != admit_mask_r[p])) |->
        !parity_inside[p]);
  end

  // Clears avoid busy slots
  a_clear_slots_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && (s2_tag_r.kind == OP_CLEAR)) |->
      ((s2_write_slots_r &
        ((o_parity_busy[0] ? admit_mask_r[0] : '0) | (o_parity_busy[1] ? admit_mask_r[1] : '0)))
       == '0));

  // Write enables
  a_update_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && (s2_tag_r.kind == OP_UPDATE)) |->
      (s2_tag_r.write ? $onehot(s2_write_slots_r) : (s2_write_slots_r == '0)));
  a_probe_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && (s2_tag_r.kind == OP_PROBE)) |-> (s2_write_slots_r == '0));
  a_clear_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && (s2_tag_r.kind == OP_CLEAR)) |-> (s2_data == '0));
  a_write_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && (s2_write_slots_r != '0)) |-> (s2_write_data_r == s2_data));

  // Candidate table
  a_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_unique(cand_valid_r, cand_key_r));
  a_insert_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      table_insert |-> ($onehot(cand_lowest_free) && ((cand_lowest_free & cand_valid_r) == '0)));
  a_probe_entry_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s6_valid_r && (s6_tag_r.kind == OP_PROBE)) |->
      (cand_valid_r[s6_tag_r.entry] && (cand_key_r[s6_tag_r.entry] == s6_tag_r.key)));
  a_table_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({table_insert, table_refuse, table_evict}));

  // Hold spacing
  a_hold_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |=> !o_hold [* 3]);
`endif

endmodule
