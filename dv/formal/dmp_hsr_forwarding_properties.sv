// Duplicate table same-bucket forwarding proof

module dmp_hsr_forwarding_properties
  import dmp_hsr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input dmp_hsr_config_t             regs_units_config,
    input dmp_hsr_token_t              sched_table_token_s0,
    input logic                        regs_table_flush_start,
    input logic                        regs_table_seq_write_valid,
    input logic            [SEQ_W-1:0] regs_table_seq_write_value
);

  localparam int unsigned BUCKETS = 4;
  localparam int unsigned ADDRESS_W = $clog2(BUCKETS);

  logic                            table_regs_flush_busy;
  logic            [    SEQ_W-1:0] table_regs_seq_counter;
  logic                            table_regs_read_valid;
  dmp_hsr_bucket_t                 table_regs_read_data;
  logic                            table_units_ready;
  dmp_hsr_result_t                 table_verdict_result_s3;

  logic                            started_q = 1'b0;
  logic                            slot_odd_q;
  dmp_hsr_bucket_t                 shadow_q                [BUCKETS];
  logic            [  BUCKETS-1:0] shadow_known_q;
  logic                            init_active;
  logic                            clear_write;
  logic            [ADDRESS_W-1:0] clear_address;
  logic                            flush_write;
  logic            [  ADDRESS_W:0] flush_count;
  logic                            valid_s2;
  logic            [ADDRESS_W-1:0] address_s2;
  logic                            table_open_s2;
  logic                            bucket_write_s2;
  dmp_hsr_bucket_t                 bucket_next_s2;
  dmp_hsr_bucket_t                 bucket_view_s2;
  logic                            write_s3;
  logic            [ADDRESS_W-1:0] write_address_s3;
  dmp_hsr_bucket_t                 write_bucket_s3;

  dmp_hsr_dup_table #(
      .BUCKETS(BUCKETS)
  ) u_dup_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_units_config         (regs_units_config),
      .sched_table_token_s0      (sched_table_token_s0),
      .regs_table_flush_start    (regs_table_flush_start),
      .table_regs_flush_busy     (table_regs_flush_busy),
      .regs_table_seq_write_valid(regs_table_seq_write_valid),
      .regs_table_seq_write_value(regs_table_seq_write_value),
      .table_regs_seq_counter    (table_regs_seq_counter),
      .table_regs_read_valid     (table_regs_read_valid),
      .table_regs_read_data      (table_regs_read_data),
      .table_units_ready         (table_units_ready),
      .table_verdict_result_s3   (table_verdict_result_s3)
  );

  assign init_active      = u_dup_table.u_control.init_active_q;
  assign clear_write      = u_dup_table.clear_write;
  assign clear_address    = u_dup_table.clear_address;
  assign flush_write      = clear_write && !init_active;
  assign flush_count      = u_dup_table.u_control.flush_count_q;
  assign valid_s2         = u_dup_table.valid_s2;
  assign address_s2       = u_dup_table.stage_s2.address;
  assign table_open_s2    = u_dup_table.table_open_s2;
  assign bucket_write_s2  = u_dup_table.bucket_write_s2;
  assign bucket_next_s2   = u_dup_table.bucket_next_s2;
  assign bucket_view_s2   = u_dup_table.bucket_view_s2;
  assign write_s3         = u_dup_table.write_s3;
  assign write_address_s3 = u_dup_table.write_address_s3;
  assign write_bucket_s3  = u_dup_table.write_bucket_s3;

  // Start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Tokens come once ready, on even cycles of the slot period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_odd_q <= 1'b0;
    end else if (table_units_ready) begin
      slot_odd_q <= !slot_odd_q;
    end
  end

  always_comb begin
    if (!table_units_ready || slot_odd_q) assume (!sched_table_token_s0.valid);
  end

  // Apply each decision atomically to the shadow table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q <= '0;
    end else if (clear_write) begin
      shadow_known_q[clear_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_write) begin
      shadow_q[clear_address] <= '0;
    end else if (valid_s2 && bucket_write_s2) begin
      shadow_q[address_s2] <= bucket_next_s2;
    end
  end

  // Every decision sees the bucket that the earlier tokens left
  always_comb begin
    if (started_q && rst_n && valid_s2 && table_open_s2) begin
      assert (bucket_view_s2 == shadow_q[address_s2]);
    end
  end

  // The RAM holds every bucket but the one whose write-back is still in flight
  for (genvar entry = 0; entry < BUCKETS; entry++) begin : g_entry
    always_comb begin
      if (started_q && rst_n && table_units_ready) assert (shadow_known_q[entry]);
      if (started_q && rst_n && shadow_known_q[entry]
          && !(flush_write && flush_count <= (ADDRESS_W + 1)'(entry))) begin
        if (write_s3 && !clear_write && write_address_s3 == ADDRESS_W'(entry)) begin
          assert (write_bucket_s3 == shadow_q[entry]);
        end else begin
          assert (u_dup_table.u_table_ram.memory_array[entry] == shadow_q[entry]);
        end
      end
    end
  end

  // Tokens never meet the initialization pass, and a flush leaves no write-back
  always_comb begin
    if (started_q && rst_n) begin
      assert (!(init_active && table_units_ready));
      if (init_active) assert (!write_s3);
      if (!table_open_s2) assert (!bucket_write_s2);
    end
  end

endmodule
