// Duplicate table checker

module dmp_hsr_dup_table_checker
  import dmp_hsr_pkg::*;
#(
    parameter  int unsigned BUCKETS   = NUM_BUCKETS,
    localparam int unsigned ADDRESS_W = $clog2(BUCKETS)
) (
    input logic                            clk,
    input logic                            rst_n,
    input dmp_hsr_token_t                  sched_table_token_s0,
    input logic                            table_units_ready,
    input logic                            table_regs_flush_busy,
    input logic                            table_regs_read_valid,
    input dmp_hsr_result_t                 table_verdict_result_s3,
    input logic                            init_active,
    input logic                            clear_write,
    input logic            [ADDRESS_W-1:0] clear_address,
    input logic                            table_read_s0,
    input logic                            write_s3,
    input logic            [ADDRESS_W-1:0] write_address_s3,
    input logic                            ram_enable,
    input logic                            ram_write,
    input logic                            valid_s2,
    input logic            [ADDRESS_W-1:0] address_s2,
    input logic                            forward_s2,
    input logic                            table_open_s2,
    input dmp_hsr_bucket_t                 bucket_view_s2,
    input logic            [ NUM_WAYS-1:0] way_match_s2,
    input logic            [ NUM_WAYS-1:0] way_free_s2,
    input logic            [ NUM_WAYS-1:0] way_expired_s2,
    input logic                            bucket_write_s2,
    input dmp_hsr_bucket_t                 bucket_next_s2,
    input logic                            host_read_s2,
    input logic                            sweep_step_s0,
    input logic            [ADDRESS_W-1:0] sweep_address
);

  // The sweeper visits every bucket within this many maintenance slots
  localparam int unsigned VISIT_BOUND = 2 * BUCKETS;

  dmp_hsr_bucket_t                shadow_q          [BUCKETS];
  logic            [ BUCKETS-1:0] shadow_known_q;
  logic                           slot_odd_q;
  logic            [NUM_WAYS-1:0] way_live_s2;
  logic                           next_free_zero_s2;
  logic                           maint_token;
  logic                           maint_read_q;
  int unsigned                    maint_count_q;
  int unsigned                    visit_count_q     [BUCKETS];
  logic            [ BUCKETS-1:0] visited_q;
  int unsigned                    visit_gap;

  // Track the slot phase from ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_odd_q <= 1'b0;
    end else if (table_units_ready) begin
      slot_odd_q <= !slot_odd_q;
    end
  end

  // Apply each decision to the shadow table as if it acted alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q <= '0;
    end else if (clear_write) begin
      shadow_known_q[clear_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && bucket_write_s2) shadow_q[address_s2] <= bucket_next_s2;
    if (clear_write) shadow_q[clear_address] <= '0;
  end

  assign way_live_s2 = way_match_s2 & ~way_free_s2 & ~way_expired_s2;

  // Count maintenance slots and note the slot of each sweep visit
  assign maint_token = sched_table_token_s0.valid && sched_table_token_s0.kind == KIND_MAINT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_read_q  <= 1'b0;
      maint_count_q <= 0;
      visited_q     <= '0;
    end else if (maint_token) begin
      maint_read_q  <= sched_table_token_s0.host_read;
      maint_count_q <= maint_count_q + 1;
      if (sweep_step_s0) visited_q[sweep_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_step_s0) visit_count_q[sweep_address] <= maint_count_q;
  end

  assign visit_gap = visited_q[sweep_address] ? maint_count_q - visit_count_q[sweep_address]
      : maint_count_q + 1;

  always_comb begin
    next_free_zero_s2 = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bucket_next_s2[way].flags == '0 && bucket_next_s2[way] != '0) next_free_zero_s2 = 1'b0;
    end
  end

  // No token before ready, and tokens only on even slot cycles
  a_no_token_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !table_units_ready |-> !sched_table_token_s0.valid);

  a_token_even :
  assert property (@(posedge clk) disable iff (!rst_n) sched_table_token_s0.valid |-> !slot_odd_q);

  // The sweeper takes at least every second maintenance slot, so it visits every bucket
  // within two slots per bucket
  a_sweep_every_second_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_token && sched_table_token_s0.host_read |-> !maint_read_q);

  a_bucket_visit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_step_s0 |-> visit_gap <= VISIT_BOUND);

  // One RAM access per cycle, reads even and write-backs odd
  a_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) table_read_s0 |-> !write_s3 && !clear_write);

  a_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) table_read_s0 |-> !slot_odd_q);

  a_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) write_s3 |-> slot_odd_q);

  a_write_outside_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_s3 |-> !init_active && (!clear_write || table_regs_flush_busy));

  a_port_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable == (clear_write || write_s3 || table_read_s0)
      && ram_write == (clear_write || write_s3));

  // Every decision sees the bucket that the earlier tokens left
  a_forward_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && table_open_s2 && shadow_known_q[address_s2]
      |-> bucket_view_s2 == shadow_q[address_s2]);

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && forward_s2 |-> $past(
      write_s3
  ) && $past(
      write_address_s3
  ) == address_s2 && $past(
      valid_s2 && bucket_write_s2, 2
  ));

  // At most one live entry per key, and free entries written as zero
  a_one_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && table_open_s2 |-> $onehot0(
      way_live_s2
  ));

  a_free_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 && bucket_write_s2 |-> next_free_zero_s2);

  // Initialization and flush own the RAM alone
  a_init_flush_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active && table_regs_flush_busy));

  a_init_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !table_units_ready);

  a_flush_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_regs_flush_busy && valid_s2 |-> !bucket_write_s2);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) table_units_ready |-> &shadow_known_q);

  // One result per token and one read answer per host read
  a_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n) table_verdict_result_s3.valid |-> $past(
      valid_s2
  ));

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) table_regs_read_valid == $past(
      host_read_s2
  ));

endmodule

bind dmp_hsr_dup_table dmp_hsr_dup_table_checker #(
    .BUCKETS(BUCKETS)
) u_dup_table_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sched_table_token_s0   (sched_table_token_s0),
    .table_units_ready      (table_units_ready),
    .table_regs_flush_busy  (table_regs_flush_busy),
    .table_regs_read_valid  (table_regs_read_valid),
    .table_verdict_result_s3(table_verdict_result_s3),
    .init_active            (u_control.init_active_q),
    .clear_write            (clear_write),
    .clear_address          (clear_address),
    .table_read_s0          (table_read_s0),
    .write_s3               (write_s3),
    .write_address_s3       (write_address_s3),
    .ram_enable             (ram_enable),
    .ram_write              (ram_write),
    .valid_s2               (valid_s2),
    .address_s2             (stage_s2.address),
    .forward_s2             (forward_s2),
    .table_open_s2          (table_open_s2),
    .bucket_view_s2         (bucket_view_s2),
    .way_match_s2           (way_match_s2),
    .way_free_s2            (way_free_s2),
    .way_expired_s2         (way_expired_s2),
    .bucket_write_s2        (bucket_write_s2),
    .bucket_next_s2         (bucket_next_s2),
    .host_read_s2           (host_read_s2),
    .sweep_step_s0          (sweep_step_s0),
    .sweep_address          (sweep_address)
);
