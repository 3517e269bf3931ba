// Single-port SRAM macro tiling

module dmp_sram_tiles_1p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              mem_enable,
    input  logic              mem_write,
    input  logic [ADDR_W-1:0] mem_address,
    input  logic [ WIDTH-1:0] mem_write_data,
    input  logic [ WIDTH-1:0] mem_write_mask,
    output logic [ WIDTH-1:0] mem_read_data
);

  // Cover the remainder above the 64-bit tiles with the least waste
  localparam int unsigned WIDE_TILES = WIDTH / 64;
  localparam int unsigned REST_W = WIDTH % 64;
  localparam bit USE_64 = REST_W > 40;
  localparam bit USE_32 = (REST_W > 24) && (REST_W <= 40);
  localparam bit USE_16 = (REST_W > 8) && (REST_W <= 24);
  localparam bit USE_8 = ((REST_W > 0) && (REST_W <= 8)) || ((REST_W > 16) && (REST_W <= 24))
      || ((REST_W > 32) && (REST_W <= 40));
  localparam int unsigned OFFSET_32 = 64 * (WIDE_TILES + USE_64);
  localparam int unsigned OFFSET_16 = OFFSET_32 + 32 * USE_32;
  localparam int unsigned OFFSET_8 = OFFSET_16 + 16 * USE_16;
  localparam int unsigned PADDED_W = OFFSET_8 + 8 * USE_8;

  logic [PADDED_W-1:0] padded_write_data;
  logic [PADDED_W-1:0] padded_write_mask;
  logic [PADDED_W-1:0] padded_read_data;

  // Pad unused macro bits, which are never written
  assign padded_write_data = PADDED_W'(mem_write_data);
  assign padded_write_mask = PADDED_W'(mem_write_mask);
  assign mem_read_data = padded_read_data[WIDTH-1:0];

  for (genvar tile = 0; tile < WIDE_TILES + USE_64; tile++) begin : g_wide
    dmp_sram_macro_1p #(
        .DEPTH(DEPTH),
        .WIDTH(64)
    ) u_macro (
        .clk           (clk),
        .mem_enable    (mem_enable),
        .mem_write     (mem_write),
        .mem_address   (mem_address),
        .mem_write_data(padded_write_data[64*tile+:64]),
        .mem_write_mask(padded_write_mask[64*tile+:64]),
        .mem_read_data (padded_read_data[64*tile+:64])
    );
  end

  if (USE_32) begin : g_32
    dmp_sram_macro_1p #(
        .DEPTH(DEPTH),
        .WIDTH(32)
    ) u_macro (
        .clk           (clk),
        .mem_enable    (mem_enable),
        .mem_write     (mem_write),
        .mem_address   (mem_address),
        .mem_write_data(padded_write_data[OFFSET_32+:32]),
        .mem_write_mask(padded_write_mask[OFFSET_32+:32]),
        .mem_read_data (padded_read_data[OFFSET_32+:32])
    );
  end

  if (USE_16) begin : g_16
    dmp_sram_macro_1p #(
        .DEPTH(DEPTH),
        .WIDTH(16)
    ) u_macro (
        .clk           (clk),
        .mem_enable    (mem_enable),
        .mem_write     (mem_write),
        .mem_address   (mem_address),
        .mem_write_data(padded_write_data[OFFSET_16+:16]),
        .mem_write_mask(padded_write_mask[OFFSET_16+:16]),
        .mem_read_data (padded_read_data[OFFSET_16+:16])
    );
  end

  if (USE_8) begin : g_8
    dmp_sram_macro_1p #(
        .DEPTH(DEPTH),
        .WIDTH(8)
    ) u_macro (
        .clk           (clk),
        .mem_enable    (mem_enable),
        .mem_write     (mem_write),
        .mem_address   (mem_address),
        .mem_write_data(padded_write_data[OFFSET_8+:8]),
        .mem_write_mask(padded_write_mask[OFFSET_8+:8]),
        .mem_read_data (padded_read_data[OFFSET_8+:8])
    );
  end

endmodule
