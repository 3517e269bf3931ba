// Netlist reset from unknown state

`timescale 1ns / 10ps

module tb_gates_reset;

  localparam real HALF_PERIOD = 6.25;
  localparam integer RESET_CYCLES = 6;
  localparam integer SYNC_CYCLES = 2;
  localparam integer WAIT_LIMIT = 4;
  localparam integer TAIL_CYCLES = 40;

  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg            psel = 1'b0;
  reg            penable = 1'b0;
  reg            pwrite = 1'b0;
  reg     [11:0] paddr = 12'd0;
  reg     [31:0] pwdata = 32'd0;
  reg     [ 3:0] pstrb = 4'd0;
  reg     [ 2:0] pprot = 3'd0;

  wire           ready;
  wire    [31:0] prdata;
  wire           pready;
  wire           pslverr;
  wire           irq;

  integer        cycle = 0;
  integer        release_cycle = -1;
  integer        checks = 0;
  integer        errors = 0;
  integer        ready_rise = -1;

  // Expectation for the access cycles of a read
  reg            read_access = 1'b0;
  reg     [31:0] read_expected = 32'd0;
  reg            error_expected = 1'b0;
  reg            read_done = 1'b0;
  reg     [31:0] read_value = 32'd0;
  reg            read_error = 1'b0;

  // Compare one output with its expected value, four-state
  task expect_value(input [8*24-1:0] name, input [511:0] actual, input [511:0] expected);
    begin
      checks = checks + 1;
      if (actual !== expected) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("[%0d] ERROR %0s is %0h, expected %0h", cycle, name, actual, expected);
      end
    end
  endtask

  // Require every bit of an output to be 0 or 1
  task expect_known(input [8*24-1:0] name, input [511:0] actual);
    begin
      checks = checks + 1;
      if (^actual === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("[%0d] ERROR %0s is %0h, expected a known value", cycle, name, actual);
      end
    end
  endtask

  // Instance, own outputs and register reads of the top
  `include `GATES_TOP_FILE

  // Check the outputs as sampled by the coming edge
  task check_cycle;
    reg out_of_reset;
    begin
      out_of_reset = release_cycle >= 0 && cycle >= release_cycle + SYNC_CYCLES;

      // Controls held low in reset, then known in every cycle
      expect_value("irq", irq, 0);
      expect_value("pready", pready, out_of_reset && psel && penable);
      expect_value("ready", ready, ready_rise >= 0 && cycle >= ready_rise);
      if (out_of_reset) begin
        expect_value("pslverr", pslverr, read_access && error_expected);
        if (read_access) expect_value("prdata", prdata, read_expected);
        else if (PRDATA_IDLE_ZERO) expect_value("prdata", prdata, 0);
        else expect_known("prdata", prdata);
      end
      check_top(out_of_reset);

      // Note the end of an access phase
      if (psel && penable && pready === 1'b1) begin
        read_done  = 1'b1;
        read_value = prdata;
        read_error = pslverr;
      end
    end
  endtask

  // Finish the current cycle and start the next one
  task step;
    begin
      #(HALF_PERIOD);
      check_cycle;
      clk = 1'b1;
      #(HALF_PERIOD);
      clk   = 1'b0;
      cycle = cycle + 1;
      drive_top;
    end
  endtask

  // Read one register and expect its value or an error response
  task apb_read(input [11:0] address, input [31:0] expected, input error);
    integer waits;
    begin
      psel  = 1'b1;
      paddr = address;
      step;
      penable        = 1'b1;
      read_access    = 1'b1;
      read_expected  = expected;
      error_expected = error;
      read_done      = 1'b0;
      waits          = 0;
      step;

      // Hold the access phase while pready is low
      while (!read_done && waits < WAIT_LIMIT) begin
        waits = waits + 1;
        step;
      end
      if (read_done && read_error) begin
        $display("[%0d] read 0x%03h: 0x%08h with pslverr", cycle - 1, address, read_value);
      end else if (read_done && waits > 0) begin
        $display("[%0d] read 0x%03h: 0x%08h after %0d wait cycles", cycle - 1, address, read_value,
                 waits);
      end else if (read_done) begin
        $display("[%0d] read 0x%03h: 0x%08h", cycle - 1, address, read_value);
      end else begin
        errors = errors + 1;
        $display("[%0d] ERROR read 0x%03h got no pready in %0d cycles", cycle - 1, address,
                 WAIT_LIMIT + 1);
      end
      psel        = 1'b0;
      penable     = 1'b0;
      read_access = 1'b0;
    end
  endtask

  initial begin
    $display("[0] rst_n low from time 0, every flop and SRAM word unknown");
    drive_top;
    repeat (RESET_CYCLES) step;

    // Release reset and start reading ID at once, so the read waits for the synchronizer
    rst_n = 1'b1;
    release_cycle = cycle;
    ready_rise = release_cycle + SYNC_CYCLES + INIT_CYCLES;
    $display("[%0d] rst_n released, ready expected in cycle %0d", cycle, ready_rise);
    apb_read(12'h000, ID_VALUE, 1'b0);

    // Read the reset values
    read_reset_values;
    $display("[%0d] reset values read", cycle);

    // Wait for ready with the bus idle
    while (cycle < ready_rise + 2) step;
    $display("[%0d] ready seen from cycle %0d", cycle, ready_rise);

    // Read again after ready
    apb_read(12'h000, ID_VALUE, 1'b0);
    read_after_ready;
    repeat (TAIL_CYCLES) step;

    $display("%0d checks, %0d errors over %0d cycles", checks, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
