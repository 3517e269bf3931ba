// Transmit corrector of one port

module dmp_tc_corrector
  import dmp_tc_pkg::*;
#(
    parameter int unsigned PORT       = 0,
    parameter int unsigned LINE_BEATS = DELAY_LINE_BEATS,
    parameter int unsigned LATENCY    = DELAY_CYCLES
) (
    input logic clk,
    input logic rst_n,

    // Time and configuration
    input logic                [    TOD_W-1:0] tod_ns,
    input logic                [  EPOCH_W-1:0] step_units_epoch_q,
    input dmp_tc_config_t                      regs_units_config,
    input dmp_tc_port_config_t [NUM_PORTS-1:0] regs_units_port_config,

    // Stream from the switch
    input  logic                          in_tvalid,
    input  logic             [DATA_W-1:0] in_tdata,
    input  logic             [KEEP_W-1:0] in_tkeep,
    input  logic                          in_tlast,
    input  logic                          in_tuser,
    input  dmp_tc_sideband_t              in_sideband,
    output logic                          in_tready,

    // Stream to the MAC
    output logic                out_tvalid,
    output logic [  DATA_W-1:0] out_tdata,
    output logic [  KEEP_W-1:0] out_tkeep,
    output logic                out_tlast,
    output logic                out_tuser,
    input  logic                out_tready,
    input  logic [OFFSET_W-1:0] out_offset,

    // Transmit capture record and counter events
    output logic                corrector_queue_valid,
    output dmp_tc_record_t      corrector_queue_record,
    output dmp_tc_port_events_t corrector_regs_events
);

  localparam int unsigned OCTET_W = 8;

  // Input handshake and the reset discard
  logic                                     in_accept;
  logic                                     in_synced_q;
  logic                                     beat_keep;
  logic                                     beat_frame;
  logic                                     beat_start;
  logic                                     drop_last;

  // Frame context latched at the first beat
  dmp_tc_config_t                           frame_config_q;
  dmp_tc_sideband_t                         frame_sideband_q;
  logic                [     LATENCY_W-1:0] frame_tx_latency_q;
  logic                [     LATENCY_W-1:0] frame_link_delay_q;
  logic                [     LATENCY_W-1:0] link_delay;
  logic                                     beat_enable;
  logic                                     unused_context;
  logic                                     beat_fcs;
  logic                                     frame_user_q;
  logic                                     beat_user;

  // Walk of the frame
  logic                                     walker_corrector_at_domain;
  logic                                     walker_corrector_at_cf;
  logic                [               1:0] walker_corrector_cf_index;
  logic                                     walker_corrector_at_cf_last;
  logic                                     walker_corrector_at_fcs_room;
  logic                                     walker_corrector_at_header_end;
  logic                                     walker_corrector_ptp_q;
  logic                                     walker_corrector_event_q;
  logic                [MESSAGE_TYPE_W-1:0] walker_corrector_message_type_q;
  logic                [      DOMAIN_W-1:0] walker_corrector_domain_q;
  logic                [ SEQUENCE_ID_W-1:0] walker_corrector_sequence_id_q;
  logic                                     walker_corrector_whole_q;

  // Correction decision
  logic                                     domain_ok;
  logic                                     source_ok;
  logic                                     candidate_q;
  logic                                     decided_q;
  logic                                     decide_here;
  logic                                     decide_end;
  logic                                     corrector_line_known_q;
  logic                                     corrector_line_correct_q;
  logic                                     beat_cf;
  logic                                     word_valid;
  logic                                     word_last;

  // Delay line, FCS check and correction
  logic                                     check_line_valid;
  logic                                     check_line_bad;
  logic                                     correction_line_ready;
  logic                [  CORRECTION_W-1:0] correction_line_value;
  logic                                     correction_corrector_saturated;
  logic                [   WIRE_TIME_W-1:0] correction_corrector_wire_time;
  logic                                     line_corrector_ready;
  logic                                     line_corrector_first_taken;
  logic                                     line_corrector_last_taken;
  logic                                     line_corrector_damaged;

  // Transmit record
  logic                                     record_wanted;
  logic                                     event_corrected;
  logic                                     event_unchanged;
  logic                                     event_saturated;
  logic                                     event_damaged;
  dmp_tc_port_events_t                      frame_events;
  logic                                     record_pending_q;
  logic                [MESSAGE_TYPE_W-1:0] record_message_type_q;
  logic                [      DOMAIN_W-1:0] record_domain_q;
  logic                [ SEQUENCE_ID_W-1:0] record_sequence_id_q;
  logic                [    HOST_TAG_W-1:0] record_host_tag_q;

  // Keep beats from the first start after reset. The handshake is taken from the ready
  // flop, which differs from in_tready only during reset, to keep rst_n off the data paths.
  assign in_accept  = in_tvalid && line_corrector_ready;
  assign beat_keep  = in_accept && (in_synced_q || in_sideband.start);
  assign beat_start = in_sideband.start;
  assign beat_frame = beat_keep && !beat_start;
  assign drop_last  = in_accept && !in_synced_q && !in_sideband.start && in_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_synced_q <= 1'b0;
    end else if (in_accept && in_sideband.start) begin
      in_synced_q <= 1'b1;
    end
  end

  // Latch the configuration and the sideband at the first beat. The arithmetic reads this
  // context up to edge a + 7 without a copy. A frame that is corrected or recorded has at
  // least 15 beats, so the next frame cannot overwrite it before edge a + 8.
  assign link_delay = in_sideband.ingress_port < SOURCE_PORT_W'(NUM_PORTS) ?
      regs_units_port_config[in_sideband.ingress_port[PORT_W-1:0]].link_delay : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_config_q   <= '0;
      frame_sideband_q <= '0;
    end else if (beat_keep && beat_start) begin
      frame_config_q   <= regs_units_config;
      frame_sideband_q <= in_sideband;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_keep && beat_start) begin
      frame_tx_latency_q <= regs_units_port_config[PORT].tx_latency;
      frame_link_delay_q <= regs_units_config.mode == MODE_P2P ? link_delay : '0;
    end
  end

  assign unused_context = ^{frame_config_q.rx_capture_mask, frame_sideband_q.start};

  assign beat_enable = beat_start ? regs_units_config.enable : frame_config_q.enable;
  assign beat_fcs = beat_start ? regs_units_config.fcs_present : frame_config_q.fcs_present;

  // Collect tuser over the frame
  assign beat_user = in_tuser || (!beat_start && frame_user_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_user_q <= 1'b0;
    end else if (beat_keep) begin
      frame_user_q <= beat_user;
    end
  end

  // Walk the header as it passes
  dmp_tc_walker u_walker (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .beat_valid                     (beat_keep),
      .beat_start                     (beat_start),
      .beat_data                      (in_tdata),
      .beat_keep                      (in_tkeep),
      .walker_corrector_at_domain     (walker_corrector_at_domain),
      .walker_corrector_at_cf         (walker_corrector_at_cf),
      .walker_corrector_cf_index      (walker_corrector_cf_index),
      .walker_corrector_at_cf_last    (walker_corrector_at_cf_last),
      .walker_corrector_at_fcs_room   (walker_corrector_at_fcs_room),
      .walker_corrector_at_header_end (walker_corrector_at_header_end),
      .walker_corrector_ptp_q         (walker_corrector_ptp_q),
      .walker_corrector_event_q       (walker_corrector_event_q),
      .walker_corrector_message_type_q(walker_corrector_message_type_q),
      .walker_corrector_domain_q      (walker_corrector_domain_q),
      .walker_corrector_sequence_id_q (walker_corrector_sequence_id_q),
      .walker_corrector_whole_q       (walker_corrector_whole_q)
  );

  // Decide at the domain beat whether the frame is one to correct
  assign domain_ok = !frame_config_q.domain_filter ||
      in_tdata[DOMAIN_W-1:0] == frame_config_q.domain;

  always_comb begin
    source_ok = 1'b0;
    if (frame_sideband_q.ingress_port < SOURCE_PORT_W'(NUM_PORTS)) begin
      source_ok = frame_config_q.mode == MODE_E2E || walker_corrector_message_type_q == MSG_SYNC;
    end else if (frame_sideband_q.ingress_port == HOST_PORT) begin
      source_ok = frame_sideband_q.one_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= 1'b0;
    end else if (beat_keep && beat_start) begin
      candidate_q <= 1'b0;
    end else if (beat_frame && walker_corrector_at_domain) begin
      candidate_q <= frame_config_q.enable && walker_corrector_event_q && domain_ok && source_ok;
    end
  end

  // Settle the length once the correctionField, and with an FCS four more octets, are in
  assign decide_here = frame_config_q.fcs_present ? walker_corrector_at_fcs_room :
      walker_corrector_at_cf_last;
  assign decide_end = beat_frame && candidate_q && !decided_q && (decide_here || in_tlast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
    end else if (beat_keep && beat_start) begin
      decided_q <= 1'b0;
    end else if (decide_end) begin
      decided_q <= 1'b1;
    end
  end

  // The decision stays with the frame until its tlast leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrector_line_known_q   <= 1'b0;
      corrector_line_correct_q <= 1'b0;
    end else if (decide_end) begin
      corrector_line_known_q   <= 1'b1;
      corrector_line_correct_q <= decide_here && in_tkeep[1];
    end else if (line_corrector_last_taken) begin
      corrector_line_known_q   <= 1'b0;
      corrector_line_correct_q <= 1'b0;
    end
  end

  // Pass the incoming correctionField words on
  assign beat_cf = beat_frame && candidate_q && walker_corrector_at_cf;
  assign word_valid = beat_cf;
  assign word_last = walker_corrector_at_cf_last && in_tkeep[1];

  // Delay line
  dmp_tc_delay_line #(
      .DEPTH  (LINE_BEATS),
      .LATENCY(LATENCY)
  ) u_delay_line (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .corrector_line_write      (beat_keep),
      .corrector_line_data       (in_tdata),
      .corrector_line_keep       (in_tkeep),
      .corrector_line_last       (in_tlast),
      .corrector_line_first      (beat_start),
      .corrector_line_user       (beat_user),
      .corrector_line_enable     (beat_enable),
      .corrector_line_fcs        (beat_fcs),
      .corrector_line_cf         (beat_cf),
      .corrector_line_cf_index   (walker_corrector_cf_index),
      .line_in_tready            (in_tready),
      .line_corrector_ready      (line_corrector_ready),
      .check_line_valid          (check_line_valid),
      .check_line_bad            (check_line_bad),
      .corrector_line_known      (corrector_line_known_q),
      .corrector_line_correct    (corrector_line_correct_q),
      .correction_line_ready     (correction_line_ready),
      .correction_line_value     (correction_line_value),
      .out_tvalid                (out_tvalid),
      .out_tdata                 (out_tdata),
      .out_tkeep                 (out_tkeep),
      .out_tlast                 (out_tlast),
      .out_tuser                 (out_tuser),
      .out_tready                (out_tready),
      .line_corrector_first_taken(line_corrector_first_taken),
      .line_corrector_last_taken (line_corrector_last_taken),
      .line_corrector_damaged    (line_corrector_damaged)
  );

  // Incoming FCS check
  dmp_tc_fcs_check u_fcs_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .corrector_check_write(beat_keep),
      .corrector_check_data (in_tdata),
      .corrector_check_keep (in_tkeep),
      .corrector_check_first(beat_start),
      .corrector_check_last (in_tlast),
      .check_line_valid     (check_line_valid),
      .check_line_bad       (check_line_bad)
  );

  // Correction arithmetic
  dmp_tc_correction u_correction (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .tod_ns                            (tod_ns),
      .step_units_epoch_q                (step_units_epoch_q),
      .out_offset                        (out_offset),
      .line_correction_first_taken       (line_corrector_first_taken),
      .corrector_correction_stamp_valid  (frame_sideband_q.stamp_valid),
      .corrector_correction_epoch        (frame_sideband_q.epoch),
      .corrector_correction_ingress_time (frame_sideband_q.ingress_time),
      .corrector_correction_tx_latency   (frame_tx_latency_q),
      .corrector_correction_link_delay   (frame_link_delay_q),
      .corrector_correction_max_residence(frame_config_q.max_residence),
      .corrector_correction_word_valid   (word_valid),
      .corrector_correction_word         ({in_tdata[OCTET_W-1:0], in_tdata[DATA_W-1:OCTET_W]}),
      .corrector_correction_word_last    (word_last),
      .correction_line_ready             (correction_line_ready),
      .correction_line_value             (correction_line_value),
      .correction_corrector_saturated    (correction_corrector_saturated),
      .correction_corrector_wire_time    (correction_corrector_wire_time)
  );

  // Hold a transmit record from the input tlast until the frame leaves
  assign record_wanted = beat_frame && in_tlast && frame_config_q.enable &&
      frame_sideband_q.ingress_port == HOST_PORT && frame_sideband_q.capture &&
      walker_corrector_ptp_q &&
      (walker_corrector_whole_q || (walker_corrector_at_header_end && in_tkeep[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending_q <= 1'b0;
    end else if (record_wanted) begin
      record_pending_q <= 1'b1;
    end else if (line_corrector_last_taken) begin
      record_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_wanted) begin
      record_message_type_q <= walker_corrector_message_type_q;
      record_domain_q       <= walker_corrector_domain_q;
      record_sequence_id_q  <= walker_corrector_sequence_id_q;
      record_host_tag_q     <= frame_sideband_q.host_tag;
    end
  end

  // Classify the frame as it leaves
  assign event_corrected = line_corrector_last_taken && corrector_line_correct_q &&
      !correction_corrector_saturated;
  assign event_unchanged = line_corrector_last_taken && !corrector_line_correct_q;
  assign event_saturated = line_corrector_last_taken && corrector_line_correct_q &&
      correction_corrector_saturated;
  assign event_damaged = line_corrector_last_taken && line_corrector_damaged;

  assign frame_events = '{
          corrected: event_corrected,
          unchanged: event_unchanged,
          saturated: event_saturated,
          reset_drop: drop_last,
          damaged: event_damaged
      };

  // Offer the record and the counter events in the cycle after the tlast leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrector_queue_valid <= 1'b0;
      corrector_regs_events <= '0;
    end else begin
      corrector_queue_valid <= line_corrector_last_taken && record_pending_q;
      corrector_regs_events <= frame_events;
    end
  end

  always_ff @(posedge clk) begin
    if (line_corrector_last_taken) begin
      corrector_queue_record <= '{
          direction: DIRECTION_TX,
          port: PORT_W'(PORT),
          message_type: record_message_type_q,
          domain: record_domain_q,
          sequence_id: record_sequence_id_q,
          host_tag: record_host_tag_q,
          wire_time: correction_corrector_wire_time
      };
    end
  end

endmodule
