// Distinct-user counter flush walk

module gtw_du_walk_fv
  import gtw_pkg::*;
  import gtw_du_pkg::*;
#(
  localparam int unsigned NUM_BANKS = 2,
  localparam int unsigned CAMPAIGNS = 2,
  localparam int unsigned INDEX_BITS = 4,
  localparam int unsigned REGS_PER_WORD = 4,
  localparam int unsigned WORD_W = REGS_PER_WORD * DU_REG_W,
  localparam int unsigned WORDS = CAMPAIGNS * (2 ** INDEX_BITS) / (NUM_BANKS * REGS_PER_WORD),
  localparam int unsigned ADDR_W = $clog2(WORDS),
  localparam int unsigned CAMPAIGN_WORDS = WORDS / CAMPAIGNS
) (
  input logic                                       i_clk,
  input logic                                       i_rst_n,
  input logic                                       i_start,
  input logic                                       i_parity,
  input logic [WINDOW_W-1:0]                        i_window,
  input logic [TIME_W-1:0]                          i_window_start,
  input logic [31:0]                                i_windows_covered,
  input logic                                       i_scan,
  input logic [NUM_BANKS-1:0][1:0]                  i_has_data,
  input logic [NUM_BANKS-1:0][1:0][DU_EVENTS_W-1:0] i_events,
  input logic                                       i_export,
  input logic [NUM_BANKS-1:0][WORD_W-1:0]           i_walk_rd_data,
  input logic                                       i_tready
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_WALK = 3'd1;
  localparam logic [2:0] ST_DONE = 3'd4;

  logic                    first_r = 1'b1;
  logic                    checking;

  logic                    done;
  logic                    active;
  logic                    walk_parity;
  logic                    rd_en;
  logic [ADDR_W-1:0]       rd_addr;
  logic                    rd_valid_r;
  logic                    clr_en;
  logic [ADDR_W-1:0]       clr_addr;
  logic [OUT_W-1:0]        tdata;
  logic                    tvalid;
  logic                    cnt_results;
  logic                    cnt_export;
  logic                    cnt_saturated;
  logic                    cnt_window_end;

  logic [2:0]              state;
  logic [ADDR_W-1:0]       position;

  // Hand-over as seen from outside, and the reads and clears of each word since it
  logic                    owner_r;
  logic                    walked_r;
  logic                    handed_r;
  logic [WORDS-1:0]        read_r;
  logic [WORDS-1:0]        cleared_r;
  logic                    with_data;
  logic                    export_r;
  logic [3:0]              exports_r;
  logic [3:0]              results_r;

  gtw_du_estimator #(
    .NUM_BANKS    (NUM_BANKS),
    .CAMPAIGNS    (CAMPAIGNS),
    .INDEX_BITS   (INDEX_BITS),
    .REGS_PER_WORD(REGS_PER_WORD)
  ) u_estimator (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_start           (i_start),
    .i_parity          (i_parity),
    .i_window          (i_window),
    .i_window_start    (i_window_start),
    .i_windows_covered (i_windows_covered),
    .i_scan            (i_scan),
    .i_has_data        (i_has_data),
    .i_events          (i_events),
    .i_export          (i_export),
    .o_done            (done),
    .o_active          (active),
    .o_walk_parity     (walk_parity),
    .o_walk_rd_en      (rd_en),
    .o_walk_rd_addr    (rd_addr),
    .i_walk_rd_valid   ({NUM_BANKS{rd_valid_r}}),
    .i_walk_rd_data    (i_walk_rd_data),
    .o_walk_clr_en     (clr_en),
    .o_walk_clr_addr   (clr_addr),
    .o_tdata           (tdata),
    .o_tvalid          (tvalid),
    .i_tready          (i_tready),
    .o_cnt_results     (cnt_results),
    .o_cnt_export      (cnt_export),
    .o_cnt_saturated   (cnt_saturated),
    .o_cnt_window_end  (cnt_window_end)
  );

  assign state = u_estimator.state_r;
  assign position = ADDR_W'(32'(u_estimator.walk_campaign_r) * CAMPAIGN_WORDS +
                            32'(u_estimator.walk_word_r));

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  assign checking = i_rst_n && !first_r;

  // Window control hands over only to an idle estimator
  always_comb begin
    if (i_rst_n && i_start) begin
      assume (!active);
    end
  end

  // Banks return every walk read in the next cycle, with any registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_en;
    end
  end

  // Follow each flush from its hand-over
  always_comb begin
    with_data = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      with_data |= i_has_data[b][i_parity];
    end
    with_data &= i_scan;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handed_r <= 1'b0;
      walked_r <= 1'b0;
      read_r <= '0;
      cleared_r <= '0;
      exports_r <= '0;
      results_r <= '0;
    end else if (i_start) begin
      handed_r <= 1'b1;
      walked_r <= with_data;
      owner_r <= i_parity;
      export_r <= i_export;
      read_r <= '0;
      cleared_r <= '0;
      exports_r <= '0;
      results_r <= '0;
    end else begin
      if (rd_en) begin
        read_r[rd_addr] <= 1'b1;
      end
      if (clr_en) begin
        cleared_r[clr_addr] <= 1'b1;
      end
      exports_r <= exports_r + 4'(cnt_export);
      results_r <= results_r + 4'(cnt_results);
      if (done) begin
        handed_r <= 1'b0;
      end
    end
  end

  // Reads and clears only within a flush with data, on its parity, each word once, each clear
  // after its read, and every word read and cleared by the done pulse
  always_comb begin
    if (checking) begin
      if (rd_en) begin
        assert (handed_r && walked_r);
        assert (walk_parity == owner_r);
        assert (32'(rd_addr) < WORDS);
        assert (!read_r[rd_addr]);
      end
      if (clr_en) begin
        assert (handed_r && walked_r);
        assert (walk_parity == owner_r);
        assert (32'(clr_addr) < WORDS);
        assert (read_r[clr_addr]);
        assert (!cleared_r[clr_addr]);
      end
      if (done) begin
        assert (handed_r);
        assert (!rd_en && !clr_en);
        assert (read_r == (walked_r ? '1 : '0));
        assert (cleared_r == (walked_r ? '1 : '0));
      end
    end
  end

  // The walk position marks the words read so far, and a clear trails its read by one cycle
  always_comb begin
    if (checking) begin
      assert (state <= ST_DONE);
      assert (active == handed_r);
      if (active) begin
        assert (u_estimator.parity_r == owner_r);
      end
      if (!walked_r || !active) begin
        assert (state != ST_WALK);
        assert (read_r == '0 || !active);
        assert (cleared_r == '0 || !active);
        assert (!u_estimator.clr_en_r);
      end
      if (active && walked_r) begin
        for (int unsigned a = 0; a < WORDS; a++) begin
          if (state == ST_WALK) begin
            assert (read_r[a] == (a < 32'(position)));
          end else begin
            assert (read_r[a]);
          end
          if (u_estimator.clr_en_r && (32'(u_estimator.clr_addr_r) == a)) begin
            assert (!cleared_r[a]);
          end else begin
            assert (cleared_r[a] == read_r[a]);
          end
        end
        if (u_estimator.clr_en_r) begin
          assert (read_r[u_estimator.clr_addr_r]);
          if (state == ST_WALK) begin
            assert (32'(u_estimator.clr_addr_r) + 1 == 32'(position));
          end else begin
            assert (32'(u_estimator.clr_addr_r) == WORDS - 1);
          end
        end
        if (state == ST_DONE) begin
          assert (!u_estimator.clr_en_r);
        end
      end
    end
  end

  // Reach a full flush with export, a flush without data and a stalled record
  always_comb begin
    if (checking) begin
      cover (done && walked_r && export_r && (exports_r == 4'(CAMPAIGNS)) && (results_r != '0));
      cover (done && !walked_r);
      cover (tvalid && !i_tready && walked_r);
    end
  end

endmodule
