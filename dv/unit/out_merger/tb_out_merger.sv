// Output merger unit test

module tb_out_merger;
  import gtw_pkg::*;

  localparam int unsigned SEED = 1;
  localparam int unsigned FLUSH_SHARE = 7;
  localparam int unsigned SEQ_LSB = 8;
  localparam int unsigned SEQ_W = 32;
  localparam logic [7:0] TAG_FLUSH = 8'hF1;
  localparam logic [7:0] TAG_CORR = 8'hC2;
  localparam real SHARE_TOLERANCE = 0.002;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_ERRORS = 20;
  // Longest gap between single output beats, and the shortest that still leaves a beat alone
  localparam int unsigned BEAT_GAP_MAX = 40;
  localparam int unsigned BEAT_GAP_MIN = 2;
  localparam int unsigned HOLD_CYCLES = 2000;
  // Output register and skid entry
  localparam int unsigned MAX_INSIDE = 2;

  logic               clk;
  logic               rst_n;
  logic               flush_valid;
  logic [  OUT_W-1:0] flush_data;
  logic               flush_ready;
  logic               corr_valid;
  logic [  OUT_W-1:0] corr_data;
  logic               corr_ready;
  logic               flush_active;
  logic               ring_half_full;
  logic [  OUT_W-1:0] tdata;
  logic [OUT_W/8-1:0] tkeep;
  logic               tlast;
  logic               tvalid;
  logic               tready;
  logic               busy;

  gtw_out_merger u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush_valid   (flush_valid),
      .i_flush_data    (flush_data),
      .o_flush_ready   (flush_ready),
      .i_corr_valid    (corr_valid),
      .i_corr_data     (corr_data),
      .o_corr_ready    (corr_ready),
      .i_flush_active  (flush_active),
      .i_ring_half_full(ring_half_full),
      .o_tdata         (tdata),
      .o_tkeep         (tkeep),
      .o_tlast         (tlast),
      .o_tvalid        (tvalid),
      .i_tready        (tready),
      .o_busy          (busy)
  );

  // Stimulus knobs
  int unsigned             flush_pct;
  int unsigned             corr_pct;
  int unsigned             tready_pct;
  int unsigned             half_full_flip_pct;
  bit                      in_flush;
  bit                      sources_on;
  bit                      single_beats;
  int unsigned             beat_wait;

  // Reference state
  logic        [OUT_W-1:0] flush_sent         [$];
  logic        [OUT_W-1:0] corr_sent          [$];
  int unsigned             flush_seq;
  int unsigned             corr_seq;
  bit                      flush_taken;
  bit                      corr_taken;
  int unsigned             share;
  bit                      prev_hold;
  logic        [OUT_W-1:0] prev_tdata;

  // Measurements
  int unsigned             errors;
  int unsigned             cycle;
  int unsigned             flush_moves;
  int unsigned             corr_moves;
  int unsigned             beats_out;
  int unsigned             window_cycles;

  // Records taken from either source that have not left at the output
  int                      inside_count;
  int unsigned             busy_cycles[MAX_INSIDE+1];
  int unsigned             busy_held_cycles;
  int unsigned             busy_falls;
  int unsigned             busy_single_falls;
  int unsigned             single_beats_taken;
  bit                      prev_single_take;
  int                      prev_inside;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [OUT_W-1:0] make_record(input logic [7:0] tag, input int unsigned seq);
    logic [OUT_W-1:0] data;
    for (int i = 0; i < OUT_W / 32; i++) begin
      data[32*i+:32] = $urandom();
    end
    data[7:0] = tag;
    data[SEQ_LSB+:SEQ_W] = seq;
    return data;
  endfunction

  // Sources hold each record until it is taken
  always @(negedge clk) begin
    if (!single_beats) begin
      tready <= ($urandom_range(99) < tready_pct);
    end else if (beat_wait == 0) begin
      tready <= 1'b1;
      beat_wait = $urandom_range(BEAT_GAP_MAX, BEAT_GAP_MIN);
    end else begin
      tready <= 1'b0;
      beat_wait--;
    end
    if ($urandom_range(999) < half_full_flip_pct) begin
      ring_half_full = !ring_half_full;
    end
    if (!rst_n) begin
      flush_valid = 1'b0;
      corr_valid  = 1'b0;
    end else begin
      if (!flush_valid || flush_taken) begin
        flush_valid = sources_on && in_flush && ($urandom_range(99) < flush_pct);
        if (flush_valid) begin
          flush_data = make_record(TAG_FLUSH, flush_seq++);
        end
      end
      if (!corr_valid || corr_taken) begin
        corr_valid = sources_on && ($urandom_range(99) < corr_pct);
        if (corr_valid) begin
          corr_data = make_record(TAG_CORR, corr_seq++);
        end
      end
    end
    flush_taken  = 1'b0;
    corr_taken   = 1'b0;
    flush_active = in_flush || flush_valid;
  end

  // Check the stream and the arbitration before each edge
  always @(posedge clk) begin
    bit flush_move;
    bit corr_move;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      if (tvalid) begin
        fail("TVALID high during reset");
      end
      prev_hold = 1'b0;
      share = 0;
      inside_count = 0;
      prev_inside = 0;
      prev_single_take = 1'b0;
    end else begin
      // Busy against the records inside
      if (busy != (inside_count != 0)) begin
        fail($sformatf("busy %0d with %0d records inside", busy, inside_count));
      end
      if (inside_count == 0 && prev_inside != 0) begin
        busy_falls++;
        busy_single_falls += 32'(prev_single_take);
      end
      prev_inside = inside_count;
      if (inside_count < 0 || inside_count > MAX_INSIDE) begin
        fail($sformatf("%0d records inside the output and skid registers", inside_count));
      end else begin
        busy_cycles[inside_count]++;
      end
      if (inside_count != 0 && tvalid && !tready) begin
        busy_held_cycles++;
      end

      // Output stream
      if (prev_hold && (!tvalid || tdata != prev_tdata)) begin
        fail("TDATA or TVALID changed before the beat was taken");
      end
      prev_hold  = tvalid && !tready;
      prev_tdata = tdata;
      if (tvalid && (tkeep != '1 || !tlast)) begin
        fail("TKEEP or TLAST wrong");
      end
      if (tvalid && tready) begin
        logic [OUT_W-1:0] expected;
        beats_out++;
        if (tdata[7:0] == TAG_FLUSH && flush_sent.size() != 0) begin
          expected = flush_sent.pop_front();
        end else if (tdata[7:0] == TAG_CORR && corr_sent.size() != 0) begin
          expected = corr_sent.pop_front();
        end else begin
          expected = ~tdata;
        end
        if (tdata != expected) begin
          fail($sformatf("beat %h, expected %h", tdata, expected));
        end
      end

      // Inputs taken this cycle
      flush_move = flush_valid && flush_ready;
      corr_move  = corr_valid && corr_ready;
      if (flush_move && corr_move) begin
        fail("both sources taken in one cycle");
      end
      if (flush_move && corr_valid && ring_half_full) begin
        fail("flush taken while the ring is half full and a correction waits");
      end
      if (flush_move && corr_valid && !ring_half_full && share >= FLUSH_SHARE) begin
        fail("correction denied its beat after seven flush beats");
      end
      if (corr_move && flush_valid && !ring_half_full && share < FLUSH_SHARE) begin
        fail($sformatf("correction took a flush beat after %0d flush beats", share));
      end
      if (flush_move) begin
        flush_sent.push_back(flush_data);
        flush_taken = 1'b1;
        flush_moves++;
      end
      if (corr_move) begin
        corr_sent.push_back(corr_data);
        corr_taken = 1'b1;
        corr_moves++;
      end
      window_cycles++;

      // Count records in and out
      if (single_beats && tvalid && tready) begin
        single_beats_taken++;
      end
      prev_single_take = single_beats && tvalid && tready;
      inside_count = inside_count + 32'(flush_move) + 32'(corr_move) - 32'(tvalid && tready);

      // Flush beats since the last correction, restarting between flushes
      if (corr_move) begin
        share = 0;
      end else if (flush_move) begin
        share = (share < FLUSH_SHARE) ? share + 1 : share;
      end else if (!flush_active && !flush_valid) begin
        share = 0;
      end
    end
  end

  task automatic run_phase(input string name, input int unsigned cycles, input bit flush_on,
                           input int unsigned fpct, input int unsigned cpct,
                           input int unsigned rpct, input bit half_full,
                           input int unsigned flip_pct);
    in_flush = flush_on;
    flush_pct = fpct;
    corr_pct = cpct;
    tready_pct = rpct;
    ring_half_full = half_full;
    half_full_flip_pct = flip_pct;
    sources_on = 1'b1;
    // Let the previous setting leave the pipeline before measuring
    repeat (4) @(negedge clk);
    flush_moves = 0;
    corr_moves = 0;
    beats_out = 0;
    window_cycles = 0;
    repeat (cycles) @(negedge clk);
    $display("[%0d] %s: %0d flush and %0d correction records taken, %0d beats out", cycle, name,
             flush_moves, corr_moves, beats_out);
  endtask

  task automatic drain();
    int unsigned limit;
    sources_on = 1'b0;
    single_beats = 1'b0;
    tready_pct = 100;
    limit = 0;
    while ((flush_valid || corr_valid || tvalid) && limit < 1000) begin
      @(negedge clk);
      limit++;
    end
    repeat (4) @(negedge clk);
    if (flush_sent.size() != 0 || corr_sent.size() != 0 || tvalid) begin
      fail($sformatf(
           "%0d flush and %0d correction records never left", flush_sent.size(), corr_sent.size()));
    end
  endtask

  // Let single beats out with gaps until the output has shown nothing for a while
  task automatic release_single_beats();
    int unsigned quiet;
    int unsigned limit;
    sources_on = 1'b0;
    beat_wait = 0;
    single_beats = 1'b1;
    quiet = 0;
    limit = 0;
    while (quiet < 4 * BEAT_GAP_MAX && limit < 10000) begin
      @(negedge clk);
      quiet = tvalid ? 0 : quiet + 1;
      limit++;
    end
    single_beats = 1'b0;
    $display("[%0d] %0d single beats let out so far", cycle, single_beats_taken);
  endtask

  function automatic real ratio(input int unsigned part, input int unsigned whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  initial begin
    real flush_share;
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    sources_on = 1'b0;
    in_flush = 1'b0;
    flush_pct = 0;
    corr_pct = 0;
    tready_pct = 100;
    half_full_flip_pct = 0;
    ring_half_full = 1'b0;
    single_beats = 1'b0;
    beat_wait = 0;
    flush_valid = 1'b0;
    corr_valid = 1'b0;
    flush_data = '0;
    corr_data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_phase("flush alone", 2000, 1'b1, 100, 0, 100, 1'b0, 0);
    $display("MEASURED merger_beats_per_cycle_flush_only=%0.3f", ratio(beats_out, window_cycles));
    if (beats_out + 2 < window_cycles) begin
      fail("flush alone does not reach one beat per cycle");
    end

    run_phase("corrections alone", 2000, 1'b0, 0, 100, 100, 1'b0, 0);
    $display("MEASURED merger_beats_per_cycle_corr_only=%0.3f", ratio(beats_out, window_cycles));
    if (beats_out + 2 < window_cycles) begin
      fail("corrections alone do not reach one beat per cycle");
    end

    run_phase("flush with corrections waiting", 8000, 1'b1, 100, 100, 100, 1'b0, 0);
    flush_share = ratio(flush_moves, flush_moves + corr_moves);
    $display("MEASURED merger_flush_share=%0.4f", flush_share);
    $display("MEASURED merger_beats_per_cycle_mixed=%0.3f", ratio(beats_out, window_cycles));
    if (flush_share < 0.875 - SHARE_TOLERANCE || flush_share > 0.875 + SHARE_TOLERANCE) begin
      fail("flush share is not seven in eight");
    end

    run_phase("flush with corrections, slow output", 8000, 1'b1, 100, 100, 50, 1'b0, 0);
    flush_share = ratio(flush_moves, flush_moves + corr_moves);
    $display("MEASURED merger_flush_share_backpressure=%0.4f", flush_share);
    if (flush_share < 0.875 - SHARE_TOLERANCE || flush_share > 0.875 + SHARE_TOLERANCE) begin
      fail("flush share under back-pressure is not seven in eight");
    end

    run_phase("ring half full during a flush", 3000, 1'b1, 100, 100, 100, 1'b1, 0);
    $display("MEASURED merger_corr_share_half_full=%0.4f", ratio(corr_moves,
                                                                 flush_moves + corr_moves));
    if (flush_moves != 0) begin
      fail("flush took beats while the ring was half full");
    end

    run_phase("sparse corrections during a flush", 4000, 1'b1, 100, 5, 100, 1'b0, 0);
    drain();

    for (int n = 0; n < 12; n++) begin
      run_phase($sformatf("random %0d", n), 2000, ($urandom_range(1) != 0), $urandom_range(100),
                $urandom_range(100), $urandom_range(100), ($urandom_range(1) != 0), 20);
    end
    drain();

    // Busy stays high through a long hold and falls right after the last single beat
    $display("[%0d] output held, then released one beat at a time", cycle);
    run_phase("flush and corrections, output held", HOLD_CYCLES, 1'b1, 50, 50, 0, 1'b0, 10);
    release_single_beats();
    run_phase("corrections alone, output held", HOLD_CYCLES, 1'b0, 0, 30, 0, 1'b0, 0);
    release_single_beats();
    beat_wait = 0;
    single_beats = 1'b1;
    run_phase("flush with corrections, single beats", 4000, 1'b1, 20, 20, 0, 1'b0, 10);
    run_phase("sparse corrections, single beats", 4000, 1'b0, 0, 2, 0, 1'b0, 0);
    release_single_beats();
    drain();

    $display("[%0d] reset with records in flight", cycle);
    run_phase("before reset", 500, 1'b1, 80, 80, 30, 1'b0, 10);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    flush_sent.delete();
    corr_sent.delete();
    rst_n = 1'b1;
    #1;
    if (tvalid) begin
      fail("TVALID high after reset");
    end
    run_phase("after reset", 2000, 1'b1, 70, 70, 60, 1'b0, 10);
    drain();

    $display("[%0d] busy checked with 0, 1 and 2 records inside in %0d, %0d and %0d cycles", cycle,
             busy_cycles[0], busy_cycles[1], busy_cycles[2]);
    $display("[%0d] busy checked in %0d held cycles and at %0d falls, %0d after a single beat",
             cycle, busy_held_cycles, busy_falls, busy_single_falls);
    if (busy_cycles[0] == 0 || busy_cycles[1] == 0 || busy_cycles[2] == 0) begin
      fail("busy not checked with every number of records inside");
    end
    if (busy_held_cycles < 2 * HOLD_CYCLES) begin
      fail($sformatf("busy checked in only %0d cycles with the output held", busy_held_cycles));
    end
    if (busy_single_falls < 2) begin
      fail($sformatf("busy checked at %0d falls after a single beat", busy_single_falls));
    end
    if (single_beats_taken < 200) begin
      fail($sformatf("only %0d single beats let out", single_beats_taken));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
