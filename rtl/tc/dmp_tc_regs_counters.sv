// Per-port frame counters

module dmp_tc_regs_counters
  import dmp_tc_pkg::*;
#(
    localparam int unsigned NUM_EVENTS = $bits(dmp_tc_port_events_t)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  dmp_tc_port_events_t                               corrector_regs_events,
    input  logic                                              counters_clear,
    output logic                [NUM_EVENTS-1:0][COUNT_W-1:0] counters_count_q
);

  logic [NUM_EVENTS-1:0] event_pulse;

  // List the events in register order
  assign event_pulse = {
    corrector_regs_events.damaged,
    corrector_regs_events.reset_drop,
    corrector_regs_events.saturated,
    corrector_regs_events.unchanged,
    corrector_regs_events.corrected
  };

  // Count and wrap. A clear wins over an event in the same cycle.
  for (genvar index = 0; index < NUM_EVENTS; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counters_count_q[index] <= '0;
      end else if (counters_clear) begin
        counters_count_q[index] <= '0;
      end else if (event_pulse[index]) begin
        counters_count_q[index] <= counters_count_q[index] + COUNT_W'(1);
      end
    end
  end

endmodule
