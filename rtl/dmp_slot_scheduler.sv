// Slot scheduler

module dmp_slot_scheduler
  import dmp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          init_units_active,
    input  logic          [    SUB_W-1:0] init_units_index,
    input  logic                          init_sched_ready,
    input  logic          [NUM_PORTS-1:0] parser_sched_valid_p2,
    input  dmp_desc_t     [NUM_PORTS-1:0] parser_sched_desc_p2,
    input  logic                          regs_sched_cmd_valid,
    input  dmp_host_cmd_t                 regs_sched_cmd,
    output logic                          sched_regs_cmd_taken,
    output dmp_token_t                    sched_table_token_s0,
    output logic                          sched_table_init_active_s0,
    output logic          [    SUB_W-1:0] sched_table_init_index_s0
);

  localparam int unsigned DESC_W = $bits(dmp_desc_t);

  logic          [SLOT_PERIOD-1:0]             slot_q;
  logic          [  NUM_PORTS-1:0]             slot_port;
  logic                                        slot_port_any;
  logic                                        slot_host;
  logic          [     PORT_W-1:0]             slot_port_index;

  logic          [  NUM_PORTS-1:0]             pending_valid_q;
  logic          [  NUM_PORTS-1:0][SLOT_W-1:0] pending_wait_q;
  logic          [  NUM_PORTS-1:0]             port_wait;
  logic          [  NUM_PORTS-1:0]             port_take;

  logic                                        frame_valid;
  logic          [     SLOT_W-1:0]             frame_wait;
  dmp_desc_t                                   frame_desc;

  logic                                        token_valid_q;
  logic                                        token_host_q;
  logic          [     PORT_W-1:0]             token_port_q;
  logic          [     SLOT_W-1:0]             token_wait_q;
  dmp_desc_t                                   token_desc_q;
  dmp_host_cmd_t                               token_cmd_q;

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
    slot_port_any   = |slot_port;
    slot_host       = slot_q[HOST_SLOT];
    slot_port_index = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot_port_index = slot_port_index | ({PORT_W{slot_port[port]}} & PORT_W'(port));
    end
  end

  // Take a descriptor in its slot, or count its wait
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_take[port] = (parser_sched_valid_p2[port] || pending_valid_q[port]) && slot_port[port];
      port_wait[port] = parser_sched_valid_p2[port] && !slot_port[port];
    end
  end

  // Waiting descriptors stay in the parser, so only their wait is kept here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      pending_wait_q  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_wait[port]) begin
          pending_valid_q[port] <= 1'b1;
          pending_wait_q[port]  <= SLOT_W'(1);
        end else if (port_take[port]) begin
          pending_valid_q[port] <= 1'b0;
          pending_wait_q[port]  <= '0;
        end else if (pending_valid_q[port]) begin
          pending_wait_q[port] <= pending_wait_q[port] + 1'b1;
        end
      end
    end
  end

  // Take the host command in its own slot
  assign sched_regs_cmd_taken = init_sched_ready && slot_host && regs_sched_cmd_valid;

  // Slot mux, an and-or over the one-hot slot
  always_comb begin
    frame_valid = |port_take;
    frame_wait  = '0;
    frame_desc  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      frame_wait = frame_wait | ({SLOT_W{port_take[port] && pending_valid_q[port]}}
          & pending_wait_q[port]);
      frame_desc = frame_desc | ({DESC_W{slot_port[port]}} & parser_sched_desc_p2[port]);
    end
  end

  // Register the S0 token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_host_q  <= 1'b0;
      token_port_q  <= '0;
      token_wait_q  <= '0;
    end else begin
      token_valid_q <= sched_regs_cmd_taken || frame_valid;
      token_host_q  <= sched_regs_cmd_taken;
      token_port_q  <= frame_valid ? slot_port_index : '0;
      token_wait_q  <= frame_wait;
    end
  end

  // Load the descriptor in port slots and the command in the host slot, whether or not a token
  // is taken, so that neither enable waits for a valid from another unit.
  always_ff @(posedge clk) begin
    if (slot_port_any) begin
      token_desc_q <= frame_desc;
    end
    if (slot_host) begin
      token_cmd_q <= regs_sched_cmd;
    end
  end

  always_comb begin
    sched_table_token_s0           = '0;
    sched_table_token_s0.valid     = token_valid_q;
    sched_table_token_s0.host      = token_host_q;
    sched_table_token_s0.port      = token_port_q;
    sched_table_token_s0.slot_wait = token_wait_q;
    sched_table_token_s0.desc      = token_desc_q;
    sched_table_token_s0.cmd       = token_cmd_q;
  end

  // Register the initialization pass for the table with the token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_table_init_active_s0 <= 1'b1;
      sched_table_init_index_s0  <= '0;
    end else begin
      sched_table_init_active_s0 <= init_units_active;
      if (init_units_active) begin
        sched_table_init_index_s0 <= init_units_index;
      end
    end
  end

endmodule
