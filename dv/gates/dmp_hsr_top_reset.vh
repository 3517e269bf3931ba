// HSR/PRP top in the reset bench

localparam [31:0] ID_VALUE = 32'h48530100;
localparam integer INIT_CYCLES = 1024;
localparam PRDATA_IDLE_ZERO = 1;

reg  [ 2:0] tap_tvalid = 3'd0;
reg  [47:0] tap_tdata = 48'd0;
reg  [ 5:0] tap_tkeep = 6'd0;
reg  [ 2:0] tap_tlast = 3'd0;
reg  [ 2:0] tap_tuser = 3'd0;

wire [ 1:0] verdict_head_valid;
wire [ 1:0] verdict_head_forward;
wire [ 7:0] verdict_head_reason;
wire [ 2:0] verdict_end_valid;
wire [ 8:0] verdict_end_dest;
wire [ 5:0] verdict_end_edit;
wire [11:0] verdict_end_reason;
wire [47:0] verdict_end_seq;
wire [35:0] verdict_end_lsdu_size;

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

// Check the head and end verdicts
task check_top(input out_of_reset);
  begin
    expect_value("verdict_head_valid", verdict_head_valid, 0);
    expect_value("verdict_end_valid", verdict_end_valid, 0);
    if (out_of_reset) begin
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

// Keep every tap idle
task drive_top;
  ;
endtask

// Read registers during initialization
task read_reset_values;
  begin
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
  end
endtask

// Read status and a counter after ready
task read_after_ready;
  begin
    apb_read(12'h00C, 32'h1, 1'b0);
    apb_read(12'h104, 32'h0, 1'b0);
  end
endtask
