// Distinct-user counter divider exactness

module gtw_du_divider_fv
  import gtw_du_pkg::*;
  import gtw_du_lc_table_pkg::*;
#(
  // 0 to 2 pick a reduced divider with its own A, 3 the full-size divider
  parameter  int unsigned SIZE = 0,
  localparam int unsigned FULL = (SIZE == 3) ? 1 : 0,
  localparam int unsigned NUM_W = FULL ? DU_NUM_W : ((SIZE == 2) ? 20 : 16),
  localparam int unsigned Q_W = FULL ? DU_ESTIMATE_W : ((SIZE == 2) ? 16 : 8),
  localparam int unsigned R_W = FULL ? DU_Z_W : ((SIZE == 1) ? 16 : 12),
  localparam int unsigned V_W = 5,
  localparam int unsigned STEP_W = $clog2(Q_W),
  localparam int unsigned WIDE_W = NUM_W + R_W + Q_W
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_reserve,
  input logic           i_load,
  input logic [R_W-1:0] i_z,
  input logic [V_W-1:0] i_v,
  input logic           i_free
);

  // A of each size: low bits of the formal-size A, all ones, and the top bits of the full-size A
  function automatic logic [NUM_W-1:0] numerator();
    case (SIZE)
      0: return NUM_W'(16'h1B05);
      1: return NUM_W'(16'hFFFF);
      2: return NUM_W'(20'h16FC1);
      default: return NUM_W'(DU_NUM_P8);
    endcase
  endfunction

  localparam logic [NUM_W-1:0] NUM = numerator();

  typedef logic [WIDE_W-1:0] wide_t;

  logic                 first_r = 1'b1;
  logic                 checking;

  logic                 is_free;
  logic                 done;
  logic [R_W-1:0]       z;
  logic [V_W-1:0]       v;
  logic [Q_W-1:0]       quotient;
  logic                 saturated;

  logic [1:0]           state;
  logic [STEP_W-1:0]    step;
  logic [R_W-1:0]       rem;
  logic                 num_bit;
  logic                 dividing;

  logic [R_W-1:0]       z_ghost_r;
  logic [V_W-1:0]       v_ghost_r;
  logic                 spec_saturated;
  wide_t                spec_quotient;
  wide_t                prefix;
  wide_t                quot_low;

  gtw_du_divider #(
    .V_W  (V_W),
    .NUM_W(NUM_W),
    .NUM  (NUM),
    .Q_W  (Q_W),
    .R_W  (R_W)
  ) u_divider (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_reserve   (i_reserve),
    .i_load      (i_load),
    .i_z         (i_z),
    .i_v         (i_v),
    .i_free      (i_free),
    .o_free      (is_free),
    .o_done      (done),
    .o_z         (z),
    .o_v         (v),
    .o_quotient  (quotient),
    .o_saturated (saturated)
  );

  assign state = u_divider.state_r;
  assign step = u_divider.step_r;
  assign rem = u_divider.rem_r;
  assign num_bit = u_divider.num_bit_r;
  assign dividing = (state == 2'd2);

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign checking = i_rst_n && !first_r;

  // Drive the slot as the estimator does: reserve a free slot, load it once, take a done result
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      if (i_reserve) begin
        assume (is_free);
      end
      if (i_load) begin
        assume (state == 2'd1);
        assume (i_z != '0);
      end
      if (i_free) begin
        assume (done);
      end
    end
  end

  // Keep the loaded operands
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      z_ghost_r <= i_z;
      v_ghost_r <= i_v;
    end
  end

  // E = floor(A / Z), saturated when E reaches 2^Q_W
  always_comb begin
    spec_saturated = ((wide_t'(z_ghost_r) << Q_W) <= wide_t'(NUM));
    spec_quotient = (z_ghost_r == '0) ? '0 : wide_t'(NUM) / wide_t'(z_ghost_r);
    prefix = wide_t'(NUM) >> (Q_W - 32'(step));
    quot_low = wide_t'(quotient) & ((wide_t'(1) << step) - 1'b1);
  end

  // The result: exact quotient unless saturated, and the operands as loaded
  always_comb begin
    if (checking && done) begin
      assert (saturated == spec_saturated);
      assert (z == z_ghost_r);
      assert (v == v_ghost_r);
      if (!FULL && !spec_saturated) begin
        assert (wide_t'(quotient) == spec_quotient);
      end
    end
  end

  // Restoring division after s steps: the quotient bits so far times Z plus the remainder equal
  // the top bits of A, with the remainder below Z and the next numerator bit ready
  always_comb begin
    if (checking) begin
      if (dividing || done) begin
        assert (z_ghost_r != '0);
        assert (z == z_ghost_r);
        assert (v == v_ghost_r);
      end
      if ((dividing && (step != '0)) || done) begin
        assert (saturated == spec_saturated);
      end
      if (!FULL && dividing && !spec_saturated) begin
        assert (num_bit == NUM[Q_W-1-32'(step)]);
        assert (wide_t'(rem) < wide_t'(z_ghost_r));
        assert (quot_low * wide_t'(z_ghost_r) + wide_t'(rem) == prefix);
      end
      if (!FULL && done && !spec_saturated) begin
        assert (wide_t'(quotient) * wide_t'(z_ghost_r) + wide_t'(rem) == wide_t'(NUM));
      end
    end
  end

  // Reach a saturated and an unsaturated result, the largest divisor and a result taken
  always_comb begin
    if (checking) begin
      cover (done && saturated);
      cover (done && !saturated);
      cover (done && (z == '1));
      cover (i_free);
    end
  end

endmodule
