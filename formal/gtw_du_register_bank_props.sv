// Register bank map properties for simulation

module gtw_du_register_bank_props
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  parameter  int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter  int unsigned CAMPAIGNS = DU_CAMPAIGNS_DEF,
  parameter  int unsigned INDEX_BITS = DU_INDEX_BITS_DEF,
  parameter  int unsigned REGS_PER_WORD = DU_REGS_PER_WORD_DEF,
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W,
  localparam int unsigned WORDS = CAMPAIGNS * (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD),
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_upd_valid,
  input update_tag_t                   i_upd_tag,
  input logic         [          1:0]  i_flush_owns,
  input logic                          i_walk_parity,
  input logic                          i_walk_rd_en,
  input logic         [   ADDR_W-1:0]  i_walk_rd_addr,
  input logic                          o_walk_rd_valid,
  input logic         [   WORD_W-1:0]  o_walk_rd_data,
  input logic                          i_walk_clr_en,
  input logic         [   ADDR_W-1:0]  i_walk_clr_addr,
  input logic                          o_init_done
);

  localparam int unsigned POSITION_W = $clog2(REGS_PER_WORD);
  localparam int unsigned CAMPAIGN_WORDS = (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD);
  localparam int unsigned STAGES = 3;

  typedef logic [DU_REG_W-1:0] rank_t;
  typedef rank_t [REGS_PER_WORD-1:0] word_t;

  // One update as it was accepted, with the map's word after it
  typedef struct packed {
    logic                  parity;
    logic [ADDR_W-1:0]     word;
    logic [POSITION_W-1:0] position;
    rank_t                 rank;
    word_t                 new_word;
  } op_t;

  // Abstract map, the shadow pipeline and the walk read in flight
  word_t                    map_r          [2][WORDS];
  op_t                      op0;
  op_t      [   STAGES:1]   op_r;
  logic     [   STAGES:1]   valid_r;
  logic                     read_pending_r;
  word_t                    read_expect_r;

  // Write ports of both RAMs
  logic     [          1:0]             wr_en;
  logic     [          1:0][ADDR_W-1:0] wr_addr;
  logic     [          1:0][WORD_W-1:0] wr_data;
  logic     [          1:0]             update_write;
  logic     [          1:0]             walk_clear;

  function automatic logic [INDEX_BITS-1:0] index_of(input logic [KEY_W-1:0] key);
    return key[DU_KEY_INDEX_LSB+:INDEX_BITS];
  endfunction

  // Position and word of register j of campaign c
  function automatic logic [POSITION_W-1:0] position_of(input logic [KEY_W-1:0] key);
    return POSITION_W'((32'(index_of(key)) / NUM_BANKS) % REGS_PER_WORD);
  endfunction

  function automatic logic [ADDR_W-1:0] word_of(input logic [KEY_W-1:0] key);
    return ADDR_W'((key >> (DU_KEY_INDEX_LSB + INDEX_BITS)) * CAMPAIGN_WORDS +
                   32'(index_of(key)) / (NUM_BANKS * REGS_PER_WORD));
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_port
    localparam logic PARITY = (p != 0);

    assign wr_en[p] = g_parity[p].wr_en;
    assign wr_addr[p] = g_parity[p].wr_addr;
    assign wr_data[p] = g_parity[p].wr_data;
    assign update_write[p] = valid_r[STAGES] && (op_r[STAGES].parity == PARITY);
    assign walk_clear[p] = i_walk_clr_en && (i_walk_parity == PARITY);
  end

  // Raise the register of the accepted update
  always_comb begin
    word_t old_word;
    op0 = '0;
    op0.parity = i_upd_tag.parity;
    op0.word = word_of(i_upd_tag.key);
    op0.position = position_of(i_upd_tag.key);
    op0.rank = i_upd_tag.key[DU_REG_W-1:0];
    old_word = map_r[op0.parity][op0.word];
    op0.new_word = old_word;
    if (op0.rank > old_word[op0.position]) begin
      op0.new_word[op0.position] = op0.rank;
    end
  end

  // Apply updates and clears to the map, which starts at zero after a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          map_r[p][w] <= '0;
        end
      end
      valid_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      if (i_upd_valid) begin
        map_r[op0.parity][op0.word] <= op0.new_word;
      end
      if (i_walk_clr_en) begin
        map_r[i_walk_parity][i_walk_clr_addr] <= '0;
      end
      valid_r <= {valid_r[STAGES-1:1], i_upd_valid};
      read_pending_r <= i_walk_rd_en;
    end
    op_r <= {op_r[STAGES-1:1], op0};
    read_expect_r <= map_r[i_walk_parity][i_walk_rd_addr];
  end

  // Inputs from the crossbar, window control and the walk
  m_map_update_open :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> (o_init_done && !i_flush_owns[i_upd_tag.parity]));
  m_map_walk_owned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_walk_rd_en || i_walk_clr_en) |-> (o_init_done && i_flush_owns[i_walk_parity]));

  // Property 1: a walk read returns the map's word
  a_map_walk_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_rd_valid == read_pending_r);
  a_map_walk_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_rd_valid |-> (word_t'(o_walk_rd_data) == read_expect_r));

  // Property 2: an update writes the map's word, its register raised to the larger of the old
  // value and the rank, and a walk clear writes zero
  for (genvar p = 0; p < 2; p++) begin : g_parity_check
    a_map_update_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        update_write[p] |->
        (wr_en[p] && (wr_addr[p] == op_r[STAGES].word) &&
         (word_t'(wr_data[p]) == op_r[STAGES].new_word)));
    a_map_clear_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_clear[p] |-> (wr_en[p] && (wr_addr[p] == i_walk_clr_addr) && (wr_data[p] == '0)));
    a_map_no_other_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_init_done && !update_write[p] && !walk_clear[p]) |-> !wr_en[p]);
  end

endmodule

bind gtw_du_register_bank gtw_du_register_bank_props #(
  .NUM_BANKS    (NUM_BANKS),
  .CAMPAIGNS    (CAMPAIGNS),
  .INDEX_BITS   (INDEX_BITS),
  .REGS_PER_WORD(REGS_PER_WORD)
) u_map_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_upd_valid    (i_upd_valid),
  .i_upd_tag      (i_upd_tag),
  .i_flush_owns   (i_flush_owns),
  .i_walk_parity  (i_walk_parity),
  .i_walk_rd_en   (i_walk_rd_en),
  .i_walk_rd_addr (i_walk_rd_addr),
  .o_walk_rd_valid(o_walk_rd_valid),
  .o_walk_rd_data (o_walk_rd_data),
  .i_walk_clr_en  (i_walk_clr_en),
  .i_walk_clr_addr(i_walk_clr_addr),
  .o_init_done    (o_init_done)
);
