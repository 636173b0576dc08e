// Distinct-user counter register bank

module gtw_du_register_bank
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter  int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter  int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter  int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter  int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter  int unsigned REGS_PER_WORD = DU_REGS_PER_WORD_DEF,
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W,
  localparam int unsigned WORDS = CAMPAIGNS * (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD),
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Updates from the crossbar
  input  logic                                 i_upd_valid,
  // Only the key and parity of the tag are used, and the key only up to its campaign.
  /* verilator lint_off UNUSEDSIGNAL */
  input  update_tag_t                          i_upd_tag,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         [NUM_LANES-1:0]         i_upd_mask,
  // Cost is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input  lane_counts_t [NUM_LANES-1:0]         i_upd_counts,
  /* verilator lint_on UNUSEDSIGNAL */

  // Parity ownership from window control
  input  logic         [1:0]                   i_flush_owns,
  input  logic         [1:0]                   i_release,

  // Walk port of the flushed parity
  input  logic                                 i_walk_parity,
  input  logic                                 i_walk_rd_en,
  input  logic         [ADDR_W-1:0]            i_walk_rd_addr,
  output logic                                 o_walk_rd_valid,
  output logic         [WORD_W-1:0]            o_walk_rd_data,
  input  logic                                 i_walk_clr_en,
  input  logic         [ADDR_W-1:0]            i_walk_clr_addr,

  // State and counts
  output logic                                 o_init_done,
  output logic         [1:0]                   o_has_data,
  output logic         [1:0][DU_EVENTS_W-1:0]  o_events,
  output logic         [1:0]                   o_parity_busy,
  output logic         [UPD_EVENTS_W-1:0]      o_cnt_counted
);

  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned POSITION_BITS = $clog2(REGS_PER_WORD);
  localparam int unsigned POSITION_W = (POSITION_BITS > 0) ? POSITION_BITS : 1;
  localparam int unsigned WORD_LSB = DU_KEY_INDEX_LSB + BANK_BITS + POSITION_BITS;
  localparam int unsigned CAMPAIGN_LSB = DU_KEY_INDEX_LSB + INDEX_BITS;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned MAX_LANES = 4;

  typedef logic [REGS_PER_WORD-1:0][DU_REG_W-1:0] word_t;

  typedef struct packed {
    logic              parity;
    logic [ADDR_W-1:0] address;
  } location_t;

  // Parameter checks
  if ((NUM_BANKS < 1) || ((NUM_BANKS & (NUM_BANKS - 1)) != 0)) begin : g_bad_banks
    $error("NUM_BANKS must be a power of two");
  end
  if ((REGS_PER_WORD < 2) || ((REGS_PER_WORD & (REGS_PER_WORD - 1)) != 0)) begin : g_bad_regs
    $error("REGS_PER_WORD must be a power of two of at least 2");
  end
  if (INDEX_BITS < BANK_BITS + POSITION_BITS) begin : g_bad_index
    $error("INDEX_BITS must cover the bank and position bits");
  end
  if ((NUM_LANES < 1) || (NUM_LANES > MAX_LANES)) begin : g_bad_lanes
    $error("NUM_LANES must be 1 to 4, so that an update carries at most 8 events");
  end

  // Campaign and upper index bits sit side by side in the key, so the word address is the key
  // shifted down past the bank and position bits.
  function automatic location_t locate(input logic parity, input logic [KEY_W-1:0] key);
    location_t location;
    location.parity = parity;
    location.address = ADDR_W'(key >> WORD_LSB);
    return location;
  endfunction

  function automatic logic [POSITION_W-1:0] position_of(input logic [KEY_W-1:0] key);
    return POSITION_W'(key >> (DU_KEY_INDEX_LSB + BANK_BITS));
  endfunction

  function automatic logic [UPD_EVENTS_W-1:0] count_events(input logic [NUM_LANES-1:0] mask,
                                                           input lane_counts_t [NUM_LANES-1:0] counts);
    logic [UPD_EVENTS_W-1:0] events;
    events = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (mask[l]) begin
        events += UPD_EVENTS_W'(counts[l].impressions) + UPD_EVENTS_W'(counts[l].clicks);
      end
    end
    return events;
  endfunction

  // RAM read data, one word per parity
  word_t                                  ram_rd_data[2];

  // Stage 0: crossbar register, RAM read and forward compares
  location_t                              s0_location;
  logic                                   s1_forward_log_nxt;
  logic                                   s1_forward_s3_nxt;

  // Stage 1: RAM data and merge of the writes the read missed
  logic                                   s1_valid_r;
  location_t                              s1_location_r;
  logic            [POSITION_W-1:0]       s1_position_r;
  logic            [DU_REG_W-1:0]         s1_rank_r;
  logic            [UPD_EVENTS_W-1:0]     s1_events_r;
  logic                                   s1_forward_log_r;
  logic                                   s1_forward_s3_r;
  word_t                                  s1_view;
  logic                                   s2_forward_nxt;

  // Stage 2: merge of the write one ahead and the maximum
  logic                                   s2_valid_r;
  location_t                              s2_location_r;
  logic            [POSITION_W-1:0]       s2_position_r;
  logic            [DU_REG_W-1:0]         s2_rank_r;
  word_t                                  s2_view_r;
  logic                                   s2_forward_r;
  word_t                                  s2_base;
  word_t                                  s3_word_nxt;

  // Stage 3: RAM write, and the word it wrote one cycle later
  logic                                   s3_valid_r;
  logic            [1:0]                  s3_write_r;
  location_t                              s3_location_r;
  word_t                                  s3_word_r;
  word_t                                  log_word_r;

  // Event counts and data flags
  logic            [1:0][DU_EVENTS_W-1:0] events_r;
  logic            [1:0][DU_EVENTS_W-1:0] events_nxt;
  logic            [1:0]                  has_data_r;
  logic            [1:0]                  has_data_nxt;

  // Clear after reset
  logic                                   init_done_r;
  logic            [ADDR_W-1:0]           init_address_r;

  // Walk read return
  logic                                   walk_rd_valid_r;
  logic                                   walk_parity_r;

  // Compare the new update with the two updates ahead. The one in stage 3 writes at the clock
  // edge of this read, which returns the old word, so its word is taken from the log in stage 1.
  // The one in stage 2 writes in the next cycle, while this update is in stage 1.
  always_comb begin
    s0_location = locate(i_upd_tag.parity, i_upd_tag.key);
    s1_forward_log_nxt = s3_valid_r && (s3_location_r == s0_location);
    s1_forward_s3_nxt = s2_valid_r && (s2_location_r == s0_location);
  end

  // Stage 1 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_upd_valid;
    end
  end

  // Load stage 1 in every cycle. An enable would load the crossbar valid, which also selects the
  // RAM read address, with one more pin per bit.
  always_ff @(posedge i_clk) begin
    s1_location_r <= s0_location;
    s1_position_r <= position_of(i_upd_tag.key);
    s1_rank_r <= i_upd_tag.key[DU_REG_W-1:0];
    s1_events_r <= count_events(i_upd_mask, i_upd_counts);
    s1_forward_log_r <= s1_forward_log_nxt;
    s1_forward_s3_r <= s1_forward_s3_nxt;
  end

  // Merge the missed writes, newer last. Every write carries the whole word with all earlier
  // updates to it, so the newest matching write replaces the RAM word outright.
  always_comb begin
    s1_view = ram_rd_data[s1_location_r.parity];
    if (s1_forward_log_r) begin
      s1_view = log_word_r;
    end
    if (s1_forward_s3_r) begin
      s1_view = s3_word_r;
    end
    s2_forward_nxt = s2_valid_r && (s2_location_r == s1_location_r);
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
      s2_location_r <= s1_location_r;
      s2_position_r <= s1_position_r;
      s2_rank_r <= s1_rank_r;
      s2_view_r <= s1_view;
      s2_forward_r <= s2_forward_nxt;
    end
  end

  // Take the word of the update one ahead, then raise the register at the position
  always_comb begin
    s2_base = s2_forward_r ? s3_word_r : s2_view_r;
    for (int unsigned k = 0; k < REGS_PER_WORD; k++) begin
      s3_word_nxt[k] = s2_base[k];
      if ((s2_position_r == POSITION_W'(k)) && (s2_rank_r > s2_base[k])) begin
        s3_word_nxt[k] = s2_rank_r;
      end
    end
  end

  // Stage 3 register and write log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_write_r <= '0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_write_r[0] <= s2_valid_r && !s2_location_r.parity;
      s3_write_r[1] <= s2_valid_r && s2_location_r.parity;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_location_r <= s2_location_r;
      s3_word_r <= s3_word_nxt;
    end
    if (s3_valid_r) begin
      log_word_r <= s3_word_r;
    end
  end

  // Count events and flag data when an update enters stage 1. The release selects after the
  // add to keep it off the carry chain.
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      logic                   arrive;
      logic [DU_EVENTS_W-1:0] added;
      arrive = s1_valid_r && (s1_location_r.parity == 1'(p));
      added = arrive ? DU_EVENTS_W'(s1_events_r) : '0;
      events_nxt[p] = i_release[p] ? '0 : (events_r[p] + added);
      has_data_nxt[p] = (has_data_r[p] && !i_release[p]) || arrive;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r   <= '0;
      has_data_r <= '0;
    end else begin
      events_r   <= events_nxt;
      has_data_r <= has_data_nxt;
    end
  end

  // Sweep zeros through both RAMs after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_address_r <= '0;
    end else if (!init_done_r) begin
      init_address_r <= init_address_r + 1'b1;
      if (init_address_r == ADDR_W'(WORDS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Return walk reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_rd_valid_r <= 1'b0;
    end else begin
      walk_rd_valid_r <= i_walk_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk_rd_en) begin
      walk_parity_r <= i_walk_parity;
    end
  end

  // Registers: one RAM per parity
  for (genvar p = 0; p < 2; p++) begin : g_parity
    localparam logic PARITY = (p != 0);

    logic              update_read;
    logic              update_write;
    logic              walk_read;
    logic              walk_clear;
    logic              rd_en;
    logic [ADDR_W-1:0] rd_addr;
    logic [WORD_W-1:0] rd_data;
    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [WORD_W-1:0] wr_data;

    // Steer the ports by requester rather than by i_flush_owns, which ownership makes the same.
    // The address and data nets fan out to every macro row, so the write select comes straight
    // from its own register.
    always_comb begin
      update_read = i_upd_valid && (s0_location.parity == PARITY);
      update_write = s3_write_r[p];
      walk_read = i_walk_rd_en && (i_walk_parity == PARITY);
      walk_clear = i_walk_clr_en && (i_walk_parity == PARITY);

      rd_en = update_read || walk_read;
      rd_addr = update_read ? s0_location.address : i_walk_rd_addr;

      wr_en = update_write || walk_clear || !init_done_r;
      wr_addr = init_done_r ? i_walk_clr_addr : init_address_r;
      wr_data = '0;
      if (update_write) begin
        wr_addr = s3_location_r.address;
        wr_data = WORD_W'(s3_word_r);
      end
    end

    gtw_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
    ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
    );

    assign ram_rd_data[p] = word_t'(rd_data);
  end

  // Drive outputs
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      o_parity_busy[p] = (i_upd_valid && (s0_location.parity == 1'(p))) ||
          (s1_valid_r && (s1_location_r.parity == 1'(p))) ||
          (s2_valid_r && (s2_location_r.parity == 1'(p))) ||
          (s3_valid_r && (s3_location_r.parity == 1'(p)));
    end
  end

  assign o_walk_rd_valid = walk_rd_valid_r;
  assign o_walk_rd_data = WORD_W'(ram_rd_data[walk_parity_r]);
  assign o_init_done = init_done_r;
  assign o_has_data = has_data_r;
  assign o_events = events_r;
  assign o_cnt_counted = s1_valid_r ? s1_events_r : '0;

`ifndef SYNTHESIS
  logic [KEY_W-1:0]     check_bank;
  logic                 bank_known_r;
  logic [KEY_W-1:0]     bank_first_r;
  logic                 read_pending_r[2][WORDS];

  assign check_bank = (i_upd_tag.key >> DU_KEY_INDEX_LSB) & (NUM_BANKS - 1);

  // Remember the bank of the first update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_known_r <= 1'b0;
      bank_first_r <= '0;
    end else if (i_upd_valid && !bank_known_r) begin
      bank_known_r <= 1'b1;
      bank_first_r <= check_bank;
    end
  end

  // Track walk reads that no clear has followed yet. A clear in the cycle of the read of the
  // same word lands after that read, so it wins.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          read_pending_r[p][w] <= 1'b0;
        end
      end
    end else begin
      if (i_walk_rd_en) begin
        read_pending_r[i_walk_parity][i_walk_rd_addr] <= 1'b1;
      end
      if (i_walk_clr_en) begin
        read_pending_r[i_walk_parity][i_walk_clr_addr] <= 1'b0;
      end
    end
  end

  // Clear after reset
  a_init_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done_r |-> !(i_upd_valid || i_walk_rd_en || i_walk_clr_en));
  a_init_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);

  // Ownership
  a_upd_parity_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> !i_flush_owns[i_upd_tag.parity]);
  a_stages_parity_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_parity_busy & i_flush_owns) == 2'b00);
  a_walk_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_walk_rd_en || i_walk_clr_en) |-> i_flush_owns[i_walk_parity]);
  a_walk_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_rd_en |-> (32'(i_walk_rd_addr) < WORDS));
  a_walk_clr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_clr_en |-> (32'(i_walk_clr_addr) < WORDS));
  a_clear_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_clr_en |->
    (read_pending_r[i_walk_parity][i_walk_clr_addr] ||
     (i_walk_rd_en && (i_walk_rd_addr == i_walk_clr_addr))));
  for (genvar p = 0; p < 2; p++) begin : g_release_check
    localparam logic PARITY = (p != 0);

    a_release_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release[p] |->
      !((s1_valid_r && (s1_location_r.parity == PARITY)) ||
        (s2_valid_r && (s2_location_r.parity == PARITY)) ||
        (s3_valid_r && (s3_location_r.parity == PARITY))));
  end

  // Input contract
  a_upd_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> (i_upd_mask != '0));
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_records :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_upd_valid && i_upd_mask[l]) |->
      ((3'(i_upd_counts[l].impressions) + 3'(i_upd_counts[l].clicks)) inside {3'd1, 3'd2}));
  end
  a_rank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> (32'(i_upd_tag.key[DU_REG_W-1:0]) inside {[1 : RANK_MAX]}));
  a_campaign_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> ((i_upd_tag.key >> CAMPAIGN_LSB) < CAMPAIGNS));
  a_bank_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_upd_valid && bank_known_r) |-> (check_bank == bank_first_r));

  // Forwarding covers every write in flight to the same word
  a_forward_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (s1_forward_s3_r == (s3_valid_r && (s3_location_r == s1_location_r))));
  a_forward_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_forward_r == (s3_valid_r && (s3_location_r == s2_location_r))));
  a_write_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_write_r == (s3_valid_r ? (s3_location_r.parity ? 2'b10 : 2'b01) : 2'b00));
  a_write_parity_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> !i_flush_owns[s3_location_r.parity]);
`endif

endmodule
