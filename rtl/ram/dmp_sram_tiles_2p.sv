// Two-port SRAM macro tiling

module dmp_sram_tiles_2p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ WIDTH-1:0] write_mask,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  // Use 32-bit tiles and one 16-bit tile for a short remainder
  localparam int unsigned WIDE_TILES = WIDTH / 32;
  localparam int unsigned REST_W = WIDTH % 32;
  localparam bit USE_32 = REST_W > 16;
  localparam bit USE_16 = (REST_W > 0) && (REST_W <= 16);
  localparam int unsigned OFFSET_16 = 32 * (WIDE_TILES + USE_32);
  localparam int unsigned PADDED_W = OFFSET_16 + 16 * USE_16;

  logic [PADDED_W-1:0] padded_write_data;
  logic [PADDED_W-1:0] padded_write_mask;
  logic [PADDED_W-1:0] padded_read_data;

  assign padded_write_data = PADDED_W'(write_data);
  assign padded_write_mask = PADDED_W'(write_mask);
  assign read_data = padded_read_data[WIDTH-1:0];

  for (genvar tile = 0; tile < WIDE_TILES + USE_32; tile++) begin : g_wide
    dmp_sram_macro_2p #(
        .DEPTH(DEPTH),
        .WIDTH(32)
    ) u_macro (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (padded_write_data[32*tile+:32]),
        .write_mask   (padded_write_mask[32*tile+:32]),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (padded_read_data[32*tile+:32])
    );
  end

  if (USE_16) begin : g_16
    dmp_sram_macro_2p #(
        .DEPTH(DEPTH),
        .WIDTH(16)
    ) u_macro (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (padded_write_data[OFFSET_16+:16]),
        .write_mask   (padded_write_mask[OFFSET_16+:16]),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (padded_read_data[OFFSET_16+:16])
    );
  end

endmodule
