// Register bank parity ownership under window control and the flush walk

module gtw_du_ownership_fv
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter  int unsigned NUM_LANES = 2,
  parameter  int unsigned NUM_BANKS = 2,
  parameter  int unsigned CAMPAIGNS = 2,
  parameter  int unsigned INDEX_BITS = 4,
  parameter  int unsigned REGS_PER_WORD = 4,
  localparam int unsigned WORDS = CAMPAIGNS * (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD),
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input logic                                 i_clk,
  input logic                                 i_rst_n,
  input logic                                 i_upd_valid,
  input update_tag_t                          i_upd_tag,
  input logic         [NUM_LANES-1:0]         i_upd_mask,
  input lane_counts_t [NUM_LANES-1:0]         i_upd_counts,
  input logic         [          1:0]         i_take,
  input logic         [          1:0]         i_give,
  input logic                                 i_other_data,
  input logic                                 i_walk_parity,
  input logic                                 i_walk_rd_en,
  input logic         [   ADDR_W-1:0]         i_walk_rd_addr,
  input logic                                 i_walk_clr_en,
  input logic         [   ADDR_W-1:0]         i_walk_clr_addr
);

  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W;
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned STAGES = 3;

  // One update in the bank pipeline
  typedef struct packed {
    logic                    parity;
    logic [ADDR_W-1:0]       word;
    logic [UPD_EVENTS_W-1:0] events;
  } op_t;

  logic                              first_r = 1'b1;
  logic                              checking;
  logic         [    BANK_W-1:0]     bank_r;

  // Bank outputs
  logic                              init_done;
  logic         [           1:0]     has_data;
  logic         [           1:0][DU_EVENTS_W-1:0] events;
  logic         [           1:0]     parity_busy;
  logic         [UPD_EVENTS_W-1:0]   cnt_counted;

  // Window control: both parities owned during the clear after reset, then at most one parity
  // handed to the flush at a time, and the release one cycle after the flush is done
  logic                              clearing_r;
  logic         [           1:0]     own_r;
  logic         [           1:0]     own_nxt;
  logic         [           1:0]     release_r;
  logic         [           1:0]     can_take;
  logic         [           1:0]     granted_take;
  logic         [           1:0]     granted_give;
  logic                              flush_parity;

  // Flush walk as the estimator runs it: at the hand-over it walks when any bank holds data,
  // reads the words in order with any stalls, clears each word in the cycle after its read, and
  // is done only once every word has been read
  logic                              started_r;
  logic                              needed_r;
  logic         [   COUNT_W-1:0]     next_read_r;
  logic                              clear_pending_r;
  logic         [    ADDR_W-1:0]     clear_addr_r;
  logic                              walk_finished;

  // Shadow pipeline and the data of each parity since its last release
  op_t                               op0;
  op_t          [    STAGES:1]       op_r;
  logic         [    STAGES:1]       valid_r;
  logic         [           1:0]     shadow_busy;
  logic         [           1:0]     arrive;
  logic         [           1:0]     ghost_has_r;
  logic         [           1:0][DU_EVENTS_W-1:0] ghost_events_r;

  // RAM contents and ports, seen through the hierarchy
  logic         [           1:0][WORDS-1:0][WORD_W-1:0] ram_word;
  logic         [           1:0]     ram_rd_en;
  logic         [           1:0]     ram_wr_en;
  logic         [           1:0][ADDR_W-1:0] ram_wr_addr;
  logic         [           1:0][WORD_W-1:0] ram_wr_data;
  logic         [           1:0]     ram_clear;

  function automatic int unsigned campaign_of(input logic [KEY_W-1:0] key);
    return key >> (DU_KEY_INDEX_LSB + INDEX_BITS);
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [KEY_W-1:0] key);
    return BANK_W'(32'(key[DU_KEY_INDEX_LSB+:INDEX_BITS]) % NUM_BANKS);
  endfunction

  // Word of register j of campaign c
  function automatic logic [ADDR_W-1:0] word_of(input logic [KEY_W-1:0] key);
    return ADDR_W'(campaign_of(key) * ((2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD)) +
                   32'(key[DU_KEY_INDEX_LSB+:INDEX_BITS]) / (NUM_BANKS * REGS_PER_WORD));
  endfunction

  gtw_du_register_bank #(
    .NUM_LANES    (NUM_LANES),
    .NUM_BANKS    (NUM_BANKS),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_upd_valid    (i_upd_valid),
    .i_upd_tag      (i_upd_tag),
    .i_upd_mask     (i_upd_mask),
    .i_upd_counts   (i_upd_counts),
    .i_flush_owns   (own_r),
    .i_release      (release_r),
    .i_walk_parity  (i_walk_parity),
    .i_walk_rd_en   (i_walk_rd_en),
    .i_walk_rd_addr (i_walk_rd_addr),
    .o_walk_rd_valid(),
    .o_walk_rd_data (),
    .i_walk_clr_en  (i_walk_clr_en),
    .i_walk_clr_addr(i_walk_clr_addr),
    .o_init_done    (init_done),
    .o_has_data     (has_data),
    .o_events       (events),
    .o_parity_busy  (parity_busy),
    .o_cnt_counted  (cnt_counted)
  );

  // Read the RAMs and their ports through the hierarchy
  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      assign ram_word[p][w] = u_dut.g_parity[p].u_ram.mem[w];
    end
    assign ram_rd_en[p] = u_dut.g_parity[p].rd_en;
    assign ram_wr_en[p] = u_dut.g_parity[p].wr_en;
    assign ram_wr_addr[p] = u_dut.g_parity[p].wr_addr;
    assign ram_wr_data[p] = u_dut.g_parity[p].wr_data;
    assign ram_clear[p] = (ram_word[p] == '0);
  end

  // Start in reset and hold the bank index
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    bank_r <= bank_r;
  end

  assign checking = i_rst_n && !first_r;

  // Hand a parity over only while no update of it is in the bank, and take it back once the
  // walk is done
  always_comb begin
    flush_parity = own_r[1];
    walk_finished = started_r && (!needed_r || ((32'(next_read_r) == WORDS) && !i_walk_rd_en));
    for (int unsigned p = 0; p < 2; p++) begin
      can_take[p] = !clearing_r && (own_r == 2'b00) && !parity_busy[p];
      granted_give[p] = i_give[p] && own_r[p] && !clearing_r && walk_finished;
    end
    granted_take[0] = i_take[0] && can_take[0];
    granted_take[1] = i_take[1] && can_take[1] && !granted_take[0];
    own_nxt = (own_r | granted_take) & ~granted_give;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b1;
      own_r <= 2'b11;
      release_r <= '0;
    end else if (clearing_r) begin
      clearing_r <= !init_done;
      own_r <= init_done ? 2'b00 : 2'b11;
      release_r <= '0;
    end else begin
      own_r <= own_nxt;
      release_r <= granted_give;
    end
  end

  // Start the walk in the first owned cycle and follow its reads and clears
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clearing_r || (own_r == 2'b00) || (granted_give != '0)) begin
      started_r <= 1'b0;
      needed_r <= 1'b0;
      next_read_r <= '0;
    end else if (!started_r) begin
      started_r <= 1'b1;
      needed_r <= has_data[flush_parity] || i_other_data;
    end else if (i_walk_rd_en) begin
      next_read_r <= next_read_r + 1'b1;
    end
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
    end else begin
      clear_pending_r <= i_walk_rd_en;
    end
    clear_addr_r <= i_walk_rd_addr;
  end

  // Restrict the inputs to what the crossbar, window control and the estimator produce
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_upd_valid) begin
      assume (!own_r[i_upd_tag.parity]);
      assume (i_upd_mask != '0);
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_upd_mask[l]) begin
          assume ((3'(i_upd_counts[l].impressions) + 3'(i_upd_counts[l].clicks)) inside {3'd1, 3'd2});
        end
      end
      assume ((i_upd_tag.key[DU_REG_W-1:0] != '0) &&
              (32'(i_upd_tag.key[DU_REG_W-1:0]) <= RANK_MAX));
      assume (campaign_of(i_upd_tag.key) < CAMPAIGNS);
      assume (bank_of(i_upd_tag.key) == bank_r);
    end
    if (i_walk_rd_en) begin
      assume (started_r && needed_r && (32'(next_read_r) < WORDS));
      assume (i_walk_rd_addr == ADDR_W'(next_read_r));
    end
    assume (i_walk_clr_en == clear_pending_r);
    if (i_walk_clr_en) begin
      assume (i_walk_clr_addr == clear_addr_r);
    end
    if (i_walk_rd_en || i_walk_clr_en) begin
      assume (i_walk_parity == flush_parity);
    end
  end

  // Follow the pipeline and the data of each parity
  always_comb begin
    op0.parity = i_upd_tag.parity;
    op0.word = word_of(i_upd_tag.key);
    op0.events = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_upd_mask[l]) begin
        op0.events += UPD_EVENTS_W'(i_upd_counts[l].impressions) +
            UPD_EVENTS_W'(i_upd_counts[l].clicks);
      end
    end

    shadow_busy = '0;
    if (i_upd_valid) begin
      shadow_busy[i_upd_tag.parity] = 1'b1;
    end
    for (int unsigned i = 1; i <= STAGES; i++) begin
      if (valid_r[i]) begin
        shadow_busy[op_r[i].parity] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      arrive[p] = valid_r[1] && (op_r[1].parity == 1'(p));
    end
  end

  // An update counts and marks its parity when it reaches the bank, and only the release
  // clears them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      ghost_has_r <= '0;
      ghost_events_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_upd_valid};
      for (int unsigned p = 0; p < 2; p++) begin
        ghost_has_r[p] <= (ghost_has_r[p] && !release_r[p]) || arrive[p];
        ghost_events_r[p] <= (release_r[p] ? '0 : ghost_events_r[p]) +
            (arrive[p] ? DU_EVENTS_W'(op_r[1].events) : '0);
      end
    end
    op_r <= {op_r[STAGES-1:1], op0};
  end

  // Property 1: the update path and the walk never use the RAM of one parity in one cycle, and
  // the RAM of an owned parity takes only the walk's reads and clears
  always_comb begin
    if (checking) begin
      for (int unsigned p = 0; p < 2; p++) begin
        logic update_read;
        logic update_write;
        logic walk_read;
        logic walk_clear;
        update_read = i_upd_valid && (op0.parity == 1'(p));
        update_write = valid_r[STAGES] && (op_r[STAGES].parity == 1'(p));
        walk_read = i_walk_rd_en && (i_walk_parity == 1'(p));
        walk_clear = i_walk_clr_en && (i_walk_parity == 1'(p));
        assert (!(update_read && walk_read));
        assert (!(update_write && walk_clear));
        if (own_r[p] && !clearing_r) begin
          assert (ram_rd_en[p] == walk_read);
          assert (ram_wr_en[p] == walk_clear);
          if (walk_clear) begin
            assert ((ram_wr_addr[p] == i_walk_clr_addr) && (ram_wr_data[p] == '0));
          end
        end
        if (!own_r[p]) begin
          assert (ram_rd_en[p] == update_read);
          assert (ram_wr_en[p] == update_write);
        end
      end
    end
  end

  // Property 2: no update inside the bank is of a parity owned by the flush, and the bank
  // reports every update inside it as busy
  always_comb begin
    if (checking) begin
      assert (parity_busy == shadow_busy);
      for (int unsigned i = 1; i <= STAGES; i++) begin
        if (valid_r[i]) begin
          assert (!own_r[op_r[i].parity]);
        end
      end
    end
  end

  // Property 3: a parity is released with every word cleared and no update of it inside, the
  // data flag and event count follow the updates that reached the bank and clear only at the
  // release
  always_comb begin
    if (checking) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (release_r[p]) begin
          assert (ram_clear[p]);
          for (int unsigned i = 1; i <= STAGES; i++) begin
            assert (!(valid_r[i] && (op_r[i].parity == 1'(p))));
          end
        end
      end
      assert (has_data == ghost_has_r);
      assert (events == ghost_events_r);
      assert (cnt_counted == (valid_r[1] ? op_r[1].events : '0));
    end
  end

  // Relate the bank's state to the shadow, so that the proof closes by induction
  always_comb begin
    if (checking) begin
      // Window control and the clear after reset
      assert (clearing_r == (own_r == 2'b11));
      assert (!release_r[0] || !release_r[1]);
      for (int unsigned p = 0; p < 2; p++) begin
        if (release_r[p]) begin
          assert (!own_r[p] && !clearing_r);
        end
      end
      if (!u_dut.init_done_r) begin
        assert (clearing_r);
      end
      if (clearing_r) begin
        assert ((valid_r == '0) && (ghost_has_r == '0) && (ghost_events_r == '0));
        assert (!started_r && !clear_pending_r);
        if (u_dut.init_done_r) begin
          assert (ram_clear == 2'b11);
        end else begin
          for (int unsigned p = 0; p < 2; p++) begin
            for (int unsigned w = 0; w < WORDS; w++) begin
              if (ADDR_W'(w) < u_dut.init_address_r) begin
                assert (ram_word[p][w] == '0);
              end
            end
          end
        end
      end

      // Pipeline stages
      assert (u_dut.s1_valid_r == valid_r[1]);
      assert (u_dut.s2_valid_r == valid_r[2]);
      assert (u_dut.s3_valid_r == valid_r[3]);
      assert (u_dut.s3_write_r == (valid_r[3] ? (op_r[3].parity ? 2'b10 : 2'b01) : 2'b00));
      if (valid_r[1]) begin
        assert (u_dut.s1_location_r.parity == op_r[1].parity);
        assert (u_dut.s1_location_r.address == op_r[1].word);
        assert (u_dut.s1_events_r == op_r[1].events);
      end
      if (valid_r[2]) begin
        assert (u_dut.s2_location_r.parity == op_r[2].parity);
        assert (u_dut.s2_location_r.address == op_r[2].word);
      end
      if (valid_r[3]) begin
        assert (u_dut.s3_location_r.parity == op_r[3].parity);
        assert (u_dut.s3_location_r.address == op_r[3].word);
      end

      // A parity without data has no update past stage 1 and holds zeros
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned i = 2; i <= STAGES; i++) begin
          if (valid_r[i] && (op_r[i].parity == 1'(p))) begin
            assert (ghost_has_r[p]);
          end
        end
        if (u_dut.init_done_r && !ghost_has_r[p]) begin
          assert (ram_clear[p]);
        end
      end

      // The walk of the owned parity has cleared every word it read, less the one it clears now
      if (started_r || clear_pending_r) begin
        assert ((own_r != 2'b00) && !clearing_r);
      end
      if (started_r) begin
        assert (32'(next_read_r) <= WORDS);
        if (!needed_r) begin
          assert (!ghost_has_r[flush_parity] && (next_read_r == '0));
        end
      end else begin
        assert (next_read_r == '0);
      end
      if (clear_pending_r) begin
        assert (started_r && needed_r && (next_read_r != '0));
        assert (clear_addr_r == ADDR_W'(next_read_r - 1'b1));
      end
      if (started_r && needed_r) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if ((w < 32'(next_read_r)) && !(clear_pending_r && (clear_addr_r == ADDR_W'(w)))) begin
            assert (ram_word[flush_parity][w] == '0);
          end
        end
      end
    end
  end

  // Reach releases with and without a walk, updates beside the walk, and a parity that takes
  // updates again right after its release
  always_comb begin
    if (checking) begin
      cover (release_r != '0);
      cover (granted_give[0] && needed_r && ghost_has_r[0] && (events[0] != '0));
      cover (granted_give[1] && !needed_r);
      cover (i_walk_rd_en && i_upd_valid && (ram_word[i_walk_parity][i_walk_rd_addr] != '0));
      cover (i_walk_clr_en && valid_r[STAGES] && (ram_word[i_walk_parity][i_walk_clr_addr] != '0));
      cover ((granted_take != '0) && (shadow_busy != '0));
      for (int unsigned p = 0; p < 2; p++) begin
        cover (release_r[p] && i_upd_valid && (i_upd_tag.parity == 1'(p)));
      end
    end
  end

endmodule
