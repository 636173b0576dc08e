// Crossbar progress and fairness properties

module gtw_bank_xbar_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
  input logic                                        i_clk,
  input logic                                        i_rst_n,
  input logic         [NUM_LANES-1:0][NUM_BANKS-1:0] i_head_valid,
  input queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0] i_head,
  input logic         [NUM_BANKS-1:0]                i_hold,
  input logic         [NUM_LANES-1:0][NUM_BANKS-1:0] o_pop
);

  localparam int unsigned MAX_WAIT = 8;
  localparam int MAX_SPREAD = 4;

  function automatic int records(input logic [1:0] impressions, input logic [1:0] clicks);
    return int'(impressions) + int'(clicks);
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      m_head_held :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_valid[l][b] && !o_pop[l][b] |=> i_head_valid[l][b] && $stable(i_head[l][b]));
      m_head_records :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_valid[l][b] |-> (records(i_head[l][b].impressions, i_head[l][b].clicks) inside {1, 2}));

      int unsigned wait_r;

      // Count the unheld cycles that the head has waited
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !i_head_valid[l][b] || o_pop[l][b]) begin
          wait_r <= 0;
        end else if (!i_hold[b]) begin
          wait_r <= wait_r + 1;
        end
      end

      a_pop_needs_head :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop[l][b] |-> i_head_valid[l][b]);
      a_head_wait :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_head_valid[l][b] && !i_hold[b] && (wait_r >= MAX_WAIT) |-> o_pop[l][b]);

      for (genvar k = l + 1; k < NUM_LANES; k++) begin : g_pair
        logic both;
        logic both_r;
        int   span;
        int   low;
        int   high;
        int   span_r;
        int   low_r;
        int   high_r;

        // Sum the records served to the pair since both became backlogged
        always_comb begin
          both = i_head_valid[l][b] && i_head_valid[k][b];
          span = both_r ? span_r : 0;
          low = both_r ? low_r : 0;
          high = both_r ? high_r : 0;
          if (o_pop[l][b]) begin
            span += records(i_head[l][b].impressions, i_head[l][b].clicks);
          end
          if (o_pop[k][b]) begin
            span -= records(i_head[k][b].impressions, i_head[k][b].clicks);
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n || !both) begin
            both_r <= 1'b0;
            span_r <= 0;
            low_r <= 0;
            high_r <= 0;
          end else begin
            both_r <= 1'b1;
            span_r <= span;
            low_r <= (span < low) ? span : low;
            high_r <= (span > high) ? span : high;
          end
        end

        a_service_spread :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          both |-> (span <= MAX_SPREAD) && (span >= -MAX_SPREAD));
        a_service_spread_any :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          both |-> (span - low <= MAX_SPREAD) && (high - span <= MAX_SPREAD));
      end
    end
  end

endmodule

bind gtw_bank_xbar gtw_bank_xbar_props #(
  .NUM_LANES(NUM_LANES),
  .NUM_BANKS(NUM_BANKS)
) u_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_head_valid(i_head_valid),
  .i_head      (i_head),
  .i_hold      (i_hold),
  .o_pop       (o_pop)
);
