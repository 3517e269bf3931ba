// Slot scheduler checker

module dmp_slot_scheduler_checker
  import dmp_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        init_units_active,
    input logic          [      SUB_W-1:0]             init_units_index,
    input logic                                        init_sched_ready,
    input logic          [  NUM_PORTS-1:0]             parser_sched_valid_p2,
    input dmp_desc_t     [  NUM_PORTS-1:0]             parser_sched_desc_p2,
    input logic                                        regs_sched_cmd_valid,
    input dmp_host_cmd_t                               regs_sched_cmd,
    input logic                                        sched_regs_cmd_taken,
    input dmp_token_t                                  sched_table_token_s0,
    input logic                                        sched_table_init_active_s0,
    input logic          [      SUB_W-1:0]             sched_table_init_index_s0,
    input logic          [SLOT_PERIOD-1:0]             slot_q,
    input logic          [  NUM_PORTS-1:0]             pending_valid_q,
    input logic          [  NUM_PORTS-1:0][SLOT_W-1:0] pending_wait_q
);

  localparam int unsigned LAST_SLOT = SLOT_PERIOD - 1;
  localparam int unsigned MAX_WAIT = SLOT_PERIOD - 1;

  logic          [   SLOT_W-1:0]             expect_slot_q;
  logic          [NUM_PORTS-1:0]             expect_pending_q;
  logic          [NUM_PORTS-1:0][SLOT_W-1:0] expect_age_q;
  dmp_desc_t     [NUM_PORTS-1:0]             expect_desc_q;
  logic          [   SLOT_W-1:0]             host_wait_q;

  logic          [NUM_PORTS-1:0]             expect_leave;
  logic          [   PORT_W-1:0]             leave_port;
  logic          [   SLOT_W-1:0]             leave_wait;
  dmp_desc_t                                 leave_desc;

  // Token expected at S0, one cycle after its slot
  logic                                      expect_valid_q;
  logic                                      expect_host_q;
  logic          [   PORT_W-1:0]             expect_port_q;
  logic          [   SLOT_W-1:0]             expect_wait_q;
  dmp_desc_t                                 expect_token_desc_q;
  dmp_host_cmd_t                             expect_cmd_q;
  logic                                      token_frame;
  logic                                      token_host;

  // Count slots from the cycle ready rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_slot_q <= '0;
    end else if (init_sched_ready) begin
      expect_slot_q <= (32'(expect_slot_q) == LAST_SLOT) ? '0 : expect_slot_q + 1'b1;
    end
  end

  // Follow each port descriptor from arrival to its slot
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

  always_ff @(posedge clk or negedge rst_n) begin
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (regs_sched_cmd_valid && !sched_regs_cmd_taken) begin
      host_wait_q <= host_wait_q + 1'b1;
    end else begin
      host_wait_q <= '0;
    end
  end

  // Delay the expected token by the scheduler register
  always_ff @(posedge clk or negedge rst_n) begin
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
    expect_cmd_q        <= regs_sched_cmd;
  end

  assign token_frame = sched_table_token_s0.valid && !sched_table_token_s0.host;
  assign token_host  = sched_table_token_s0.valid && sched_table_token_s0.host;

  // Frames arrive only after ready
  assert property (@(posedge clk) disable iff (!rst_n) !init_sched_ready |-> !(|parser_sched_valid_p2));

  // The parser holds each descriptor until its slot, and the tap rule keeps the wait free
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        expect_pending_q[port] |-> parser_sched_desc_p2[port] == expect_desc_q[port]);
    assert property (@(posedge clk) disable iff (!rst_n)
        parser_sched_valid_p2[port] |-> !pending_valid_q[port]);
  end

  // Design state follows the reference
  assert property (@(posedge clk) disable iff (!rst_n) slot_q == SLOT_PERIOD'(1) << expect_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_q == expect_pending_q);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_state
    assert property (@(posedge clk) disable iff (!rst_n)
        expect_pending_q[port] |-> (pending_wait_q[port] == expect_age_q[port])
            && (32'(expect_age_q[port]) <= MAX_WAIT));
  end

  // Every slot that takes a token gives it to S0 in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) sched_table_token_s0.valid == expect_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_token_s0.valid |-> sched_table_token_s0.host == expect_host_q);

  // Frame tokens carry the descriptor as it arrived, their port and the wait they spent
  assert property (@(posedge clk) disable iff (!rst_n)
      token_frame |-> (sched_table_token_s0.port == expect_port_q)
          && (sched_table_token_s0.slot_wait == expect_wait_q)
          && (sched_table_token_s0.desc == expect_token_desc_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      token_frame |-> 32'(sched_table_token_s0.slot_wait) <= MAX_WAIT);

  // Host commands are taken in slot 8 only, within one period
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_regs_cmd_taken |-> regs_sched_cmd_valid && (32'(expect_slot_q) == HOST_SLOT));
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_cmd_valid && (32'(expect_slot_q) == HOST_SLOT) |-> sched_regs_cmd_taken);
  assert property (@(posedge clk) disable iff (!rst_n)
      token_host |-> sched_table_token_s0.cmd == expect_cmd_q);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(host_wait_q) <= MAX_WAIT);

  // The table sees the initialization pass one cycle late
  assert property (@(posedge clk) disable iff (!rst_n) sched_table_init_active_s0 == $past(
      init_units_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_init_active_s0 |-> sched_table_init_index_s0 == $past(
      init_units_index
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_table_init_active_s0 |-> !sched_table_token_s0.valid);

endmodule

bind dmp_slot_scheduler dmp_slot_scheduler_checker u_slot_scheduler_checker (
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
    .sched_table_init_index_s0 (sched_table_init_index_s0),
    .slot_q                    (slot_q),
    .pending_valid_q           (pending_valid_q),
    .pending_wait_q            (pending_wait_q)
);
