// Slot scheduler

module dmp_slot_scheduler
  import dmp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          init_sched_ready,
    input  logic          [NUM_PORTS-1:0] parser_sched_valid_p2,
    input  dmp_desc_t     [NUM_PORTS-1:0] parser_sched_desc_p2,
    input  logic                          regs_sched_cmd_valid,
    input  dmp_host_cmd_t                 regs_sched_cmd,
    output logic                          sched_regs_cmd_taken,
    output dmp_token_t                    sched_table_token_s0
);

  localparam int unsigned DESC_W = $bits(dmp_desc_t);

  logic      [SLOT_PERIOD-1:0]             slot_q;
  logic      [  NUM_PORTS-1:0]             slot_port;
  logic                                    slot_host;
  logic      [     PORT_W-1:0]             slot_port_index;

  logic      [  NUM_PORTS-1:0]             pending_valid_q;
  logic      [  NUM_PORTS-1:0][SLOT_W-1:0] pending_wait_q;
  dmp_desc_t [  NUM_PORTS-1:0]             pending_desc_q;

  logic      [  NUM_PORTS-1:0]             port_store;
  logic      [  NUM_PORTS-1:0]             port_leave;
  logic      [  NUM_PORTS-1:0]             port_bypass;

  logic                                    frame_valid;
  logic      [     SLOT_W-1:0]             frame_wait;
  dmp_desc_t                               frame_desc;

  // One-hot slot counter, held at slot 0 until ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= SLOT_PERIOD'(1);
    end else if (init_sched_ready) begin
      slot_q <= {slot_q[SLOT_PERIOD-2:0], slot_q[SLOT_PERIOD-1]};
    end
  end

  // Decode slot owner
  always_comb begin
    slot_port       = slot_q[NUM_PORTS-1:0];
    slot_host       = slot_q[HOST_SLOT];
    slot_port_index = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot_port_index = slot_port_index | ({PORT_W{slot_port[port]}} & PORT_W'(port));
    end
  end

  // Route each port descriptor
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_bypass[port] = parser_sched_valid_p2[port] && slot_port[port];
      port_store[port]  = parser_sched_valid_p2[port] && !slot_port[port];
      port_leave[port]  = pending_valid_q[port] && slot_port[port];
    end
  end

  // Pending descriptor per port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      pending_wait_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_store[port]) begin
          pending_valid_q[port] <= 1'b1;
          pending_wait_q[port]  <= SLOT_W'(1);
        end else if (port_leave[port]) begin
          pending_valid_q[port] <= 1'b0;
          pending_wait_q[port]  <= '0;
        end else if (pending_valid_q[port]) begin
          pending_wait_q[port] <= pending_wait_q[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_store[port]) begin
        pending_desc_q[port] <= parser_sched_desc_p2[port];
      end
    end
  end

  // Take the host command in its own slot
  assign sched_regs_cmd_taken = init_sched_ready && slot_host && regs_sched_cmd_valid;

  // Slot mux, an and-or over the one-hot slot
  always_comb begin
    frame_valid = |(port_bypass | port_leave);
    frame_wait  = '0;
    frame_desc  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      frame_wait = frame_wait | ({SLOT_W{port_leave[port]}} & pending_wait_q[port]);
      frame_desc = frame_desc | ({DESC_W{port_bypass[port]}} & parser_sched_desc_p2[port])
          | ({DESC_W{port_leave[port]}} & pending_desc_q[port]);
    end
  end

  // Build the S0 token, with the command passed ungated to keep the key hash short
  always_comb begin
    sched_table_token_s0           = '0;
    sched_table_token_s0.valid     = sched_regs_cmd_taken || frame_valid;
    sched_table_token_s0.host      = sched_regs_cmd_taken;
    sched_table_token_s0.port      = frame_valid ? slot_port_index : '0;
    sched_table_token_s0.slot_wait = frame_wait;
    sched_table_token_s0.desc      = frame_desc;
    sched_table_token_s0.cmd       = regs_sched_cmd;
  end

endmodule
