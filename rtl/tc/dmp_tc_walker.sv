// Transmit header walker

module dmp_tc_walker
  import dmp_tc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      beat_valid,
    input  logic                      beat_start,
    input  logic [        DATA_W-1:0] beat_data,
    input  logic [        KEEP_W-1:0] beat_keep,
    output logic                      walker_corrector_at_domain,
    output logic                      walker_corrector_at_cf,
    output logic [               1:0] walker_corrector_cf_index,
    output logic                      walker_corrector_at_cf_last,
    output logic                      walker_corrector_at_fcs_room,
    output logic                      walker_corrector_at_header_end,
    output logic                      walker_corrector_ptp_q,
    output logic                      walker_corrector_event_q,
    output logic [MESSAGE_TYPE_W-1:0] walker_corrector_message_type_q,
    output logic [      DOMAIN_W-1:0] walker_corrector_domain_q,
    output logic [ SEQUENCE_ID_W-1:0] walker_corrector_sequence_id_q,
    output logic                      walker_corrector_whole_q
);

  localparam int unsigned OCTET_W = 8;
  localparam int unsigned INDEX_W = 5;
  localparam logic [INDEX_W-1:0] INDEX_LAST = '1;

  // Beat positions, before and relative to the common header
  localparam logic [INDEX_W-1:0] TYPE_BEAT = 5'd6;
  localparam logic [INDEX_W-1:0] VLAN_BEATS = 5'd2;
  localparam logic [INDEX_W-1:0] HSR_BEATS = 5'd3;
  localparam logic [INDEX_W-1:0] REL_DOMAIN = 5'd2;
  localparam logic [INDEX_W-1:0] REL_CF_FIRST = 5'd4;
  localparam logic [INDEX_W-1:0] REL_CF_LAST = 5'd7;
  localparam logic [INDEX_W-1:0] REL_FCS_ROOM = REL_CF_LAST + INDEX_W'(FCS_OCTETS / 2);
  localparam logic [INDEX_W-1:0] REL_SEQUENCE_ID = 5'd15;
  localparam logic [INDEX_W-1:0] REL_HEADER_END = 5'd16;

  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] beat_index;
  logic [INDEX_W-1:0] type_index;
  logic [INDEX_W-1:0] header_index;
  logic [  INDEX_W:0] relative_wide;
  logic [INDEX_W-1:0] relative;
  logic               past_header;
  logic [ DATA_W-1:0] beat_word;
  logic               beat_full;
  logic               at_type;
  logic               at_header;
  logic               at_sequence_id;
  logic               vlan_q;
  logic               hsr_q;
  logic               type_ptp_q;
  logic               unused_keep;

  // Order the beat as a big-endian word
  assign beat_word   = {beat_data[OCTET_W-1:0], beat_data[DATA_W-1:OCTET_W]};
  assign beat_full   = beat_keep[1];
  assign unused_keep = beat_keep[0];

  // Count beats, saturating past the header
  assign beat_index  = beat_start ? '0 : index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (beat_valid) begin
      index_q <= beat_index == INDEX_LAST ? INDEX_LAST : beat_index + 1'b1;
    end
  end

  // Locate the EtherType and the common header behind the tags found so far
  assign type_index = TYPE_BEAT + (vlan_q ? VLAN_BEATS : '0) + (hsr_q ? HSR_BEATS : '0);
  assign header_index = type_index + 1'b1;
  assign relative_wide = {1'b0, beat_index} - {1'b0, header_index};
  assign relative = relative_wide[INDEX_W-1:0];
  assign past_header = !relative_wide[INDEX_W];

  assign at_type = !beat_start && beat_index == type_index;
  assign at_header = !beat_start && beat_index == header_index;
  assign at_sequence_id = !beat_start && past_header && relative == REL_SEQUENCE_ID;
  assign walker_corrector_at_domain = !beat_start && past_header && relative == REL_DOMAIN;
  assign walker_corrector_at_cf = !beat_start && past_header && relative >= REL_CF_FIRST &&
      relative <= REL_CF_LAST;
  assign walker_corrector_cf_index = 2'(relative - REL_CF_FIRST);
  assign walker_corrector_at_cf_last = !beat_start && past_header && relative == REL_CF_LAST;
  assign walker_corrector_at_fcs_room = !beat_start && past_header && relative == REL_FCS_ROOM;
  assign walker_corrector_at_header_end = !beat_start && past_header && relative == REL_HEADER_END;

  // Find the tags and the EtherType
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_q     <= 1'b0;
      hsr_q      <= 1'b0;
      type_ptp_q <= 1'b0;
    end else if (beat_valid) begin
      if (beat_start) begin
        vlan_q     <= 1'b0;
        hsr_q      <= 1'b0;
        type_ptp_q <= 1'b0;
      end else if (at_type) begin
        if (beat_index == TYPE_BEAT) begin
          vlan_q <= beat_full && beat_word == TPID_VLAN;
        end
        if (!hsr_q) begin
          hsr_q <= beat_full && beat_word == ETHERTYPE_HSR;
        end
        type_ptp_q <= beat_full && beat_word == ETHERTYPE_PTP;
      end
    end
  end

  // Take the common header fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_corrector_ptp_q   <= 1'b0;
      walker_corrector_event_q <= 1'b0;
      walker_corrector_whole_q <= 1'b0;
    end else if (beat_valid) begin
      if (beat_start) begin
        walker_corrector_ptp_q   <= 1'b0;
        walker_corrector_event_q <= 1'b0;
        walker_corrector_whole_q <= 1'b0;
      end else begin
        if (at_header) begin
          walker_corrector_ptp_q <= type_ptp_q && beat_full &&
              beat_data[DATA_W-OCTET_W+:4] == PTP_VERSION;
          walker_corrector_event_q <= type_ptp_q && beat_full &&
              beat_data[DATA_W-OCTET_W+:4] == PTP_VERSION &&
              beat_data[MESSAGE_TYPE_W-1:0] <= MSG_PDELAY_RESP;
        end
        if (walker_corrector_at_header_end && beat_full) begin
          walker_corrector_whole_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && at_header) begin
      walker_corrector_message_type_q <= beat_data[MESSAGE_TYPE_W-1:0];
    end
    if (beat_valid && walker_corrector_at_domain) begin
      walker_corrector_domain_q <= beat_data[DOMAIN_W-1:0];
    end
    if (beat_valid && at_sequence_id) begin
      walker_corrector_sequence_id_q <= beat_word;
    end
  end

endmodule
