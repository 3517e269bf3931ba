// HSR verdict stage checker

module dmp_hsr_verdict_checker
  import dmp_hsr_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input dmp_hsr_result_t                                 table_verdict_result_s3,
    input logic            [    NUM_TAPS-1:0]              parser_units_overrun,
    input logic                                            regs_verdict_count_clear,
    input logic            [    NUM_RING-1:0]              verdict_head_valid,
    input logic            [    NUM_RING-1:0]              verdict_head_forward,
    input dmp_hsr_reason_e [    NUM_RING-1:0]              verdict_head_reason,
    input logic            [    NUM_TAPS-1:0]              verdict_end_valid,
    input dmp_hsr_dest_t   [    NUM_TAPS-1:0]              verdict_end_dest,
    input dmp_hsr_edit_e   [    NUM_TAPS-1:0]              verdict_end_edit,
    input dmp_hsr_reason_e [    NUM_TAPS-1:0]              verdict_end_reason,
    input logic            [    NUM_TAPS-1:0][  SEQ_W-1:0] verdict_end_seq,
    input logic            [    NUM_TAPS-1:0][ LSDU_W-1:0] verdict_end_lsdu_size,
    input logic            [NUM_COUNTERS-1:0][COUNT_W-1:0] verdict_regs_counters,
    input logic                                            verdict_regs_live_evict
);

  localparam int unsigned NUM_LANES = 5;
  localparam int unsigned MAX_WAIT = SLOT_PERIOD - 1;
  localparam int unsigned DEPTH = 2;

  // Cycles from a result with no slot wait to its verdict
  localparam int unsigned HEAD_RESULT_SPAN = HEAD_LATENCY - PARSE_CYCLES - 5;
  localparam int unsigned END_RESULT_SPAN = END_LATENCY - PARSE_CYCLES - 5;

  typedef struct packed {
    logic              forward;
    dmp_hsr_dest_t     dest;
    dmp_hsr_edit_e     edit;
    dmp_hsr_reason_e   reason;
    logic [SEQ_W-1:0]  seq;
    logic [LSDU_W-1:0] lsdu_size;
  } verdict_fields_t;

  // Expected verdicts, two per lane at most in flight
  logic            [            31:0]                    cycle_q;
  logic            [   NUM_LANES-1:0][  DEPTH-1:0]       expect_valid_q;
  logic            [   NUM_LANES-1:0][  DEPTH-1:0][31:0] expect_cycle_q;
  verdict_fields_t [   NUM_LANES-1:0][  DEPTH-1:0]       expect_fields_q;
  logic            [   NUM_LANES-1:0]                    lane_valid;
  verdict_fields_t [   NUM_LANES-1:0]                    lane_fields;
  logic            [   NUM_LANES-1:0]                    lane_due;
  logic            [   NUM_LANES-1:0]                    lane_match;
  logic            [   NUM_LANES-1:0]                    lane_overflow;
  verdict_fields_t                                       result_fields;
  logic            [            31:0]                    result_due;

  // Counter steps
  logic            [NUM_COUNTERS-1:0][COUNT_W-1:0]       counters_last_q;
  logic                                                  clear_last_q;
  logic                                                  started_q;
  logic            [NUM_COUNTERS-1:0]                    counter_step_ok;
  logic            [ WAY_COUNT_W-1:0]                    unique_a_last_q;
  logic            [ WAY_COUNT_W-1:0]                    unique_b_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Gather the verdict ports by lane, head lanes first
  always_comb begin
    lane_valid  = '0;
    lane_fields = '0;
    for (int port = 0; port < NUM_RING; port++) begin
      lane_valid[port]          = verdict_head_valid[port];
      lane_fields[port].forward = verdict_head_forward[port];
      lane_fields[port].reason  = verdict_head_reason[port];
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      lane_valid[NUM_RING+port]            = verdict_end_valid[port];
      lane_fields[NUM_RING+port].dest      = verdict_end_dest[port];
      lane_fields[NUM_RING+port].edit      = verdict_end_edit[port];
      lane_fields[NUM_RING+port].reason    = verdict_end_reason[port];
      lane_fields[NUM_RING+port].seq       = verdict_end_seq[port];
      lane_fields[NUM_RING+port].lsdu_size = verdict_end_lsdu_size[port];
    end
  end

  // Fields the result should show on its port
  always_comb begin
    result_fields = '0;
    result_fields.reason = table_verdict_result_s3.reason;
    if (32'(table_verdict_result_s3.kind) < NUM_RING) begin
      result_fields.forward = table_verdict_result_s3.forward;
      result_due = cycle_q + HEAD_RESULT_SPAN - 32'(table_verdict_result_s3.slot_wait);
    end else begin
      result_fields.dest      = table_verdict_result_s3.dest;
      result_fields.edit      = table_verdict_result_s3.edit;
      result_fields.seq       = table_verdict_result_s3.seq;
      result_fields.lsdu_size = table_verdict_result_s3.lsdu_size;
      result_due              = cycle_q + END_RESULT_SPAN - 32'(table_verdict_result_s3.slot_wait);
    end
  end

  // Record each result against the cycle its verdict is due
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (expect_valid_q[lane][entry] && (expect_cycle_q[lane][entry] == cycle_q)) begin
            expect_valid_q[lane][entry] <= 1'b0;
          end
        end
        if (table_verdict_result_s3.valid && (32'(table_verdict_result_s3.kind) == lane)) begin
          if (!expect_valid_q[lane][0] || (expect_cycle_q[lane][0] == cycle_q)) begin
            expect_valid_q[lane][0]  <= 1'b1;
            expect_cycle_q[lane][0]  <= result_due;
            expect_fields_q[lane][0] <= result_fields;
          end else begin
            expect_valid_q[lane][1]  <= 1'b1;
            expect_cycle_q[lane][1]  <= result_due;
            expect_fields_q[lane][1] <= result_fields;
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_due[lane] = 1'b0;
      lane_match[lane] = 1'b0;
      lane_overflow[lane] = table_verdict_result_s3.valid
          && (32'(table_verdict_result_s3.kind) == lane)
          && expect_valid_q[lane][0] && (expect_cycle_q[lane][0] != cycle_q)
          && expect_valid_q[lane][1] && (expect_cycle_q[lane][1] != cycle_q);
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (expect_valid_q[lane][entry] && (expect_cycle_q[lane][entry] == cycle_q)) begin
          lane_due[lane]   = 1'b1;
          lane_match[lane] = lane_fields[lane] == expect_fields_q[lane][entry];
        end
      end
    end
  end

  // Results stay within the slot wait range
  a_result_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_verdict_result_s3.valid |-> 32'(table_verdict_result_s3.slot_wait) <= MAX_WAIT);

  // Exactly one verdict per result, at the exact cycle, with its fields
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_verdict_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) lane_valid[lane] == lane_due[lane]);

    a_verdict_fields :
    assert property (@(posedge clk) disable iff (!rst_n) lane_due[lane] |-> lane_match[lane]);

    a_no_third_result :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_overflow[lane]);

    a_zero_between_pulses :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_valid[lane] |-> lane_fields[lane] == '0);
  end

  // Counters hold, step by one or clear, and the unique counters take the whole count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q       <= 1'b0;
      clear_last_q    <= 1'b0;
      counters_last_q <= '0;
      unique_a_last_q <= '0;
      unique_b_last_q <= '0;
    end else begin
      started_q <= 1'b1;
      clear_last_q <= regs_verdict_count_clear;
      counters_last_q <= verdict_regs_counters;
      unique_a_last_q <= table_verdict_result_s3.valid ? table_verdict_result_s3.events.unique_a : '0;
      unique_b_last_q <= table_verdict_result_s3.valid ? table_verdict_result_s3.events.unique_b : '0;
    end
  end

  always_comb begin
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      counter_step_ok[counter] = clear_last_q ? (verdict_regs_counters[counter] == '0)
          : ((verdict_regs_counters[counter] == counters_last_q[counter])
              || (verdict_regs_counters[counter] == counters_last_q[counter] + 1'b1));
    end
    if (!clear_last_q) begin
      counter_step_ok[CNT_UNIQUE_A] = verdict_regs_counters[CNT_UNIQUE_A]
          == counters_last_q[CNT_UNIQUE_A] + COUNT_W'(unique_a_last_q);
      counter_step_ok[CNT_UNIQUE_B] = verdict_regs_counters[CNT_UNIQUE_B]
          == counters_last_q[CNT_UNIQUE_B] + COUNT_W'(unique_b_last_q);
    end
  end

  a_counter_step :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> &counter_step_ok);

  for (genvar port = 0; port < NUM_TAPS; port++) begin : g_overrun
    a_overrun_counted :
    assert property (@(posedge clk) disable iff (!rst_n) started_q && !clear_last_q && $past(
        parser_units_overrun[port]
    ) |-> verdict_regs_counters[int'(CNT_OVERRUN_A)+port] !=
        counters_last_q[int'(CNT_OVERRUN_A)+port]);
  end

  a_live_evict_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_regs_live_evict
      == (table_verdict_result_s3.valid && table_verdict_result_s3.events.live_evict));

  a_idle_counters_hold :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && !clear_last_q && !$past(
      table_verdict_result_s3.valid
  ) && !$past(
      |parser_units_overrun
  ) |-> verdict_regs_counters == counters_last_q);

  // Cover points of the verdict ports and counters
  logic        [NUM_TAPS-1:0][1:0] end_route;
  logic                            count_meets_clear;
  int unsigned                     unique_step;

  // Route of each end verdict as {forward, deliver}
  always_comb begin
    for (int port = 0; port < NUM_TAPS; port++) begin
      end_route[port] = {
        verdict_end_dest[port].to_a || verdict_end_dest[port].to_b, verdict_end_dest[port].to_i
      };
    end
  end

  assign count_meets_clear = regs_verdict_count_clear
      && (table_verdict_result_s3.valid || (|parser_units_overrun));
  assign unique_step = 32'(table_verdict_result_s3.events.unique_a)
      + 32'(table_verdict_result_s3.events.unique_b);

  covergroup hsr_verdict_port_cg @(posedge clk);
    option.per_instance = 1;
    head_a_cp: coverpoint verdict_head_reason[PORT_A] iff (rst_n && verdict_head_valid[PORT_A]) {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins disabled = {REASON_DISABLED};
      bins frame_ended = {REASON_FRAME_ENDED};
    }
    head_b_cp: coverpoint verdict_head_reason[PORT_B] iff (rst_n && verdict_head_valid[PORT_B]) {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins disabled = {REASON_DISABLED};
      bins frame_ended = {REASON_FRAME_ENDED};
    }
    end_a_cp: coverpoint verdict_end_reason[PORT_A] iff (rst_n && verdict_end_valid[PORT_A]) {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins link_local = {REASON_LINK_LOCAL};
      bins untagged = {REASON_UNTAGGED};
      bins bad_tag = {REASON_BAD_TAG};
      bins mac_error = {REASON_MAC_ERROR};
      bins disabled = {REASON_DISABLED};
      bins no_trailer = {REASON_NO_TRAILER};
    }
    end_b_cp: coverpoint verdict_end_reason[PORT_B] iff (rst_n && verdict_end_valid[PORT_B]) {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins link_local = {REASON_LINK_LOCAL};
      bins untagged = {REASON_UNTAGGED};
      bins bad_tag = {REASON_BAD_TAG};
      bins mac_error = {REASON_MAC_ERROR};
      bins disabled = {REASON_DISABLED};
      bins no_trailer = {REASON_NO_TRAILER};
    }
    end_i_cp: coverpoint verdict_end_reason[PORT_I] iff (rst_n && verdict_end_valid[PORT_I]) {
      bins accept = {REASON_ACCEPT};
      bins link_local = {REASON_LINK_LOCAL};
      bins mac_error = {REASON_MAC_ERROR};
      bins disabled = {REASON_DISABLED};
      bins tagged_in = {REASON_TAGGED_IN};
    }
    head_forward_cp: coverpoint verdict_head_forward iff (rst_n && (|verdict_head_forward)) {
      bins a = {2'b01}; bins b = {2'b10}; bins both = {2'b11};
    }
    end_a_route_cp: coverpoint end_route[PORT_A] iff (rst_n && verdict_end_valid[PORT_A]) {
      bins none = {2'b00}; bins deliver = {2'b01}; bins forward = {2'b10}; bins both = {2'b11};
    }
    end_b_route_cp: coverpoint end_route[PORT_B] iff (rst_n && verdict_end_valid[PORT_B]) {
      bins none = {2'b00}; bins deliver = {2'b01}; bins forward = {2'b10}; bins both = {2'b11};
    }
    end_i_edit_cp: coverpoint verdict_end_edit[PORT_I]
        iff (rst_n && verdict_end_valid[PORT_I] && end_route[PORT_I] == 2'b10) {
      bins none = {EDIT_NONE}; bins add = {EDIT_ADD};
    }
    head_with_end_cp: coverpoint (|verdict_head_valid) && (|verdict_end_valid) iff (rst_n) {
      bins same_cycle = {1'b1};
    }
    several_ends_cp: coverpoint $countones(
        verdict_end_valid
    ) iff (rst_n) {
      bins two = {2}; bins three = {3};
    }
  endgroup

  covergroup hsr_counter_cg @(posedge clk);
    option.per_instance = 1;
    clear_cp: coverpoint count_meets_clear iff (rst_n) {bins count_lost = {1'b1};}
    unique_cp: coverpoint unique_step iff (rst_n && table_verdict_result_s3.valid) {
      bins one = {1}; bins several = {[2 : NUM_WAYS]};
    }
    live_evict_cp: coverpoint verdict_regs_live_evict iff (rst_n) {bins counted = {1'b1};}
    overrun_cp: coverpoint parser_units_overrun iff (rst_n && (|parser_units_overrun)) {
      bins a = {3'b001}; bins b = {3'b010}; bins i = {3'b100};
    }
  endgroup

  hsr_verdict_port_cg verdict_coverage = new();
  hsr_counter_cg      counter_coverage = new();

endmodule

bind dmp_hsr_verdict dmp_hsr_verdict_checker u_verdict_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .table_verdict_result_s3 (table_verdict_result_s3),
    .parser_units_overrun    (parser_units_overrun),
    .regs_verdict_count_clear(regs_verdict_count_clear),
    .verdict_head_valid      (verdict_head_valid),
    .verdict_head_forward    (verdict_head_forward),
    .verdict_head_reason     (verdict_head_reason),
    .verdict_end_valid       (verdict_end_valid),
    .verdict_end_dest        (verdict_end_dest),
    .verdict_end_edit        (verdict_end_edit),
    .verdict_end_reason      (verdict_end_reason),
    .verdict_end_seq         (verdict_end_seq),
    .verdict_end_lsdu_size   (verdict_end_lsdu_size),
    .verdict_regs_counters   (verdict_regs_counters),
    .verdict_regs_live_evict (verdict_regs_live_evict)
);
