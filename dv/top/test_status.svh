// STATUS after the table clear

localparam int unsigned CLEAR_READ_PHASES = 6;
localparam longint unsigned CLEAR_READ_CYCLES = 500;
localparam longint CLEAR_SPAN = 8;
localparam bit [31:0] STATUS_CLEARING = 32'h0000_00F0;
localparam bit [31:0] STATUS_READY = STATUS_INIT_DONE | STATUS_IDLE;

// Reset with nothing offered and read STATUS back to back from the first cycle after it. Each reset starts
// the reads one cycle later, so that over all resets a read completes in every cycle around the end of the clear.
task automatic test_status_after_clear();
  bit landed[longint];
  longint first_ready_min = -1;
  longint first_ready_max = -1;
  int unsigned total_reads = 0;
  deadline = cycle + 200_000;

  for (int unsigned phase = 0; phase < CLEAR_READ_PHASES; phase++) begin
    longint unsigned release_cycle;
    longint first_ready = -1;
    longint last_clearing = -1;
    int unsigned reads = 0;
    int outstanding = 0;

    // Reset, then hold ARVALID high on STATUS after the phase delay
    reset_dut();
    release_cycle = cycle;
    repeat (phase) @(negedge clk);
    axil_araddr = REG_STATUS;
    axil_arvalid = 1'b1;
    while (axil_arvalid || outstanding != 0) begin
      bit address_taken;
      #(SAMPLE_DELAY);
      address_taken = axil_arvalid && axil_arready;
      if (address_taken) outstanding++;
      if (axil_rvalid && axil_rready) begin
        longint offset = longint'(cycle + 1 - release_cycle);
        bit [31:0] status = axil_rdata;
        outstanding--;
        reads++;
        landed[offset] = 1;
        if (axil_rresp != RESP_OKAY) tb_error($sformatf("phase %0d: STATUS read got response %0d", phase, axil_rresp));
        if (status[0] == 1'b0) begin
          if (first_ready >= 0)
            tb_error($sformatf("phase %0d, cycle +%0d: STATUS reads %h after INIT_DONE was seen", phase, offset,
                               status));
          else if (status != STATUS_CLEARING)
            tb_error($sformatf("phase %0d, cycle +%0d: STATUS reads %h during the table clear, expected %h", phase,
                               offset, status, STATUS_CLEARING));
          last_clearing = offset;
        end else begin
          if (first_ready < 0) begin
            first_ready = offset;
            if (status != STATUS_READY)
              tb_error($sformatf("phase %0d, cycle +%0d: the first STATUS read with INIT_DONE reads %h, expected %h",
                                 phase, offset, status, STATUS_READY));
          end
          if (status[5:4] == 2'(TABLE_STATE_CLEARING) || status[7:6] == 2'(TABLE_STATE_CLEARING))
            tb_error($sformatf("phase %0d, cycle +%0d: STATUS reads %h, INIT_DONE with a table clearing", phase,
                               offset, status));
          else if ((status & STATUS_IDLE) == 0)
            tb_error($sformatf("phase %0d, cycle +%0d: STATUS reads %h, INIT_DONE with IDLE low and nothing offered",
                               phase, offset, status));
          else if (status != STATUS_READY)
            tb_error($sformatf("phase %0d, cycle +%0d: STATUS reads %h in an idle block, expected %h", phase, offset,
                               status, STATUS_READY));
        end
      end
      @(negedge clk);

      // Stop after a taken address once the time is up, because ARVALID must stay high until it is taken
      if (address_taken && cycle - release_cycle >= CLEAR_READ_CYCLES) axil_arvalid = 1'b0;
    end
    repeat (4) @(negedge clk);

    total_reads += reads;
    if (last_clearing < 0) tb_error($sformatf("phase %0d: no STATUS read during the table clear", phase));
    if (first_ready < 0) begin
      tb_error($sformatf("phase %0d: INIT_DONE not read within %0d cycles", phase, CLEAR_READ_CYCLES));
    end else begin
      if (first_ready_min < 0 || first_ready < first_ready_min) first_ready_min = first_ready;
      if (first_ready > first_ready_max) first_ready_max = first_ready;
    end
    $display("status_after_clear: phase %0d, %0d reads, last clearing read at +%0d, first INIT_DONE read at +%0d",
             phase, reads, last_clearing, first_ready);
  end

  // Every cycle around the end of the clear saw a read complete
  if (first_ready_min >= 0) begin
    for (longint offset = first_ready_min - CLEAR_SPAN; offset <= first_ready_max + CLEAR_SPAN; offset++)
      if (!landed.exists(offset))
        tb_error($sformatf("no STATUS read completed at cycle +%0d, next to the end of the clear", offset));
  end
  $display("MEASURED status_after_clear reads=%0d first_init_done=%0d..%0d cycles after reset", total_reads,
           first_ready_min, first_ready_max);
endtask
