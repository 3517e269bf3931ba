// Frame parser checker

module dmp_frame_parser_checker
  import dmp_pkg::*;
#(
    localparam int unsigned GAP_W = $clog2(TAP_MIN_SPACING + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_parser_ready,
    input logic      [TOD_W-1:0] tod_ns,
    input logic                  tap_tvalid,
    input logic                  tap_tlast,
    input logic                  beat_tvalid_p0,
    input logic                  parser_sched_valid_p2,
    input dmp_desc_t             parser_sched_desc_p2,
    input logic                  parser_regs_overrun,
    input logic                  in_frame_q,
    input logic                  frame_ready_q,
    input logic      [GAP_W-1:0] tap_gap_q,
    input logic                  end_valid_p1,
    input logic                  end_overrun_p1
);

  // Reference framing, acceptance and tap spacing
  logic                         expect_in_frame_q;
  logic                         expect_ready_q;
  logic      [       GAP_W-1:0] expect_gap_q;
  logic                         expect_in_frame_p0_q;
  logic                         expect_ready_p0_q;
  logic      [       GAP_W-1:0] expect_gap_p0_q;
  logic                         expect_frame_ready;
  logic                         expect_tlast;
  logic                         expect_spacing_ok;
  logic                         expect_accept;
  logic                         expect_reject;
  logic      [PARSE_CYCLES-1:0] expect_accept_q;
  logic      [PARSE_CYCLES-1:0] expect_reject_q;
  logic      [       TOD_W-1:0] expect_timestamp_q   [PARSE_CYCLES];
  logic      [       GAP_W-1:0] desc_age_q;
  dmp_desc_t                    desc_last_q;
  logic                         desc_held;
  logic                         desc_spaced;
  logic                         desc_fields_clear;
  logic                         desc_reason_ok;
  logic                         desc_hash_ok;
  logic                         framing_matches;

  assign expect_frame_ready = expect_in_frame_q ? expect_ready_q : init_parser_ready;
  assign expect_tlast = tap_tvalid && tap_tlast && expect_frame_ready;
  assign expect_spacing_ok = expect_gap_q >= GAP_W'(TAP_MIN_SPACING);
  assign expect_accept = expect_tlast && expect_spacing_ok;
  assign expect_reject = expect_tlast && !expect_spacing_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_in_frame_q <= 1'b0;
      expect_ready_q    <= 1'b0;
      expect_gap_q      <= GAP_W'(TAP_MIN_SPACING);
      expect_accept_q   <= '0;
      expect_reject_q   <= '0;
    end else begin
      if (tap_tvalid) begin
        expect_in_frame_q <= !tap_tlast;
        expect_ready_q    <= expect_frame_ready;
      end
      if (expect_accept) begin
        expect_gap_q <= GAP_W'(1);
      end else if (!expect_spacing_ok) begin
        expect_gap_q <= expect_gap_q + 1'b1;
      end
      expect_accept_q <= {expect_accept_q[PARSE_CYCLES-2:0], expect_accept};
      expect_reject_q <= {expect_reject_q[PARSE_CYCLES-2:0], expect_reject};
    end
  end

  // Delay the reference framing by the input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_in_frame_p0_q <= 1'b0;
      expect_ready_p0_q    <= 1'b0;
      expect_gap_p0_q      <= GAP_W'(TAP_MIN_SPACING);
    end else begin
      expect_in_frame_p0_q <= expect_in_frame_q;
      expect_ready_p0_q    <= expect_ready_q;
      expect_gap_p0_q      <= expect_gap_q;
    end
  end

  always_ff @(posedge clk) begin
    expect_timestamp_q[0] <= tod_ns;
    for (int stage = 1; stage < PARSE_CYCLES; stage++) begin
      expect_timestamp_q[stage] <= expect_timestamp_q[stage-1];
    end
  end

  // Age of the descriptor register, saturating at the tap rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_age_q <= GAP_W'(TAP_MIN_SPACING);
    end else if (parser_sched_valid_p2) begin
      desc_age_q <= GAP_W'(1);
    end else if (desc_age_q < GAP_W'(TAP_MIN_SPACING)) begin
      desc_age_q <= desc_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    desc_last_q <= parser_sched_desc_p2;
  end

  // The descriptor changes only with its valid pulse, at most once per tap-rule interval, so the
  // scheduler can read it in any cycle up to the slot it waits for
  assign desc_held = parser_sched_valid_p2 || parser_sched_desc_p2 == desc_last_q;
  assign desc_spaced = !parser_sched_valid_p2 || desc_age_q == GAP_W'(TAP_MIN_SPACING);

  // Internal framing state against the reference
  assign framing_matches = in_frame_q == expect_in_frame_p0_q
      && (!in_frame_q || frame_ready_q == expect_ready_p0_q) && tap_gap_q == expect_gap_p0_q
      && end_valid_p1 == expect_accept_q[PARSE_CYCLES-2]
      && end_overrun_p1 == expect_reject_q[PARSE_CYCLES-2];

  // Descriptor content rules
  assign desc_fields_clear = parser_sched_desc_p2.key == '0 && parser_sched_desc_p2.hash0 == '0
      && parser_sched_desc_p2.hash1 == '0 && parser_sched_desc_p2.st_num == '0
      && parser_sched_desc_p2.sq_num == '0 && parser_sched_desc_p2.conf_rev == '0
      && !parser_sched_desc_p2.simulation && !parser_sched_desc_p2.nds_com
      && parser_sched_desc_p2.tal_ns == '0;
  assign desc_reason_ok = parser_sched_desc_p2.goose_ok
      ? parser_sched_desc_p2.parse_reason == REASON_INITIAL
      : parser_sched_desc_p2.parse_reason inside {REASON_NON_GOOSE, REASON_MAC_ERROR,
      REASON_BAD_LENGTH, REASON_UNSUPPORTED_LENGTH, REASON_BAD_VALUE, REASON_MISSING_FIELD,
      REASON_UNKNOWN_FIELD, REASON_TRUNCATED};
  assign desc_hash_ok = parser_sched_desc_p2.hash0 == dmp_hash0(
      parser_sched_desc_p2.key
  ) && parser_sched_desc_p2.hash1 == dmp_hash1(
      parser_sched_desc_p2.key
  );

`ifdef FORMAL

  logic formal_started_q = 1'b0;
  logic formal_ready_q;

  always_ff @(posedge clk) begin
    formal_started_q <= 1'b1;
    formal_ready_q   <= rst_n && init_parser_ready;
  end

  // Start in reset, and keep ready low in reset and high once it rose
  always_comb begin
    if (!formal_started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!init_parser_ready);
    end
    if (rst_n && formal_ready_q) begin
      assume (init_parser_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (parser_sched_valid_p2 == expect_accept_q[PARSE_CYCLES-1]);
      assert (parser_regs_overrun == expect_reject_q[PARSE_CYCLES-1]);
      assert (framing_matches);
      assert (init_parser_ready || (expect_accept_q == '0 && expect_reject_q == '0
          && !(expect_in_frame_q && expect_ready_q)));
      assert (!(parser_regs_overrun && parser_sched_valid_p2));
      assert (init_parser_ready || !(parser_sched_valid_p2 || parser_regs_overrun));
      assert (!parser_sched_valid_p2
          || parser_sched_desc_p2.timestamp == expect_timestamp_q[PARSE_CYCLES-1]);
      assert (!parser_sched_valid_p2 || desc_reason_ok);
      assert (!parser_sched_valid_p2 || parser_sched_desc_p2.goose_ok || desc_fields_clear);
      assert (!(parser_sched_valid_p2 && parser_sched_desc_p2.goose_ok) || desc_hash_ok);
      assert (desc_spaced);
      assert (desc_held);
    end
  end

  // Tie the descriptor age to the tap gap, PARSE_CYCLES behind it, for the induction
  always_comb begin
    if (rst_n) begin
      assert (desc_age_q <= GAP_W'(TAP_MIN_SPACING));
      for (int stage = 0; stage < PARSE_CYCLES; stage++) begin
        assert (expect_accept_q[stage] == (expect_gap_q == GAP_W'(stage + 1)));
      end
      if (expect_gap_q <= GAP_W'(PARSE_CYCLES)) begin
        assert (desc_age_q >= GAP_W'(TAP_MIN_SPACING - PARSE_CYCLES) + expect_gap_q);
      end else if (expect_gap_q < GAP_W'(TAP_MIN_SPACING)) begin
        assert (desc_age_q == expect_gap_q - GAP_W'(PARSE_CYCLES));
      end else begin
        assert (desc_age_q >= GAP_W'(TAP_MIN_SPACING - PARSE_CYCLES));
      end
    end
  end

`else

  // One descriptor for every accepted tlast, exactly PARSE_CYCLES later
  descriptor_per_accepted_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_valid_p2 == expect_accept_q[PARSE_CYCLES-1]);

  descriptor_follows_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_accept |-> ##PARSE_CYCLES parser_sched_valid_p2);

  descriptor_needs_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) parser_sched_valid_p2 |-> $past(
      tap_tvalid && tap_tlast && expect_spacing_ok, PARSE_CYCLES
  ));

  // Track reset at the previous edge. Reset can be low from time zero without an edge on rst_n,
  // so the flops are only known to be clear from the edge after the first one in reset.
  logic reset_taken_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_taken_q <= !rst_n;
  end

  // Clear the input register in reset, so a beat held there never reaches the walker
  input_cleared_in_reset :
  assert property (@(posedge clk) reset_taken_q |-> !beat_tvalid_p0);

  input_follows_tap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> beat_tvalid_p0 == $past(
      tap_tvalid
  ));

  // Framing and tap spacing agree with the reference
  framing_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) framing_matches);

  // Overrun pulses only for a tlast that breaks the tap rule
  overrun_per_rejected_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_regs_overrun == expect_reject_q[PARSE_CYCLES-1]);

  overrun_follows_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_reject |-> ##PARSE_CYCLES parser_regs_overrun);

  overrun_without_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(parser_regs_overrun && parser_sched_valid_p2));

  // Nothing leaves the parser before ready
  quiet_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_parser_ready || !(parser_sched_valid_p2 || parser_regs_overrun));

  // Timestamp of the tlast cycle, a consistent reason and clean fields
  timestamp_of_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_sched_valid_p2 |-> parser_sched_desc_p2.timestamp == $past(
      tod_ns, PARSE_CYCLES
  ));

  reason_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !parser_sched_valid_p2 || desc_reason_ok);

  fields_clear_unless_parsed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !parser_sched_valid_p2 || parser_sched_desc_p2.goose_ok || desc_fields_clear);

  hashes_of_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(parser_sched_valid_p2 && parser_sched_desc_p2.goose_ok) || desc_hash_ok);

  // The descriptor holds until the next one, a tap-rule interval or more later
  descriptor_held :
  assert property (@(posedge clk) disable iff (!rst_n) desc_held);

  descriptor_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) desc_spaced);

`endif

endmodule

bind dmp_frame_parser dmp_frame_parser_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_parser_ready    (init_parser_ready),
    .tod_ns               (tod_ns),
    .tap_tvalid           (tap_tvalid),
    .tap_tlast            (tap_tlast),
    .beat_tvalid_p0       (beat_tvalid_p0),
    .parser_sched_valid_p2(parser_sched_valid_p2),
    .parser_sched_desc_p2 (parser_sched_desc_p2),
    .parser_regs_overrun  (parser_regs_overrun),
    .in_frame_q           (in_frame_q),
    .frame_ready_q        (frame_ready_q),
    .tap_gap_q            (tap_gap_q),
    .end_valid_p1         (end_valid_p1),
    .end_overrun_p1       (end_overrun_p1)
);
