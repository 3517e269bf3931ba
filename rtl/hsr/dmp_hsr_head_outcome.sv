// Head token outcome per ring port and frame parity

module dmp_hsr_head_outcome
  import dmp_hsr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head token decision
    input logic outcome_write,
    input logic write_port_b,
    input logic write_parity,
    input logic write_decided,
    input logic write_set_seen,
    input logic write_set_sent,

    // End token lookup
    input  logic read_port_b,
    input  logic read_parity,
    output logic read_decided,
    output logic read_set_seen,
    output logic read_set_sent
);

  localparam int unsigned SLOTS = 2 * NUM_RING;

  typedef struct packed {
    logic decided;
    logic set_seen;
    logic set_sent;
  } outcome_t;

  outcome_t                     outcome_q   [SLOTS];
  outcome_t                     write_value;
  outcome_t                     read_value;
  logic     [$clog2(SLOTS)-1:0] write_index;
  logic     [$clog2(SLOTS)-1:0] read_index;

  assign write_index          = {write_port_b, write_parity};
  assign read_index           = {read_port_b, read_parity};
  assign write_value.decided  = write_decided;
  assign write_value.set_seen = write_set_seen;
  assign write_value.set_sent = write_set_sent;

  // Store one outcome per port and parity
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outcome_q[slot] <= '0;
      end else if (outcome_write && write_index == slot) begin
        outcome_q[slot] <= write_value;
      end
    end
  end

  assign read_value    = outcome_q[read_index];
  assign read_decided  = read_value.decided;
  assign read_set_seen = read_value.set_seen;
  assign read_set_sent = read_value.set_sent;

endmodule
