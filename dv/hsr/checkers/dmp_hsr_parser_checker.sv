// HSR/PRP parser checker

module dmp_hsr_parser_checker
  import dmp_hsr_pkg::*;
#(
    parameter int unsigned PORT_ID = PORT_A
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                table_units_ready,
    input logic                                tap_tvalid,
    input logic               [TAP_KEEP_W-1:0] tap_tkeep,
    input logic                                tap_tlast,
    input logic                                parser_sched_head_valid_p2,
    input dmp_hsr_head_desc_t                  parser_sched_head_p2,
    input logic                                parser_sched_end_valid_p2,
    input dmp_hsr_end_desc_t                   parser_sched_end_p2,
    input logic                                parser_units_overrun,
    input logic                                head_fire,
    input logic                                head_drop_p1,
    input logic                                end_drop_p1,
    input logic                                overrun_pending_q
);

  localparam int unsigned SINCE_W = $clog2(TAP_MIN_SPACING + 1);

  // Reference framing and acceptance
  logic               expect_in_frame_q;
  logic               expect_accepted_q;
  logic               expect_accepted;
  logic               expect_tlast;
  logic [SINCE_W-1:0] head_since_q;
  logic [SINCE_W-1:0] end_since_q;
  logic               last_head_parity_q;
  logic               head_since_frame_q;
  logic               head_desc_ok;
  logic               end_desc_ok;
  logic               end_fields_clear_ok;
  logic               unused_fields;

  assign expect_accepted = expect_in_frame_q ? expect_accepted_q : table_units_ready;
  assign expect_tlast = tap_tvalid && tap_tlast && expect_accepted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_in_frame_q <= 1'b0;
      expect_accepted_q <= 1'b0;
    end else if (tap_tvalid) begin
      expect_in_frame_q <= !tap_tlast;
      expect_accepted_q <= expect_accepted;
    end
  end

  // Count cycles since the last descriptor of each kind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_since_q <= SINCE_W'(TAP_MIN_SPACING);
      end_since_q  <= SINCE_W'(TAP_MIN_SPACING);
    end else begin
      if (parser_sched_head_valid_p2) begin
        head_since_q <= SINCE_W'(1);
      end else if (head_since_q != SINCE_W'(TAP_MIN_SPACING)) begin
        head_since_q <= head_since_q + 1'b1;
      end
      if (parser_sched_end_valid_p2) begin
        end_since_q <= SINCE_W'(1);
      end else if (end_since_q != SINCE_W'(TAP_MIN_SPACING)) begin
        end_since_q <= end_since_q + 1'b1;
      end
    end
  end

  // Track the parity of the last head descriptor and whether an end followed it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_head_parity_q <= 1'b0;
      head_since_frame_q <= 1'b0;
    end else begin
      if (parser_sched_head_valid_p2) begin
        last_head_parity_q <= parser_sched_head_p2.frame_parity;
      end
      if (parser_sched_head_valid_p2 || parser_sched_end_valid_p2) begin
        head_since_frame_q <= !parser_sched_end_valid_p2;
      end
    end
  end

  // Descriptor content rules
  assign head_desc_ok = parser_sched_head_p2.bucket == dmp_hsr_bucket(
      parser_sched_head_p2.sa, parser_sched_head_p2.seq
  ) && parser_sched_head_p2.frame_config.mode == MODE_HSR &&
      parser_sched_head_p2.frame_config.cut_through;

  assign end_desc_ok = parser_sched_end_p2.bucket == dmp_hsr_bucket(
      parser_sched_end_p2.sa, parser_sched_end_p2.seq
  ) && parser_sched_end_p2.sa_hash == dmp_hsr_tag_hash(
      {parser_sched_end_p2.sa, {(TAG_W - MAC_W) {1'b0}}}
  ) && (!parser_sched_end_p2.tag_good || parser_sched_end_p2.hsr_tagged) &&
      (parser_sched_end_p2.trailer_good || parser_sched_end_p2.lan_id == '0) &&
      (!parser_sched_end_p2.head_sent || parser_sched_end_p2.hsr_tagged);

  // Fields that a frame does not carry read as zero
  assign end_fields_clear_ok = (parser_sched_end_p2.hsr_tagged || parser_sched_end_p2.path == '0)
      && (parser_sched_end_p2.frame_config.mode == MODE_PRP || parser_sched_end_p2.hsr_tagged
      || parser_sched_end_p2.seq == '0) && (parser_sched_end_p2.frame_config.mode == MODE_HSR
      || parser_sched_end_p2.trailer_good || parser_sched_end_p2.seq == '0) && (PORT_ID == PORT_I
      || parser_sched_end_p2.trailer_good || parser_sched_end_p2.hsr_tagged
      || parser_sched_end_p2.lsdu_size == '0);

  // Whole descriptors are sampled here, though only some fields are checked
  assign unused_fields = ^{tap_tkeep, parser_sched_head_p2, parser_sched_end_p2};

  // Head descriptors only on the ring ports
  head_only_on_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(PORT_ID == PORT_I && parser_sched_head_valid_p2));

  // Descriptors two cycles after their beat, and only for accepted frames
  end_follows_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) parser_sched_end_valid_p2 |-> $past(
      expect_tlast, 2
  ));

  tlast_gives_end_or_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_tlast |-> ##2 (parser_sched_end_valid_p2 || parser_units_overrun));

  head_follows_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n) parser_sched_head_valid_p2 |-> $past(
      tap_tvalid && tap_tkeep[1] && expect_accepted, 2
  ));

  head_fire_gives_head_or_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_fire |-> ##2 (parser_sched_head_valid_p2 || parser_units_overrun));

  // Tap rule on what leaves the parser
  head_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_head_valid_p2 |-> head_since_q == SINCE_W'(TAP_MIN_SPACING));

  end_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_end_valid_p2 |-> end_since_q == SINCE_W'(TAP_MIN_SPACING));

  // Overrun pulses never pile up beyond one held pulse
  overrun_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(overrun_pending_q && head_drop_p1 && end_drop_p1));

  // Field rules
  head_fields_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) parser_sched_head_valid_p2 |-> head_desc_ok);

  end_fields_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) parser_sched_end_valid_p2 |-> end_desc_ok);

  end_fields_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_end_valid_p2 |-> end_fields_clear_ok);

  // An end descriptor with head_sent belongs to the last head descriptor
  head_sent_matches_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_end_valid_p2 && parser_sched_end_p2.head_sent && !parser_sched_head_valid_p2
      |-> head_since_frame_q && parser_sched_end_p2.frame_parity == last_head_parity_q);

  // A head and an end on one beat belong to one frame
  same_beat_same_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_head_valid_p2 && parser_sched_end_valid_p2 |->
      parser_sched_head_p2.frame_parity == parser_sched_end_p2.frame_parity);

  // Cover points of each port, named by the port
  logic [1:0] port_code;
  logic       ready_last_q;
  logic       head_lost_q;
  logic       first_beat;
  logic       start_at_ready;
  logic       start_before_ready;
  logic       end_after_lost_head;

  assign port_code = 2'(PORT_ID);
  assign first_beat = tap_tvalid && !expect_in_frame_q;
  assign start_at_ready = first_beat && table_units_ready && !ready_last_q;
  assign start_before_ready = first_beat && !table_units_ready;
  assign end_after_lost_head = parser_sched_end_valid_p2 && head_lost_q;

  // Remember a lost head descriptor until the end descriptor of its frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_last_q <= 1'b0;
      head_lost_q  <= 1'b0;
    end else begin
      ready_last_q <= table_units_ready;
      if (head_drop_p1) head_lost_q <= 1'b1;
      else if (parser_sched_end_valid_p2 || end_drop_p1) head_lost_q <= 1'b0;
    end
  end

  covergroup hsr_parser_cg @(posedge clk);
    option.per_instance = 1;
    head_overrun_cp: coverpoint port_code iff (rst_n && head_drop_p1 && !end_drop_p1) {
      bins a = {0}; bins b = {1};
    }
    end_overrun_cp: coverpoint port_code iff (rst_n && end_drop_p1 && !head_drop_p1) {
      bins a = {0}; bins b = {1}; bins i = {2};
    }
    both_overrun_cp: coverpoint port_code iff (rst_n && head_drop_p1 && end_drop_p1) {
      bins a = {0}; bins b = {1};
    }
    lost_head_end_cp: coverpoint port_code iff (rst_n && end_after_lost_head) {
      bins a = {0}; bins b = {1};
    }
    same_beat_cp: coverpoint port_code
        iff (rst_n && parser_sched_head_valid_p2 && parser_sched_end_valid_p2) {
      bins a = {0}; bins b = {1};
    }
    start_at_ready_cp: coverpoint port_code iff (rst_n && start_at_ready) {
      bins a = {0}; bins b = {1}; bins i = {2};
    }
    start_before_ready_cp: coverpoint port_code iff (rst_n && start_before_ready) {
      bins a = {0}; bins b = {1}; bins i = {2};
    }
  endgroup

  hsr_parser_cg parser_coverage = new();

endmodule

bind dmp_hsr_parser dmp_hsr_parser_checker #(
    .PORT_ID(PORT_ID)
) u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .table_units_ready         (table_units_ready),
    .tap_tvalid                (tap_tvalid),
    .tap_tkeep                 (tap_tkeep),
    .tap_tlast                 (tap_tlast),
    .parser_sched_head_valid_p2(parser_sched_head_valid_p2),
    .parser_sched_head_p2      (parser_sched_head_p2),
    .parser_sched_end_valid_p2 (parser_sched_end_valid_p2),
    .parser_sched_end_p2       (parser_sched_end_p2),
    .parser_units_overrun      (parser_units_overrun),
    .head_fire                 (head_fire),
    .head_drop_p1              (head_drop_p1),
    .end_drop_p1               (end_drop_p1),
    .overrun_pending_q         (overrun_pending_q)
);
