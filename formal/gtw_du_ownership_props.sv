// Register bank parity ownership properties for simulation

module gtw_du_ownership_props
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
  input logic                                 i_clk,
  input logic                                 i_rst_n,
  input logic                                 i_upd_valid,
  input update_tag_t                          i_upd_tag,
  input logic         [NUM_LANES-1:0]         i_upd_mask,
  input lane_counts_t [NUM_LANES-1:0]         i_upd_counts,
  input logic         [          1:0]         i_flush_owns,
  input logic         [          1:0]         i_release,
  input logic                                 i_walk_parity,
  input logic                                 i_walk_rd_en,
  input logic                                 i_walk_clr_en,
  input logic                                 o_init_done,
  input logic         [          1:0]         o_has_data,
  input logic         [          1:0][DU_EVENTS_W-1:0] o_events,
  input logic         [          1:0]         o_parity_busy,
  input logic         [UPD_EVENTS_W-1:0]      o_cnt_counted
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned COUNT_W = $clog2(WORDS + 1);

  // Window control as seen in the cycle before
  logic                                     settled_r;
  logic         [          1:0]             owns_prev_r;
  logic         [          1:0]             busy_prev_r;

  // Parities and events of the updates in the pipeline
  logic         [     STAGES:1]             valid_r;
  logic         [     STAGES:1]             parity_r;
  logic         [     STAGES:1][UPD_EVENTS_W-1:0] events_r;
  logic         [UPD_EVENTS_W-1:0]          events_in;
  logic         [          1:0]             shadow_busy;
  logic         [          1:0]             arrive;
  logic         [          1:0]             in_stages;

  // Data flags and event counts since the last release
  logic         [          1:0]             ghost_has_r;
  logic         [          1:0][DU_EVENTS_W-1:0] ghost_events_r;

  // RAM ports, and the words each RAM holds other than zero, followed from its write port
  logic         [          1:0]             rd_en;
  logic         [          1:0]             wr_en;
  logic         [          1:0][ADDR_W-1:0] wr_addr;
  logic         [          1:0][WORD_W-1:0] wr_data;
  logic         [          1:0]             update_read;
  logic         [          1:0]             update_write;
  logic         [          1:0]             walk_read;
  logic         [          1:0]             walk_clear;
  logic                                     nonzero_r      [2][WORDS];
  logic         [          1:0][COUNT_W-1:0] nonzero_count_r;

  for (genvar p = 0; p < 2; p++) begin : g_port
    localparam logic PARITY = (p != 0);

    assign rd_en[p] = g_parity[p].rd_en;
    assign wr_en[p] = g_parity[p].wr_en;
    assign wr_addr[p] = g_parity[p].wr_addr;
    assign wr_data[p] = g_parity[p].wr_data;
    assign update_read[p] = i_upd_valid && (i_upd_tag.parity == PARITY);
    assign update_write[p] = valid_r[STAGES] && (parity_r[STAGES] == PARITY);
    assign walk_read[p] = i_walk_rd_en && (i_walk_parity == PARITY);
    assign walk_clear[p] = i_walk_clr_en && (i_walk_parity == PARITY);
  end

  // Sum the events of the accepted update and find the parities inside
  always_comb begin
    events_in = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_upd_mask[l]) begin
        events_in += UPD_EVENTS_W'(i_upd_counts[l].impressions) +
            UPD_EVENTS_W'(i_upd_counts[l].clicks);
      end
    end
    in_stages = '0;
    for (int unsigned i = 1; i <= STAGES; i++) begin
      if (valid_r[i]) begin
        in_stages[parity_r[i]] = 1'b1;
      end
    end
    shadow_busy = in_stages | update_read;
    for (int unsigned p = 0; p < 2; p++) begin
      arrive[p] = valid_r[1] && (parity_r[1] == 1'(p));
    end
  end

  // Follow the pipeline, and mark and count each parity when an update reaches the bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
      valid_r <= '0;
      ghost_has_r <= '0;
      ghost_events_r <= '0;
    end else begin
      settled_r <= 1'b1;
      valid_r <= {valid_r[STAGES-1:1], i_upd_valid};
      for (int unsigned p = 0; p < 2; p++) begin
        ghost_has_r[p] <= (ghost_has_r[p] && !i_release[p]) || arrive[p];
        ghost_events_r[p] <= (i_release[p] ? '0 : ghost_events_r[p]) +
            (arrive[p] ? DU_EVENTS_W'(events_r[1]) : '0);
      end
    end
    owns_prev_r <= i_flush_owns;
    busy_prev_r <= o_parity_busy;
    parity_r <= {parity_r[STAGES-1:1], i_upd_tag.parity};
    events_r <= {events_r[STAGES-1:1], events_in};
  end

  // Follow the words other than zero. Both RAMs count as unknown until the clear after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          nonzero_r[p][w] <= 1'b1;
        end
        nonzero_count_r[p] <= COUNT_W'(WORDS);
      end
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (wr_en[p]) begin
          nonzero_r[p][wr_addr[p]] <= (wr_data[p] != '0);
          nonzero_count_r[p] <= nonzero_count_r[p] + COUNT_W'(wr_data[p] != '0) -
              COUNT_W'(nonzero_r[p][wr_addr[p]]);
        end
      end
    end
  end

  // Inputs from the crossbar, window control and the walk
  m_own_update_open :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> !i_flush_owns[i_upd_tag.parity]);
  m_own_walk_owned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_walk_rd_en || i_walk_clr_en) |-> i_flush_owns[i_walk_parity]);
  for (genvar p = 0; p < 2; p++) begin : g_parity_check
    m_own_take :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        (settled_r && !owns_prev_r[p] && i_flush_owns[p]) |-> !busy_prev_r[p]);
    m_own_release :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release[p] |-> (settled_r && owns_prev_r[p] && !i_flush_owns[p]));

    // Property 1: the update path and the walk never use the RAM of one parity in one cycle,
    // and the RAM of an owned parity takes only the walk's reads and clears
    a_own_read_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(update_read[p] && walk_read[p]));
    a_own_write_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(update_write[p] && walk_clear[p]));
    a_own_walk_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_init_done && i_flush_owns[p]) |-> ((rd_en[p] == walk_read[p]) && (wr_en[p] == walk_clear[p])));

    // Property 2: no update inside the bank is of a parity that the flush owns
    a_own_stages_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_stages[p] |-> !i_flush_owns[p]);

    // Property 3: a parity is released with every word cleared and no update of it inside
    a_own_release_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release[p] |-> ((nonzero_count_r[p] == '0) && !in_stages[p]));
  end

  a_own_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_parity_busy == shadow_busy);

  // Property 3: data flags and event counts clear only at the release
  a_own_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_has_data == ghost_has_r);
  a_own_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_events == ghost_events_r);
  a_own_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cnt_counted == (valid_r[1] ? events_r[1] : '0));

endmodule

bind gtw_du_register_bank gtw_du_ownership_props #(
  .NUM_LANES    (NUM_LANES),
  .NUM_BANKS    (NUM_BANKS),
  .CAMPAIGNS    (CAMPAIGNS),
  .INDEX_BITS   (INDEX_BITS),
  .REGS_PER_WORD(REGS_PER_WORD)
) u_ownership_props (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_upd_valid  (i_upd_valid),
  .i_upd_tag    (i_upd_tag),
  .i_upd_mask   (i_upd_mask),
  .i_upd_counts (i_upd_counts),
  .i_flush_owns (i_flush_owns),
  .i_release    (i_release),
  .i_walk_parity(i_walk_parity),
  .i_walk_rd_en (i_walk_rd_en),
  .i_walk_clr_en(i_walk_clr_en),
  .o_init_done  (o_init_done),
  .o_has_data   (o_has_data),
  .o_events     (o_events),
  .o_parity_busy(o_parity_busy),
  .o_cnt_counted(o_cnt_counted)
);
