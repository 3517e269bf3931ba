// Slot determinism properties

module dmp_slot_properties
  import dmp_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_units_active,
    input logic          [    SUB_W-1:0] init_units_index,
    input logic                          init_sched_ready,
    input logic          [NUM_PORTS-1:0] parser_sched_valid_p2,
    input dmp_desc_t     [NUM_PORTS-1:0] parser_sched_desc_p2,
    input logic                          regs_sched_cmd_valid,
    input dmp_host_cmd_t                 regs_sched_cmd
);

  localparam int unsigned LAST_SLOT = SLOT_PERIOD - 1;
  localparam int unsigned MAX_WAIT = SLOT_PERIOD - 1;

  logic                                      sched_regs_cmd_taken;
  dmp_token_t                                sched_table_token_s0;
  logic                                      sched_table_init_active_s0;
  logic          [    SUB_W-1:0]             sched_table_init_index_s0;

  // Reference state, synchronous so that it stays independent of the design
  logic                                      started_q = 1'b0;
  logic                                      ready_q;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] spacing_q;
  logic                                      cmd_valid_q;
  logic                                      cmd_taken_q;
  dmp_host_cmd_t                             cmd_q;
  dmp_desc_t     [NUM_PORTS-1:0]             desc_last_q;
  logic                                      init_active_q;
  logic          [    SUB_W-1:0]             init_index_q;
  logic          [   SLOT_W-1:0]             expect_slot_q;
  logic          [NUM_PORTS-1:0]             expect_pending_q;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] expect_age_q;
  dmp_desc_t     [NUM_PORTS-1:0]             expect_desc_q;
  logic          [   SLOT_W-1:0]             host_wait_q;

  // Token expected at S0, one cycle after its slot
  logic                                      expect_valid_q;
  logic                                      expect_host_q;
  logic          [   PORT_W-1:0]             expect_port_q;
  logic          [   SLOT_W-1:0]             expect_wait_q;
  dmp_desc_t                                 expect_token_desc_q;

  logic                                      active;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] slot_distance;
  logic          [NUM_PORTS-1:0]             expect_leave;
  logic          [   PORT_W-1:0]             leave_port;
  logic          [   SLOT_W-1:0]             leave_wait;
  dmp_desc_t                                 leave_desc;
  logic                                      token_frame;

  dmp_slot_scheduler u_slot_scheduler (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .init_units_active         (init_units_active),
      .init_units_index          (init_units_index),
      .init_sched_ready          (init_sched_ready),
      .parser_sched_valid_p2     (parser_sched_valid_p2),
      .parser_sched_desc_p2      (parser_sched_desc_p2),
      .regs_sched_cmd_valid      (regs_sched_cmd_valid),
      .regs_sched_cmd            (regs_sched_cmd),
      .sched_regs_cmd_taken      (sched_regs_cmd_taken),
      .sched_table_token_s0      (sched_table_token_s0),
      .sched_table_init_active_s0(sched_table_init_active_s0),
      .sched_table_init_index_s0 (sched_table_init_index_s0)
  );

  // Track the environment
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      spacing_q     <= '1;
      cmd_valid_q   <= 1'b0;
      cmd_taken_q   <= 1'b0;
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else begin
      ready_q       <= init_sched_ready;
      cmd_valid_q   <= regs_sched_cmd_valid;
      cmd_taken_q   <= sched_regs_cmd_taken;
      init_active_q <= init_units_active;
      if (init_units_active) begin
        init_index_q <= init_units_index;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (parser_sched_valid_p2[port]) begin
          spacing_q[port] <= SLOT_W'(1);
        end else if (32'(spacing_q[port]) < SLOT_PERIOD) begin
          spacing_q[port] <= spacing_q[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    cmd_q       <= regs_sched_cmd;
    desc_last_q <= parser_sched_desc_p2;
  end

  // Count slots from the cycle ready rises
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_slot_q <= '0;
    end else if (init_sched_ready) begin
      expect_slot_q <= (32'(expect_slot_q) == LAST_SLOT) ? '0 : expect_slot_q + 1'b1;
    end
  end

  // Follow each descriptor from arrival to its slot
  always_comb begin
    leave_port = '0;
    leave_wait = '0;
    leave_desc = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_leave[port] = (expect_pending_q[port] || parser_sched_valid_p2[port])
          && (32'(expect_slot_q) == port);
      if (expect_leave[port]) begin
        leave_port = PORT_W'(port);
        leave_wait = expect_pending_q[port] ? expect_age_q[port] : '0;
        leave_desc = expect_pending_q[port] ? expect_desc_q[port] : parser_sched_desc_p2[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_pending_q <= '0;
      expect_age_q     <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (expect_leave[port]) begin
          expect_pending_q[port] <= 1'b0;
          expect_age_q[port]     <= '0;
        end else if (parser_sched_valid_p2[port]) begin
          expect_pending_q[port] <= 1'b1;
          expect_age_q[port]     <= SLOT_W'(1);
        end else if (expect_pending_q[port]) begin
          expect_age_q[port] <= expect_age_q[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (parser_sched_valid_p2[port]) begin
        expect_desc_q[port] <= parser_sched_desc_p2[port];
      end
    end
  end

  // Count host slots missed by a waiting command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (regs_sched_cmd_valid && !sched_regs_cmd_taken) begin
      host_wait_q <= host_wait_q + 1'b1;
    end else begin
      host_wait_q <= '0;
    end
  end

  // Delay the expected token by the scheduler register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_host_q  <= 1'b0;
      expect_port_q  <= '0;
      expect_wait_q  <= '0;
    end else begin
      expect_valid_q <= (|expect_leave) || sched_regs_cmd_taken;
      expect_host_q  <= sched_regs_cmd_taken;
      expect_port_q  <= leave_port;
      expect_wait_q  <= leave_wait;
    end
  end

  always_ff @(posedge clk) begin
    expect_token_desc_q <= leave_desc;
  end

  assign active = started_q && rst_n;
  assign token_frame = sched_table_token_s0.valid && !sched_table_token_s0.host;

  // Environment: reset first, ready rises once as the initialization pass ends, the tap rule,
  // descriptors held by the parser until the next one, and commands held until taken
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!init_sched_ready);
    end
    assume (init_units_active == !init_sched_ready);
    if (rst_n && ready_q) begin
      assume (init_sched_ready);
    end
    if (!init_sched_ready) begin
      assume (parser_sched_valid_p2 == '0);
      assume (!regs_sched_cmd_valid);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (parser_sched_valid_p2[port]) begin
        assume (32'(spacing_q[port]) >= TAP_MIN_SPACING);
      end
      if (started_q && !parser_sched_valid_p2[port]) begin
        assume (parser_sched_desc_p2[port] == desc_last_q[port]);
      end
    end
    if (rst_n && cmd_valid_q && !cmd_taken_q) begin
      assume (regs_sched_cmd_valid);
      assume (regs_sched_cmd == cmd_q);
    end
  end

  // A descriptor is taken in the first cycle of its slot and reaches S0 one cycle later,
  // unchanged, with its wait
  always_comb begin
    if (active) begin
      assert (sched_table_token_s0.valid == expect_valid_q);
      if (sched_table_token_s0.valid) begin
        assert (sched_table_token_s0.host == expect_host_q);
      end
      if (token_frame) begin
        assert (sched_table_token_s0.port == expect_port_q);
        assert (sched_table_token_s0.slot_wait == expect_wait_q);
        assert (sched_table_token_s0.desc == expect_token_desc_q);
        assert (32'(sched_table_token_s0.slot_wait) <= MAX_WAIT);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active && expect_pending_q[port]) begin
        assert (32'(expect_age_q[port]) <= MAX_WAIT);
      end
    end
  end

  // The host command is taken in slot 8 only, within one period, and reaches S0 one cycle later
  always_comb begin
    if (active) begin
      assert (32'(host_wait_q) <= MAX_WAIT);
      if (sched_regs_cmd_taken) begin
        assert (regs_sched_cmd_valid && (32'(expect_slot_q) == HOST_SLOT));
      end
      if (regs_sched_cmd_valid && (32'(expect_slot_q) == HOST_SLOT)) begin
        assert (sched_regs_cmd_taken);
      end
      if (sched_table_token_s0.valid && sched_table_token_s0.host) begin
        assert (sched_table_token_s0.cmd == cmd_q);
      end
    end
  end

  // The table sees the initialization pass from the same register, one cycle late
  always_comb begin
    if (active) begin
      assert (sched_table_init_active_s0 == init_active_q);
      assert (sched_table_init_index_s0 == init_index_q);
      if (sched_table_init_active_s0) begin
        assert (!sched_table_token_s0.valid);
      end
    end
  end

  // Reach the longest waits and a full load
  always_comb begin
    if (active) begin
      cover (token_frame && (sched_table_token_s0.slot_wait == '0));
      cover (token_frame && (32'(sched_table_token_s0.slot_wait) == MAX_WAIT));
      cover (sched_regs_cmd_taken && (32'(host_wait_q) == MAX_WAIT));
      cover (sched_regs_cmd_taken && (&parser_sched_valid_p2));
    end
  end

  // Distance from the current slot to each port slot
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot_distance[port] = SLOT_W'((32'(expect_slot_q) <= port) ? port - 32'(expect_slot_q)
          : port + SLOT_PERIOD - 32'(expect_slot_q));
    end
  end

  // Inductive strengthening, tying the reference to the design state
  always_comb begin
    if (active) begin
      assert (32'(expect_slot_q) <= LAST_SLOT);
      assert (u_slot_scheduler.slot_q == SLOT_PERIOD'(1) << expect_slot_q);
      assert (u_slot_scheduler.pending_valid_q == expect_pending_q);
      if (!ready_q) begin
        assert (expect_slot_q == '0);
        assert (expect_pending_q == '0);
        assert (host_wait_q == '0);
        assert (!expect_valid_q);
      end
      if (host_wait_q != '0) begin
        assert (cmd_valid_q && !cmd_taken_q);
        assert (host_wait_q <= expect_slot_q);
      end
      if (init_active_q) begin
        assert (!expect_valid_q);
      end
      if (expect_valid_q && expect_host_q) begin
        assert (32'(expect_slot_q) == 0);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active && expect_pending_q[port]) begin
        assert (expect_age_q[port] != '0);
        assert (32'(expect_age_q[port]) + 32'(slot_distance[port]) <= MAX_WAIT);
        assert (spacing_q[port] == expect_age_q[port]);
        assert (desc_last_q[port] == expect_desc_q[port]);
        assert (u_slot_scheduler.pending_wait_q[port] == expect_age_q[port]);
      end
    end
  end

endmodule
