// Register block checker

module dmp_regs_checker
  import dmp_pkg::*;
  import dmp_regs_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic             [APB_ADDR_W-1:0] paddr,
    input logic             [APB_DATA_W-1:0] pwdata,
    input logic             [APB_DATA_W-1:0] prdata,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              init_regs_ready,
    input logic                              regs_sched_cmd_valid,
    input dmp_host_cmd_t                     regs_sched_cmd,
    input logic                              sched_regs_cmd_taken,
    input logic                              rmw_regs_result_valid,
    input dmp_host_result_t                  rmw_regs_result,
    input logic                              regs_queue_pop,
    input logic                              regs_units_count_clear,
    input logic                              cmd_busy_q,
    input logic                              cmd_start
);

  logic access_to_cmd_group;

  assign access_to_cmd_group = (paddr >= ADDR_CMD) && (paddr <= ADDR_CMD_CONFIG_FLAGS);

  // Master side of the protocol
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Completion only in an access phase, with no wait state
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Read data is driven only while a read completes
  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(prdata));

  // Command registers are locked while busy or before ready
  a_cmd_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pwrite && access_to_cmd_group && (cmd_busy_q || !init_regs_ready) |-> pslverr);

  a_cmd_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_start |-> pready && !pslverr && !cmd_busy_q && init_regs_ready);

  // Command handshake
  a_cmd_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_cmd_valid && !sched_regs_cmd_taken
      |=> regs_sched_cmd_valid && $stable(
      regs_sched_cmd
  ));

  a_valid_drops_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_regs_cmd_taken |=> !regs_sched_cmd_valid);

  a_valid_rises_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_sched_cmd_valid ##1 regs_sched_cmd_valid |-> $past(
      cmd_start
  ));

  a_taken_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_regs_cmd_taken |-> regs_sched_cmd_valid);

  a_valid_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_cmd_valid |-> cmd_busy_q);

  a_cmd_stable_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_busy_q && !rmw_regs_result_valid |=> $stable(
      regs_sched_cmd
  ));

  a_busy_until_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_busy_q && !rmw_regs_result_valid |=> cmd_busy_q);

  a_result_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_regs_result_valid |-> cmd_busy_q && !regs_sched_cmd_valid);

  a_result_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_regs_result_valid |-> rmw_regs_result.opcode == regs_sched_cmd.opcode);

  // Side-effect pulses come only from a completing write
  a_pop_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_queue_pop |-> pready && pwrite && !pslverr && (paddr == ADDR_QUEUE_POP));

  a_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_units_count_clear |-> pready && pwrite && !pslverr && (paddr == ADDR_CTRL));

endmodule

bind dmp_regs dmp_regs_checker u_regs_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .psel                  (psel),
    .penable               (penable),
    .pwrite                (pwrite),
    .paddr                 (paddr),
    .pwdata                (pwdata),
    .prdata                (prdata),
    .pready                (pready),
    .pslverr               (pslverr),
    .init_regs_ready       (init_regs_ready),
    .regs_sched_cmd_valid  (regs_sched_cmd_valid),
    .regs_sched_cmd        (regs_sched_cmd),
    .sched_regs_cmd_taken  (sched_regs_cmd_taken),
    .rmw_regs_result_valid (rmw_regs_result_valid),
    .rmw_regs_result       (rmw_regs_result),
    .regs_queue_pop        (regs_queue_pop),
    .regs_units_count_clear(regs_units_count_clear),
    .cmd_busy_q            (cmd_busy_q),
    .cmd_start             (cmd_start)
);
