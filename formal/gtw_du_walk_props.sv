// Distinct-user counter flush walk properties for simulation

module gtw_du_walk_props
  import gtw_pkg::*;
#(
  parameter int unsigned NUM_BANKS = NUM_BANKS_DEF,
  parameter int unsigned WORDS = 8192,
  parameter int unsigned ADDR_W = 13
) (
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_start,
  input logic                          i_parity,
  input logic                          i_scan,
  input logic [NUM_BANKS-1:0][1:0]     i_has_data,
  input logic                          i_done,
  input logic                          i_walk_parity,
  input logic                          i_rd_en,
  input logic [ADDR_W-1:0]             i_rd_addr,
  input logic                          i_clr_en,
  input logic [ADDR_W-1:0]             i_clr_addr
);

  logic             handed_r;
  logic             walked_r;
  logic             owner_r;
  logic [WORDS-1:0] read_r;
  logic [WORDS-1:0] cleared_r;
  logic             with_data;

  always_comb begin
    with_data = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      with_data |= i_has_data[b][i_parity];
    end
    with_data &= i_scan;
  end

  // Follow each flush from its hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handed_r <= 1'b0;
      walked_r <= 1'b0;
      owner_r <= 1'b0;
      read_r <= '0;
      cleared_r <= '0;
    end else if (i_start) begin
      handed_r <= 1'b1;
      walked_r <= with_data;
      owner_r <= i_parity;
      read_r <= '0;
      cleared_r <= '0;
    end else begin
      if (i_rd_en) begin
        read_r[i_rd_addr] <= 1'b1;
      end
      if (i_clr_en) begin
        cleared_r[i_clr_addr] <= 1'b1;
      end
      if (i_done) begin
        handed_r <= 1'b0;
      end
    end
  end

  // Reads and clears only within a flush with data and on its parity
  a_du_walk_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> handed_r && walked_r && (i_walk_parity == owner_r) && (32'(i_rd_addr) < WORDS));
  a_du_walk_clear_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clr_en |-> handed_r && walked_r && (i_walk_parity == owner_r) && (32'(i_clr_addr) < WORDS));

  // Each word read once, and cleared once after its read
  a_du_walk_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !read_r[i_rd_addr]);
  a_du_walk_clear_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clr_en |-> read_r[i_clr_addr] && !cleared_r[i_clr_addr]);

  // Every word read and cleared by the done pulse of a flush with data, none without
  a_du_walk_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> handed_r && !i_rd_en && !i_clr_en && (read_r == (walked_r ? '1 : '0)) &&
                 (cleared_r == (walked_r ? '1 : '0)));

endmodule

bind gtw_du_estimator gtw_du_walk_props #(
  .NUM_BANKS(NUM_BANKS),
  .WORDS    (WORDS),
  .ADDR_W   (ADDR_W)
) u_du_walk_props (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_start       (start),
  .i_parity      (i_parity),
  .i_scan        (i_scan),
  .i_has_data    (i_has_data),
  .i_done        (o_done),
  .i_walk_parity (o_walk_parity),
  .i_rd_en       (o_walk_rd_en),
  .i_rd_addr     (o_walk_rd_addr),
  .i_clr_en      (o_walk_clr_en),
  .i_clr_addr    (o_walk_clr_addr)
);
