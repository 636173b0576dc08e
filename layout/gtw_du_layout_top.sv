// Distinct-user counter at the layout size

module gtw_du_layout_top
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  localparam int unsigned NUM_PORTS = NUM_PORTS_DEF,
  localparam int unsigned AXIL_ADDR_W = 12
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic [NUM_PORTS-1:0][BEAT_W-1:0]    i_s_axis_tdata,
  input  logic [NUM_PORTS-1:0][BEAT_W/8-1:0]  i_s_axis_tkeep,
  input  logic [NUM_PORTS-1:0]                i_s_axis_tlast,
  input  logic [NUM_PORTS-1:0]                i_s_axis_tvalid,
  output logic [NUM_PORTS-1:0]                o_s_axis_tready,
  output logic [OUT_W-1:0]                    o_m_axis_tdata,
  output logic [OUT_W/8-1:0]                  o_m_axis_tkeep,
  output logic                                o_m_axis_tlast,
  output logic                                o_m_axis_tvalid,
  input  logic                                i_m_axis_tready,
  input  logic [AXIL_ADDR_W-1:0]              i_s_axil_awaddr,
  input  logic                                i_s_axil_awvalid,
  output logic                                o_s_axil_awready,
  input  logic [31:0]                         i_s_axil_wdata,
  input  logic [3:0]                          i_s_axil_wstrb,
  input  logic                                i_s_axil_wvalid,
  output logic                                o_s_axil_wready,
  output logic [1:0]                          o_s_axil_bresp,
  output logic                                o_s_axil_bvalid,
  input  logic                                i_s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0]              i_s_axil_araddr,
  input  logic                                i_s_axil_arvalid,
  output logic                                o_s_axil_arready,
  output logic [31:0]                         o_s_axil_rdata,
  output logic [1:0]                          o_s_axil_rresp,
  output logic                                o_s_axil_rvalid,
  input  logic                                i_s_axil_rready
);

  // Keep every width, the index bits, the register packing and the four banks, and shrink only
  // the campaigns and sources. With 32 campaigns each bank RAM holds 256 words of 48 bits
  // (12,288 bits), above the 4,096-bit flop limit, so every RAM stays in macros.
  gtw_du_top #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_BANKS    (NUM_BANKS_DEF),
    .QUEUE_DEPTH  (QUEUE_DEPTH_DEF),
    .WM_FIFO_DEPTH(WM_FIFO_DEPTH_DEF),
    .NUM_SOURCES  (4),
    .CAMPAIGNS    (32),
    .INDEX_BITS   (DU_INDEX_BITS_DEF),
    .REGS_PER_WORD(DU_REGS_PER_WORD_DEF)
  ) u_top (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_axis_tdata   (i_s_axis_tdata),
    .i_s_axis_tkeep   (i_s_axis_tkeep),
    .i_s_axis_tlast   (i_s_axis_tlast),
    .i_s_axis_tvalid  (i_s_axis_tvalid),
    .o_s_axis_tready  (o_s_axis_tready),
    .o_m_axis_tdata   (o_m_axis_tdata),
    .o_m_axis_tkeep   (o_m_axis_tkeep),
    .o_m_axis_tlast   (o_m_axis_tlast),
    .o_m_axis_tvalid  (o_m_axis_tvalid),
    .i_m_axis_tready  (i_m_axis_tready),
    .i_s_axil_awaddr  (i_s_axil_awaddr),
    .i_s_axil_awvalid (i_s_axil_awvalid),
    .o_s_axil_awready (o_s_axil_awready),
    .i_s_axil_wdata   (i_s_axil_wdata),
    .i_s_axil_wstrb   (i_s_axil_wstrb),
    .i_s_axil_wvalid  (i_s_axil_wvalid),
    .o_s_axil_wready  (o_s_axil_wready),
    .o_s_axil_bresp   (o_s_axil_bresp),
    .o_s_axil_bvalid  (o_s_axil_bvalid),
    .i_s_axil_bready  (i_s_axil_bready),
    .i_s_axil_araddr  (i_s_axil_araddr),
    .i_s_axil_arvalid (i_s_axil_arvalid),
    .o_s_axil_arready (o_s_axil_arready),
    .o_s_axil_rdata   (o_s_axil_rdata),
    .o_s_axil_rresp   (o_s_axil_rresp),
    .o_s_axil_rvalid  (o_s_axil_rvalid),
    .i_s_axil_rready  (i_s_axil_rready)
  );

endmodule
