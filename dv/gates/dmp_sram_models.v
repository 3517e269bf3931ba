// SRAM macro models for netlist runs

`timescale 1ns / 10ps

module dmp_gates_sram #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 32,
    parameter ADDR_W = 10
) (
    input                   a_clk,
    input                   a_enable,
    input                   a_write,
    input                   a_read,
    input      [ADDR_W-1:0] a_address,
    input      [ WIDTH-1:0] a_write_data,
    input      [ WIDTH-1:0] a_write_mask,
    output reg [ WIDTH-1:0] a_read_data,

    input                   b_clk,
    input                   b_enable,
    input                   b_write,
    input                   b_read,
    input      [ADDR_W-1:0] b_address,
    input      [ WIDTH-1:0] b_write_data,
    input      [ WIDTH-1:0] b_write_mask,
    output reg [ WIDTH-1:0] b_read_data
);

  // No reset, so every word starts unknown
  reg     [WIDTH-1:0] memory[0:DEPTH-1];
  integer             index;

  wire    [WIDTH-1:0] a_merged = (memory[a_address] & ~a_write_mask) | (a_write_data & a_write_mask);
  wire    [WIDTH-1:0] b_merged = (memory[b_address] & ~b_write_mask) | (b_write_data & b_write_mask);

  // Port A
  always @(posedge a_clk) begin
`ifndef VERILATOR
    if (a_enable !== 1'b0 && ^{a_enable, a_write, a_read, a_address} === 1'bx) begin
      // Spoil the word, or the whole array, on an unknown enable or address
      if (a_read !== 1'b0) a_read_data <= {WIDTH{1'bx}};
      if (a_write !== 1'b0 && ^a_address === 1'bx) begin
        for (index = 0; index < DEPTH; index = index + 1) memory[index] <= {WIDTH{1'bx}};
      end else if (a_write !== 1'b0) begin
        memory[a_address] <= {WIDTH{1'bx}};
      end
    end else
`endif
    if (a_enable && a_write) begin
      memory[a_address] <= a_merged;
      if (a_read) a_read_data <= a_merged;
    end else if (a_enable && a_read) begin
      a_read_data <= memory[a_address];
    end
  end

  // Port B
  always @(posedge b_clk) begin
`ifndef VERILATOR
    if (b_enable !== 1'b0 && ^{b_enable, b_write, b_read, b_address} === 1'bx) begin
      if (b_read !== 1'b0) b_read_data <= {WIDTH{1'bx}};
      if (b_write !== 1'b0 && ^b_address === 1'bx) begin
        for (index = 0; index < DEPTH; index = index + 1) memory[index] <= {WIDTH{1'bx}};
      end else if (b_write !== 1'b0) begin
        memory[b_address] <= {WIDTH{1'bx}};
      end
    end else
`endif
    if (b_enable && b_write) begin
      memory[b_address] <= b_merged;
      if (b_read) b_read_data <= b_merged;
    end else if (b_enable && b_read) begin
      b_read_data <= memory[b_address];
    end
  end

endmodule

// Macro shells with the port lists of the PDK models
// verilator lint_off UNUSEDSIGNAL
`define DMP_GATES_SRAM_1P(name, depth, width, address_width) \
module name ( \
    input                      A_CLK, \
    input                      A_MEN, \
    input                      A_WEN, \
    input                      A_REN, \
    input  [address_width-1:0] A_ADDR, \
    input  [width-1:0]         A_DIN, \
    input                      A_DLY, \
    output [width-1:0]         A_DOUT, \
    input  [width-1:0]         A_BM, \
    input                      A_BIST_CLK, \
    input                      A_BIST_EN, \
    input                      A_BIST_MEN, \
    input                      A_BIST_WEN, \
    input                      A_BIST_REN, \
    input  [address_width-1:0] A_BIST_ADDR, \
    input  [width-1:0]         A_BIST_DIN, \
    input  [width-1:0]         A_BIST_BM \
); \
  dmp_gates_sram #( \
      .DEPTH (depth), \
      .WIDTH (width), \
      .ADDR_W(address_width) \
  ) u_array ( \
      .a_clk       (A_CLK), \
      .a_enable    (A_MEN), \
      .a_write     (A_WEN), \
      .a_read      (A_REN), \
      .a_address   (A_ADDR), \
      .a_write_data(A_DIN), \
      .a_write_mask(A_BM), \
      .a_read_data (A_DOUT), \
      .b_clk       (1'b0), \
      .b_enable    (1'b0), \
      .b_write     (1'b0), \
      .b_read      (1'b0), \
      .b_address   ({address_width{1'b0}}), \
      .b_write_data({width{1'b0}}), \
      .b_write_mask({width{1'b0}}), \
      .b_read_data () \
  ); \
endmodule

`define DMP_GATES_SRAM_2P(name, depth, width, address_width) \
module name ( \
    input                      A_CLK, \
    input                      A_MEN, \
    input                      A_WEN, \
    input                      A_REN, \
    input  [address_width-1:0] A_ADDR, \
    input  [width-1:0]         A_DIN, \
    input                      A_DLY, \
    output [width-1:0]         A_DOUT, \
    input  [width-1:0]         A_BM, \
    input                      A_BIST_CLK, \
    input                      A_BIST_EN, \
    input                      A_BIST_MEN, \
    input                      A_BIST_WEN, \
    input                      A_BIST_REN, \
    input  [address_width-1:0] A_BIST_ADDR, \
    input  [width-1:0]         A_BIST_DIN, \
    input  [width-1:0]         A_BIST_BM, \
    input                      B_CLK, \
    input                      B_MEN, \
    input                      B_WEN, \
    input                      B_REN, \
    input  [address_width-1:0] B_ADDR, \
    input  [width-1:0]         B_DIN, \
    input                      B_DLY, \
    output [width-1:0]         B_DOUT, \
    input  [width-1:0]         B_BM, \
    input                      B_BIST_CLK, \
    input                      B_BIST_EN, \
    input                      B_BIST_MEN, \
    input                      B_BIST_WEN, \
    input                      B_BIST_REN, \
    input  [address_width-1:0] B_BIST_ADDR, \
    input  [width-1:0]         B_BIST_DIN, \
    input  [width-1:0]         B_BIST_BM \
); \
  dmp_gates_sram #( \
      .DEPTH (depth), \
      .WIDTH (width), \
      .ADDR_W(address_width) \
  ) u_array ( \
      .a_clk       (A_CLK), \
      .a_enable    (A_MEN), \
      .a_write     (A_WEN), \
      .a_read      (A_REN), \
      .a_address   (A_ADDR), \
      .a_write_data(A_DIN), \
      .a_write_mask(A_BM), \
      .a_read_data (A_DOUT), \
      .b_clk       (B_CLK), \
      .b_enable    (B_MEN), \
      .b_write     (B_WEN), \
      .b_read      (B_REN), \
      .b_address   (B_ADDR), \
      .b_write_data(B_DIN), \
      .b_write_mask(B_BM), \
      .b_read_data (B_DOUT) \
  ); \
endmodule

// Macros of the layout flow configuration
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist, 512, 64, 9)
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist, 512, 32, 9)
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist, 512, 16, 9)
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64, 10)
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist, 1024, 32, 10)
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16, 10)
`DMP_GATES_SRAM_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist, 1024, 8, 10)
`DMP_GATES_SRAM_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist, 1024, 32, 10)
`DMP_GATES_SRAM_2P(RM_IHPSG13_2P_1024x16_c2_bm_bist, 1024, 16, 10)

// verilator lint_on UNUSEDSIGNAL
