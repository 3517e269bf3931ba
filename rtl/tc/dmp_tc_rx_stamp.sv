// Receive stamper

module dmp_tc_rx_stamp
  import dmp_tc_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [    TOD_W-1:0] tod_ns,
    input  logic           [  EPOCH_W-1:0] step_units_epoch_q,
    input  dmp_tc_config_t                 regs_units_config,
    input  logic           [LATENCY_W-1:0] regs_units_rx_latency,
    input  logic                           rx_tvalid,
    input  logic           [   DATA_W-1:0] rx_tdata,
    input  logic           [   KEEP_W-1:0] rx_tkeep,
    input  logic                           rx_tlast,
    input  logic                           rx_tuser,
    input  logic           [ OFFSET_W-1:0] rx_offset,
    output logic                           stamp_valid,
    output dmp_tc_stamp_t                  stamp,
    output logic                           stamp_queue_valid,
    output dmp_tc_record_t                 stamp_queue_record
);

  localparam int unsigned OCTET_W = 8;
  localparam int unsigned WORD_W = 2 * OCTET_W;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned IDLE_W = $clog2(ARM_IDLE_CYCLES + 1);
  localparam int unsigned HEADER_BEAT_W = 5;
  localparam int unsigned DELAY_W = LATENCY_W + 1;
  localparam int unsigned TOD_NS_W = WIRE_TIME_W - FRACTION_W;

  // Beat index of the type word for each tag combination
  localparam logic [BEAT_W-1:0] BEAT_TYPE = 4'd6;
  localparam logic [BEAT_W-1:0] BEAT_VLAN_TYPE = 4'd8;
  localparam logic [BEAT_W-1:0] BEAT_HSR_TYPE = 4'd9;
  localparam logic [BEAT_W-1:0] BEAT_VLAN_HSR_TYPE = 4'd11;
  localparam logic [BEAT_W-1:0] BEAT_LIMIT = '1;

  // Header words used, counted from the word at the header start
  localparam logic [HEADER_BEAT_W-1:0] HEADER_TYPE_VERSION = 5'd0;
  localparam logic [HEADER_BEAT_W-1:0] HEADER_DOMAIN = 5'd2;
  localparam logic [HEADER_BEAT_W-1:0] HEADER_SEQUENCE = 5'd15;
  localparam logic [HEADER_BEAT_W-1:0] HEADER_LAST = 5'd16;
  localparam logic [HEADER_BEAT_W-1:0] HEADER_LIMIT = 5'd17;

  // Arming and framing
  logic                                      armed_q;
  logic           [              IDLE_W-1:0] idle_count_q;
  logic           [              IDLE_W-1:0] idle_count_next;
  logic                                      in_frame_q;
  logic                                      frame_start;
  logic           [              BEAT_W-1:0] beat_index_q;
  logic           [              BEAT_W-1:0] beat_position;
  logic           [              WORD_W-1:0] tap_word;

  // Tag and header walk
  logic                                      vlan_q;
  logic                                      hsr_q;
  logic                                      type_beat;
  logic                                      ptp_q;
  logic           [       HEADER_BEAT_W-1:0] header_beat_q;
  logic                                      header_beat;
  logic                                      header_complete_q;
  logic           [      MESSAGE_TYPE_W-1:0] message_type_q;
  logic           [                     3:0] version_q;
  logic           [            DOMAIN_W-1:0] domain_q;
  logic           [       SEQUENCE_ID_W-1:0] sequence_id_q;

  // Values taken at the first beat
  logic                                      frame_armed_q;
  logic           [            TOD_NS_W-1:0] frame_tod_q;
  logic           [             DELAY_W-1:0] frame_delay_q;
  logic                                      frame_enable_q;
  logic                                      frame_domain_filter_q;
  logic           [            DOMAIN_W-1:0] frame_domain_q;
  logic           [MESSAGE_CLASS_MASK_W-1:0] frame_capture_mask_q;
  logic                                      epoch_pending_q;
  logic           [             EPOCH_W-1:0] frame_epoch_q;
  logic                                      frame_error_q;

  // Stage 1, the cycle after tlast
  logic                                      end_valid_p1;
  logic           [             EPOCH_W-1:0] end_epoch_p1;
  logic           [         WIRE_TIME_W-1:0] end_wire_time_p1;
  dmp_tc_class_e                             end_class_p1;
  logic           [      MESSAGE_TYPE_W-1:0] end_message_type_p1;
  logic                                      end_domain_pass_p1;
  logic                                      end_capture_p1;
  dmp_tc_stamp_t                             end_stamp_p1;
  dmp_tc_record_t                            end_record_p1;

  // Stage 2, stamp and record
  logic                                      stamp_valid_p2;
  dmp_tc_stamp_t                             stamp_p2;
  logic                                      record_valid_p2;
  dmp_tc_record_t                            record_p2;

  logic                                      unused_inputs;

  // Order the beat as a big-endian word
  assign tap_word = {rx_tdata[OCTET_W-1:0], rx_tkeep[1] ? rx_tdata[WORD_W-1:OCTET_W] : 8'h00};

  // Arm after an idle run or a tlast, disarm on any beat
  assign idle_count_next = (idle_count_q == IDLE_W'(ARM_IDLE_CYCLES))
      ? idle_count_q : idle_count_q + IDLE_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (rx_tvalid) begin
      idle_count_q <= '0;
    end else begin
      idle_count_q <= idle_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (rx_tvalid) begin
      armed_q <= rx_tlast;
    end else if (idle_count_next == IDLE_W'(ARM_IDLE_CYCLES)) begin
      armed_q <= 1'b1;
    end
  end

  // Start a frame on an armed beat or on the first beat after reset
  assign frame_start   = rx_tvalid && (armed_q || !in_frame_q);
  assign beat_position = frame_start ? '0 : beat_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      beat_index_q <= '0;
    end else if (rx_tvalid) begin
      in_frame_q   <= !rx_tlast;
      beat_index_q <= (beat_position == BEAT_LIMIT) ? BEAT_LIMIT : beat_position + BEAT_W'(1);
    end
  end

  // Find the tags and the type word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_q <= 1'b0;
      hsr_q  <= 1'b0;
    end else if (frame_start) begin
      vlan_q <= 1'b0;
      hsr_q  <= 1'b0;
    end else if (rx_tvalid && (beat_position == BEAT_TYPE)) begin
      vlan_q <= tap_word == TPID_VLAN;
      hsr_q  <= tap_word == ETHERTYPE_HSR;
    end else if (rx_tvalid && (beat_position == BEAT_VLAN_TYPE) && vlan_q) begin
      hsr_q <= tap_word == ETHERTYPE_HSR;
    end
  end

  always_comb begin
    type_beat = 1'b0;
    if (rx_tvalid && !frame_start) begin
      unique case (beat_position)
        BEAT_TYPE:          type_beat = (tap_word != TPID_VLAN) && (tap_word != ETHERTYPE_HSR);
        BEAT_VLAN_TYPE:     type_beat = vlan_q && (tap_word != ETHERTYPE_HSR);
        BEAT_HSR_TYPE:      type_beat = hsr_q && !vlan_q;
        BEAT_VLAN_HSR_TYPE: type_beat = vlan_q && hsr_q;
        default:            type_beat = 1'b0;
      endcase
    end
  end

  // Count header words after a PTP type word
  assign header_beat = rx_tvalid && !frame_start && ptp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptp_q         <= 1'b0;
      header_beat_q <= '0;
    end else if (frame_start) begin
      ptp_q         <= 1'b0;
      header_beat_q <= '0;
    end else if (type_beat) begin
      ptp_q         <= tap_word == ETHERTYPE_PTP;
      header_beat_q <= '0;
    end else if (header_beat && (header_beat_q != HEADER_LIMIT)) begin
      header_beat_q <= header_beat_q + HEADER_BEAT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_complete_q <= 1'b0;
    end else if (frame_start) begin
      header_complete_q <= 1'b0;
    end else if (header_beat && (header_beat_q == HEADER_LAST) && rx_tkeep[1]) begin
      header_complete_q <= 1'b1;
    end
  end

  // Take the header fields. They are read only for a complete header.
  always_ff @(posedge clk) begin
    if (header_beat && (header_beat_q == HEADER_TYPE_VERSION)) begin
      message_type_q <= tap_word[WORD_W-5:OCTET_W];
      version_q      <= tap_word[3:0];
    end
    if (header_beat && (header_beat_q == HEADER_DOMAIN)) begin
      domain_q <= tap_word[WORD_W-1:OCTET_W];
    end
    if (header_beat && (header_beat_q == HEADER_SEQUENCE)) begin
      sequence_id_q <= tap_word;
    end
  end

  // Sample the time, delay and configuration at the first beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_armed_q         <= 1'b0;
      frame_enable_q        <= 1'b0;
      frame_domain_filter_q <= 1'b0;
      frame_domain_q        <= '0;
      frame_capture_mask_q  <= '0;
    end else if (frame_start) begin
      frame_armed_q         <= armed_q;
      frame_enable_q        <= regs_units_config.enable;
      frame_domain_filter_q <= regs_units_config.domain_filter;
      frame_domain_q        <= regs_units_config.domain;
      frame_capture_mask_q  <= regs_units_config.rx_capture_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_tod_q   <= tod_ns[TOD_NS_W-1:0];
      frame_delay_q <= DELAY_W'(regs_units_rx_latency) + DELAY_W'(rx_offset);
    end
  end

  // Take the epoch one cycle after the first beat, where E(n) appears
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_pending_q <= 1'b0;
    end else begin
      epoch_pending_q <= frame_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_epoch_q <= '0;
    end else if (epoch_pending_q) begin
      frame_epoch_q <= step_units_epoch_q;
    end
  end

  // Collect MAC errors over the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_error_q <= 1'b0;
    end else if (frame_start) begin
      frame_error_q <= rx_tuser;
    end else if (rx_tvalid && rx_tuser) begin
      frame_error_q <= 1'b1;
    end
  end

  // Mark the cycle after every tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_p1 <= 1'b0;
    end else begin
      end_valid_p1 <= rx_tvalid && rx_tlast;
    end
  end

  // Build the stamp and the record from the frame registers. A frame that
  // starts in this cycle replaces them only at its end.
  assign end_epoch_p1 = epoch_pending_q ? step_units_epoch_q : frame_epoch_q;
  assign end_wire_time_p1 = {frame_tod_q, FRACTION_W'(0)} - WIRE_TIME_W'(frame_delay_q);

  always_comb begin
    end_class_p1        = CLASS_OTHER;
    end_message_type_p1 = '0;
    if (ptp_q && header_complete_q && (version_q == PTP_VERSION)) begin
      end_message_type_p1 = message_type_q;
      end_class_p1 = (message_type_q[MESSAGE_TYPE_W-1:2] == '0) ? CLASS_EVENT : CLASS_GENERAL;
    end
  end

  assign end_domain_pass_p1 = !frame_domain_filter_q || (domain_q == frame_domain_q);
  assign end_capture_p1 = end_valid_p1 && frame_armed_q && frame_enable_q && !frame_error_q
      && (end_class_p1 == CLASS_EVENT) && end_domain_pass_p1
      && frame_capture_mask_q[message_type_q[1:0]];

  always_comb begin
    end_stamp_p1 = '0;
    if (frame_armed_q) begin
      end_stamp_p1 = '{
          valid: 1'b1,
          epoch: end_epoch_p1,
          ingress_time: end_wire_time_p1[STAMP_TIME_W-1:0],
          msg_class: end_class_p1,
          message_type: end_message_type_p1
      };
    end
  end

  assign end_record_p1 = '{
          direction: DIRECTION_RX,
          port: PORT_W'(PORT),
          message_type: message_type_q,
          domain: domain_q,
          sequence_id: sequence_id_q,
          host_tag: '0,
          wire_time: end_wire_time_p1
      };

  // Issue the stamp two cycles after tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid_p2 <= 1'b0;
      stamp_p2       <= '0;
    end else if (end_valid_p1 || stamp_valid_p2) begin
      stamp_valid_p2 <= end_valid_p1;
      stamp_p2       <= end_valid_p1 ? end_stamp_p1 : '0;
    end
  end

  // Offer the record with the stamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_p2 <= 1'b0;
    end else begin
      record_valid_p2 <= end_capture_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (end_capture_p1) begin
      record_p2 <= end_record_p1;
    end
  end

  assign stamp_valid = stamp_valid_p2;
  assign stamp = stamp_p2;
  assign stamp_queue_valid = record_valid_p2;
  assign stamp_queue_record = record_p2;

  // Inputs the stamper does not need
  assign unused_inputs = ^{rx_tkeep[0], regs_units_config.mode, regs_units_config.fcs_present,
                           regs_units_config.max_residence, tod_ns[TOD_W-1:TOD_NS_W]};

endmodule
