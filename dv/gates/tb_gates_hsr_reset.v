// HSR/PRP netlist reset from unknown state

`timescale 1ns / 10ps

module tb_gates_hsr_reset;

  localparam real HALF_PERIOD = 6.25;
  localparam integer RESET_CYCLES = 6;
  localparam integer SYNC_CYCLES = 2;
  localparam integer INIT_CYCLES = 1024;
  localparam integer TAIL_CYCLES = 40;
  localparam [31:0] ID_VALUE = 32'h48530100;

  reg            clk = 1'b0;
  reg            rst_n = 1'b0;
  reg  [    2:0] tap_tvalid = 3'd0;
  reg  [   47:0] tap_tdata = 48'd0;
  reg  [    5:0] tap_tkeep = 6'd0;
  reg  [    2:0] tap_tlast = 3'd0;
  reg  [    2:0] tap_tuser = 3'd0;
  reg            psel = 1'b0;
  reg            penable = 1'b0;
  reg            pwrite = 1'b0;
  reg  [   11:0] paddr = 12'd0;
  reg  [   31:0] pwdata = 32'd0;
  reg  [    3:0] pstrb = 4'd0;
  reg  [    2:0] pprot = 3'd0;

  wire [    1:0] verdict_head_valid;
  wire [    1:0] verdict_head_forward;
  wire [    7:0] verdict_head_reason;
  wire [    2:0] verdict_end_valid;
  wire [    8:0] verdict_end_dest;
  wire [    5:0] verdict_end_edit;
  wire [   11:0] verdict_end_reason;
  wire [   47:0] verdict_end_seq;
  wire [   35:0] verdict_end_lsdu_size;
  wire           ready;
  wire [   31:0] prdata;
  wire           pready;
  wire           pslverr;
  wire           irq;

  integer        cycle = 0;
  integer        release_cycle = -1;
  integer        checks = 0;
  integer        errors = 0;
  integer        ready_rise = -1;

  // Expectation for the access cycle of a read
  reg            read_access = 1'b0;
  reg  [   31:0] read_expected = 32'd0;
  reg            error_expected = 1'b0;

  dmp_hsr_top dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tap_tvalid           (tap_tvalid),
      .tap_tdata            (tap_tdata),
      .tap_tkeep            (tap_tkeep),
      .tap_tlast            (tap_tlast),
      .tap_tuser            (tap_tuser),
      .verdict_head_valid   (verdict_head_valid),
      .verdict_head_forward (verdict_head_forward),
      .verdict_head_reason  (verdict_head_reason),
      .verdict_end_valid    (verdict_end_valid),
      .verdict_end_dest     (verdict_end_dest),
      .verdict_end_edit     (verdict_end_edit),
      .verdict_end_reason   (verdict_end_reason),
      .verdict_end_seq      (verdict_end_seq),
      .verdict_end_lsdu_size(verdict_end_lsdu_size),
      .ready                (ready),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .irq                  (irq)
  );

  // Compare one output with its expected value, four-state
  task expect_value(input [8*24-1:0] name, input [63:0] actual, input [63:0] expected);
    begin
      checks = checks + 1;
      if (actual !== expected) begin
        errors = errors + 1;
        if (errors <= 20) $display("[%0d] ERROR %0s is %0h, expected %0h", cycle, name, actual, expected);
      end
    end
  endtask

  // Check the outputs as sampled by the coming edge
  task check_cycle;
    reg out_of_reset;
    begin
      out_of_reset = release_cycle >= 0 && cycle >= release_cycle + SYNC_CYCLES;

      // Controls held low in reset, then known in every cycle
      expect_value("verdict_head_valid", verdict_head_valid, 0);
      expect_value("verdict_end_valid", verdict_end_valid, 0);
      expect_value("irq", irq, 0);
      expect_value("pready", pready, out_of_reset && psel && penable);
      expect_value("ready", ready, ready_rise >= 0 && cycle >= ready_rise);
      if (out_of_reset) begin
        expect_value("pslverr", pslverr, read_access && error_expected);
        expect_value("prdata", prdata, read_access ? read_expected : 0);
        expect_value("verdict_head_forward", verdict_head_forward, 0);
        expect_value("verdict_head_reason", verdict_head_reason, 0);
        expect_value("verdict_end_dest", verdict_end_dest, 0);
        expect_value("verdict_end_edit", verdict_end_edit, 0);
        expect_value("verdict_end_reason", verdict_end_reason, 0);
        expect_value("verdict_end_seq", verdict_end_seq, 0);
        expect_value("verdict_end_lsdu_size", verdict_end_lsdu_size, 0);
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
      clk = 1'b0;
      cycle = cycle + 1;
    end
  endtask

  // Read one register and expect its value or an error response
  task apb_read(input [11:0] address, input [31:0] expected, input error);
    begin
      psel  = 1'b1;
      paddr = address;
      step;
      penable        = 1'b1;
      read_access    = 1'b1;
      read_expected  = expected;
      error_expected = error;
      step;
      $display("[%0d] read 0x%03h: 0x%08h%0s", cycle - 1, address, prdata, pslverr ? " pslverr" : "");
      psel        = 1'b0;
      penable     = 1'b0;
      read_access = 1'b0;
    end
  endtask

  initial begin
    $display("[0] rst_n low from time 0, every flop and SRAM word unknown");
    repeat (RESET_CYCLES) step;

    // Release reset, then read ID in the first cycle out of reset
    rst_n = 1'b1;
    release_cycle = cycle;
    ready_rise = release_cycle + SYNC_CYCLES + INIT_CYCLES;
    $display("[%0d] rst_n released, ready expected in cycle %0d", cycle, ready_rise);
    psel  = 1'b1;
    paddr = 12'h000;
    step;
    penable        = 1'b1;
    read_access    = 1'b1;
    read_expected  = ID_VALUE;
    error_expected = 1'b0;
    step;
    $display("[%0d] first access read ID 0x%08h", cycle - 1, prdata);
    psel        = 1'b0;
    penable     = 1'b0;
    read_access = 1'b0;

    // Read registers during initialization
    apb_read(12'h004, 32'h4, 1'b0);
    apb_read(12'h008, 32'h0, 1'b0);
    apb_read(12'h00C, 32'h0, 1'b0);
    apb_read(12'h010, 32'h1E85, 1'b0);
    apb_read(12'h014, 32'h0, 1'b0);
    apb_read(12'h018, 32'h0, 1'b0);
    apb_read(12'h01C, 32'h0, 1'b0);
    apb_read(12'h040, 32'h0, 1'b0);
    apb_read(12'h100, 32'h0, 1'b0);
    apb_read(12'h028, 32'h0, 1'b1);
    $display("[%0d] registers read during initialization", cycle);

    // Wait for ready with the bus idle
    while (cycle < ready_rise + 2) step;
    $display("[%0d] ready seen from cycle %0d", cycle, ready_rise);

    // Read again after ready
    apb_read(12'h000, ID_VALUE, 1'b0);
    apb_read(12'h00C, 32'h1, 1'b0);
    apb_read(12'h104, 32'h0, 1'b0);
    repeat (TAIL_CYCLES) step;

    $display("%0d checks, %0d errors over %0d cycles", checks, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
