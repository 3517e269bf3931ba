// HSR verdict stage and counters

module dmp_hsr_verdict
  import dmp_hsr_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  dmp_hsr_result_t                                 table_verdict_result_s3,
    input  logic            [    NUM_TAPS-1:0]              parser_units_overrun,
    input  logic                                            regs_verdict_count_clear,
    output logic            [    NUM_RING-1:0]              verdict_head_valid,
    output logic            [    NUM_RING-1:0]              verdict_head_forward,
    output dmp_hsr_reason_e [    NUM_RING-1:0]              verdict_head_reason,
    output logic            [    NUM_TAPS-1:0]              verdict_end_valid,
    output dmp_hsr_dest_t   [    NUM_TAPS-1:0]              verdict_end_dest,
    output dmp_hsr_edit_e   [    NUM_TAPS-1:0]              verdict_end_edit,
    output dmp_hsr_reason_e [    NUM_TAPS-1:0]              verdict_end_reason,
    output logic            [    NUM_TAPS-1:0][  SEQ_W-1:0] verdict_end_seq,
    output logic            [    NUM_TAPS-1:0][ LSDU_W-1:0] verdict_end_lsdu_size,
    output logic            [NUM_COUNTERS-1:0][COUNT_W-1:0] verdict_regs_counters,
    output logic                                            verdict_regs_live_evict
);

  // A result with no slot wait comes PARSE_CYCLES + 5 cycles after its beat,
  // and the hold and output flops add one cycle each
  localparam int unsigned RESULT_DELAY = PARSE_CYCLES + 5;
  localparam int unsigned HEAD_HOLD_BASE = HEAD_LATENCY - RESULT_DELAY - 2;
  localparam int unsigned END_HOLD_BASE = END_LATENCY - RESULT_DELAY - 2;

  typedef struct packed {
    logic            forward;
    dmp_hsr_reason_e reason;
  } head_fields_t;

  typedef struct packed {
    dmp_hsr_dest_t     dest;
    dmp_hsr_edit_e     edit;
    dmp_hsr_reason_e   reason;
    logic [SEQ_W-1:0]  seq;
    logic [LSDU_W-1:0] lsdu_size;
  } end_fields_t;

  // Holding lanes
  logic         [    NUM_RING-1:0]                  head_capture;
  head_fields_t                                     head_fields;
  head_fields_t [    NUM_RING-1:0]                  head_verdict;
  logic         [    NUM_TAPS-1:0]                  end_capture;
  end_fields_t                                      end_fields;
  end_fields_t  [    NUM_TAPS-1:0]                  end_verdict;

  // Counter events
  logic                                             result_valid;
  logic                                             result_end;
  logic         [NUM_COUNTERS-1:0]                  count_event;
  logic         [NUM_COUNTERS-1:0][WAY_COUNT_W-1:0] count_step;
  logic         [NUM_COUNTERS-1:0][    COUNT_W-1:0] count_q;

  // Decode the result lane
  assign result_valid = table_verdict_result_s3.valid;

  always_comb begin
    for (int port = 0; port < NUM_RING; port++) begin
      head_capture[port] = result_valid
          && (table_verdict_result_s3.kind == dmp_hsr_kind_e'(int'(KIND_A_HEAD) + port));
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      end_capture[port] = result_valid
          && (table_verdict_result_s3.kind == dmp_hsr_kind_e'(int'(KIND_A_END) + port));
    end
  end

  always_comb begin
    head_fields.forward  = table_verdict_result_s3.forward;
    head_fields.reason   = table_verdict_result_s3.reason;
    end_fields.dest      = table_verdict_result_s3.dest;
    end_fields.edit      = table_verdict_result_s3.edit;
    end_fields.reason    = table_verdict_result_s3.reason;
    end_fields.seq       = table_verdict_result_s3.seq;
    end_fields.lsdu_size = table_verdict_result_s3.lsdu_size;
  end

  // Head lanes of A and B
  dmp_hsr_verdict_hold #(
      .LANES    (NUM_RING),
      .FIELDS_W ($bits(head_fields_t)),
      .HOLD_BASE(HEAD_HOLD_BASE)
  ) u_head_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .result_capture  (head_capture),
      .result_slot_wait(table_verdict_result_s3.slot_wait),
      .result_fields   (head_fields),
      .verdict_valid   (verdict_head_valid),
      .verdict_fields  (head_verdict)
  );

  // End lanes of A, B and I
  dmp_hsr_verdict_hold #(
      .LANES    (NUM_TAPS),
      .FIELDS_W ($bits(end_fields_t)),
      .HOLD_BASE(END_HOLD_BASE)
  ) u_end_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .result_capture  (end_capture),
      .result_slot_wait(table_verdict_result_s3.slot_wait),
      .result_fields   (end_fields),
      .verdict_valid   (verdict_end_valid),
      .verdict_fields  (end_verdict)
  );

  // Split the held fields into the verdict ports
  always_comb begin
    for (int port = 0; port < NUM_RING; port++) begin
      verdict_head_forward[port] = head_verdict[port].forward;
      verdict_head_reason[port]  = head_verdict[port].reason;
    end
    for (int port = 0; port < NUM_TAPS; port++) begin
      verdict_end_dest[port]      = end_verdict[port].dest;
      verdict_end_edit[port]      = end_verdict[port].edit;
      verdict_end_reason[port]    = end_verdict[port].reason;
      verdict_end_seq[port]       = end_verdict[port].seq;
      verdict_end_lsdu_size[port] = end_verdict[port].lsdu_size;
    end
  end

  // Map the result to counter events, at most one result per cycle
  assign result_end = |end_capture;

  always_comb begin
    count_event = '0;

    // Copies sent
    count_event[CNT_TX_A] = (head_capture[PORT_B] && table_verdict_result_s3.forward)
        || (result_end && table_verdict_result_s3.dest.to_a);
    count_event[CNT_TX_B] = (head_capture[PORT_A] && table_verdict_result_s3.forward)
        || (result_end && table_verdict_result_s3.dest.to_b);
    count_event[CNT_TX_C] = result_end && table_verdict_result_s3.dest.to_i;

    // Per-port events of end tokens
    count_event[CNT_RX_A] = end_capture[PORT_A] && table_verdict_result_s3.events.rx;
    count_event[CNT_RX_B] = end_capture[PORT_B] && table_verdict_result_s3.events.rx;
    count_event[CNT_RX_C] = end_capture[PORT_I] && table_verdict_result_s3.events.rx;
    count_event[CNT_ERRORS_A] = end_capture[PORT_A] && table_verdict_result_s3.events.error;
    count_event[CNT_ERRORS_B] = end_capture[PORT_B] && table_verdict_result_s3.events.error;
    count_event[CNT_ERRORS_C] = end_capture[PORT_I] && table_verdict_result_s3.events.error;
    count_event[CNT_ERR_WRONG_LAN_A] =
        end_capture[PORT_A] && table_verdict_result_s3.events.wrong_lan;
    count_event[CNT_ERR_WRONG_LAN_B] =
        end_capture[PORT_B] && table_verdict_result_s3.events.wrong_lan;
    count_event[CNT_DUPLICATE_A] = end_capture[PORT_A] && table_verdict_result_s3.events.duplicate;
    count_event[CNT_DUPLICATE_B] = end_capture[PORT_B] && table_verdict_result_s3.events.duplicate;
    count_event[CNT_MULTI_A] = end_capture[PORT_A] && table_verdict_result_s3.events.multi;
    count_event[CNT_MULTI_B] = end_capture[PORT_B] && table_verdict_result_s3.events.multi;
    count_event[CNT_OWN_RX_A] = end_capture[PORT_A] && table_verdict_result_s3.events.own_rx;
    count_event[CNT_OWN_RX_B] = end_capture[PORT_B] && table_verdict_result_s3.events.own_rx;

    // Table events of any token, the maintenance token included
    count_event[CNT_UNIQUE_A] = result_valid && (table_verdict_result_s3.events.unique_a != '0);
    count_event[CNT_UNIQUE_B] = result_valid && (table_verdict_result_s3.events.unique_b != '0);
    count_event[CNT_LIVE_EVICT] = result_valid && table_verdict_result_s3.events.live_evict;

    // Descriptors lost to the tap rule
    count_event[CNT_OVERRUN_A] = parser_units_overrun[PORT_A];
    count_event[CNT_OVERRUN_B] = parser_units_overrun[PORT_B];
    count_event[CNT_OVERRUN_I] = parser_units_overrun[PORT_I];
  end

  // Step by one, except the unique counters, which take every entry that a sweep frees
  always_comb begin
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      count_step[counter] = WAY_COUNT_W'(1);
    end
    count_step[CNT_UNIQUE_A] = table_verdict_result_s3.events.unique_a;
    count_step[CNT_UNIQUE_B] = table_verdict_result_s3.events.unique_b;
  end

  // Count, a clear wins over an event of the same cycle
  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[counter] <= '0;
      end else if (regs_verdict_count_clear) begin
        count_q[counter] <= '0;
      end else if (count_event[counter]) begin
        count_q[counter] <= count_q[counter] + COUNT_W'(count_step[counter]);
      end
    end
  end

  assign verdict_regs_counters   = count_q;
  assign verdict_regs_live_evict = result_valid && table_verdict_result_s3.events.live_evict;

endmodule
