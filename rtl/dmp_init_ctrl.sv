// Initialization pass and ready

module dmp_init_ctrl
  import dmp_pkg::*;
#(
    parameter int unsigned INIT_LENGTH = INIT_CYCLES
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             init_units_active,
    output logic [SUB_W-1:0] init_units_index,
    output logic             init_units_ready
);

  localparam int unsigned COUNT_BITS = $clog2(INIT_LENGTH + 1);

  logic [COUNT_BITS-1:0] init_count_q;
  logic                  init_last;

  assign init_last = init_count_q == COUNT_BITS'(INIT_LENGTH - 1);

  // Walk every index once, then raise ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count_q      <= '0;
      init_units_active <= 1'b1;
      init_units_ready  <= 1'b0;
    end else if (init_units_active) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_last) begin
        init_units_active <= 1'b0;
        init_units_ready  <= 1'b1;
      end
    end
  end

  assign init_units_index = SUB_W'(init_count_q);

endmodule
