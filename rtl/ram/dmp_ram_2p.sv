// Two-port RAM wrapper

module dmp_ram_2p #(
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

`ifdef DMP_SRAM_MACROS

  // Tile the word over the PDK macros
  dmp_sram_tiles_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tiles (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .write_mask   (write_mask),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

`else

  logic [WIDTH-1:0] memory_array[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  // Write port A
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory_array[write_address] <= (memory_array[write_address] & ~write_mask)
          | (write_data & write_mask);
    end
  end

  // Read port B, corrupted on a same-word write because the macro has no collision logic
  always_ff @(posedge clk) begin
    if (read_enable) begin
      if (write_enable && (write_address == read_address)) begin
        read_data_q <= ~memory_array[read_address];
      end else begin
        read_data_q <= memory_array[read_address];
      end
    end
  end

  assign read_data = read_data_q;

`endif

endmodule
