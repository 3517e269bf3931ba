// Receive stamp port checker

module dmp_tc_stamp_port_checker
  import dmp_tc_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rx_tvalid,
    input logic           [KEEP_W-1:0] rx_tkeep,
    input logic                        rx_tlast,
    input logic                        stamp_valid,
    input dmp_tc_stamp_t               stamp,
    input logic                        stamp_queue_valid,
    input dmp_tc_record_t              stamp_queue_record
);

  localparam int unsigned GAP_W = $clog2(MAX_FRAME_GAP + 2);

  logic [STAMP_LATENCY-1:0] tlast_delay_q;
  logic                     in_frame_q;
  logic [        GAP_W-1:0] gap_q;

  // Delay each tlast by the stamp latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_delay_q <= '0;
    end else begin
      tlast_delay_q <= {tlast_delay_q[STAMP_LATENCY-2:0], rx_tvalid && rx_tlast};
    end
  end

  // Count idle cycles inside a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      gap_q      <= '0;
    end else if (rx_tvalid) begin
      in_frame_q <= !rx_tlast;
      gap_q      <= '0;
    end else if (in_frame_q && gap_q != GAP_W'(MAX_FRAME_GAP + 1)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Hold the reset checks until the first reset edge, because flops start random in simulation
  bit reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end


  // Tap rules
  tap_keep_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tvalid |-> rx_tkeep == 2'b11 || (rx_tkeep == 2'b01 && rx_tlast))
  else $error("port %0d: rx_tkeep %b with rx_tlast %0d", PORT, rx_tkeep, rx_tlast);

  tap_gap_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) gap_q <= GAP_W'(MAX_FRAME_GAP))
  else
    $error("port %0d: rx_tvalid low for more than %0d cycles inside a frame", PORT, MAX_FRAME_GAP);

  // Exactly one stamp, the stamp latency after each tlast
  stamp_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid == tlast_delay_q[STAMP_LATENCY-1])
  else
    $error(
        "port %0d: stamp_valid %0d, expected %0d", PORT, stamp_valid, tlast_delay_q[STAMP_LATENCY-1]
    );

  stamp_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !stamp_valid)
  else $error("port %0d: stamp_valid high in reset", PORT);

  stamp_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp_valid |-> stamp == '0)
  else $error("port %0d: stamp %h while stamp_valid is low", PORT, stamp);

  stamp_zero_when_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp.valid |-> stamp == '0)
  else $error("port %0d: stamp %h has valid clear but other bits set", PORT, stamp);

  stamp_class_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_valid |-> stamp.msg_class != dmp_tc_class_e'(2'd3)
      && (stamp.msg_class != CLASS_OTHER || stamp.message_type == '0))
  else
    $error(
        "port %0d: stamp class %0d with messageType %0d", PORT, stamp.msg_class, stamp.message_type
    );

  // Receive records are offered with an event stamp and agree with it
  record_with_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_queue_valid |-> stamp_valid && stamp.valid && stamp.msg_class == CLASS_EVENT)
  else $error("port %0d: receive record without a valid event stamp", PORT);

  record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_queue_valid |-> stamp_queue_record.direction == DIRECTION_RX
      && stamp_queue_record.port == PORT_W'(PORT)
      && stamp_queue_record.message_type == stamp.message_type
      && stamp_queue_record.host_tag == '0
      && stamp_queue_record.wire_time[STAMP_TIME_W-1:0] == stamp.ingress_time)
  else
    $error("port %0d: receive record %h does not match stamp %h", PORT, stamp_queue_record, stamp);

endmodule

bind dmp_tc_rx_stamp dmp_tc_stamp_port_checker #(
    .PORT(PORT)
) u_port_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rx_tvalid         (rx_tvalid),
    .rx_tkeep          (rx_tkeep),
    .rx_tlast          (rx_tlast),
    .stamp_valid       (stamp_valid),
    .stamp             (stamp),
    .stamp_queue_valid (stamp_queue_valid),
    .stamp_queue_record(stamp_queue_record)
);
