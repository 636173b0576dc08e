// Crossbar progress and fairness harness

module gtw_bank_xbar_fv
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_LANES = 2,
  parameter int unsigned NUM_BANKS = 2,
  parameter int unsigned KEY_BITS = 2
) (
  input logic                                        i_clk,
  input logic                                        i_rst_n,
  input logic         [NUM_LANES-1:0][NUM_BANKS-1:0] i_head_valid,
  input queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0] i_head
);

  localparam int unsigned MAX_WAIT = 8;
  localparam int MAX_SPREAD = 4;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned SPAN_W = 6;
  localparam int unsigned SERVICE_W = 4;
  localparam logic [WAIT_W-1:0] WAIT_SAT = '1;
  localparam int unsigned WAIT_BUDGET = 2 * (NUM_LANES - 1);

  logic                                        first_r = 1'b1;
  logic         [NUM_LANES-1:0][NUM_BANKS-1:0] pop;
  logic         [NUM_LANES-1:0][NUM_BANKS-1:0] hold_r;
  queue_entry_t [NUM_LANES-1:0][NUM_BANKS-1:0] head_r;
  logic         [NUM_LANES-1:0][NUM_BANKS-1:0][WAIT_W-1:0] wait_r;

  function automatic logic [2:0] records(input queue_entry_t entry);
    return 3'(entry.impressions) + 3'(entry.clicks);
  endfunction

  // Compare only the fields that steer arbitration, so that cost and buckets stay out of the model
  function automatic logic same_fields(input queue_entry_t left, input queue_entry_t right);
    return (left.key[KEY_BITS-1:0] == right.key[KEY_BITS-1:0]) && (left.parity == right.parity)
        && (left.impressions == right.impressions) && (left.clicks == right.clicks);
  endfunction

  gtw_bank_xbar #(
    .NUM_LANES(NUM_LANES),
    .NUM_BANKS(NUM_BANKS)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_head_valid (i_head_valid),
    .i_head       (i_head),
    .i_hold       ('0),
    .o_pop        (pop),
    .o_upd_valid  (),
    .o_upd_tag    (),
    .o_upd_mask   (),
    .o_upd_counts (),
    .o_parity_busy()
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Constrain the heads to behave like queue heads
  // Keys enter the crossbar only through equality, so four values give every pattern of equal and
  // different keys among four heads.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (hold_r[l][b]) begin
          assume (i_head_valid[l][b] && same_fields(i_head[l][b], head_r[l][b]));
        end
        if (i_head_valid[l][b]) begin
          assume ((records(i_head[l][b]) == 3'd1) || (records(i_head[l][b]) == 3'd2));
          assume (i_head[l][b].key[KEY_W-1:KEY_BITS] == '0);
        end
      end
    end
  end

  // Track unpopped heads and their waits
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (!i_rst_n) begin
          hold_r[l][b] <= 1'b0;
          wait_r[l][b] <= '0;
        end else begin
          hold_r[l][b] <= i_head_valid[l][b] && !pop[l][b];
          if (i_head_valid[l][b] && !pop[l][b]) begin
            wait_r[l][b] <= (wait_r[l][b] == WAIT_SAT) ? WAIT_SAT : wait_r[l][b] + 1'b1;
          end else begin
            wait_r[l][b] <= '0;
          end
        end
        head_r[l][b] <= i_head[l][b];
      end
    end
  end

  // Check pops and head waits
  always_comb begin
    if (i_rst_n) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          assert (!pop[l][b] || i_head_valid[l][b]);
          assert (!(i_head_valid[l][b] && !pop[l][b] && (wait_r[l][b] >= WAIT_W'(MAX_WAIT))));
        end
      end
    end
  end

  // Tie the waits to the head ages
  always_comb begin
    if (i_rst_n) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          assert (wait_r[l][b] == u_dut.age_r[b][l]);
          assert (hold_r[l][b] == (wait_r[l][b] != '0));
        end
      end
    end
  end

  // Bound the wait still ahead of each lane
  // A lane must still let past every lane whose service count is below its own, at most once per
  // record of difference, and every lane at its own count that wins the tie on age or number.
  // Each grant to another lane lowers that sum by one at least, so the age plus the sum never
  // exceeds WAIT_BUDGET. This makes the wait bound inductive in one step.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_budget_bank
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_budget_lane
      logic [WAIT_W-1:0] ahead;

      always_comb begin
        logic signed [SERVICE_W-1:0] lead;
        ahead = '0;
        for (int unsigned j = 0; j < NUM_LANES; j++) begin
          lead = $signed(SERVICE_W'(u_dut.service_r[b][l] - u_dut.service_r[b][j]));
          if ((j != l) && (lead > 0)) begin
            ahead = ahead + WAIT_W'(lead);
          end else if ((j != l) && (lead == 0) && ((u_dut.age_r[b][j] > u_dut.age_r[b][l])
              || ((u_dut.age_r[b][j] == u_dut.age_r[b][l]) && (j < l)))) begin
            ahead = ahead + 1'b1;
          end
        end
        if (i_rst_n) begin
          assert (32'(u_dut.age_r[b][l]) + 32'(ahead) <= WAIT_BUDGET);
        end
      end
    end
  end

  // Track the records served to each pair of backlogged lanes
  // The spread since both lanes became backlogged is checked, and so is every later sub-interval
  // through the lowest and highest spread seen so far.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane
      for (genvar j = i + 1; j < NUM_LANES; j++) begin : g_pair
        logic                     both;
        logic signed [SPAN_W-1:0] span;
        logic signed [SPAN_W-1:0] low;
        logic signed [SPAN_W-1:0] high;
        logic signed [SPAN_W-1:0] gap;
        logic                     both_r;
        logic signed [SPAN_W-1:0] span_r;
        logic signed [SPAN_W-1:0] low_r;
        logic signed [SPAN_W-1:0] high_r;
        logic signed [SPAN_W-1:0] start_gap_r;

        always_comb begin
          both = i_head_valid[i][b] && i_head_valid[j][b];
          span = both_r ? span_r : '0;
          low = both_r ? low_r : '0;
          high = both_r ? high_r : '0;
          if (pop[i][b]) begin
            span = span + $signed(SPAN_W'(records(i_head[i][b])));
          end
          if (pop[j][b]) begin
            span = span - $signed(SPAN_W'(records(i_head[j][b])));
          end
          gap = SPAN_W'($signed(SERVICE_W'(u_dut.service_r[b][i] - u_dut.service_r[b][j])));
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n || !both) begin
            both_r <= 1'b0;
            span_r <= '0;
            low_r <= '0;
            high_r <= '0;
          end else begin
            both_r <= 1'b1;
            span_r <= span;
            low_r <= (span < low) ? span : low;
            high_r <= (span > high) ? span : high;
          end
          if (!both_r) begin
            start_gap_r <= gap;
          end
        end

        // Check the spread
        always_comb begin
          if (i_rst_n && both) begin
            assert ((span <= SPAN_W'(MAX_SPREAD)) && (span >= -SPAN_W'(MAX_SPREAD)));
            assert ((span - low <= SPAN_W'(MAX_SPREAD)) && (high - span <= SPAN_W'(MAX_SPREAD)));
          end
        end

        // Tie the spread to the service counts, which makes the checks above inductive
        always_comb begin
          if (i_rst_n) begin
            assert ((gap <= 2) && (gap >= -2));
          end
          if (i_rst_n && both_r) begin
            assert ((start_gap_r <= 2) && (start_gap_r >= -2));
            assert (span_r == gap - start_gap_r);
            assert ((low_r <= 0) && (low_r >= -2 - start_gap_r));
            assert ((high_r >= 0) && (high_r <= 2 - start_gap_r));
          end
        end
      end
    end
  end

  // Reach the worst wait and the widest spread
  always_comb begin
    if (i_rst_n) begin
      cover (i_head_valid[0][0] && (wait_r[0][0] == WAIT_W'(2 * (NUM_LANES - 1))));
      cover (g_bank[0].g_lane[0].g_pair[1].both && (g_bank[0].g_lane[0].g_pair[1].span == SPAN_W'(MAX_SPREAD)));
      cover (g_bank[0].g_lane[0].g_pair[1].both && (g_bank[0].g_lane[0].g_pair[1].span == -SPAN_W'(MAX_SPREAD)));
    end
  end

endmodule
