// Same-entry forwarding proof

module dmp_forwarding_properties
  import dmp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input dmp_match_token_t table_rmw_token_s3,
    input logic             sup_rmw_flag_s6
);

  localparam int unsigned SUBSCRIPTIONS = 8;
  localparam int unsigned ADDRESS_W = $clog2(SUBSCRIPTIONS);

  logic                                  init_units_active;
  logic              [        SUB_W-1:0] init_units_index;
  logic                                  init_units_ready;
  logic                                  rmw_sup_lookup_valid_s4;
  logic              [        SUB_W-1:0] rmw_sup_lookup_sub_id_s4;
  logic                                  rmw_sup_update_valid_s7;
  dmp_sup_update_t                       rmw_sup_update_s7;
  logic                                  rmw_verdict_result_valid_s9;
  dmp_frame_result_t                     rmw_verdict_result_s9;
  logic                                  rmw_regs_result_valid;
  dmp_host_result_t                      rmw_regs_result;

  logic                                  started_q = 1'b0;
  dmp_state_t                            shadow_q                    [SUBSCRIPTIONS];
  logic              [SUBSCRIPTIONS-1:0] shadow_known_q;
  logic                                  init_active;
  logic              [    ADDRESS_W-1:0] init_address;
  logic              [    ADDRESS_W-1:0] view_address_s6;
  logic              [    ADDRESS_W-1:0] write_address_s7;

  dmp_init_ctrl #(
      .INIT_LENGTH(SUBSCRIPTIONS)
  ) u_init_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_units_active(init_units_active),
      .init_units_index (init_units_index),
      .init_units_ready (init_units_ready)
  );

  dmp_state_rmw #(
      .SUBSCRIPTIONS(SUBSCRIPTIONS)
  ) u_state_rmw (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .init_units_active          (init_units_active),
      .init_units_index           (init_units_index),
      .table_rmw_token_s3         (table_rmw_token_s3),
      .rmw_sup_lookup_valid_s4    (rmw_sup_lookup_valid_s4),
      .rmw_sup_lookup_sub_id_s4   (rmw_sup_lookup_sub_id_s4),
      .sup_rmw_flag_s6            (sup_rmw_flag_s6),
      .rmw_sup_update_valid_s7    (rmw_sup_update_valid_s7),
      .rmw_sup_update_s7          (rmw_sup_update_s7),
      .rmw_verdict_result_valid_s9(rmw_verdict_result_valid_s9),
      .rmw_verdict_result_s9      (rmw_verdict_result_s9),
      .rmw_regs_result_valid      (rmw_regs_result_valid),
      .rmw_regs_result            (rmw_regs_result)
  );

  // The stage registers the initialization pass at its edge
  assign init_active      = u_state_rmw.init_active_q;
  assign init_address     = u_state_rmw.init_address_q;
  assign view_address_s6  = u_state_rmw.state_address_s6;
  assign write_address_s7 = u_state_rmw.state_address_s7;

  // Start in reset
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Tokens arrive only once the block is ready
  always_comb begin
    if (!init_units_ready) assume (!table_rmw_token_s3.token.valid);
  end

  // Apply each token atomically at its decision in S6
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q <= '0;
    end else if (init_active) begin
      shadow_known_q[init_address] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_active) begin
      shadow_q[init_address] <= '0;
    end else if (u_state_rmw.state_write_s6) begin
      shadow_q[view_address_s6] <= u_state_rmw.state_next_s6;
    end
  end

  // The S6 token sees the state left by every earlier token
  always_comb begin
    if (started_q && rst_n && u_state_rmw.token_valid_s6) begin
      assert (u_state_rmw.state_view_s6 == shadow_q[view_address_s6]);
    end
  end

  // A write of the entry by one of the three tokens ahead hides the flag input
  always_comb begin
    if (started_q && rst_n && u_state_rmw.token_valid_s6 && u_state_rmw.forward_hit_s6 != '0) begin
      assert (!u_state_rmw.flag_view_s6);
    end
  end

  // Every entry of the array matches unless its write is still in S7
  for (genvar entry = 0; entry < SUBSCRIPTIONS; entry++) begin : g_entry
    always_comb begin
      if (started_q && rst_n && init_units_ready && !init_active) assert (shadow_known_q[entry]);
      if (started_q && rst_n && shadow_known_q[entry]) begin
        if (u_state_rmw.state_write_s7 && write_address_s7 == ADDRESS_W'(entry)) begin
          assert (u_state_rmw.state_next_s7 == shadow_q[entry]);
        end else begin
          assert (u_state_rmw.u_state_ram.memory_array[entry] == shadow_q[entry]);
        end
      end
    end

    always_comb begin
      if (started_q && rst_n && init_active && ADDRESS_W'(entry) < init_address) begin
        assert (shadow_known_q[entry]);
      end
    end
  end

  // Initialization and tokens never overlap
  always_comb begin
    if (started_q && rst_n) begin
      assert (!(init_units_active && init_units_ready));
      if (!init_units_ready) begin
        assert (!u_state_rmw.token_valid_s4);
        assert (!u_state_rmw.token_valid_s5);
        assert (!u_state_rmw.token_valid_s6);
        assert (!u_state_rmw.state_write_s7);
      end
      if (init_units_active) begin
        assert (!init_units_ready);
      end
    end
  end

endmodule
