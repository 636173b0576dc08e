// Register bank against an abstract map

module gtw_du_register_bank_fv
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
  input logic                                 i_walk_parity,
  input logic                                 i_walk_rd_en,
  input logic         [   ADDR_W-1:0]         i_walk_rd_addr,
  input logic                                 i_walk_clr_en,
  input logic         [   ADDR_W-1:0]         i_walk_clr_addr
);

  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W;
  localparam int unsigned POSITION_W = $clog2(REGS_PER_WORD);
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int unsigned CAMPAIGN_WORDS = (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD);
  localparam int unsigned RANK_MAX = 65 - INDEX_BITS;
  localparam int unsigned STAGES = 3;

  typedef logic [DU_REG_W-1:0] rank_t;
  typedef rank_t [REGS_PER_WORD-1:0] word_t;
  typedef word_t [WORDS-1:0] parity_map_t;

  // One update as it was accepted, with the map's word before and after it
  typedef struct packed {
    logic                    parity;
    logic [ADDR_W-1:0]       word;
    logic [POSITION_W-1:0]   position;
    rank_t                   rank;
    logic [UPD_EVENTS_W-1:0] events;
    word_t                   old_word;
    word_t                   new_word;
  } op_t;

  logic                              first_r = 1'b1;
  logic                              checking;
  logic         [    BANK_W-1:0]     bank_r;

  // Bank outputs
  logic                              walk_rd_valid;
  logic         [    WORD_W-1:0]     walk_rd_data;
  logic                              init_done;
  logic         [           1:0]     parity_busy;

  // Window control as the bank sees it: both parities owned while the RAMs clear after reset, then
  // at most one parity handed to the flush at a time, with its release one cycle after the give
  logic                              clearing_r;
  logic         [           1:0]     own_r;
  logic         [           1:0]     own_nxt;
  logic         [           1:0]     release_r;
  logic         [           1:0]     can_take;
  logic         [           1:0]     granted_take;
  logic         [           1:0]     granted_give;

  // Abstract map and shadow pipeline
  parity_map_t  [           1:0]     map_r;
  parity_map_t  [           1:0]     map_nxt;
  op_t                               op0;
  op_t          [    STAGES:1]       op_r;
  logic         [    STAGES:1]       valid_r;
  logic         [           1:0]     shadow_busy;

  // Walk read in flight and the word the map held when it was issued
  logic                              read_pending_r;
  logic                              read_parity_r;
  word_t                             read_expect_r;

  // RAM contents and ports, seen through the hierarchy
  parity_map_t  [           1:0]     ram_word;
  logic         [           1:0]     ram_wr_en;
  logic         [           1:0][ADDR_W-1:0] ram_wr_addr;
  logic         [           1:0][WORD_W-1:0] ram_wr_data;

  function automatic logic [INDEX_BITS-1:0] index_of(input logic [KEY_W-1:0] key);
    return key[DU_KEY_INDEX_LSB+:INDEX_BITS];
  endfunction

  function automatic int unsigned campaign_of(input logic [KEY_W-1:0] key);
    return key >> (DU_KEY_INDEX_LSB + INDEX_BITS);
  endfunction

  // Placement of register j of campaign c
  function automatic logic [BANK_W-1:0] bank_of(input logic [KEY_W-1:0] key);
    return BANK_W'(32'(index_of(key)) % NUM_BANKS);
  endfunction

  function automatic logic [POSITION_W-1:0] position_of(input logic [KEY_W-1:0] key);
    return POSITION_W'((32'(index_of(key)) / NUM_BANKS) % REGS_PER_WORD);
  endfunction

  function automatic logic [ADDR_W-1:0] word_of(input logic [KEY_W-1:0] key);
    return ADDR_W'(campaign_of(key) * CAMPAIGN_WORDS +
                   32'(index_of(key)) / (NUM_BANKS * REGS_PER_WORD));
  endfunction

  function automatic word_t raise(input word_t word, input logic [POSITION_W-1:0] position,
                                  input rank_t rank);
    word_t result;
    result = word;
    if (rank > word[position]) begin
      result[position] = rank;
    end
    return result;
  endfunction

  function automatic logic same_place(input op_t first, input op_t second);
    return (first.parity == second.parity) && (first.word == second.word);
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
    .o_walk_rd_valid(walk_rd_valid),
    .o_walk_rd_data (walk_rd_data),
    .i_walk_clr_en  (i_walk_clr_en),
    .i_walk_clr_addr(i_walk_clr_addr),
    .o_init_done    (init_done),
    .o_has_data     (),
    .o_events       (),
    .o_parity_busy  (parity_busy),
    .o_cnt_counted  ()
  );

  // Read the RAMs through the hierarchy
  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      assign ram_word[p][w] = word_t'(u_dut.g_parity[p].u_ram.mem[w]);
    end
    assign ram_wr_en[p] = u_dut.g_parity[p].wr_en;
    assign ram_wr_addr[p] = u_dut.g_parity[p].wr_addr;
    assign ram_wr_data[p] = u_dut.g_parity[p].wr_data;
  end

  // Start in reset and hold the bank index
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    bank_r <= bank_r;
  end

  assign checking = i_rst_n && !first_r;

  // Grant takes and gives as window control does
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      can_take[p] = !clearing_r && (own_r == 2'b00) && !parity_busy[p];
      granted_give[p] = i_give[p] && own_r[p] && !clearing_r;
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

  // Restrict the inputs to what the crossbar, window control and the flush walk produce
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
    if (i_walk_rd_en || i_walk_clr_en) begin
      assume (!clearing_r && own_r[i_walk_parity]);
    end
  end

  // Apply the accepted update to the map
  always_comb begin
    op0 = '0;
    op0.parity = i_upd_tag.parity;
    op0.word = word_of(i_upd_tag.key);
    op0.position = position_of(i_upd_tag.key);
    op0.rank = i_upd_tag.key[DU_REG_W-1:0];
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_upd_mask[l]) begin
        op0.events += UPD_EVENTS_W'(i_upd_counts[l].impressions) +
            UPD_EVENTS_W'(i_upd_counts[l].clicks);
      end
    end
    op0.old_word = map_r[op0.parity][op0.word];
    op0.new_word = raise(op0.old_word, op0.position, op0.rank);

    map_nxt = map_r;
    if (i_upd_valid) begin
      map_nxt[op0.parity][op0.word] = op0.new_word;
    end
    if (i_walk_clr_en) begin
      map_nxt[i_walk_parity][i_walk_clr_addr] = '0;
    end
  end

  // Registers start at zero after a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r <= '0;
      valid_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      map_r <= map_nxt;
      valid_r <= {valid_r[STAGES-1:1], i_upd_valid};
      read_pending_r <= i_walk_rd_en;
    end
    op_r <= {op_r[STAGES-1:1], op0};
    read_parity_r <= i_walk_parity;
    read_expect_r <= map_r[i_walk_parity][i_walk_rd_addr];
  end

  always_comb begin
    shadow_busy = '0;
    if (i_upd_valid) begin
      shadow_busy[i_upd_tag.parity] = 1'b1;
    end
    for (int unsigned i = 1; i <= STAGES; i++) begin
      if (valid_r[i]) begin
        shadow_busy[op_r[i].parity] = 1'b1;
      end
    end
  end

  // Property 1: a walk read returns the map's word, and every update writes the map's word
  // with its register raised to the larger of its old value and the rank
  always_comb begin
    if (checking) begin
      assert (walk_rd_valid == read_pending_r);
      if (read_pending_r) begin
        assert (word_t'(walk_rd_data) == read_expect_r);
      end

      for (int unsigned p = 0; p < 2; p++) begin
        if (valid_r[STAGES] && (op_r[STAGES].parity == 1'(p))) begin
          assert (ram_wr_en[p]);
          assert (ram_wr_addr[p] == op_r[STAGES].word);
          assert (word_t'(ram_wr_data[p]) == op_r[STAGES].new_word);
        end else if (init_done && !(i_walk_clr_en && (i_walk_parity == 1'(p)))) begin
          assert (!ram_wr_en[p]);
        end
        if (i_walk_clr_en && (i_walk_parity == 1'(p))) begin
          assert (ram_wr_en[p] && (ram_wr_addr[p] == i_walk_clr_addr) && (ram_wr_data[p] == '0));
        end
      end
    end
  end

  // Property 2: every register of both parities equals the map once the writes in flight land
  always_comb begin
    if (checking && u_dut.init_done_r) begin
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          logic pending;
          pending = 1'b0;
          for (int unsigned i = 1; i <= STAGES; i++) begin
            pending |= valid_r[i] && (op_r[i].parity == 1'(p)) && (op_r[i].word == ADDR_W'(w));
          end
          if (!pending) begin
            assert (ram_word[p][w] == map_r[p][w]);
          end
        end
      end

      // Each update in flight follows the one ahead of it on its word, the newest gives the
      // map's word and the RAM still holds the word before the oldest
      for (int unsigned i = 1; i <= STAGES; i++) begin
        if (valid_r[i]) begin
          logic newer;
          logic older;
          newer = 1'b0;
          older = 1'b0;
          for (int j = int'(i) - 1; j >= 1; j--) begin
            if (!newer && valid_r[j] && same_place(op_r[j], op_r[i])) begin
              newer = 1'b1;
              assert (op_r[j].old_word == op_r[i].new_word);
            end
          end
          for (int unsigned j = i + 1; j <= STAGES; j++) begin
            older |= valid_r[j] && same_place(op_r[j], op_r[i]);
          end
          if (!newer) begin
            assert (map_r[op_r[i].parity][op_r[i].word] == op_r[i].new_word);
          end
          if (!older) begin
            assert (ram_word[op_r[i].parity][op_r[i].word] == op_r[i].old_word);
          end
        end
      end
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
        assert (valid_r == '0);
        assert (!read_pending_r);
        assert (map_r == '0);
        if (u_dut.init_done_r) begin
          assert (ram_word == '0);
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

      // Updates in flight are of open parities and well formed
      assert (parity_busy == shadow_busy);
      for (int unsigned i = 1; i <= STAGES; i++) begin
        if (valid_r[i]) begin
          assert (!own_r[op_r[i].parity]);
          assert (op_r[i].new_word == raise(op_r[i].old_word, op_r[i].position, op_r[i].rank));
          assert ((op_r[i].rank != '0) && (32'(op_r[i].rank) <= RANK_MAX));
        end
      end

      // Walk read return
      assert (u_dut.walk_rd_valid_r == read_pending_r);
      if (read_pending_r) begin
        assert (u_dut.walk_parity_r == read_parity_r);
        assert (own_r[read_parity_r] || release_r[read_parity_r]);
      end

      // Stage valids and stage 1
      assert (u_dut.s1_valid_r == valid_r[1]);
      assert (u_dut.s2_valid_r == valid_r[2]);
      assert (u_dut.s3_valid_r == valid_r[3]);
      if (valid_r[1]) begin
        assert (u_dut.s1_location_r.parity == op_r[1].parity);
        assert (u_dut.s1_location_r.address == op_r[1].word);
        assert (u_dut.s1_position_r == op_r[1].position);
        assert (u_dut.s1_rank_r == op_r[1].rank);
        if (!(valid_r[2] && same_place(op_r[2], op_r[1]))) begin
          assert (u_dut.s1_view == op_r[1].old_word);
        end
      end

      // Stage 2 takes the word of the update ahead when it is the same
      if (valid_r[2]) begin
        assert (u_dut.s2_location_r.parity == op_r[2].parity);
        assert (u_dut.s2_location_r.address == op_r[2].word);
        assert (u_dut.s2_position_r == op_r[2].position);
        assert (u_dut.s2_rank_r == op_r[2].rank);
        assert (u_dut.s2_forward_r == (valid_r[3] && same_place(op_r[3], op_r[2])));
        assert (u_dut.s2_base == op_r[2].old_word);
      end

      // Stage 3 and its write select
      assert (u_dut.s3_write_r == (valid_r[3] ? (op_r[3].parity ? 2'b10 : 2'b01) : 2'b00));
      if (valid_r[3]) begin
        assert (u_dut.s3_location_r.parity == op_r[3].parity);
        assert (u_dut.s3_location_r.address == op_r[3].word);
        assert (u_dut.s3_word_r == op_r[3].new_word);
      end
    end
  end

  // Reach two updates of one register at every spacing, walk reads beside updates and clears of
  // written words
  always_comb begin
    if (checking) begin
      for (int unsigned i = 1; i <= STAGES; i++) begin
        cover (i_upd_valid && valid_r[i] && same_place(op_r[i], op0) &&
               (op_r[i].position == op0.position) && (op_r[i].new_word != op_r[i].old_word) &&
               (op0.new_word != op0.old_word));
      end
      cover (valid_r[1] && valid_r[3] && same_place(op_r[1], op_r[3]) &&
             (op_r[1].position != op_r[3].position) && (op_r[3].new_word != op_r[3].old_word) &&
             (op_r[1].new_word != op_r[1].old_word));
      cover (i_walk_rd_en && i_upd_valid && (map_r[i_walk_parity][i_walk_rd_addr] != '0));
      cover (read_pending_r && (walk_rd_data != '0) && valid_r[1]);
      cover (i_walk_clr_en && (map_r[i_walk_parity][i_walk_clr_addr] != '0) && valid_r[STAGES]);
      cover (release_r != '0);
    end
  end

endmodule
