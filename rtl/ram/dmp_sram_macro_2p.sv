// Two-port SRAM macro selection

module dmp_sram_macro_2p #(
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

  if ((DEPTH == 1024) && (WIDTH == 32)) begin : g_1024x32
    RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (write_enable),
        .A_WEN      (write_enable),
        .A_REN      (1'b0),
        .A_ADDR     (write_address),
        .A_DIN      (write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (),
        .A_BM       (write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (read_enable),
        .B_WEN      (1'b0),
        .B_REN      (read_enable),
        .B_ADDR     (read_address),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (read_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else if ((DEPTH == 1024) && (WIDTH == 16)) begin : g_1024x16
    RM_IHPSG13_2P_1024x16_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (write_enable),
        .A_WEN      (write_enable),
        .A_REN      (1'b0),
        .A_ADDR     (write_address),
        .A_DIN      (write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (),
        .A_BM       (write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (read_enable),
        .B_WEN      (1'b0),
        .B_REN      (read_enable),
        .B_ADDR     (read_address),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (read_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else begin : g_unsupported
    $error("no two-port SRAM macro for this depth and width");
  end

endmodule
