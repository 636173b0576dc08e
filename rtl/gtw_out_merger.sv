// Output stream merger

module gtw_out_merger
  import gtw_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush_valid,
    input  logic [  OUT_W-1:0] i_flush_data,
    output logic               o_flush_ready,
    input  logic               i_corr_valid,
    input  logic [  OUT_W-1:0] i_corr_data,
    output logic               o_corr_ready,
    input  logic               i_flush_active,
    input  logic               i_ring_half_full,
    output logic [  OUT_W-1:0] o_tdata,
    output logic [OUT_W/8-1:0] o_tkeep,
    output logic               o_tlast,
    output logic               o_tvalid,
    input  logic               i_tready,
    output logic               o_busy
);

  // Flush beats per correction beat while both wait
  localparam int unsigned FLUSH_SHARE = 7;
  localparam int unsigned SHARE_W = $clog2(FLUSH_SHARE + 1);

  logic               out_valid_r;
  logic [  OUT_W-1:0] out_data_r;
  logic               skid_valid_r;
  logic [  OUT_W-1:0] skid_data_r;
  logic [SHARE_W-1:0] share_r;
  logic               room;
  logic               corr_first;
  logic               corr_wins;
  logic               take_flush;
  logic               take_corr;
  logic               take;
  logic [  OUT_W-1:0] take_data;
  logic               out_free;

  // Choose the source for the next beat
  assign room = !skid_valid_r;
  assign corr_first = i_ring_half_full || (32'(share_r) == FLUSH_SHARE);
  assign corr_wins = i_corr_valid && (corr_first || !i_flush_valid);
  assign take_corr = room && corr_wins;
  assign take_flush = room && i_flush_valid && !corr_wins;
  assign take = take_corr || take_flush;
  assign take_data = take_corr ? i_corr_data : i_flush_data;

  assign o_flush_ready = take_flush;
  assign o_corr_ready = take_corr;

  // Count flush beats since the last correction, restarting between flushes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r <= '0;
    end else if (take_corr) begin
      share_r <= '0;
    end else if (take_flush) begin
      if (32'(share_r) != FLUSH_SHARE) begin
        share_r <= share_r + 1'b1;
      end
    end else if (!i_flush_active && !i_flush_valid) begin
      share_r <= '0;
    end
  end

  // Output register with a skid entry behind it
  assign out_free = !out_valid_r || i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      if (skid_valid_r) begin
        out_valid_r  <= 1'b1;
        skid_valid_r <= 1'b0;
      end else begin
        out_valid_r <= take;
      end
    end else if (take) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      if (skid_valid_r) begin
        out_data_r <= skid_data_r;
      end else if (take) begin
        out_data_r <= take_data;
      end
    end else if (take) begin
      skid_data_r <= take_data;
    end
  end

  // TVALID stays low through reset because the flop only clears at the first edge.
  assign o_tvalid = out_valid_r && i_rst_n;
  assign o_tdata  = out_data_r;
  assign o_tkeep  = '1;
  assign o_tlast  = 1'b1;
  assign o_busy   = out_valid_r || skid_valid_r;

`ifndef SYNTHESIS
  // The formatter splits system calls inside properties, so it skips this one.
  // verilog_format: off
  property p_held(logic valid, logic ready, logic [OUT_W-1:0] data);
    @(posedge i_clk) disable iff (!i_rst_n) (valid && !ready) |=> valid && $stable(data);
  endproperty
  // verilog_format: on

  a_tdata_stable :
  assert property (p_held(o_tvalid, i_tready, o_tdata));
  a_flush_stable :
  assert property (p_held(i_flush_valid, o_flush_ready, i_flush_data));
  a_corr_stable :
  assert property (p_held(i_corr_valid, o_corr_ready, i_corr_data));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_flush && take_corr));
  a_skid_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
  a_half_full_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ring_half_full && i_corr_valid) |-> !o_flush_ready);
  a_share_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(share_r) <= FLUSH_SHARE);
  a_no_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tvalid);
`endif

endmodule
