// One-read one-write RAM wrapper

module gtw_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned SEGMENTS = 1,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned SEGMENT_W = WIDTH / SEGMENTS
) (
  input  logic                i_clk,
  input  logic                i_rd_en,
  input  logic [  ADDR_W-1:0] i_rd_addr,
  output logic [   WIDTH-1:0] o_rd_data,
  input  logic [SEGMENTS-1:0] i_wr_en,
  input  logic [  ADDR_W-1:0] i_wr_addr,
  input  logic [   WIDTH-1:0] i_wr_data
);

  // Parameter checks
  if ((SEGMENTS < 1) || ((WIDTH % SEGMENTS) != 0)) begin : g_bad_segments
    $error("SEGMENTS must divide WIDTH into equal write segments");
  end

`ifdef GTW_RAM_MACROS
  // Macro tile and the largest array kept in flops
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [ROW_W-1:0]              rd_row;
    logic [ROW_W-1:0]              wr_row;
    logic [MACRO_ADDR_W-1:0]       rd_word;
    logic [MACRO_ADDR_W-1:0]       wr_word;
    logic [PADDED_W-1:0]           wr_data_padded;
    logic [PADDED_W-1:0]           wr_mask_padded;
    logic [COLUMNS-1:0]            column_wr_en;
    logic [ROWS-1:0][PADDED_W-1:0] row_data;

    // Split addresses into macro row and word
    always_comb begin
      rd_row = '0;
      wr_row = '0;
      rd_word = MACRO_ADDR_W'(i_rd_addr);
      wr_word = MACRO_ADDR_W'(i_wr_addr);
      if (ROWS > 1) begin
        rd_row = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
        wr_row = ROW_W'(i_wr_addr >> MACRO_ADDR_W);
      end
      wr_data_padded = '0;
      wr_data_padded[WIDTH-1:0] = i_wr_data;
    end

    // Spread the segment enables over the bit mask of the macro columns.
    // A segment need not line up with a column, so a column can take part of two segments.
    always_comb begin
      wr_mask_padded = '0;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        wr_mask_padded[b] = i_wr_en[b/SEGMENT_W];
      end
      for (int unsigned c = 0; c < COLUMNS; c++) begin
        column_wr_en[c] = |wr_mask_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
      end
    end

    // Only the addressed row reads, so every other row keeps its last word.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_rd_en && (rd_row == ROW_INDEX)),
          .raddr_in (rd_word),
          .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_clk),
          .wen_in   (column_wr_en[c] && (wr_row == ROW_INDEX)),
          .waddr_in (wr_word),
          .wdata_in (wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wr_mask_padded[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Select the row of the last read. With one row there is nothing to select, and the unreset
    // row register would name a row past the array before the first read.
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];
    end else begin : g_one_row
      assign o_rd_data = row_data[0][WIDTH-1:0];
    end
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    // Read returns the old word when the write hits the same address
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
      for (int unsigned s = 0; s < SEGMENTS; s++) begin
        if (i_wr_en[s]) begin
          mem[i_wr_addr][s*SEGMENT_W+:SEGMENT_W] <= i_wr_data[s*SEGMENT_W+:SEGMENT_W];
        end
      end
    end

    assign o_rd_data = rd_data_r;
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // Read returns the old word when the write hits the same address
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem[i_rd_addr];
    end
    for (int unsigned s = 0; s < SEGMENTS; s++) begin
      if (i_wr_en[s]) begin
        mem[i_wr_addr][s*SEGMENT_W+:SEGMENT_W] <= i_wr_data[s*SEGMENT_W+:SEGMENT_W];
      end
    end
  end

  assign o_rd_data = rd_data_r;
`endif

`ifndef SYNTHESIS
  a_rd_addr_range : assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
  a_wr_addr_range : assert property (@(posedge i_clk) (|i_wr_en) |-> (32'(i_wr_addr) < DEPTH));

  // An unknown enable beside a known one would write some segments and silently skip others
  a_wr_en_known :
  assert property (@(posedge i_clk) (|i_wr_en) |-> !$isunknown({i_wr_en, i_wr_addr}));
`endif

endmodule
