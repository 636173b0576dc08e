// Ingest port receiver

module gtw_port_rx
  import gtw_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_accept,
  input  logic [BEAT_W-1:0]        i_tdata,
  input  logic [BEAT_W/8-1:0]      i_tkeep,
  // Every record half is self-contained, so the port has no use for TLAST.
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-port
  input  logic                     i_tlast,
  // slang lint_on unused-port
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                     i_tvalid,
  output logic                     o_tready,
  output logic [1:0]               o_rec_push,
  output logic [1:0][RECORD_W-1:0] o_rec_data,
  output logic [1:0]               o_rec_keep_err,
  input  logic [1:0]               i_rec_ready,
  output logic                     o_busy,
  output logic                     o_backpressure,
  output logic [1:0]               o_records
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef struct packed {
    logic [HALVES-1:0][RECORD_W-1:0] data;
    logic [HALVES-1:0]               present;
    logic [HALVES-1:0]               keep_err;
  } beat_t;

  beat_t              incoming;
  beat_t              head_r;
  beat_t              spare_r;
  logic [SKID_COUNT_W-1:0] count_r;
  logic [SKID_COUNT_W-1:0] count_nxt;
  logic               tready_r;
  logic               tready_nxt;
  logic               take;
  logic               leave;
  logic               load_head;
  logic               load_spare;

  // Split the beat and judge each half by its keep bits
  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      logic [KEEP_HALF_W-1:0] keep_half;
      keep_half = i_tkeep[KEEP_HALF_W*h+:KEEP_HALF_W];
      incoming.data[h] = i_tdata[RECORD_W*h+:RECORD_W];
      incoming.present[h] = |keep_half;
      incoming.keep_err[h] = (|keep_half) && !(&keep_half);
    end
  end

  // Handshakes on both sides
  assign take = i_tvalid && o_tready;
  assign leave = (count_r != '0) && ((head_r.present & ~i_rec_ready) == '0);

  // Count beats and look ahead for room
  always_comb begin
    count_nxt = count_r + SKID_COUNT_W'(take) - SKID_COUNT_W'(leave);
    tready_nxt = i_accept && (32'(count_nxt) < SKID_DEPTH);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      tready_r <= 1'b0;
    end else begin
      count_r  <= count_nxt;
      tready_r <= tready_nxt;
    end
  end

  // Fill head first, spare only behind a head that stays
  assign load_head = take && ((count_r == '0) || ((32'(count_r) == 1) && leave));
  assign load_spare = take && (32'(count_r) == 1) && !leave;

  always_ff @(posedge i_clk) begin
    if (load_head) begin
      head_r <= incoming;
    end else if (leave && (32'(count_r) == SKID_DEPTH)) begin
      head_r <= spare_r;
    end
    if (load_spare) begin
      spare_r <= incoming;
    end
  end

  // Hold TREADY low through reset: the flop still shows its old value in the first reset cycle.
  assign o_tready = tready_r && i_rst_n;

  // Present the head beat
  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      o_rec_data[h] = head_r.data[h];
      o_rec_keep_err[h] = head_r.keep_err[h];
    end
  end

  assign o_rec_push = {HALVES{leave}} & head_r.present;
  assign o_records = 2'(o_rec_push[0]) + 2'(o_rec_push[1]);
  assign o_busy = (count_r != '0);
  assign o_backpressure = i_tvalid && !o_tready;

`ifndef SYNTHESIS
  a_take_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (32'(count_r) < SKID_DEPTH));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= SKID_DEPTH);
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rec_push & ~i_rec_ready) == '0);
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);
  a_closed_after_reset :
  assert property (@(posedge i_clk) !$past(i_rst_n) |-> !o_tready);
  a_closed_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_accept) |-> !o_tready);
`endif

endmodule
