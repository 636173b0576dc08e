// Event conservation through the side ring

module gtw_side_ring_fv
  import gtw_pkg::*;
#(
  localparam int unsigned NUM_LANES = 2,
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned RING_COLUMNS = 2,
  localparam int unsigned RING_COL_DEPTH = 2
) (
  input logic                                    i_clk,
  input logic                                    i_rst_n,
  input logic        [NUM_LANES-1:0]             i_lane_valid,
  input side_entry_t [NUM_LANES-1:0]             i_lane_entry,
  input logic        [NUM_BANKS-1:0]             i_spill_valid,
  input spill_t      [NUM_BANKS-1:0]             i_spill,
  input logic        [1:0][WINDOW_W-1:0]         i_parity_window,
  input logic                                    i_corr_ready
);

  localparam int unsigned NUM_INPUTS = NUM_LANES + NUM_BANKS;
  localparam int unsigned CAPACITY = RING_COLUMNS * RING_COL_DEPTH;
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned EV_W = 16;

  logic                  first_r = 1'b1;

  // Outputs of the unit
  logic                  corr_valid;
  logic [OUT_W-1:0]      corr_data;
  logic                  half_full;
  logic                  busy;
  logic [CNT_INCR_W-1:0] cnt_corrected;
  logic [CNT_INCR_W-1:0] cnt_dropped_late;
  logic [CNT_INCR_W-1:0] cnt_dropped_spill;
  logic                  cnt_corr_records;

  // Ghost count of events held, and events crossing the boundary now
  logic [EV_W-1:0]       held_r;
  logic [EV_W-1:0]       offered;
  logic [EV_W-1:0]       left;

  // Events held in the unit, from its state
  logic [NUM_INPUTS-1:0][EV_W-1:0] stage_events;
  logic [CAPACITY-1:0][EV_W-1:0]   ring_events;
  logic [EV_W-1:0]                 inflight_events;
  logic [EV_W-1:0]                 out_events;
  logic [EV_W-1:0]                 held;

  function automatic logic [EV_W-1:0] events(side_entry_t e);
    return EV_W'(e.impressions) + EV_W'(e.clicks);
  endfunction

  gtw_side_ring #(
    .NUM_LANES     (NUM_LANES),
    .NUM_BANKS     (NUM_BANKS),
    .RING_COLUMNS  (RING_COLUMNS),
    .RING_COL_DEPTH(RING_COL_DEPTH)
  ) u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_lane_valid       (i_lane_valid),
    .i_lane_entry       (i_lane_entry),
    .i_spill_valid      (i_spill_valid),
    .i_spill            (i_spill),
    .i_parity_window    (i_parity_window),
    .o_corr_valid       (corr_valid),
    .o_corr_data        (corr_data),
    .i_corr_ready       (i_corr_ready),
    .o_half_full        (half_full),
    .o_busy             (busy),
    .o_cnt_corrected    (cnt_corrected),
    .o_cnt_dropped_late (cnt_dropped_late),
    .o_cnt_dropped_spill(cnt_dropped_spill),
    .o_cnt_corr_records (cnt_corr_records)
  );

  // Start in reset; a lane carries one late or early event per entry
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_lane_valid[l]) begin
        assume ((i_lane_entry[l].kind == SIDE_LATE) || (i_lane_entry[l].kind == SIDE_EARLY));
        assume (events(i_lane_entry[l]) == EV_W'(1));
      end
    end
  end

  // Events offered and events leaving by the output or a drop
  always_comb begin
    offered = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (i_lane_valid[l]) begin
        offered += events(i_lane_entry[l]);
      end
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_spill_valid[b]) begin
        offered += EV_W'(i_spill[b].impressions) + EV_W'(i_spill[b].clicks);
      end
    end
    left = EV_W'(cnt_corrected) + EV_W'(cnt_dropped_late) + EV_W'(cnt_dropped_spill);
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + offered - left;
    end
  end

  // Staging buffers
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_stage
    logic [1:0]  count;
    logic        rd_ptr;
    logic        wr_ptr;
    side_entry_t slot[STAGE_DEPTH];

    assign count = u_dut.g_stage[i].u_stage.count_r;
    assign rd_ptr = u_dut.g_stage[i].u_stage.rd_ptr_r;
    assign wr_ptr = u_dut.g_stage[i].u_stage.wr_ptr_r;
    for (genvar s = 0; s < STAGE_DEPTH; s++) begin : g_slot
      assign slot[s] = u_dut.g_stage[i].u_stage.slots_r[s];
    end

    always_comb begin
      stage_events[i] = '0;
      for (int unsigned s = 0; s < STAGE_DEPTH; s++) begin
        if (32'(1'(s) ^ rd_ptr) < 32'(count)) begin
          stage_events[i] += events(slot[s]);
        end
      end
      if (i_rst_n && !first_r) begin
        assert (32'(count) <= STAGE_DEPTH);
        assert (wr_ptr == (rd_ptr ^ count[0]));
      end
    end
  end

  // Ring positions from the read pointer up to the occupancy
  int unsigned read_index;
  int unsigned write_index;
  int unsigned occ;

  assign read_index = 32'(u_dut.rd_row_r) * RING_COLUMNS + 32'(u_dut.rd_col_r);
  assign write_index = 32'(u_dut.wr_row_r) * RING_COLUMNS + 32'(u_dut.wr_col_r);
  assign occ = 32'(u_dut.occ_r);

  for (genvar q = 0; q < CAPACITY; q++) begin : g_ring
    side_entry_t word;
    int unsigned offset;

    assign word = u_dut.g_column[q % RING_COLUMNS].u_column.mem[q / RING_COLUMNS];
    assign offset = (q >= read_index) ? q - read_index : q + CAPACITY - read_index;
    assign ring_events[q] = (offset < occ) ? events(word) : '0;
  end

  // Read in flight and output buffer
  int unsigned out_count;
  int unsigned out_rd_ptr;
  int unsigned out_wr_ptr;
  side_entry_t out_slot[OUT_DEPTH];

  assign inflight_events = u_dut.inflight_r ? events(u_dut.col_rd_data[u_dut.inflight_col_r]) : '0;
  assign out_count = 32'(u_dut.u_out.count_r);
  assign out_rd_ptr = 32'(u_dut.u_out.rd_ptr_r);
  assign out_wr_ptr = 32'(u_dut.u_out.wr_ptr_r);
  for (genvar s = 0; s < OUT_DEPTH; s++) begin : g_out
    assign out_slot[s] = u_dut.u_out.slots_r[s];
  end

  always_comb begin
    out_events = '0;
    for (int unsigned s = 0; s < OUT_DEPTH; s++) begin
      if (((s >= out_rd_ptr) ? s - out_rd_ptr : s + OUT_DEPTH - out_rd_ptr) < out_count) begin
        out_events += events(out_slot[s]);
      end
    end
    held = inflight_events + out_events;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      held += stage_events[i];
    end
    for (int unsigned q = 0; q < CAPACITY; q++) begin
      held += ring_events[q];
    end
  end

  // Offered = corrected + dropped + held, and the held count never goes negative
  always_comb begin
    if (i_rst_n && !first_r) begin
      assert (held_r == held);
      assert (!held_r[EV_W-1]);
    end
  end

  // Lemmas on the ring and output buffer that make the check inductive
  always_comb begin
    if (i_rst_n && !first_r) begin
      assert (occ <= CAPACITY);
      assert (((read_index + occ >= CAPACITY) ? read_index + occ - CAPACITY : read_index + occ) ==
              write_index);
      assert (out_rd_ptr < OUT_DEPTH);
      assert (out_wr_ptr < OUT_DEPTH);
      assert (out_count + 32'(u_dut.inflight_r) <= OUT_DEPTH);
      assert (((out_rd_ptr + out_count >= OUT_DEPTH) ? out_rd_ptr + out_count - OUT_DEPTH :
               out_rd_ptr + out_count) == out_wr_ptr);
    end
  end

  // Reach drops of both kinds, a full ring and a correction taken
  always_comb begin
    if (i_rst_n && !first_r) begin
      cover (cnt_dropped_late != '0);
      cover (cnt_dropped_spill != '0);
      cover ((occ == CAPACITY) && (out_count == OUT_DEPTH));
      cover ((cnt_corrected != '0) && (held_r > EV_W'(8)));
    end
  end

endmodule
