// GOOSE match-action top in the reset bench

localparam [31:0] ID_VALUE = 32'h444D5001;
localparam integer INIT_CYCLES = 1024;
localparam PRDATA_IDLE_ZERO = 1;

reg  [ 63:0] tod_ns = 64'd0;
reg  [  7:0] tap_tvalid = 8'd0;
reg  [127:0] tap_tdata = 128'd0;
reg  [ 15:0] tap_tkeep = 16'd0;
reg  [  7:0] tap_tlast = 8'd0;
reg  [  7:0] tap_tuser = 8'd0;

wire [  7:0] verdict_valid;
wire [ 15:0] verdict_action;
wire [ 39:0] verdict_reason;
wire [  7:0] verdict_hit;
wire [ 79:0] verdict_sub_id;
wire [511:0] verdict_timestamp;

dmp_top dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .tod_ns           (tod_ns),
    .tap_tvalid       (tap_tvalid),
    .tap_tdata        (tap_tdata),
    .tap_tkeep        (tap_tkeep),
    .tap_tlast        (tap_tlast),
    .tap_tuser        (tap_tuser),
    .verdict_valid    (verdict_valid),
    .verdict_action   (verdict_action),
    .verdict_reason   (verdict_reason),
    .verdict_hit      (verdict_hit),
    .verdict_sub_id   (verdict_sub_id),
    .verdict_timestamp(verdict_timestamp),
    .ready            (ready),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq)
);

// Check the verdict outputs
task check_top(input out_of_reset);
  begin
    expect_value("verdict_valid", verdict_valid, 0);
    if (out_of_reset) begin
      expect_value("verdict_action", verdict_action, 0);
      expect_value("verdict_reason", verdict_reason, 0);
      expect_value("verdict_hit", verdict_hit, 0);
      expect_value("verdict_sub_id", verdict_sub_id, 0);
      expect_value("verdict_timestamp", verdict_timestamp, 0);
    end
  end
endtask

// Advance the time of day by 12.5 ns a cycle
task drive_top;
  tod_ns = 64'd1000 + cycle * 25 / 2;
endtask

// Read registers during initialization
task read_reset_values;
  begin
    apb_read(12'h008, 32'h0, 1'b0);
    apb_read(12'h00C, 32'h0, 1'b0);
    apb_read(12'h014, 32'h1, 1'b0);
    apb_read(12'h018, 32'h000F4240, 1'b0);
    apb_read(12'h020, 32'h55400000, 1'b0);
    apb_read(12'h024, 32'h5, 1'b0);
    apb_read(12'h01C, 32'h0, 1'b1);
  end
endtask

// Read status and a counter after ready
task read_after_ready;
  begin
    apb_read(12'h008, 32'h1, 1'b0);
    apb_read(12'h100, 32'h0, 1'b0);
  end
endtask
