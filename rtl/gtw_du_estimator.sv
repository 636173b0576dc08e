// Distinct-user counter estimator

module gtw_du_estimator
  import gtw_pkg::*;
  import gtw_du_pkg::*;
  import gtw_du_lc_table_pkg::*;
#(
  parameter  int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter  int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter  int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter  int unsigned REGS_PER_WORD = DU_REGS_PER_WORD_DEF,
  parameter  int unsigned RESULT_LAG = DU_RESULT_LAG_DEF,
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W,
  localparam int unsigned WORDS = CAMPAIGNS * (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD),
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,

  // Hand-over from window control
  input  logic                                          i_start,
  input  logic                                          i_parity,
  input  logic [WINDOW_W-1:0]                           i_window,
  input  logic [TIME_W-1:0]                             i_window_start,
  input  logic [31:0]                                   i_windows_covered,
  input  logic                                          i_scan,
  input  logic [NUM_BANKS-1:0][1:0]                     i_has_data,
  input  logic [NUM_BANKS-1:0][1:0][DU_EVENTS_W-1:0]    i_events,
  input  logic                                          i_export,
  output logic                                          o_done,
  output logic                                          o_active,

  // Walk port, shared by every bank
  output logic                                          o_walk_parity,
  output logic                                          o_walk_rd_en,
  output logic [ADDR_W-1:0]                             o_walk_rd_addr,
  input  logic [NUM_BANKS-1:0]                          i_walk_rd_valid,
  input  logic [NUM_BANKS-1:0][WORD_W-1:0]              i_walk_rd_data,
  output logic                                          o_walk_clr_en,
  output logic [ADDR_W-1:0]                             o_walk_clr_addr,

  // Output stream
  output logic [OUT_W-1:0]                              o_tdata,
  output logic                                          o_tvalid,
  input  logic                                          i_tready,

  // Counter pulses, one per record leaving the port
  output logic                                          o_cnt_results,
  output logic                                          o_cnt_export,
  output logic                                          o_cnt_saturated,
  output logic                                          o_cnt_window_end
);

  // Sketch geometry
  localparam int unsigned REGS = 2 ** INDEX_BITS;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned COLUMNS = RANK_MAX + 1;
  localparam int unsigned WORD_REGS = NUM_BANKS * REGS_PER_WORD;
  localparam int unsigned CAMPAIGN_WORDS = REGS / WORD_REGS;
  localparam int unsigned WORD_INDEX_W = (CAMPAIGN_WORDS > 1) ? $clog2(CAMPAIGN_WORDS) : 1;
  localparam int unsigned CAMPAIGN_W = (CAMPAIGNS > 1) ? $clog2(CAMPAIGNS) : 1;
  localparam int unsigned CAMPAIGN_CNT_W = $clog2(CAMPAIGNS + 1);
  localparam int unsigned TALLY_W = $clog2(WORD_REGS + 1);
  localparam int unsigned TALLY_LOW_ROWS = (TALLY_W + 1) / 2;
  localparam int unsigned BANK_INDEX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // Export beats
  localparam int unsigned BEATS = (REGS + DU_EXPORT_REGS - 1) / DU_EXPORT_REGS;
  localparam int unsigned BEAT_INDEX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned EXPORT_DATA_W = DU_EXPORT_REGS * DU_REG_W;
  localparam int unsigned BEAT_DEPTH = 2;
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);

  // Result slots: one campaign each from its first read to its record. With export on, the
  // result of campaign c leaves after the export of campaign c + RESULT_LAG - 1, so the walk
  // needs RESULT_LAG + 1 slots to keep reading, and the division alone needs DIVIDE_SLOTS.
  localparam int unsigned PIPE_DEPTH = 5;
  localparam int unsigned DIVIDE_SLOTS =
      (DU_ESTIMATE_W + PIPE_DEPTH + 2 * CAMPAIGN_WORDS - 1) / CAMPAIGN_WORDS;
  localparam int unsigned LAG_SLOTS = (RESULT_LAG + 1 > DIVIDE_SLOTS) ? RESULT_LAG + 1 : DIVIDE_SLOTS;
  localparam int unsigned SLOTS = (LAG_SLOTS < CAMPAIGNS) ? LAG_SLOTS : CAMPAIGNS;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  // Estimate constants
  localparam logic [DU_NUM_W-1:0] NUM = du_num(INDEX_BITS);
  localparam int unsigned LC_LIMIT = 5 * REGS / 2;

  typedef logic [WORD_REGS-1:0][DU_REG_W-1:0] word_regs_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WALK,
    ST_FINISH,
    ST_END,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    OUT_RESULT,
    OUT_EXPORT,
    OUT_END
  } out_kind_e;

  // Last word of each beat, clipped to the campaign
  function automatic int unsigned beat_last_word(input int unsigned beat);
    int unsigned last_reg;
    last_reg = beat * DU_EXPORT_REGS + DU_EXPORT_REGS - 1;
    if (last_reg > REGS - 1) begin
      last_reg = REGS - 1;
    end
    return last_reg / WORD_REGS;
  endfunction

  // Mark the words that complete a beat
  function automatic logic [CAMPAIGN_WORDS-1:0] beat_end_mask();
    logic [CAMPAIGN_WORDS-1:0] mask;
    mask = '0;
    for (int unsigned b = 0; b < BEATS; b++) begin
      mask[beat_last_word(b)] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [CAMPAIGN_WORDS-1:0] BEAT_END = beat_end_mask();

  // Put the registers of one read in index order
  function automatic word_regs_t word_regs(input logic [NUM_BANKS-1:0][WORD_W-1:0] data);
    word_regs_t regs;
    for (int unsigned pos = 0; pos < REGS_PER_WORD; pos++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        regs[pos*NUM_BANKS+b] = data[b][pos*DU_REG_W+:DU_REG_W];
      end
    end
    return regs;
  endfunction

  // Control state
  state_e                                   state_r;
  logic                                     parity_r;
  logic                                     scan_r;
  logic                                     export_r;
  logic          [WINDOW_W-1:0]             window_r;
  logic          [TIME_W-1:0]               window_start_r;
  logic          [31:0]                     covered_r;
  logic                                     start;
  logic                                     walk_needed;

  // Event sum
  logic                                     events_busy_r;
  logic          [BANK_INDEX_W-1:0]         events_bank_r;
  logic          [DU_EVENTS_W-1:0]          events_r;

  // Walk
  logic          [CAMPAIGN_W-1:0]           walk_campaign_r;
  logic          [WORD_INDEX_W-1:0]         walk_word_r;
  logic          [SLOT_W-1:0]               walk_slot_r;
  logic                                     walk_last;
  logic                                     slot_ok;
  logic                                     beat_ok;
  logic                                     issue;
  logic                                     reserve;
  logic          [ADDR_W-1:0]               rd_addr;
  logic                                     clr_en_r;
  logic          [ADDR_W-1:0]               clr_addr_r;

  // Landing and export beat
  logic                                     land;
  word_regs_t                               land_regs;
  logic          [WORD_INDEX_W-1:0]         land_word_r;
  logic                                     land_beat;
  logic          [EXPORT_DATA_W-1:0]        land_beat_data;

  // V and Z pipeline
  word_regs_t                               word1_r;
  logic                                     valid1_r;
  logic                                     first1_r;
  logic                                     last1_r;
  logic          [COLUMNS-1:0][TALLY_W-1:0] column;
  logic          [COLUMNS-1:0][TALLY_W-1:0] column2_r;
  logic                                     valid2_r;
  logic                                     first2_r;
  logic                                     last2_r;
  logic          [TALLY_W-1:0][COLUMNS-1:0] plane;
  logic          [DU_Z_W-1:0]               z_low;
  logic          [DU_Z_W-1:0]               z_high;
  logic          [DU_Z_W-1:0]               z_low3_r;
  logic          [DU_Z_W-1:0]               z_high3_r;
  logic          [TALLY_W-1:0]              v3_r;
  logic                                     valid3_r;
  logic                                     first3_r;
  logic                                     last3_r;
  logic          [DU_Z_W-1:0]               z_acc_r;
  logic          [DU_V_W-1:0]               v_acc_r;
  logic          [DU_Z_W-1:0]               z_sum;
  logic          [DU_V_W-1:0]               v_sum;
  logic                                     load;
  logic          [SLOT_W-1:0]               load_slot_r;

  // Result slots
  logic          [SLOTS-1:0]                slot_reserve;
  logic          [SLOTS-1:0]                slot_load;
  logic          [SLOTS-1:0]                slot_free;
  logic          [SLOTS-1:0]                slot_is_free;
  logic          [SLOTS-1:0]                slot_done;
  logic          [SLOTS-1:0][DU_Z_W-1:0]    slot_z;
  logic          [SLOTS-1:0][DU_V_W-1:0]    slot_v;
  logic [SLOTS-1:0][DU_ESTIMATE_W-1:0]      slot_quotient;
  logic          [SLOTS-1:0]                slot_saturated;

  // Head result
  logic          [SLOT_W-1:0]               head_slot_r;
  logic                                     head_done;
  logic          [DU_Z_W-1:0]               head_z;
  logic          [DU_V_W-1:0]               head_v;
  logic          [DU_ESTIMATE_W-1:0]        head_quotient;
  logic                                     head_saturated;
  logic                                     head_present;
  logic                                     head_linear;
  logic          [DU_ESTIMATE_W-1:0]        head_estimate;

  // Record order
  logic          [CAMPAIGN_CNT_W-1:0]       x_campaign_r;
  logic          [BEAT_INDEX_W-1:0]         x_beat_r;
  logic          [CAMPAIGN_CNT_W-1:0]       y_campaign_r;
  logic          [CAMPAIGN_CNT_W-1:0]       x_limit;
  logic                                     x_allowed;
  logic                                     y_due;
  logic                                     y_take;
  logic                                     y_load;
  logic                                     x_take;
  logic                                     end_load;
  logic          [BEAT_CNT_W-1:0]           beat_credit_r;
  logic          [31:0]                     results_r;

  // Beat FIFO
  logic                                     fifo_push;
  logic                                     fifo_pop;
  logic          [EXPORT_DATA_W-1:0]        fifo_data;
  logic                                     fifo_empty;
  logic                                     fifo_full;
  logic          [BEAT_CNT_W-1:0]           fifo_count;

  // Output register
  logic                                     out_free;
  logic                                     accept;
  logic                                     tvalid_r;
  logic          [OUT_W-1:0]                tdata_r;
  out_kind_e                                tkind_r;
  logic                                     tsat_r;
  du_result_t                               result_rec;
  du_export_t                               export_rec;
  du_window_end_t                           end_rec;

  // Parameter checks
  if ((INDEX_BITS != 4) && (INDEX_BITS != 8)) begin : g_bad_index_bits
    $error("the estimator constants exist for 4 and 8 index bits only");
  end
  if ((REGS % WORD_REGS != 0) || (2 ** WORD_INDEX_W != CAMPAIGN_WORDS)) begin : g_bad_words
    $error("a campaign must take a power-of-two number of whole reads");
  end
  for (genvar b = 1; b < BEATS; b++) begin : g_beat_check
    if (beat_last_word(b) == beat_last_word(b - 1)) begin : g_two_beats
      $error("a read may complete at most one export beat");
    end
    if ((b * DU_EXPORT_REGS) / WORD_REGS + 1 < beat_last_word(b)) begin : g_wide_beat
      $error("an export beat may span at most two reads");
    end
  end
  if (TALLY_W > 6) begin : g_bad_tally
    $error("the value counts of one read must fit two sums of three rows");
  end
  if (CAMPAIGNS > 2 ** 16) begin : g_bad_campaigns
    $error("the campaign field holds 16 bits");
  end

  // Take a command only when idle
  assign start = i_start && (state_r == ST_IDLE);

  always_comb begin
    walk_needed = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      walk_needed |= i_has_data[b][i_parity];
    end
    walk_needed &= i_scan;
  end

  // Hold the command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= 1'b0;
      scan_r <= 1'b0;
      export_r <= 1'b0;
    end else if (start) begin
      parity_r <= i_parity;
      scan_r <= i_scan;
      export_r <= i_export;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      window_r <= i_window;
      window_start_r <= i_window_start;
      covered_r <= i_windows_covered;
    end
  end

  // Sum the event counts of the parity, one bank per cycle. The flush owns the parity, so the
  // counts stay still until the release.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_busy_r <= 1'b0;
      events_bank_r <= '0;
      events_r <= '0;
    end else if (start) begin
      events_busy_r <= i_scan;
      events_bank_r <= '0;
      events_r <= '0;
    end else if (events_busy_r) begin
      events_r <= events_r + i_events[events_bank_r][parity_r];
      events_bank_r <= events_bank_r + 1'b1;
      if (32'(events_bank_r) == NUM_BANKS - 1) begin
        events_busy_r <= 1'b0;
      end
    end
  end

  // Read the next word against a free slot at a campaign's first word and beat credit
  always_comb begin
    walk_last = (32'(walk_campaign_r) == CAMPAIGNS - 1) && (32'(walk_word_r) == CAMPAIGN_WORDS - 1);
    slot_ok = (walk_word_r != '0);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (32'(walk_slot_r) == s) begin
        slot_ok |= slot_is_free[s];
      end
    end
    beat_ok = !export_r || !BEAT_END[walk_word_r] || (32'(beat_credit_r) < BEAT_DEPTH);
    issue = (state_r == ST_WALK) && slot_ok && beat_ok;
    reserve = issue && (walk_word_r == '0);
    rd_addr = ADDR_W'(32'(walk_campaign_r) * CAMPAIGN_WORDS + 32'(walk_word_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_campaign_r <= '0;
      walk_word_r <= '0;
      walk_slot_r <= '0;
    end else if (start) begin
      walk_campaign_r <= '0;
      walk_word_r <= '0;
      walk_slot_r <= '0;
    end else if (issue) begin
      walk_word_r <= walk_word_r + 1'b1;
      if (32'(walk_word_r) == CAMPAIGN_WORDS - 1) begin
        walk_word_r <= '0;
        walk_campaign_r <= walk_campaign_r + 1'b1;
        walk_slot_r <= (32'(walk_slot_r) == SLOTS - 1) ? '0 : walk_slot_r + 1'b1;
      end
    end
  end

  // Clear each word in the cycle after its read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_en_r <= 1'b0;
    end else begin
      clr_en_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      clr_addr_r <= rd_addr;
    end
  end

  // Count landing words within the campaign
  assign land = i_walk_rd_valid[0];
  assign land_regs = word_regs(i_walk_rd_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_word_r <= '0;
    end else if (start) begin
      land_word_r <= '0;
    end else if (land) begin
      land_word_r <= (32'(land_word_r) == CAMPAIGN_WORDS - 1) ? '0 : land_word_r + 1'b1;
    end
  end

  // Cut the beat that the landing word completes from it and the word before
  always_comb begin
    land_beat = land && export_r && BEAT_END[land_word_r];
    land_beat_data = '0;
    for (int unsigned b = 0; b < BEATS; b++) begin
      if (32'(land_word_r) == beat_last_word(b)) begin
        for (int unsigned i = 0; i < DU_EXPORT_REGS; i++) begin
          if (b * DU_EXPORT_REGS + i < REGS) begin
            if ((b * DU_EXPORT_REGS + i) / WORD_REGS == beat_last_word(b)) begin
              land_beat_data[i*DU_REG_W+:DU_REG_W] = land_regs[(b*DU_EXPORT_REGS+i)%WORD_REGS];
            end else begin
              land_beat_data[i*DU_REG_W+:DU_REG_W] = word1_r[(b*DU_EXPORT_REGS+i)%WORD_REGS];
            end
          end
        end
      end
    end
  end

  // Register the landing word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      first1_r <= 1'b0;
      last1_r  <= 1'b0;
    end else begin
      valid1_r <= land;
      first1_r <= (land_word_r == '0);
      last1_r  <= (32'(land_word_r) == CAMPAIGN_WORDS - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (land) begin
      word1_r <= land_regs;
    end
  end

  // Count the registers of each value, column k counting value R - k
  always_comb begin
    for (int unsigned k = 0; k < COLUMNS; k++) begin
      column[k] = '0;
      for (int unsigned i = 0; i < WORD_REGS; i++) begin
        column[k] += TALLY_W'(word1_r[i] == DU_REG_W'(RANK_MAX - k));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
      first2_r <= 1'b0;
      last2_r  <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
      first2_r <= first1_r;
      last2_r  <= last1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      column2_r <= column;
    end
  end

  // Weigh the columns: bit b of every count forms one row shifted by b. The rows are summed in
  // two halves of at most three, each one carry-save layer and one add, and the halves meet
  // in the accumulator.
  always_comb begin
    for (int unsigned b = 0; b < TALLY_W; b++) begin
      for (int unsigned k = 0; k < COLUMNS; k++) begin
        plane[b][k] = column2_r[k][b];
      end
    end
    z_low = '0;
    z_high = '0;
    for (int unsigned b = 0; b < TALLY_W; b++) begin
      if (b < TALLY_LOW_ROWS) begin
        z_low += DU_Z_W'(plane[b]) << b;
      end else begin
        z_high += DU_Z_W'(plane[b]) << b;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
      first3_r <= 1'b0;
      last3_r  <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
      first3_r <= first2_r;
      last3_r  <= last2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      z_low3_r <= z_low;
      z_high3_r <= z_high;
      v3_r <= column2_r[RANK_MAX];
    end
  end

  // Accumulate over the campaign and hand the totals to the campaign's slot
  always_comb begin
    z_sum = (first3_r ? '0 : z_acc_r) + z_low3_r + z_high3_r;
    v_sum = (first3_r ? '0 : v_acc_r) + DU_V_W'(v3_r);
    load  = valid3_r && last3_r;
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      z_acc_r <= z_sum;
      v_acc_r <= v_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_slot_r <= '0;
    end else if (start) begin
      load_slot_r <= '0;
    end else if (load) begin
      load_slot_r <= (32'(load_slot_r) == SLOTS - 1) ? '0 : load_slot_r + 1'b1;
    end
  end

  // Result slots, each dividing its own campaign
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign slot_reserve[s] = reserve && (32'(walk_slot_r) == s);
    assign slot_load[s] = load && (32'(load_slot_r) == s);
    assign slot_free[s] = y_take && (32'(head_slot_r) == s);

    gtw_du_divider #(
      .NUM(NUM)
    ) u_divider (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reserve   (slot_reserve[s]),
      .i_load      (slot_load[s]),
      .i_z         (z_sum),
      .i_v         (v_sum),
      .i_free      (slot_free[s]),
      .o_free      (slot_is_free[s]),
      .o_done      (slot_done[s]),
      .o_z         (slot_z[s]),
      .o_v         (slot_v[s]),
      .o_quotient  (slot_quotient[s]),
      .o_saturated (slot_saturated[s])
    );
  end

  // Pick the head slot by compare, since SLOTS need not be a power of two
  always_comb begin
    head_done = 1'b0;
    head_z = '0;
    head_v = '0;
    head_quotient = '0;
    head_saturated = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (32'(head_slot_r) == s) begin
        head_done = slot_done[s];
        head_z = slot_z[s];
        head_v = slot_v[s];
        head_quotient = slot_quotient[s];
        head_saturated = slot_saturated[s];
      end
    end
  end

  // Form the estimate of the head result
  always_comb begin
    head_present = (32'(head_v) != REGS);
    head_linear = (head_v != '0) && !head_saturated && (head_quotient <= LC_LIMIT);
    if (head_linear) begin
      head_estimate = DU_ESTIMATE_W'(du_lc(INDEX_BITS, head_v));
    end else if (head_saturated) begin
      head_estimate = '1;
    end else begin
      head_estimate = head_quotient;
    end
  end

  // Keep the record order. With export on, the export of campaign x may leave once the result of
  // x - RESULT_LAG has, and the result of y once the export of y + RESULT_LAG - 1 has.
  assign out_free = !tvalid_r || i_tready;
  assign accept = tvalid_r && i_tready;

  always_comb begin
    if (32'(y_campaign_r) + RESULT_LAG < CAMPAIGNS) begin
      x_limit = CAMPAIGN_CNT_W'(32'(y_campaign_r) + RESULT_LAG);
    end else begin
      x_limit = CAMPAIGN_CNT_W'(CAMPAIGNS);
    end
    x_allowed = export_r && (x_campaign_r < x_limit);
    y_due = (32'(y_campaign_r) < CAMPAIGNS) && (!export_r || (x_campaign_r >= x_limit));
    y_take = y_due && head_done && (out_free || !head_present);
    y_load = y_take && head_present;
    x_take = x_allowed && out_free && (!fifo_empty || land_beat);
    end_load = (state_r == ST_FINISH) && out_free && !events_busy_r
        && (32'(y_campaign_r) == CAMPAIGNS) && (32'(x_campaign_r) == CAMPAIGNS);
  end

  // Send the landing beat straight out when nothing waits ahead of it
  assign fifo_push = land_beat && !(x_take && fifo_empty);
  assign fifo_pop = x_take && !fifo_empty;

  gtw_fifo #(
    .WIDTH(EXPORT_DATA_W),
    .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (fifo_push),
    .i_data  (land_beat_data),
    .i_pop   (fifo_pop),
    .o_data  (fifo_data),
    .o_empty (fifo_empty),
    .o_full  (fifo_full),
    .o_count (fifo_count)
  );

  // Hold one credit per beat from its read until it is loaded for output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_credit_r <= '0;
    end else begin
      beat_credit_r <= beat_credit_r + BEAT_CNT_W'(issue && export_r && BEAT_END[walk_word_r])
          - BEAT_CNT_W'(x_take);
    end
  end

  // Advance through the records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_campaign_r <= '0;
      x_beat_r <= '0;
      y_campaign_r <= '0;
      head_slot_r <= '0;
      results_r <= '0;
    end else if (start) begin
      x_campaign_r <= (walk_needed && i_export) ? '0 : CAMPAIGN_CNT_W'(CAMPAIGNS);
      x_beat_r <= '0;
      y_campaign_r <= walk_needed ? '0 : CAMPAIGN_CNT_W'(CAMPAIGNS);
      head_slot_r <= '0;
      results_r <= '0;
    end else begin
      if (x_take) begin
        x_beat_r <= x_beat_r + 1'b1;
        if (32'(x_beat_r) == BEATS - 1) begin
          x_beat_r <= '0;
          x_campaign_r <= x_campaign_r + 1'b1;
        end
      end
      if (y_take) begin
        y_campaign_r <= y_campaign_r + 1'b1;
        head_slot_r <= (32'(head_slot_r) == SLOTS - 1) ? '0 : head_slot_r + 1'b1;
      end
      if (y_load) begin
        results_r <= results_r + 1'b1;
      end
    end
  end

  // Format the records
  always_comb begin
    result_rec = '0;
    result_rec.kind = DU_KIND_RESULT;
    result_rec.flags[DU_FLAG_SATURATED] = head_saturated;
    result_rec.flags[DU_FLAG_LINEAR] = head_linear;
    result_rec.campaign = 16'(y_campaign_r);
    result_rec.window = window_r;
    result_rec.estimate = head_estimate;
    result_rec.v = head_v;
    result_rec.z = head_z;
    result_rec.window_start = window_start_r;

    export_rec = '0;
    export_rec.kind = DU_KIND_EXPORT;
    export_rec.beat = 8'(x_beat_r);
    export_rec.campaign = 16'(x_campaign_r);
    export_rec.registers = fifo_empty ? land_beat_data : fifo_data;

    end_rec = '0;
    end_rec.kind = DU_KIND_WINDOW_END;
    end_rec.flags[DU_FLAG_SKIP] = !scan_r;
    end_rec.window = window_r;
    end_rec.campaigns = results_r;
    end_rec.windows_covered = covered_r;
    end_rec.events = events_r;
    end_rec.window_start = window_start_r;
  end

  // Load the output register whenever it is empty or being taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
    end else if (y_load || x_take || end_load) begin
      tvalid_r <= 1'b1;
    end else if (i_tready) begin
      tvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (y_load) begin
      tdata_r <= OUT_W'(result_rec);
      tkind_r <= OUT_RESULT;
      tsat_r  <= head_saturated;
    end else if (x_take) begin
      tdata_r <= OUT_W'(export_rec);
      tkind_r <= OUT_EXPORT;
      tsat_r  <= 1'b0;
    end else if (end_load) begin
      tdata_r <= OUT_W'(end_rec);
      tkind_r <= OUT_END;
      tsat_r  <= 1'b0;
    end
  end

  // Sequence the flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r <= walk_needed ? ST_WALK : ST_FINISH;
          end
        end
        ST_WALK: begin
          if (issue && walk_last) begin
            state_r <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (end_load) begin
            state_r <= ST_END;
          end
        end
        ST_END: begin
          if (accept) begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Outputs
  assign o_done = (state_r == ST_DONE);
  assign o_active = (state_r != ST_IDLE);
  assign o_walk_parity = parity_r;
  assign o_walk_rd_en = issue;
  assign o_walk_rd_addr = rd_addr;
  assign o_walk_clr_en = clr_en_r;
  assign o_walk_clr_addr = clr_addr_r;
  // TVALID stays low through reset because the flop only clears at the first edge.
  assign o_tvalid = tvalid_r && i_rst_n;
  assign o_tdata = tdata_r;
  assign o_cnt_results = accept && (tkind_r == OUT_RESULT);
  assign o_cnt_export = accept && (tkind_r == OUT_EXPORT);
  assign o_cnt_saturated = accept && (tkind_r == OUT_RESULT) && tsat_r;
  assign o_cnt_window_end = accept && (tkind_r == OUT_END);

`ifndef SYNTHESIS
  logic [2:0] reads_in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_in_flight <= '0;
    end else begin
      reads_in_flight <= reads_in_flight + 3'(issue) - 3'(land);
    end
  end

  // The formatter splits system calls inside properties, so it skips these.
  // verilog_format: off
  a_tdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tvalid && !i_tready) |=> o_tvalid && $stable(o_tdata));
  a_clear_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_clr_en |-> $past(o_walk_rd_en) && (o_walk_clr_addr == $past(o_walk_rd_addr)));
  // verilog_format: on
  a_no_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  a_banks_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_walk_rd_valid == '0) || (i_walk_rd_valid == '1));
  a_land_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> (reads_in_flight != '0));
  a_read_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_rd_en |-> (state_r == ST_WALK));
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full);
  a_beat_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(beat_credit_r) <= BEAT_DEPTH) && (fifo_count <= beat_credit_r));
  a_x_take_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_take |-> (beat_credit_r != '0));
  a_load_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> ((state_r == ST_WALK) || (state_r == ST_FINISH)));
  a_slots_free_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (slot_is_free == '1));
  a_quiet_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_load |-> (reads_in_flight == '0) && !valid1_r && !valid2_r && !valid3_r && fifo_empty
        && (beat_credit_r == '0) && (slot_is_free == '1));
  a_no_clear_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_walk_clr_en);
  a_done_ends_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_active);
  a_record_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (y_load || x_take) |-> o_active);
`endif

endmodule
