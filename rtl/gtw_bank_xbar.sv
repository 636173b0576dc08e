// Lane to bank crossbar

module gtw_bank_xbar
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2 * NUM_PORTS_DEF,
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  logic         [NUM_LANES-1:0][NUM_BANKS-1:0] i_head_valid,
  input  queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0] i_head,
  input  logic         [NUM_BANKS-1:0]                i_hold,
  output logic         [NUM_LANES-1:0][NUM_BANKS-1:0] o_pop,
  output logic         [NUM_BANKS-1:0]                o_upd_valid,
  output update_tag_t  [NUM_BANKS-1:0]                o_upd_tag,
  output logic         [NUM_BANKS-1:0][NUM_LANES-1:0] o_upd_mask,
  output lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0] o_upd_counts,
  output logic         [          1:0]                o_parity_busy
);

  // Service counts wrap and are compared by modular difference, which is exact while the
  // counts of one bank stay within two of each other.
  localparam int unsigned SERVICE_W = 4;
  localparam int unsigned AGE_W = 4;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Per-bank arbitration state
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][SERVICE_W-1:0] service_r;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][    AGE_W-1:0] age_r;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][SERVICE_W-1:0] service_nxt;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][    AGE_W-1:0] age_nxt;

  // Pairwise compares, [bank][lane i][lane j]
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][NUM_LANES-1:0] service_below;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][NUM_LANES-1:0] service_equal;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][NUM_LANES-1:0] same_key;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0][NUM_LANES-1:0] wins;

  // Grant and merge
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0]                backlog;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0]                grant;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0]                merge;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0]                served;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0]                raise;
  logic         [NUM_BANKS-1:0][SERVICE_W-1:0]                floor_service;

  // Update registers
  update_tag_t  [NUM_BANKS-1:0]                               tag_nxt;
  lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0]                counts_nxt;
  logic         [NUM_BANKS-1:0]                               upd_valid_r;
  update_tag_t  [NUM_BANKS-1:0]                               upd_tag_r;
  logic         [NUM_BANKS-1:0][NUM_LANES-1:0]                upd_mask_r;
  lane_counts_t [NUM_BANKS-1:0][NUM_LANES-1:0]                upd_counts_r;

  function automatic logic [SERVICE_W-1:0] head_records(input logic [1:0] impressions,
                                                        input logic [1:0] clicks);
    return SERVICE_W'(impressions) + SERVICE_W'(clicks);
  endfunction

  // Compare lanes pairwise
  // The key compares depend only on the heads, so they run beside the grant instead of after it.
  always_comb begin
    logic [SERVICE_W-1:0] difference;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        backlog[b][i] = i_head_valid[i][b];
        for (int unsigned j = 0; j < NUM_LANES; j++) begin
          difference = service_r[b][i] - service_r[b][j];
          service_below[b][i][j] = difference[SERVICE_W-1];
          service_equal[b][i][j] = (difference == '0);
        end
      end
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        same_key[b][i][i] = 1'b1;
        for (int unsigned j = i + 1; j < NUM_LANES; j++) begin
          same_key[b][i][j] = (i_head[i][b].key == i_head[j][b].key)
              && (i_head[i][b].parity == i_head[j][b].parity);
          same_key[b][j][i] = same_key[b][i][j];
        end
      end
    end
  end

  // Order lanes by service count, then age, then lane number
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        for (int unsigned j = 0; j < NUM_LANES; j++) begin
          wins[b][i][j] = service_below[b][i][j]
              || (service_equal[b][i][j]
                  && ((age_r[b][i] > age_r[b][j]) || ((age_r[b][i] == age_r[b][j]) && (i < j))));
        end
      end
    end
  end

  // Grant the first lane and merge equal heads
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        grant[b][i] = backlog[b][i];
        for (int unsigned j = 0; j < NUM_LANES; j++) begin
          if (j != i) begin
            grant[b][i] &= !backlog[b][j] || wins[b][i][j];
          end
        end
      end
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        merge[b][j] = 1'b0;
        for (int unsigned i = 0; i < NUM_LANES; i++) begin
          if (i != j) begin
            merge[b][j] |= grant[b][i] && same_key[b][i][j] && service_equal[b][i][j];
          end
        end
        merge[b][j] &= backlog[b][j];
      end

      // A held bank grants nothing this cycle
      if (i_hold[b]) begin
        grant[b] = '0;
        merge[b] = '0;
      end
      served[b] = grant[b] | merge[b];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        o_pop[l][b] = served[b][l];
      end
    end
  end

  // Update service counts and head ages
  // The granted lane holds the smallest count among backlogged lanes, so an idle lane is
  // raised to the granted lane's count and cannot bank credit while it sends nothing.
  // A held cycle changes neither counts nor ages, so the bounds count unheld cycles.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      floor_service[b] = '0;
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        floor_service[b] |= grant[b][i] ? service_r[b][i] : '0;
      end
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        raise[b][l] = 1'b0;
        for (int unsigned i = 0; i < NUM_LANES; i++) begin
          raise[b][l] |= grant[b][i] && service_below[b][l][i];
        end
        raise[b][l] &= !backlog[b][l];

        if (served[b][l]) begin
          service_nxt[b][l] = service_r[b][l] +
              head_records(i_head[l][b].impressions, i_head[l][b].clicks);
        end else if (raise[b][l]) begin
          service_nxt[b][l] = floor_service[b];
        end else begin
          service_nxt[b][l] = service_r[b][l];
        end

        if (i_hold[b]) begin
          age_nxt[b][l] = age_r[b][l];
        end else if (backlog[b][l] && !served[b][l]) begin
          age_nxt[b][l] = (age_r[b][l] == AGE_MAX) ? AGE_MAX : age_r[b][l] + 1'b1;
        end else begin
          age_nxt[b][l] = '0;
        end
      end
    end
  end

  // Form the update of each bank
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      tag_nxt[b] = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (grant[b][l]) begin
          tag_nxt[b].key |= i_head[l][b].key;
          tag_nxt[b].parity |= i_head[l][b].parity;
          tag_nxt[b].bucket1 |= i_head[l][b].bucket1;
          tag_nxt[b].bucket0 |= i_head[l][b].bucket0;
        end
        if (served[b][l]) begin
          counts_nxt[b][l].impressions = i_head[l][b].impressions;
          counts_nxt[b][l].clicks = i_head[l][b].clicks;
          counts_nxt[b][l].cost = i_head[l][b].cost;
        end else begin
          counts_nxt[b][l] = '0;
        end
      end
    end
  end

  // Register arbitration state and updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      service_r <= '0;
      age_r <= '0;
      upd_valid_r <= '0;
      upd_mask_r <= '0;
      upd_counts_r <= '0;
    end else begin
      service_r <= service_nxt;
      age_r <= age_nxt;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        upd_valid_r[b] <= (|backlog[b]) && !i_hold[b];
      end
      upd_mask_r <= served;
      upd_counts_r <= counts_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_tag_r <= tag_nxt;
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd_tag = upd_tag_r;
  assign o_upd_mask = upd_mask_r;
  assign o_upd_counts = upd_counts_r;

  // Report parities held in the update registers
  always_comb begin
    o_parity_busy = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      o_parity_busy[0] |= upd_valid_r[b] && !upd_tag_r[b].parity;
      o_parity_busy[1] |= upd_valid_r[b] && upd_tag_r[b].parity;
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned MAX_WAIT = 8;
  localparam logic [SERVICE_W-1:0] SERVICE_SPREAD = SERVICE_W'(2);
  localparam logic [SERVICE_W-1:0] SERVICE_WINDOW = SERVICE_W'(4);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[b]));
    a_grant_when_backlogged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|backlog[b]) && !i_hold[b] |-> (|grant[b]));
    a_hold_grants_nothing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold[b] |-> (served[b] == '0));
    a_mask_matches_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        upd_valid_r[b] == (upd_mask_r[b] != '0));

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      a_pop_needs_head :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop[l][b] |-> i_head_valid[l][b]);
      a_pop_granted_key :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) served[b][l] |->
          (i_head[l][b].key == tag_nxt[b].key) && (i_head[l][b].parity == tag_nxt[b].parity));
      a_head_wait :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          backlog[b][l] |-> (32'(age_r[b][l]) <= MAX_WAIT));

      for (genvar k = l + 1; k < NUM_LANES; k++) begin : g_pair
        a_service_spread :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            backlog[b][l] && backlog[b][k] |->
            (service_r[b][l] - service_r[b][k] + SERVICE_SPREAD) <= SERVICE_WINDOW);
      end
    end
  end
`endif

endmodule
