// Single-port RAM wrapper

module dmp_ram_1p #(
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

`ifdef DMP_SRAM_MACROS

  // Tile the word over the PDK macros
  dmp_sram_tiles_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tiles (
      .clk           (clk),
      .mem_enable    (mem_enable),
      .mem_write     (mem_write),
      .mem_address   (mem_address),
      .mem_write_data(mem_write_data),
      .mem_write_mask(mem_write_mask),
      .mem_read_data (mem_read_data)
  );

`else

  logic [WIDTH-1:0] memory_array[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  // Write with bit mask, read one cycle later
  always_ff @(posedge clk) begin
    if (mem_enable && mem_write) begin
      memory_array[mem_address] <= (memory_array[mem_address] & ~mem_write_mask)
          | (mem_write_data & mem_write_mask);
    end
    if (mem_enable && !mem_write) begin
      read_data_q <= memory_array[mem_address];
    end
  end

  assign mem_read_data = read_data_q;

`endif

endmodule
