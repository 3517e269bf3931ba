// Correction arithmetic

module dmp_tc_correction
  import dmp_tc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Time, epoch and the MAC's offset
    input logic [   TOD_W-1:0] tod_ns,
    input logic [ EPOCH_W-1:0] step_units_epoch_q,
    input logic [OFFSET_W-1:0] out_offset,

    // First beat taken by the MAC
    input logic line_correction_first_taken,

    // Frame context latched at the first beat
    input logic                    corrector_correction_stamp_valid,
    input logic [     EPOCH_W-1:0] corrector_correction_epoch,
    input logic [STAMP_TIME_W-1:0] corrector_correction_ingress_time,
    input logic [   LATENCY_W-1:0] corrector_correction_tx_latency,
    input logic [   LATENCY_W-1:0] corrector_correction_link_delay,
    input logic [ RESIDENCE_W-1:0] corrector_correction_max_residence,

    // Incoming correctionField, one big-endian word a beat
    input logic              corrector_correction_word_valid,
    input logic [DATA_W-1:0] corrector_correction_word,
    input logic              corrector_correction_word_last,

    // New correctionField and egress wire time
    output logic                    correction_line_ready,
    output logic [CORRECTION_W-1:0] correction_line_value,
    output logic                    correction_corrector_saturated,
    output logic [ WIRE_TIME_W-1:0] correction_corrector_wire_time
);

  localparam int unsigned HALF_W = CORRECTION_W / 2;
  localparam int unsigned STAMP_HALF_W = STAMP_TIME_W / 2;
  localparam int unsigned TOD_KEPT_W = STAMP_TIME_W;
  localparam int unsigned TOD_LOW_W = HALF_W - FRACTION_W;

  // Pipeline steps after the first beat is taken in cycle a. Step k acts in cycle a + k + 1,
  // so the offset is taken by the step of cycle a + TX_OFFSET_DELAY.
  localparam int unsigned STEP_LATENCY = 0;
  localparam int unsigned STEP_TIME_HIGH = 1;
  localparam int unsigned STEP_DIFFERENCE_LOW = TX_OFFSET_DELAY - 1;
  localparam int unsigned STEP_DIFFERENCE_HIGH = STEP_DIFFERENCE_LOW + 1;
  localparam int unsigned STEP_OFFSET_LOW = STEP_DIFFERENCE_LOW + 2;
  localparam int unsigned STEP_OFFSET_HIGH = STEP_DIFFERENCE_LOW + 3;
  localparam int unsigned STEP_LIMIT = STEP_DIFFERENCE_LOW + 4;
  localparam int unsigned STAGES = STEP_LIMIT + 1;

  logic [      STAGES-1:0] step_q;
  logic [  TOD_KEPT_W-1:0] tod_q;

  // Egress time before the offset
  logic [        HALF_W:0] base_low_q;
  logic [      HALF_W-1:0] base_high_q;
  logic [CORRECTION_W-1:0] base;

  // Base minus ingress time, with and without the link delay
  logic [  STAMP_HALF_W:0] difference_low_q;
  logic [STAMP_HALF_W+1:0] linked_low_q;
  logic [STAMP_TIME_W-1:0] difference_q;
  logic [STAMP_TIME_W-1:0] linked_q;
  logic [    OFFSET_W-1:0] offset_q;

  // Residence, residence plus link delay, and egress time
  logic [  STAMP_HALF_W:0] residence_low_q;
  logic [  STAMP_HALF_W:0] total_low_q;
  logic [        HALF_W:0] wire_low_q;
  logic [STAMP_TIME_W-1:0] residence_q;
  logic [STAMP_TIME_W-1:0] total_q;
  logic [ WIRE_TIME_W-1:0] wire_time_q;

  // Checks
  logic                    stamp_ok_q;
  logic                    epoch_ok_q;
  logic                    presaturate_q;
  logic                    total_done_q;

  // Incoming correctionField and the sum
  logic [CORRECTION_W-1:0] field_q;
  logic                    field_done_q;
  logic [        HALF_W:0] sum_low_q;
  logic [      HALF_W-1:0] sum_high_q;
  logic [      HALF_W-1:0] sum_high;
  logic                    saturated_q;
  logic [             1:0] sum_valid_q;

  logic [STAMP_TIME_W-1:0] limit;
  logic                    unused_tod;

  // Step through the pipeline once per frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (line_correction_first_taken) begin
      step_q <= STAGES'(1);
    end else begin
      step_q <= {step_q[STAGES-2:0], 1'b0};
    end
  end

  assign unused_tod = ^tod_ns[TOD_W-1:TOD_KEPT_W];

  // Take the time of day in cycle a
  always_ff @(posedge clk) begin
    if (line_correction_first_taken) begin
      tod_q <= tod_ns[TOD_KEPT_W-1:0];
    end
  end

  // Add the transmit latency, low half then high half
  always_ff @(posedge clk) begin
    if (step_q[STEP_LATENCY]) begin
      base_low_q <= {1'b0, tod_q[TOD_LOW_W-1:0], {FRACTION_W{1'b0}}} +
          (HALF_W + 1)'(corrector_correction_tx_latency);
    end
    if (step_q[STEP_TIME_HIGH]) begin
      base_high_q <= tod_q[TOD_KEPT_W-1:TOD_LOW_W] + HALF_W'(base_low_q[HALF_W]);
    end
  end

  assign base = {base_high_q, base_low_q[HALF_W-1:0]};

  // Check the stamp and the epoch, E(a) being the epoch in cycle a + 1
  always_ff @(posedge clk) begin
    if (step_q[STEP_LATENCY]) begin
      stamp_ok_q <= corrector_correction_stamp_valid;
      epoch_ok_q <= step_units_epoch_q == corrector_correction_epoch;
    end
  end

  // Subtract the ingress time, and add the link delay in a second sum
  always_ff @(posedge clk) begin
    if (step_q[STEP_DIFFERENCE_LOW]) begin
      offset_q <= out_offset;
      difference_low_q <= {1'b0, base[STAMP_HALF_W-1:0]} +
          {1'b0, ~corrector_correction_ingress_time[STAMP_HALF_W-1:0]} + (STAMP_HALF_W + 1)'(1);
      linked_low_q <= {2'b0, base[STAMP_HALF_W-1:0]} +
          {2'b0, ~corrector_correction_ingress_time[STAMP_HALF_W-1:0]} + (STAMP_HALF_W + 2)'(1) +
          {2'b0, corrector_correction_link_delay[STAMP_HALF_W-1:0]};
    end
    if (step_q[STEP_DIFFERENCE_HIGH]) begin
      difference_q <= {
        base[STAMP_TIME_W-1:STAMP_HALF_W] +
            ~corrector_correction_ingress_time[STAMP_TIME_W-1:STAMP_HALF_W] +
            STAMP_HALF_W'(difference_low_q[STAMP_HALF_W]),
        difference_low_q[STAMP_HALF_W-1:0]
      };
      linked_q <= {
        base[STAMP_TIME_W-1:STAMP_HALF_W] +
            ~corrector_correction_ingress_time[STAMP_TIME_W-1:STAMP_HALF_W] +
            STAMP_HALF_W'(corrector_correction_link_delay[LATENCY_W-1:STAMP_HALF_W]) +
            STAMP_HALF_W'(linked_low_q[STAMP_HALF_W+1:STAMP_HALF_W]),
        linked_low_q[STAMP_HALF_W-1:0]
      };
    end
  end

  // Add the offset to the residence, to the total and to the egress time
  always_ff @(posedge clk) begin
    if (step_q[STEP_OFFSET_LOW]) begin
      residence_low_q <= {1'b0, difference_q[STAMP_HALF_W-1:0]} + (STAMP_HALF_W + 1)'(offset_q);
      total_low_q <= {1'b0, linked_q[STAMP_HALF_W-1:0]} + (STAMP_HALF_W + 1)'(offset_q);
      wire_low_q <= {1'b0, base[HALF_W-1:0]} + (HALF_W + 1)'(offset_q);
    end
    if (step_q[STEP_OFFSET_HIGH]) begin
      residence_q <= {
        difference_q[STAMP_TIME_W-1:STAMP_HALF_W] + STAMP_HALF_W'(residence_low_q[STAMP_HALF_W]),
        residence_low_q[STAMP_HALF_W-1:0]
      };
      total_q <= {
        linked_q[STAMP_TIME_W-1:STAMP_HALF_W] + STAMP_HALF_W'(total_low_q[STAMP_HALF_W]),
        total_low_q[STAMP_HALF_W-1:0]
      };
      wire_time_q <= {
        base[CORRECTION_W-1:HALF_W] + HALF_W'(wire_low_q[HALF_W]), wire_low_q[HALF_W-1:0]
      };
    end
  end

  // Compare the residence with the limit, a negative one always above it
  assign limit = {1'b0, corrector_correction_max_residence, {FRACTION_W{1'b0}}};

  always_ff @(posedge clk) begin
    if (step_q[STEP_LIMIT]) begin
      presaturate_q <= !stamp_ok_q || !epoch_ok_q || residence_q > limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_done_q <= 1'b0;
    end else if (line_correction_first_taken) begin
      total_done_q <= 1'b0;
    end else if (step_q[STEP_LIMIT]) begin
      total_done_q <= 1'b1;
    end
  end

  // Shift the incoming correctionField in
  always_ff @(posedge clk) begin
    if (corrector_correction_word_valid) begin
      field_q <= {field_q[CORRECTION_W-DATA_W-1:0], corrector_correction_word};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_done_q <= 1'b0;
    end else if (line_correction_first_taken) begin
      field_done_q <= 1'b0;
    end else if (corrector_correction_word_valid && corrector_correction_word_last) begin
      field_done_q <= 1'b1;
    end
  end

  // Add in two halves, free running on inputs that hold still once both are done
  assign sum_high = field_q[CORRECTION_W-1:HALF_W] + HALF_W'(total_q[STAMP_TIME_W-1:HALF_W]) +
      HALF_W'(sum_low_q[HALF_W]);

  always_ff @(posedge clk) begin
    sum_low_q   <= {1'b0, field_q[HALF_W-1:0]} + {1'b0, total_q[HALF_W-1:0]};
    sum_high_q  <= sum_high;
    saturated_q <= presaturate_q || (!field_q[CORRECTION_W-1] && sum_high[HALF_W-1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= '0;
    end else if (line_correction_first_taken) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= {sum_valid_q[0], field_done_q && total_done_q};
    end
  end

  assign correction_line_ready = sum_valid_q[1];
  assign correction_line_value = saturated_q ? CORRECTION_SATURATED : {sum_high_q, sum_low_q[HALF_W-1:0]};
  assign correction_corrector_saturated = saturated_q;
  assign correction_corrector_wire_time = wire_time_q;

endmodule
