// Transparent-clock top in the reset bench

localparam [31:0] ID_VALUE = 32'h54430100;
localparam integer INIT_CYCLES = 0;
localparam PRDATA_IDLE_ZERO = 0;
localparam integer MAC_READY_STAGGER = 2;

reg  [ 63:0] tod_ns = 64'd0;
reg  [  7:0] rx_tvalid = 8'd0;
reg  [127:0] rx_tdata = 128'd0;
reg  [ 15:0] rx_tkeep = 16'd0;
reg  [  7:0] rx_tlast = 8'd0;
reg  [  7:0] rx_tuser = 8'd0;
reg  [159:0] rx_offset = 160'd0;
reg  [  7:0] tx_in_tvalid = 8'd0;
reg  [127:0] tx_in_tdata = 128'd0;
reg  [ 15:0] tx_in_tkeep = 16'd0;
reg  [  7:0] tx_in_tlast = 8'd0;
reg  [  7:0] tx_in_tuser = 8'd0;
reg  [527:0] tx_in_sideband = 528'd0;
reg  [  7:0] tx_out_tready = 8'd0;
reg  [159:0] tx_out_offset = 160'd0;

wire [  7:0] stamp_valid;
wire [455:0] stamp;
wire [  7:0] tx_in_tready;
wire [  7:0] tx_out_tvalid;
wire [127:0] tx_out_tdata;
wire [ 15:0] tx_out_tkeep;
wire [  7:0] tx_out_tlast;
wire [  7:0] tx_out_tuser;

dmp_tc_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .tod_ns        (tod_ns),
    .rx_tvalid     (rx_tvalid),
    .rx_tdata      (rx_tdata),
    .rx_tkeep      (rx_tkeep),
    .rx_tlast      (rx_tlast),
    .rx_tuser      (rx_tuser),
    .rx_offset     (rx_offset),
    .stamp_valid   (stamp_valid),
    .stamp         (stamp),
    .tx_in_tvalid  (tx_in_tvalid),
    .tx_in_tdata   (tx_in_tdata),
    .tx_in_tkeep   (tx_in_tkeep),
    .tx_in_tlast   (tx_in_tlast),
    .tx_in_tuser   (tx_in_tuser),
    .tx_in_sideband(tx_in_sideband),
    .tx_in_tready  (tx_in_tready),
    .tx_out_tvalid (tx_out_tvalid),
    .tx_out_tdata  (tx_out_tdata),
    .tx_out_tkeep  (tx_out_tkeep),
    .tx_out_tlast  (tx_out_tlast),
    .tx_out_tuser  (tx_out_tuser),
    .tx_out_tready (tx_out_tready),
    .tx_out_offset (tx_out_offset),
    .ready         (ready),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq)
);

// Check the stamps and the null abort beat of each transmit port
task check_top(input out_of_reset);
  reg     [ 7:0] abort_expected;
  reg     [15:0] abort_keep;
  integer        port;
  begin
    for (port = 0; port < 8; port = port + 1) begin
      abort_expected[port] = out_of_reset && cycle <= release_cycle + SYNC_CYCLES + MAC_READY_STAGGER * port;
      abort_keep[2*port+:2] = {2{abort_expected[port]}};
    end
    for (port = 0; port < 8; port = port + 1) begin
      if (out_of_reset && tx_out_tvalid[port] === 1'b1 && tx_out_tready[port])
        $display("[%0d] port %0d abort beat taken", cycle, port);
    end
    expect_value("stamp_valid", stamp_valid, 0);
    expect_value("tx_in_tready", tx_in_tready, out_of_reset ? 8'hFF : 8'h00);
    expect_value("tx_out_tvalid", tx_out_tvalid, abort_expected);
    if (out_of_reset) begin
      expect_value("stamp", stamp, 0);
      expect_known("tx_out_tkeep", tx_out_tkeep);
      expect_known("tx_out_tlast", tx_out_tlast);
      expect_known("tx_out_tuser", tx_out_tuser);
      expect_value("tx_out_tkeep", tx_out_tkeep & abort_keep, 0);
      expect_value("tx_out_tlast", tx_out_tlast & abort_expected, abort_expected);
      expect_value("tx_out_tuser", tx_out_tuser & abort_expected, abort_expected);
    end
  end
endtask

// Advance the time of day by 12.5 ns a cycle, and let MAC p take its abort beat 2p cycles late
task drive_top;
  integer port;
  begin
    tod_ns = 64'd1000 + cycle * 25 / 2;
    for (port = 0; port < 8; port = port + 1) begin
      tx_out_tready[port] = release_cycle >= 0 &&
          cycle >= release_cycle + SYNC_CYCLES + MAC_READY_STAGGER * port;
    end
  end
endtask

// Read the reset values, with the MACs taking their abort beats meanwhile
task read_reset_values;
  begin
    apb_read(12'h004, 32'h4, 1'b0);
    apb_read(12'h008, 32'h0, 1'b0);
    apb_read(12'h00C, 32'd10_000_000, 1'b0);
    apb_read(12'h010, 32'd10, 1'b0);
    apb_read(12'h014, 32'd15, 1'b0);
    apb_read(12'h018, 32'h0, 1'b0);
    apb_read(12'h01C, 32'h0, 1'b0);
    apb_read(12'h020, 32'hC, 1'b0);
    apb_read(12'h024, 32'h0, 1'b0);
    apb_read(12'h028, 32'h0, 1'b0);
    apb_read(12'h02C, 32'h0, 1'b0);
    apb_read(12'h030, 32'h1, 1'b0);
    apb_read(12'h034, 32'h0, 1'b0);
    apb_read(12'h038, 32'h0, 1'b0);
    apb_read(12'h04C, 32'h0, 1'b0);
    apb_read(12'h2C0, 32'h0, 1'b0);
    apb_read(12'h2C8, 32'h0, 1'b0);
    apb_read(12'h03C, 32'h0, 1'b1);
  end
endtask

// Read the step count, the interrupt status and the counters of port 7 after the abort beats
task read_after_ready;
  begin
    apb_read(12'h018, 32'h0, 1'b0);
    apb_read(12'h024, 32'h0, 1'b0);
    apb_read(12'h2D4, 32'h0, 1'b0);
    apb_read(12'h2DC, 32'h0, 1'b0);
    apb_read(12'h2E0, 32'h0, 1'b0);
  end
endtask
