// One-read one-write RAM wrapper

module gtw_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // Read returns the old word when the write hits the same address
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem[i_rd_addr];
    end
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_rd_addr_range : assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
  a_wr_addr_range : assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
`endif

endmodule
