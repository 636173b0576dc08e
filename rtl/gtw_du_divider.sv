// Distinct-user counter result slot

module gtw_du_divider
  import gtw_du_pkg::*;
  import gtw_du_lc_table_pkg::*;
#(
  parameter int unsigned             V_W = DU_V_W,
  parameter int unsigned             NUM_W = DU_NUM_W,
  parameter logic        [NUM_W-1:0] NUM = '0,
  parameter int unsigned             Q_W = DU_ESTIMATE_W,
  parameter int unsigned             R_W = DU_Z_W
) (
  input  logic           i_clk,
  input  logic           i_rst_n,

  // Slot life: reserve at the first read, load V and Z, free when the result is taken
  input  logic           i_reserve,
  input  logic           i_load,
  input  logic [R_W-1:0] i_z,
  input  logic [V_W-1:0] i_v,
  input  logic           i_free,

  // State and result
  output logic           o_free,
  output logic           o_done,
  output logic [R_W-1:0] o_z,
  output logic [V_W-1:0] o_v,
  output logic [Q_W-1:0] o_quotient,
  output logic           o_saturated
);

  localparam int unsigned STEP_W = $clog2(Q_W);
  localparam logic [R_W-1:0] NUM_HIGH = R_W'(NUM >> Q_W);
  localparam logic [Q_W-1:0] NUM_LOW = NUM[Q_W-1:0];

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WAIT,
    SLOT_DIVIDE,
    SLOT_DONE
  } slot_state_e;

  slot_state_e              state_r;
  logic        [STEP_W-1:0] step_r;
  logic        [   R_W-1:0] rem_r;
  logic        [   Q_W-1:0] quot_r;
  logic        [   R_W-1:0] z_r;
  logic        [   V_W-1:0] v_r;
  logic                     sat_r;

  logic                     num_bit_r;
  logic        [     R_W:0] trial;
  logic        [   R_W+1:0] diff;
  logic                     fits;
  logic                     last_step;

  // Bring down the next numerator bit and try one subtraction
  always_comb begin
    trial = {rem_r, num_bit_r};
    diff = {1'b0, trial} - {2'b00, z_r};
    fits = !diff[R_W+1];
    last_step = (32'(step_r) == Q_W - 1);
  end

  // Move through the slot states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SLOT_FREE;
    end else begin
      case (state_r)
        SLOT_FREE: begin
          if (i_reserve) begin
            state_r <= SLOT_WAIT;
          end
        end
        SLOT_WAIT: begin
          if (i_load) begin
            state_r <= SLOT_DIVIDE;
          end
        end
        SLOT_DIVIDE: begin
          if (last_step) begin
            state_r <= SLOT_DONE;
          end
        end
        SLOT_DONE: begin
          if (i_free) begin
            state_r <= SLOT_FREE;
          end
        end
        default: state_r <= SLOT_FREE;
      endcase
    end
  end

  // Start from A >> 32, which is below Z unless the estimate saturates.
  // The quotient is then exact in 32 steps, and a saturated slot divides on without effect.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      z_r <= i_z;
      v_r <= i_v;
      rem_r <= NUM_HIGH;
      num_bit_r <= NUM_LOW[Q_W-1];
      step_r <= '0;
    end else if (state_r == SLOT_DIVIDE) begin
      // Fetch the numerator bit of the next step ahead, off the subtraction path
      num_bit_r <= NUM_LOW[STEP_W'(Q_W - 2) - step_r];
      rem_r <= fits ? diff[R_W-1:0] : trial[R_W-1:0];
      quot_r <= {quot_r[Q_W-2:0], fits};
      step_r <= step_r + 1'b1;
      if (step_r == '0) begin
        sat_r <= (z_r <= NUM_HIGH);
      end
    end
  end

  assign o_free = (state_r == SLOT_FREE);
  assign o_done = (state_r == SLOT_DONE);
  assign o_z = z_r;
  assign o_v = v_r;
  assign o_quotient = quot_r;
  assign o_saturated = sat_r;

`ifndef SYNTHESIS
  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> (state_r == SLOT_FREE));
  a_load_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (state_r == SLOT_WAIT));
  a_free_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> (state_r == SLOT_DONE));
  a_z_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_z != '0));
  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == SLOT_DIVIDE) && (step_r != '0) && !sat_r) |-> (rem_r < z_r));
`endif

endmodule
