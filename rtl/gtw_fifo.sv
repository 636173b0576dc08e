// Small flop FIFO

module gtw_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,
  input  logic               i_pop,
  output logic [WIDTH-1:0]   o_data,
  output logic               o_empty,
  output logic               o_full,
  output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0]   slots_r[DEPTH];
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [PTR_W-1:0]   wr_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               do_push;
  logic               do_pop;

  assign do_push = i_push && (count_r != COUNT_W'(DEPTH));
  assign do_pop = i_pop && (count_r != '0);

  // Advance pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  // Store data
  always_ff @(posedge i_clk) begin
    if (do_push) begin
      slots_r[wr_ptr_r] <= i_data;
    end
  end

  // Guard the read, since a depth that is not a power of two leaves pointer codes unused
  assign o_data = (32'(rd_ptr_r) < DEPTH) ? slots_r[rd_ptr_r] : '0;
  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_no_underflow : assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
`endif

endmodule
