// Single-port SRAM macro selection

module dmp_sram_macro_1p #(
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

  if ((DEPTH == 512) && (WIDTH == 64)) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if ((DEPTH == 512) && (WIDTH == 32)) begin : g_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if ((DEPTH == 512) && (WIDTH == 16)) begin : g_512x16
    RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if ((DEPTH == 1024) && (WIDTH == 64)) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if ((DEPTH == 1024) && (WIDTH == 32)) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if ((DEPTH == 1024) && (WIDTH == 16)) begin : g_1024x16
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if ((DEPTH == 1024) && (WIDTH == 8)) begin : g_1024x8
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (mem_enable),
        .A_WEN      (mem_write),
        .A_REN      (!mem_write),
        .A_ADDR     (mem_address),
        .A_DIN      (mem_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (mem_read_data),
        .A_BM       (mem_write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_unsupported
    $error("no single-port SRAM macro for this depth and width");
  end

endmodule
