// Transparent-clock register block checker

module dmp_tc_regs_checker
  import dmp_tc_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic                [APB_ADDR_W-1:0] paddr,
    input logic                [APB_DATA_W-1:0] pwdata,
    input logic                [APB_DATA_W-1:0] prdata,
    input logic                                 pready,
    input logic                                 pslverr,
    input logic                                 irq,
    input dmp_tc_config_t                       regs_units_config,
    input dmp_tc_port_config_t [ NUM_PORTS-1:0] regs_units_port_config,
    input logic                [APB_DATA_W-1:0] regs_step_min,
    input logic                [APB_DATA_W-1:0] regs_step_max,
    input logic                                 step_regs_detected_q,
    input logic                                 regs_queue_pop,
    input logic                [   LEVEL_W-1:0] queue_regs_level,
    input logic                                 queue_regs_head_valid,
    input logic                                 queue_regs_drop,
    input logic                                 write_enable,
    input logic                                 counters_clear,
    input logic                [   COUNT_W-1:0] step_count_q,
    input logic                [   COUNT_W-1:0] drop_count_q,
    input logic                [   LEVEL_W-1:0] threshold_q,
    input logic                [     INT_W-1:0] int_mask_q,
    input logic                [     INT_W-1:0] int_status,
    input logic                [     INT_W-1:0] irq_status,
    input logic                [     INT_W-1:1] int_set,
    input logic                [     INT_W-1:1] int_clear
);

  // Completion
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0);

  a_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enable == (pready && pwrite && !pslverr));

  // Commands come only from a clean write to COMMAND
  a_pop_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_queue_pop |-> write_enable && (paddr == REG_COMMAND) && pwdata[COMMAND_CAPTURE_POP]);

  // A pop needs a head that a read with the same access phase would show
  a_pop_readable :
  assert property (@(posedge clk) disable iff (!rst_n) regs_queue_pop |-> $past(
      queue_regs_head_valid
  ));

  a_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      counters_clear |-> write_enable && (paddr == REG_COMMAND)
          && pwdata[COMMAND_CLEAR_COUNTERS]);

  // A refused access changes no configuration
  a_error_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |=> $stable(
      regs_units_config
  ) && $stable(
      regs_units_port_config
  ) && $stable(
      regs_step_min
  ) && $stable(
      regs_step_max
  ) && $stable(
      threshold_q
  ) && $stable(
      int_mask_q
  ));

  a_error_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> !regs_queue_pop && !counters_clear);

  // Counters count their pulses, and a clear wins
  a_step_count :
  assert property (@(posedge clk) disable iff (!rst_n) step_count_q == ($past(
      counters_clear
  ) ? '0 : $past(
      step_count_q
  ) + COUNT_W'($past(
      step_regs_detected_q
  ))));

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count_q == ($past(
      counters_clear
  ) ? '0 : $past(
      drop_count_q
  ) + COUNT_W'($past(
      queue_regs_drop
  ))));

  // Sticky bits fall only by a clear without a new event
  for (genvar bit_index = 1; bit_index < INT_W; bit_index++) begin : g_sticky
    a_sticky_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        int_set[bit_index] |=> int_status[bit_index]);

    a_sticky_fall :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        int_status[bit_index]
    ) |-> $past(
        int_clear[bit_index]
    ));
  end

  // Level bit and line
  a_level_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_status[INT_CAPTURE_LEVEL] == ((threshold_q != '0) && (queue_regs_level >= threshold_q)));

  // The level bit behind irq takes the level of the cycle before, less its pop
  a_irq_level_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_status[INT_CAPTURE_LEVEL] == ((threshold_q != '0)
          && (($past(
      queue_regs_level
  ) - LEVEL_W'($past(
      regs_queue_pop && queue_regs_head_valid
  ))) >= threshold_q)));

  // The sticky bits behind irq are those of the cycle before, less a clear in it
  a_irq_sticky_bits :
  assert property (@(posedge clk) disable iff (!rst_n) irq_status[INT_W-1:1] == $past(
      int_status[INT_W-1:1] & ~int_clear
  ));

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      (irq_status & int_mask_q) != '0
  ));

endmodule

bind dmp_tc_regs dmp_tc_regs_checker u_checker (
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
    .irq                   (irq),
    .regs_units_config     (regs_units_config),
    .regs_units_port_config(regs_units_port_config),
    .regs_step_min         (regs_step_min),
    .regs_step_max         (regs_step_max),
    .step_regs_detected_q  (step_regs_detected_q),
    .regs_queue_pop        (regs_queue_pop),
    .queue_regs_level      (queue_regs_level),
    .queue_regs_head_valid (queue_regs_head_valid),
    .queue_regs_drop       (queue_regs_drop),
    .write_enable          (write_enable),
    .counters_clear        (counters_clear),
    .step_count_q          (step_count_q),
    .drop_count_q          (drop_count_q),
    .threshold_q           (threshold_q),
    .int_mask_q            (int_mask_q),
    .int_status            (int_status),
    .irq_status            (irq_status),
    .int_set               (int_set),
    .int_clear             (int_clear)
);
