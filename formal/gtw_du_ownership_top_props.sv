// Parity ownership properties of the distinct-user counter for simulation

module gtw_du_ownership_top_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic         [          1:0] i_flush_owns,
  input logic         [          1:0] i_parity_busy,
  input logic         [          1:0][1:0] i_table_state,
  input logic                        i_flush_start,
  input logic                        i_flush_scan,
  input logic                        i_flush_parity,
  input logic                        i_walk_parity,
  input logic                        i_walk_rd_en,
  input logic                        i_walk_clr_en,
  input logic         [NUM_BANKS-1:0] i_upd_valid,
  input update_tag_t  [NUM_BANKS-1:0] i_upd_tag
);

  logic [1:0] flush_parity_mask;
  logic       clearing;

  assign flush_parity_mask = 2'b01 << i_flush_parity;
  assign clearing = (i_table_state[0] == TABLE_CLEARING) || (i_table_state[1] == TABLE_CLEARING);

  // Property 1: no update of an owned parity anywhere in the update path
  a_du_own_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flush_owns & i_parity_busy) == 2'b00);
  a_du_own_flush_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_flush_start && i_flush_scan) |->
      (((i_parity_busy | $past(i_parity_busy, 1) | $past(i_parity_busy, 2)) & flush_parity_mask) ==
       2'b00));
  a_du_own_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_walk_rd_en || i_walk_clr_en) |-> (!clearing && i_flush_owns[i_walk_parity]));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    logic s3_valid;
    logic s3_parity;

    assign s3_valid = g_bank[b].u_bank.s3_valid_r;
    assign s3_parity = g_bank[b].u_bank.s3_location_r.parity;

    a_du_own_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_upd_valid[b] |-> !i_flush_owns[i_upd_tag[b].parity]);
    a_du_own_bank_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid |-> !i_flush_owns[s3_parity]);
  end

endmodule

bind gtw_du_top gtw_du_ownership_top_props #(
  .NUM_BANKS(NUM_BANKS)
) u_du_ownership_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_flush_owns  (flush_owns),
  .i_parity_busy (parity_busy),
  .i_table_state (table_state),
  .i_flush_start (flush_start),
  .i_flush_scan  (flush_scan),
  .i_flush_parity(flush_parity),
  .i_walk_parity (walk_parity),
  .i_walk_rd_en  (walk_rd_en),
  .i_walk_clr_en (walk_clr_en),
  .i_upd_valid   (upd_valid),
  .i_upd_tag     (upd_tag)
);
