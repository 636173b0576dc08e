// Parity table ownership properties for simulation

module gtw_ownership_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic         [          1:0]        i_flush_owns,
  input logic         [          1:0]        i_parity_busy,
  input logic         [          1:0][1:0]   i_table_state,
  input bounds_t                             i_bounds,
  input logic         [ WINDOW_W-1:0]        i_closed_index,
  input logic                                i_flush_start,
  input logic                                i_flush_scan,
  input logic                                i_flush_parity,
  input logic         [NUM_BANKS-1:0]        i_upd_valid,
  input update_tag_t  [NUM_BANKS-1:0]        i_upd_tag
);

  logic [1:0] draining_or_flushing;
  logic [1:0] flush_parity_mask;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      draining_or_flushing[p] = (i_table_state[p] == TABLE_DRAINING) ||
          (i_table_state[p] == TABLE_FLUSHING);
    end
    flush_parity_mask = 2'b01 << i_flush_parity;
  end

  // No tag of an owned parity anywhere in the update path
  a_own_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flush_owns & i_parity_busy) == 2'b00);

  // The flush starts only after its parity has been quiet for two cycles
  a_own_flush_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_flush_start && i_flush_scan) |->
      (((i_parity_busy | $past(i_parity_busy, 1) | $past(i_parity_busy, 2)) & flush_parity_mask) ==
       2'b00));

  // The table that drains or flushes belongs to the closed window, never the current one
  for (genvar p = 0; p < 2; p++) begin : g_parity
    a_own_closed_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        draining_or_flushing[p] |->
        ((i_bounds.cur_index[0] != 1'(p)) && (i_closed_index[0] == 1'(p)) &&
         (i_closed_index + 1'b1 == i_bounds.cur_index)));
  end

  // The update path neither reads nor writes an owned parity
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    logic s4_write;
    logic s4_parity;

    assign s4_write = g_bank[b].u_bank.s4_write_r;
    assign s4_parity = g_bank[b].u_bank.s4_location_r.slot.parity;

    a_own_bank_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_upd_valid[b] |-> !i_flush_owns[i_upd_tag[b].parity]);
    a_own_bank_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_write |-> !i_flush_owns[s4_parity]);
  end

endmodule

bind gtw_top gtw_ownership_props #(
  .NUM_BANKS(NUM_BANKS)
) u_ownership_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_flush_owns  (flush_owns),
  .i_parity_busy (parity_busy),
  .i_table_state (table_state),
  .i_bounds      (bounds),
  .i_closed_index(u_window_ctrl.closed_index_r),
  .i_flush_start (flush_start),
  .i_flush_scan  (flush_scan),
  .i_flush_parity(flush_parity),
  .i_upd_valid   (upd_valid),
  .i_upd_tag     (upd_tag)
);
