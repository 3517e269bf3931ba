// Slot determinism properties

module dmp_slot_properties
  import dmp_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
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

  // Reference state, synchronous so that it stays independent of the design
  logic                                      started_q = 1'b0;
  logic                                      ready_q;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] spacing_q;
  logic                                      cmd_valid_q;
  logic                                      cmd_taken_q;
  dmp_host_cmd_t                             cmd_q;
  logic          [   SLOT_W-1:0]             expect_slot_q;
  logic          [NUM_PORTS-1:0]             expect_pending_q;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] expect_age_q;
  dmp_desc_t     [NUM_PORTS-1:0]             expect_desc_q;
  logic          [   SLOT_W-1:0]             host_wait_q;

  logic                                      active;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] slot_distance;
  logic          [NUM_PORTS-1:0]             expect_leave;
  logic                                      token_frame;
  logic          [   PORT_W-1:0]             token_port;
  logic                                      token_from_pending;
  logic                                      token_from_parser;

  dmp_slot_scheduler u_slot_scheduler (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_sched_ready     (init_sched_ready),
      .parser_sched_valid_p2(parser_sched_valid_p2),
      .parser_sched_desc_p2 (parser_sched_desc_p2),
      .regs_sched_cmd_valid (regs_sched_cmd_valid),
      .regs_sched_cmd       (regs_sched_cmd),
      .sched_regs_cmd_taken (sched_regs_cmd_taken),
      .sched_table_token_s0 (sched_table_token_s0)
  );

  // Track the environment
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      spacing_q   <= '1;
      cmd_valid_q <= 1'b0;
      cmd_taken_q <= 1'b0;
    end else begin
      ready_q     <= init_sched_ready;
      cmd_valid_q <= regs_sched_cmd_valid;
      cmd_taken_q <= sched_regs_cmd_taken;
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
    cmd_q <= regs_sched_cmd;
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
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_leave[port] = (expect_pending_q[port] || parser_sched_valid_p2[port])
          && (32'(expect_slot_q) == port);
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

  // Decode the token against the reference
  always_comb begin
    active = started_q && rst_n;
    token_frame = sched_table_token_s0.valid && !sched_table_token_s0.host;
    token_port = sched_table_token_s0.port;
    token_from_pending = expect_pending_q[token_port]
        && (sched_table_token_s0.slot_wait == expect_age_q[token_port])
        && (sched_table_token_s0.desc == expect_desc_q[token_port]);
    token_from_parser = !expect_pending_q[token_port] && parser_sched_valid_p2[token_port]
        && (sched_table_token_s0.slot_wait == '0)
        && (sched_table_token_s0.desc == parser_sched_desc_p2[token_port]);
  end

  // Environment: reset first, ready rises once, the tap rule, commands held until taken
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!init_sched_ready);
    end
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
    end
    if (rst_n && cmd_valid_q && !cmd_taken_q) begin
      assume (regs_sched_cmd_valid);
      assume (regs_sched_cmd == cmd_q);
    end
  end

  // A descriptor leaves in the first cycle of its slot, unchanged, with its wait
  always_comb begin
    if (active && token_frame) begin
      assert (32'(expect_slot_q) == 32'(token_port));
      assert (token_from_pending || token_from_parser);
      assert (32'(sched_table_token_s0.slot_wait) <= MAX_WAIT);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active && expect_leave[port]) begin
        assert (token_frame && (32'(token_port) == port));
      end
      if (active && expect_pending_q[port]) begin
        assert (32'(expect_age_q[port]) <= MAX_WAIT);
      end
    end
  end

  // The host command enters in slot 8 only, within one period
  always_comb begin
    if (active) begin
      assert (sched_regs_cmd_taken == (sched_table_token_s0.valid && sched_table_token_s0.host));
      assert (32'(host_wait_q) <= MAX_WAIT);
      if (sched_regs_cmd_taken) begin
        assert (regs_sched_cmd_valid && (32'(expect_slot_q) == HOST_SLOT));
        assert (sched_table_token_s0.cmd == regs_sched_cmd);
      end
      if (regs_sched_cmd_valid && (32'(expect_slot_q) == HOST_SLOT)) begin
        assert (sched_regs_cmd_taken);
      end
      if (!(|expect_leave) && !sched_regs_cmd_taken) begin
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
      end
      if (host_wait_q != '0) begin
        assert (cmd_valid_q && !cmd_taken_q);
        assert (host_wait_q <= expect_slot_q);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (active && expect_pending_q[port]) begin
        assert (expect_age_q[port] != '0);
        assert (32'(expect_age_q[port]) + 32'(slot_distance[port]) <= MAX_WAIT);
        assert (spacing_q[port] == expect_age_q[port]);
        assert (u_slot_scheduler.pending_wait_q[port] == expect_age_q[port]);
        assert (u_slot_scheduler.pending_desc_q[port] == expect_desc_q[port]);
      end
    end
  end

endmodule
