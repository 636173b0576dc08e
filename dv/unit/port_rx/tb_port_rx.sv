// Port receiver unit test

module tb_port_rx;
  import gtw_pkg::*;

  localparam int unsigned SEED = 1;
  localparam int unsigned HALVES = 2;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned WATCHDOG_CYCLES = 120000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned FULL_RATE_CYCLES = 2000;

  typedef struct packed {
    logic [BEAT_W-1:0]   data;
    logic [HALVES-1:0]   present;
    logic [HALVES-1:0]   keep_err;
  } model_beat_t;

  logic                     clk;
  logic                     rst_n;
  logic                     accept;
  logic [BEAT_W-1:0]        tdata;
  logic [BEAT_W/8-1:0]      tkeep;
  logic                     tlast;
  logic                     tvalid;
  logic                     tready;
  logic [1:0]               rec_push;
  logic [1:0][RECORD_W-1:0] rec_data;
  logic [1:0]               rec_keep_err;
  logic [1:0]               rec_ready;
  logic                     busy;
  logic                     backpressure;
  logic [1:0]               records;

  gtw_port_rx u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_accept      (accept),
    .i_tdata       (tdata),
    .i_tkeep       (tkeep),
    .i_tlast       (tlast),
    .i_tvalid      (tvalid),
    .o_tready      (tready),
    .o_rec_push    (rec_push),
    .o_rec_data    (rec_data),
    .o_rec_keep_err(rec_keep_err),
    .i_rec_ready   (rec_ready),
    .o_busy        (busy),
    .o_backpressure(backpressure),
    .o_records     (records)
  );

  // Stimulus knobs
  int unsigned  valid_pct;
  int unsigned  ready_pct;
  int unsigned  fault_pct;
  int unsigned  accept_flip_pct;
  bit           offer_pending;
  bit           taken;

  // Reference state
  model_beat_t  skid_model[$];
  bit           tready_expect;
  int unsigned  errors;
  int unsigned  cycle;
  int unsigned  beats_offered;
  int unsigned  beats_taken;
  int unsigned  beats_lost_in_reset;
  int unsigned  halves_lost_in_reset;
  int unsigned  halves_taken;
  int unsigned  halves_delivered;
  int unsigned  halves_malformed;
  int unsigned  halves_absent;
  int unsigned  records_counted;
  int unsigned  backpressure_cycles;
  int unsigned  closed_offers;
  int unsigned  first_cycle_offers;
  bit           prev_rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // Judge a keep pattern the way the contract describes it
  function automatic void judge_keep(input logic [BEAT_W/8-1:0] keep, output logic [1:0] present,
                                     output logic [1:0] malformed);
    for (int unsigned h = 0; h < HALVES; h++) begin
      logic [KEEP_HALF_W-1:0] half;
      half = keep[h*KEEP_HALF_W+:KEEP_HALF_W];
      present[h] = (half != '0);
      malformed[h] = (half != '0) && (half != '1);
    end
  endfunction

  function automatic logic [KEEP_HALF_W-1:0] random_keep_half(input int unsigned fault_percent);
    int unsigned roll;
    logic [KEEP_HALF_W-1:0] keep;
    roll = $urandom_range(99);
    if (roll >= fault_percent) begin
      return '1;
    end
    case ($urandom_range(
        3
    ))
      0: return '0;
      1: return KEEP_HALF_W'(1) << $urandom_range(KEEP_HALF_W - 1);
      2: return ~(KEEP_HALF_W'(1) << $urandom_range(KEEP_HALF_W - 1));
      default: begin
        do begin
          keep = $urandom();
        end while ((keep == '0) || (keep == '1));
        return keep;
      end
    endcase
  endfunction

  // Draw a new beat for the master to offer
  task automatic new_offer();
    for (int unsigned w = 0; w < BEAT_W / 32; w++) begin
      tdata[w*32+:32] = $urandom();
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      tkeep[h*KEEP_HALF_W+:KEEP_HALF_W] = random_keep_half(fault_pct);
    end
    tlast = 1'($urandom_range(1));
    beats_offered++;
  endtask

  // Drive inputs between clock edges
  always @(negedge clk) begin
    if (taken || !offer_pending) begin
      offer_pending = ($urandom_range(99) < valid_pct);
      if (offer_pending) begin
        new_offer();
      end
    end
    taken = 1'b0;
    tvalid = offer_pending;
    for (int unsigned h = 0; h < HALVES; h++) begin
      rec_ready[h] = ($urandom_range(99) < ready_pct);
    end
    if ($urandom_range(999) < accept_flip_pct * 10) begin
      accept = !accept;
    end
  end

  // Check every output against the reference skid buffer
  always @(posedge clk) begin
    model_beat_t head;
    logic [1:0] expect_push;
    bit leave;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      if (tready) begin
        fail("TREADY high during reset");
      end
      beats_lost_in_reset += skid_model.size();
      foreach (skid_model[i]) begin
        halves_lost_in_reset += $countones(skid_model[i].present);
      end
      skid_model.delete();
      tready_expect = 1'b0;
    end else begin
      if (tready !== tready_expect) begin
        fail($sformatf("TREADY is %b, expected %b", tready, tready_expect));
      end
      if (tvalid && !tready && !accept) begin
        closed_offers++;
      end
      if (tvalid && !prev_rst_n) begin
        first_cycle_offers++;
      end
      if (backpressure !== (tvalid && !tready)) begin
        fail("backpressure flag wrong");
      end
      backpressure_cycles += backpressure;
      if (busy !== (skid_model.size() != 0)) begin
        fail($sformatf("busy is %b with %0d beats held", busy, skid_model.size()));
      end

      // Leave when every present half is ready
      leave = 1'b0;
      expect_push = '0;
      if (skid_model.size() != 0) begin
        head = skid_model[0];
        leave = ((head.present & ~rec_ready) == '0);
        expect_push = leave ? head.present : '0;
      end
      if (rec_push !== expect_push) begin
        fail($sformatf("push %b, expected %b", rec_push, expect_push));
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (expect_push[h]) begin
          if (rec_data[h] !== head.data[h*RECORD_W+:RECORD_W]) begin
            fail($sformatf("half %0d data mismatch", h));
          end
          if (rec_keep_err[h] !== head.keep_err[h]) begin
            fail($sformatf("half %0d keep_err %b, expected %b", h, rec_keep_err[h], head.keep_err[h]
                 ));
          end
          halves_delivered++;
        end
      end
      if (32'(records) != 32'($countones(expect_push))) begin
        fail($sformatf("records %0d, expected %0d", records, $countones(expect_push)));
      end
      records_counted += 32'(records);
      if (leave) begin
        void'(skid_model.pop_front());
      end

      // Take the offered beat
      if (tvalid && tready) begin
        model_beat_t beat;
        beat.data = tdata;
        judge_keep(tkeep, beat.present, beat.keep_err);
        skid_model.push_back(beat);
        beats_taken++;
        halves_taken += $countones(beat.present);
        halves_malformed += $countones(beat.keep_err);
        halves_absent += HALVES - $countones(beat.present);
        taken = 1'b1;
      end
      if (skid_model.size() > SKID_DEPTH) begin
        fail("skid buffer took a beat without room");
      end
      tready_expect = accept && (skid_model.size() < SKID_DEPTH);
    end
    prev_rst_n = rst_n;
  end

  task automatic run_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_knobs(input int unsigned valid, input int unsigned ready,
                           input int unsigned fault, input int unsigned flip);
    valid_pct = valid;
    ready_pct = ready;
    fault_pct = fault;
    accept_flip_pct = flip;
  endtask

  // Wait until the skid buffer has emptied
  task automatic drain();
    set_knobs(0, 100, 0, 0);
    accept = 1'b1;
    run_cycles(20);
    if (skid_model.size() != 0 || busy) begin
      fail("skid buffer did not drain");
    end
  endtask

  initial begin
    int unsigned taken_before;
    real rate;

    void'($urandom(SEED));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    accept = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    rec_ready = '0;
    offer_pending = 1'b0;
    taken = 1'b0;
    prev_rst_n = 1'b0;
    set_knobs(0, 0, 0, 0);

    $display("port_rx: reset with an offer waiting");
    set_knobs(100, 100, 0, 0);
    accept = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_cycles(20);

    $display("port_rx: full rate, all halves ready");
    drain();
    set_knobs(100, 100, 0, 0);
    taken_before = beats_taken;
    run_cycles(FULL_RATE_CYCLES);
    rate = real'(beats_taken - taken_before) / real'(FULL_RATE_CYCLES);
    $display("MEASURED port_rx_full_rate_beats_per_cycle %0.3f", rate);
    if (rate < 0.99) begin
      fail($sformatf("full-rate throughput %0.3f beats per cycle", rate));
    end

    $display("port_rx: random traffic with keep faults and lane stalls");
    set_knobs(70, 60, 25, 0);
    run_cycles(10000);
    set_knobs(95, 30, 40, 0);
    run_cycles(5000);
    set_knobs(40, 90, 10, 0);
    run_cycles(5000);

    $display("port_rx: accept toggling");
    set_knobs(80, 70, 20, 3);
    run_cycles(10000);
    set_knobs(80, 20, 20, 5);
    run_cycles(5000);

    $display("port_rx: accept low for a long stretch");
    accept = 1'b0;
    set_knobs(100, 50, 10, 0);
    run_cycles(500);
    if (busy) begin
      fail("beats still held after a long closed stretch");
    end
    accept = 1'b1;
    run_cycles(500);

    $display("port_rx: resets in mid-traffic");
    for (int unsigned i = 0; i < 40; i++) begin
      set_knobs(85, 50 + $urandom_range(50), 20, 1);
      run_cycles($urandom_range(10, 300));
      apply_reset($urandom_range(1, 5));
    end
    set_knobs(85, 60, 20, 1);
    run_cycles(3000);

    $display("port_rx: lanes never ready");
    set_knobs(100, 0, 0, 0);
    accept = 1'b1;
    run_cycles(200);
    if (backpressure_cycles == 0) begin
      fail("no back-pressure seen with stuck lanes");
    end

    drain();
    $display("MEASURED port_rx_beats_taken %0d", beats_taken);
    $display("MEASURED port_rx_halves_delivered %0d", halves_delivered);
    $display("MEASURED port_rx_malformed_halves %0d", halves_malformed);
    $display("MEASURED port_rx_backpressure_cycles %0d", backpressure_cycles);
    if (halves_delivered + halves_lost_in_reset != halves_taken) begin
      fail($sformatf(
           "%0d halves taken, %0d delivered, %0d dropped by reset",
           halves_taken,
           halves_delivered,
           halves_lost_in_reset
           ));
    end
    if (records_counted != halves_delivered) begin
      fail("record count differs from delivered halves");
    end
    if (halves_malformed == 0 || halves_absent == 0 || closed_offers == 0 ||
        first_cycle_offers == 0 || beats_lost_in_reset == 0) begin
      fail($sformatf(
           "scenario not reached: malformed %0d absent %0d closed %0d first %0d lost %0d",
           halves_malformed,
           halves_absent,
           closed_offers,
           first_cycle_offers,
           beats_lost_in_reset
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
