// Distinct-user counter divider properties for simulation

module gtw_du_divider_props #(
  parameter int unsigned NUM_W = 73,
  parameter logic [NUM_W-1:0] NUM = '0,
  parameter int unsigned Q_W = 32,
  parameter int unsigned R_W = 66,
  parameter int unsigned V_W = 9
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_load,
  input logic [R_W-1:0] i_z,
  input logic [V_W-1:0] i_v,
  input logic           i_done,
  input logic [R_W-1:0] i_result_z,
  input logic [V_W-1:0] i_result_v,
  input logic [Q_W-1:0] i_quotient,
  input logic           i_saturated
);

  localparam int unsigned WIDE_W = NUM_W + R_W + Q_W;

  typedef logic [WIDE_W-1:0] wide_t;

  logic [R_W-1:0] z_r;
  logic [V_W-1:0] v_r;
  logic           spec_saturated;
  wide_t          spec_quotient;

  // Keep the loaded operands
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      z_r <= i_z;
      v_r <= i_v;
    end
  end

  // E = floor(A / Z), saturated when E reaches 2^Q_W
  always_comb begin
    spec_saturated = ((wide_t'(z_r) << Q_W) <= wide_t'(NUM));
    spec_quotient = (z_r == '0) ? '0 : wide_t'(NUM) / wide_t'(z_r);
  end

  a_du_divider_saturation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> (i_saturated == spec_saturated));
  a_du_divider_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_done && !spec_saturated) |-> (wide_t'(i_quotient) == spec_quotient));
  a_du_divider_operands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> (i_result_z == z_r) && (i_result_v == v_r));

endmodule

bind gtw_du_divider gtw_du_divider_props #(
  .NUM_W(NUM_W),
  .NUM  (NUM),
  .Q_W  (Q_W),
  .R_W  (R_W),
  .V_W  (V_W)
) u_du_divider_props (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_load      (i_load),
  .i_z         (i_z),
  .i_v         (i_v),
  .i_done      (o_done),
  .i_result_z  (o_z),
  .i_result_v  (o_v),
  .i_quotient  (o_quotient),
  .i_saturated (o_saturated)
);
