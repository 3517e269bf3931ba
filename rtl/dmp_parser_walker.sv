// GOOSE header and BER field walker

module dmp_parser_walker
  import dmp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         tap_tvalid,
    input  logic        [TAP_DATA_W-1:0] tap_tdata,
    input  logic                         parser_walker_octet_b_valid,
    input  logic                         tap_tlast,
    output logic        [     MAC_W-1:0] walker_parser_dst_mac,
    output logic        [     VID_W-1:0] walker_parser_vid,
    output logic        [   APPID_W-1:0] walker_parser_appid,
    output logic        [  TAL_MS_W-1:0] walker_parser_tal_ms,
    output logic                         walker_parser_tal_update,
    output logic        [   COUNT_W-1:0] walker_parser_st_num,
    output logic        [   COUNT_W-1:0] walker_parser_sq_num,
    output logic        [   COUNT_W-1:0] walker_parser_conf_rev,
    output logic                         walker_parser_simulation,
    output logic                         walker_parser_nds_com,
    output logic                         walker_parser_error_p0,
    output dmp_reason_e                  walker_parser_reason_p0,
    output logic                         walker_parser_complete_p0,
    output logic                         walker_parser_fit_check_p0,
    output logic                         walker_parser_pdu_check_p0,
    output logic                         walker_parser_fit_fail,
    output logic                         walker_parser_pdu_mismatch
);

  // Distances to a TLV end are signed because a bad length can point behind the beat
  localparam int unsigned LEFT_W = FRAME_LEN_W + 1;
  localparam int unsigned OCTET_W = 8;
  localparam int unsigned NUM_FIELDS = 12;
  localparam int unsigned MAX_INT_OCTETS = 5;
  localparam int unsigned APPID_TO_RESERVED = 4;

  // goosePdu children in the order they must appear
  localparam int unsigned FIELD_TAL = 1;
  localparam int unsigned FIELD_ST_NUM = 5;
  localparam int unsigned FIELD_SQ_NUM = 6;
  localparam int unsigned FIELD_SIMULATION = 7;
  localparam int unsigned FIELD_CONF_REV = 8;
  localparam int unsigned FIELD_NDS_COM = 9;
  localparam int unsigned FIELD_ALL_DATA = 11;

  localparam logic [NUM_FIELDS-1:0] FIELDS_MANDATORY = 12'hD77;
  localparam logic [NUM_FIELDS-1:0] FIELDS_INTEGER = 12'h162;
  localparam logic [NUM_FIELDS-1:0] FIELDS_BOOLEAN = 12'h280;

  localparam logic [OCTET_W-1:0] TAG_PDU = 8'h61;
  localparam logic [OCTET_W-1:0] TAG_CONTEXT_BASE = 8'h80;
  localparam logic [OCTET_W-1:0] TAG_ALL_DATA = 8'hAB;
  localparam logic [OCTET_W-1:0] LENGTH_ONE_OCTET = 8'h81;
  localparam logic [OCTET_W-1:0] LENGTH_TWO_OCTETS = 8'h82;

  // Fields that may follow a field: up to and including the next mandatory one
  function automatic logic [NUM_FIELDS-1:0] fields_allowed_after(input int last);
    logic [NUM_FIELDS-1:0] allowed;
    logic                  blocked;
    allowed = '0;
    blocked = 1'b0;
    for (int index = 0; index < NUM_FIELDS; index++) begin
      if (index > last && !blocked) begin
        allowed[index] = 1'b1;
        blocked = FIELDS_MANDATORY[index];
      end
    end
    return allowed;
  endfunction

  // Fields at or before a field
  function automatic logic [NUM_FIELDS-1:0] fields_up_to(input int last);
    logic [NUM_FIELDS-1:0] seen;
    for (int index = 0; index < NUM_FIELDS; index++) begin
      seen[index] = index <= last;
    end
    return seen;
  endfunction

  localparam logic [NUM_FIELDS-1:0] FIELDS_ALLOWED_AT_START = fields_allowed_after(-1);

  typedef enum logic [4:0] {
    WALK_DA_HIGH,
    WALK_DA_MID,
    WALK_DA_LOW,
    WALK_SA_HIGH,
    WALK_SA_MID,
    WALK_SA_LOW,
    WALK_ETHERTYPE,
    WALK_VLAN_TCI,
    WALK_INNER_ETHERTYPE,
    WALK_APPID,
    WALK_LENGTH,
    WALK_RESERVED1,
    WALK_RESERVED2,
    WALK_PDU_TAG,
    WALK_TAG,
    WALK_LEN_FIRST,
    WALK_LEN_HIGH,
    WALK_LEN_LOW,
    WALK_CONTENT,
    WALK_END,
    WALK_DONE,
    WALK_STOP
  } walk_state_e;

  // Walk state, valid for the first octet of the next beat
  walk_state_e                   state_q;
  logic                          pdu_open_q;
  logic        [    OCTET_W-1:0] length_high_q;
  logic signed [     LEFT_W-1:0] element_left_q;
  logic signed [     LEFT_W-1:0] pdu_left_q;
  logic signed [     LEFT_W-1:0] apdu_left_q;
  logic        [ NUM_FIELDS-1:0] element_field_q;
  logic        [ NUM_FIELDS-1:0] fields_seen_q;
  logic        [ NUM_FIELDS-1:0] fields_allowed_q;
  logic                          leading_zero_check_q;
  logic                          error_q;
  dmp_reason_e                   reason_q;
  logic                          fit_check_q;
  logic                          pdu_check_q;
  logic        [    COUNT_W-1:0] value_q;

  // Beat octets
  logic                          beat;
  logic        [    OCTET_W-1:0] octet_a;
  logic        [    OCTET_W-1:0] octet_b;
  logic                          octet_b_present;

  // Octet decodes
  logic                          a_short_length;
  logic                          a_one_octet_length;
  logic                          a_unsupported_length;
  logic                          b_short_length;
  logic                          b_one_octet_length;
  logic                          b_unsupported_length;
  logic        [FRAME_LEN_W-1:0] header_word;

  // Element lengths
  logic                          length_done_a;
  logic        [FRAME_LEN_W-1:0] length_value_a;
  logic                          length_done_b;
  logic        [FRAME_LEN_W-1:0] length_value_b;
  logic signed [     LEFT_W-1:0] length_left;
  logic                          element_left_one;
  logic                          element_left_two;
  logic                          pdu_left_one;
  logic                          pdu_left_two;
  logic signed [     LEFT_W-1:0] parent_left;
  logic                          outside_a;
  logic                          outside_b;
  logic                          size_bad_a;
  logic                          size_bad_b;
  logic                          field_integer;
  logic                          field_boolean;
  logic        [ NUM_FIELDS-1:0] length_field;

  // Tag order
  logic        [    OCTET_W-1:0] tag_octet;
  logic        [ NUM_FIELDS-1:0] tag_field;
  logic                          tag_unknown;
  logic                          tag_missing;
  logic                          fields_missing;

  // Octet roles and errors
  walk_state_e                   role_b;
  walk_state_e                   after_length_a;
  walk_state_e                   after_length_b;
  walk_state_e                   state_walk_next;
  walk_state_e                   state_header_next;
  walk_state_e                   state_next;
  logic                          header_state;
  logic                          error_a;
  dmp_reason_e                   reason_a;
  logic                          error_b;
  dmp_reason_e                   reason_b;
  logic                          error_b_seen;
  logic                          content_last_b;
  logic                          leading_zero_check_b;
  logic                          deferred_fail;
  logic                          error_next;
  dmp_reason_e                   reason_next;
  logic                          fit_arm;
  logic                          pdu_arm;
  logic                          pdu_opens;
  logic                          all_data_seen;
  logic                          end_on_pdu_end;

  // Value capture
  logic        [    COUNT_W-1:0] value_base;
  logic        [    COUNT_W-1:0] value_after_a;
  logic        [    COUNT_W-1:0] value_after_b;
  logic                          capture_a;
  logic                          capture_b;
  logic                          capture;
  logic        [    COUNT_W-1:0] capture_value;

  assign beat = tap_tvalid;
  assign octet_a = tap_tdata[OCTET_W-1:0];
  assign octet_b = tap_tdata[TAP_DATA_W-1:OCTET_W];
  assign octet_b_present = parser_walker_octet_b_valid;
  assign header_word = {octet_a, octet_b};

  // Decode length octets
  assign a_short_length = !octet_a[OCTET_W-1];
  assign a_one_octet_length = octet_a == LENGTH_ONE_OCTET;
  assign a_unsupported_length = octet_a[OCTET_W-1] && octet_a != LENGTH_ONE_OCTET
      && octet_a != LENGTH_TWO_OCTETS;
  assign b_short_length = !octet_b[OCTET_W-1];
  assign b_one_octet_length = octet_b == LENGTH_ONE_OCTET;
  assign b_unsupported_length = octet_b[OCTET_W-1] && octet_b != LENGTH_ONE_OCTET
      && octet_b != LENGTH_TWO_OCTETS;

  // Compare the running ends against the beat
  assign element_left_one = element_left_q == LEFT_W'(1);
  assign element_left_two = element_left_q == LEFT_W'(2);
  assign pdu_left_one = pdu_left_q == LEFT_W'(1);
  assign pdu_left_two = pdu_left_q == LEFT_W'(2);

  // Find length octets at or past the end of their parent, the APDU for the goosePdu
  assign parent_left = pdu_open_q ? pdu_left_q : apdu_left_q;
  assign outside_a = parent_left[LEFT_W-1] || parent_left == '0;
  assign outside_b = parent_left[LEFT_W-1] || parent_left == '0 || parent_left == LEFT_W'(1);

  // Decode the one tag octet a beat can hold
  assign tag_octet = (state_q == WALK_TAG) ? octet_a : octet_b;

  always_comb begin
    for (int index = 0; index < NUM_FIELDS - 1; index++) begin
      tag_field[index] = tag_octet == TAG_CONTEXT_BASE + OCTET_W'(index);
    end
    tag_field[FIELD_ALL_DATA] = tag_octet == TAG_ALL_DATA;
  end

  assign tag_unknown = tag_field == '0 || (tag_field & fields_seen_q) != '0;
  assign tag_missing = (tag_field & ~fields_allowed_q) != '0;
  assign fields_missing = !fields_seen_q[FIELD_ALL_DATA];

  // Size rules of the element whose length ends in this beat
  assign length_field = (state_q == WALK_TAG) ? tag_field : element_field_q;
  assign field_integer = pdu_open_q && (length_field & FIELDS_INTEGER) != '0;
  assign field_boolean = pdu_open_q && (length_field & FIELDS_BOOLEAN) != '0;

  assign length_done_a = (state_q == WALK_LEN_FIRST && a_short_length) || state_q == WALK_LEN_LOW;
  assign length_value_a = {(state_q == WALK_LEN_LOW) ? length_high_q : OCTET_W'(0), octet_a};
  assign size_bad_a = (field_integer && (length_value_a == '0
      || length_value_a > FRAME_LEN_W'(MAX_INT_OCTETS)))
      || (field_boolean && length_value_a != FRAME_LEN_W'(1));

  // Find where the first octet after a length lands
  always_comb begin
    if (!pdu_open_q) begin
      after_length_a = (length_value_a == '0) ? WALK_END : WALK_TAG;
    end else if (length_value_a != '0) begin
      after_length_a = WALK_CONTENT;
    end else begin
      after_length_a = pdu_left_one ? WALK_END : WALK_TAG;
    end
  end

  // Check octet A
  always_comb begin
    error_a  = 1'b0;
    reason_a = REASON_UNKNOWN_FIELD;
    unique case (state_q)
      WALK_ETHERTYPE: begin
        error_a  = octet_b_present && header_word != TPID_VLAN && header_word != ETHERTYPE_GOOSE;
        reason_a = REASON_NON_GOOSE;
      end
      WALK_INNER_ETHERTYPE: begin
        error_a  = octet_b_present && header_word != ETHERTYPE_GOOSE;
        reason_a = REASON_NON_GOOSE;
      end
      WALK_LENGTH: begin
        error_a = octet_b_present && header_word <= FRAME_LEN_W'(GOOSE_HEADER_OCTETS);
        reason_a = (header_word == FRAME_LEN_W'(GOOSE_HEADER_OCTETS)) ? REASON_MISSING_FIELD
            : REASON_BAD_LENGTH;
      end
      WALK_PDU_TAG: begin
        error_a  = octet_a != TAG_PDU;
        reason_a = REASON_UNKNOWN_FIELD;
      end
      WALK_TAG: begin
        error_a  = tag_unknown || tag_missing;
        reason_a = tag_unknown ? REASON_UNKNOWN_FIELD : REASON_MISSING_FIELD;
      end
      WALK_LEN_FIRST: begin
        error_a = outside_a || a_unsupported_length || (a_short_length && size_bad_a);
        if (outside_a) begin
          reason_a = REASON_BAD_LENGTH;
        end else begin
          reason_a = a_unsupported_length ? REASON_UNSUPPORTED_LENGTH : REASON_BAD_VALUE;
        end
      end
      WALK_LEN_HIGH: begin
        error_a  = outside_a;
        reason_a = REASON_BAD_LENGTH;
      end
      WALK_LEN_LOW: begin
        error_a  = outside_a || size_bad_a;
        reason_a = outside_a ? REASON_BAD_LENGTH : REASON_BAD_VALUE;
      end
      WALK_CONTENT: begin
        error_a  = leading_zero_check_q && octet_a != '0;
        reason_a = REASON_BAD_VALUE;
      end
      WALK_END: begin
        error_a  = fields_missing;
        reason_a = REASON_MISSING_FIELD;
      end
      default: ;
    endcase
  end

  // Give octet B its role
  always_comb begin
    unique case (state_q)
      WALK_PDU_TAG, WALK_TAG: role_b = WALK_LEN_FIRST;
      WALK_LEN_FIRST: begin
        if (a_short_length) begin
          role_b = after_length_a;
        end else if (a_one_octet_length) begin
          role_b = WALK_LEN_LOW;
        end else begin
          role_b = WALK_LEN_HIGH;
        end
      end
      WALK_LEN_HIGH: role_b = WALK_LEN_LOW;
      WALK_LEN_LOW: role_b = after_length_a;
      WALK_CONTENT: begin
        if (!element_left_one) begin
          role_b = WALK_CONTENT;
        end else begin
          role_b = pdu_left_one ? WALK_END : WALK_TAG;
        end
      end
      WALK_END, WALK_DONE: role_b = WALK_DONE;
      default: role_b = WALK_STOP;
    endcase
    if (error_a) begin
      role_b = WALK_STOP;
    end
  end

  // Lengths that end on octet B
  assign length_done_b = (role_b == WALK_LEN_FIRST && b_short_length) || role_b == WALK_LEN_LOW;
  assign length_value_b = {(state_q == WALK_LEN_HIGH) ? octet_a : OCTET_W'(0), octet_b};
  assign size_bad_b = (field_integer && (length_value_b == '0
      || length_value_b > FRAME_LEN_W'(MAX_INT_OCTETS)))
      || (field_boolean && length_value_b != FRAME_LEN_W'(1));
  assign content_last_b = (state_q == WALK_CONTENT && element_left_two)
      || (length_done_a && length_value_a == FRAME_LEN_W'(1));
  assign leading_zero_check_b = length_done_a && field_integer
      && length_value_a == FRAME_LEN_W'(MAX_INT_OCTETS);

  always_comb begin
    if (!pdu_open_q) begin
      after_length_b = (length_value_b == '0) ? WALK_END : WALK_TAG;
    end else if (length_value_b != '0) begin
      after_length_b = WALK_CONTENT;
    end else begin
      after_length_b = pdu_left_two ? WALK_END : WALK_TAG;
    end
  end

  // Check octet B
  always_comb begin
    error_b  = 1'b0;
    reason_b = REASON_UNKNOWN_FIELD;
    unique case (role_b)
      WALK_TAG: begin
        error_b  = tag_unknown || tag_missing;
        reason_b = tag_unknown ? REASON_UNKNOWN_FIELD : REASON_MISSING_FIELD;
      end
      WALK_LEN_FIRST: begin
        error_b = outside_b || b_unsupported_length || (b_short_length && size_bad_b);
        if (outside_b) begin
          reason_b = REASON_BAD_LENGTH;
        end else begin
          reason_b = b_unsupported_length ? REASON_UNSUPPORTED_LENGTH : REASON_BAD_VALUE;
        end
      end
      WALK_LEN_HIGH: begin
        error_b  = outside_b;
        reason_b = REASON_BAD_LENGTH;
      end
      WALK_LEN_LOW: begin
        error_b  = outside_b || size_bad_b;
        reason_b = outside_b ? REASON_BAD_LENGTH : REASON_BAD_VALUE;
      end
      WALK_CONTENT: begin
        error_b  = leading_zero_check_b && octet_b != '0;
        reason_b = REASON_BAD_VALUE;
      end
      WALK_END: begin
        error_b  = fields_missing;
        reason_b = REASON_MISSING_FIELD;
      end
      default: ;
    endcase
  end

  // The pdu end needs no octet, so it is checked on a one-octet last beat too
  assign error_b_seen = error_b && (octet_b_present || role_b == WALK_END);

  // Step the walk past octet B
  always_comb begin
    unique case (role_b)
      WALK_TAG: state_walk_next = WALK_LEN_FIRST;
      WALK_LEN_FIRST: begin
        if (b_short_length) begin
          state_walk_next = after_length_b;
        end else if (b_one_octet_length) begin
          state_walk_next = WALK_LEN_LOW;
        end else begin
          state_walk_next = WALK_LEN_HIGH;
        end
      end
      WALK_LEN_HIGH: state_walk_next = WALK_LEN_LOW;
      WALK_LEN_LOW: state_walk_next = after_length_b;
      WALK_CONTENT: begin
        if (!content_last_b) begin
          state_walk_next = WALK_CONTENT;
        end else begin
          state_walk_next = pdu_left_two ? WALK_END : WALK_TAG;
        end
      end
      WALK_END, WALK_DONE: state_walk_next = WALK_DONE;
      default: state_walk_next = WALK_STOP;
    endcase
    if (error_b) begin
      state_walk_next = WALK_STOP;
    end
  end

  // Step the Ethernet and GOOSE headers one beat at a time
  always_comb begin
    header_state = 1'b1;
    unique case (state_q)
      WALK_DA_HIGH: state_header_next = WALK_DA_MID;
      WALK_DA_MID: state_header_next = WALK_DA_LOW;
      WALK_DA_LOW: state_header_next = WALK_SA_HIGH;
      WALK_SA_HIGH: state_header_next = WALK_SA_MID;
      WALK_SA_MID: state_header_next = WALK_SA_LOW;
      WALK_SA_LOW: state_header_next = WALK_ETHERTYPE;
      WALK_ETHERTYPE: state_header_next = (header_word == TPID_VLAN) ? WALK_VLAN_TCI : WALK_APPID;
      WALK_VLAN_TCI: state_header_next = WALK_INNER_ETHERTYPE;
      WALK_INNER_ETHERTYPE: state_header_next = WALK_APPID;
      WALK_APPID: state_header_next = WALK_LENGTH;
      WALK_LENGTH: state_header_next = WALK_RESERVED1;
      WALK_RESERVED1: state_header_next = WALK_RESERVED2;
      WALK_RESERVED2: state_header_next = WALK_PDU_TAG;
      default: begin
        header_state = 1'b0;
        state_header_next = WALK_STOP;
      end
    endcase
    if (error_a) begin
      state_header_next = WALK_STOP;
    end
  end

  // Resolve the length checks deferred from the previous beat
  assign walker_parser_fit_fail = element_left_q > pdu_left_q;
  assign walker_parser_pdu_mismatch = pdu_left_q != apdu_left_q;
  assign deferred_fail = (fit_check_q && walker_parser_fit_fail)
      || (pdu_check_q && walker_parser_pdu_mismatch);

  // Keep the first error in wire order
  assign error_next = deferred_fail || error_q || error_a || error_b_seen;

  always_comb begin
    if (deferred_fail) begin
      reason_next = REASON_BAD_LENGTH;
    end else if (error_q) begin
      reason_next = reason_q;
    end else if (error_a) begin
      reason_next = reason_a;
    end else begin
      reason_next = reason_b;
    end
  end

  always_comb begin
    if (deferred_fail) begin
      state_next = WALK_STOP;
    end else if (header_state) begin
      state_next = state_header_next;
    end else begin
      state_next = state_walk_next;
    end
  end

  // Arm the fit checks of lengths that end in this beat
  assign pdu_opens = !pdu_open_q && (length_done_a || (length_done_b && octet_b_present));
  assign fit_arm = pdu_open_q && !deferred_fail
      && (length_done_a || (length_done_b && octet_b_present));
  assign pdu_arm = pdu_opens && !deferred_fail;

  assign length_left = length_done_a ? LEFT_W'(length_value_a) - LEFT_W'(1)
      : LEFT_W'(length_value_b);

  // Report the state after the last octet, where a frame ending on the pdu end still owes its
  // missing-field check
  assign all_data_seen = fields_seen_q[FIELD_ALL_DATA]
      || ((state_q == WALK_TAG || role_b == WALK_TAG) && tag_field[FIELD_ALL_DATA]);
  assign end_on_pdu_end = state_next == WALK_END && octet_b_present;
  assign walker_parser_error_p0 = error_next || (end_on_pdu_end && !all_data_seen);
  assign walker_parser_reason_p0 = error_next ? reason_next : REASON_MISSING_FIELD;
  assign walker_parser_complete_p0 = end_on_pdu_end || (state_next == WALK_DONE
      && (octet_b_present || role_b == WALK_END || role_b == WALK_DONE));
  assign walker_parser_fit_check_p0 = fit_arm;
  assign walker_parser_pdu_check_p0 = pdu_arm;

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= WALK_DA_HIGH;
      pdu_open_q           <= 1'b0;
      length_high_q        <= '0;
      element_left_q       <= '0;
      pdu_left_q           <= '0;
      apdu_left_q          <= '0;
      element_field_q      <= '0;
      fields_seen_q        <= '0;
      fields_allowed_q     <= '0;
      leading_zero_check_q <= 1'b0;
      error_q              <= 1'b0;
      reason_q             <= REASON_INITIAL;
    end else if (beat) begin
      state_q <= tap_tlast ? WALK_DA_HIGH : state_next;
      pdu_open_q <= !tap_tlast && (pdu_open_q || pdu_opens);
      length_high_q <= (role_b == WALK_LEN_HIGH) ? octet_b : '0;
      error_q <= !tap_tlast && error_next;
      reason_q <= reason_next;
      leading_zero_check_q <= !tap_tlast && length_done_b && octet_b_present && field_integer
          && length_value_b == FRAME_LEN_W'(MAX_INT_OCTETS);

      // Running distances to the element, pdu and APDU ends
      element_left_q <= (length_done_a || length_done_b) ? length_left
          : element_left_q - LEFT_W'(2);
      pdu_left_q <= pdu_opens ? length_left : pdu_left_q - LEFT_W'(2);
      apdu_left_q <= (state_q == WALK_LENGTH)
          ? LEFT_W'(header_word) - LEFT_W'(APPID_TO_RESERVED) : apdu_left_q - LEFT_W'(2);

      // Field order
      if (state_q == WALK_PDU_TAG) begin
        fields_seen_q    <= '0;
        fields_allowed_q <= FIELDS_ALLOWED_AT_START;
      end else if (state_q == WALK_TAG || role_b == WALK_TAG) begin
        element_field_q <= tag_field;
        for (int index = 0; index < NUM_FIELDS; index++) begin
          if (tag_field[index]) begin
            fields_seen_q    <= fields_up_to(index);
            fields_allowed_q <= fields_allowed_after(index);
          end
        end
      end
    end else if (deferred_fail) begin
      state_q  <= WALK_STOP;
      error_q  <= 1'b1;
      reason_q <= REASON_BAD_LENGTH;
    end
  end

  // Checks deferred by one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_check_q <= 1'b0;
      pdu_check_q <= 1'b0;
    end else begin
      fit_check_q <= beat && !tap_tlast && fit_arm;
      pdu_check_q <= beat && !tap_tlast && pdu_arm;
    end
  end

  // Accumulate integer content
  assign value_base = length_done_a ? '0 : value_q;
  assign value_after_a = (state_q == WALK_CONTENT) ? {value_q[COUNT_W-OCTET_W-1:0], octet_a}
      : value_base;
  assign value_after_b = (role_b == WALK_CONTENT) ? {value_after_a[COUNT_W-OCTET_W-1:0], octet_b}
      : value_after_a;

  assign capture_a = state_q == WALK_CONTENT && element_left_one;
  assign capture_b = role_b == WALK_CONTENT && content_last_b && octet_b_present;
  assign capture = beat && (capture_a || capture_b);
  assign capture_value = capture_a ? value_after_a : value_after_b;

  always_ff @(posedge clk) begin
    if (beat) begin
      value_q <= length_done_b ? '0 : value_after_b;
    end
  end

  // Extracted fields
  always_ff @(posedge clk) begin
    if (beat && octet_b_present) begin
      unique case (state_q)
        WALK_DA_HIGH: walker_parser_dst_mac[MAC_W-1-:FRAME_LEN_W] <= header_word;
        WALK_DA_MID: walker_parser_dst_mac[FRAME_LEN_W+:FRAME_LEN_W] <= header_word;
        WALK_DA_LOW: walker_parser_dst_mac[0+:FRAME_LEN_W] <= header_word;
        WALK_VLAN_TCI: walker_parser_vid <= header_word[VID_W-1:0];
        WALK_APPID: walker_parser_appid <= header_word;
        default: ;
      endcase
    end

    // Clear the defaults of every frame on its first beat
    if (beat && state_q == WALK_DA_HIGH) begin
      walker_parser_vid        <= '0;
      walker_parser_simulation <= 1'b0;
      walker_parser_nds_com    <= 1'b0;
    end

    if (capture) begin
      if (element_field_q[FIELD_TAL]) walker_parser_tal_ms <= capture_value;
      if (element_field_q[FIELD_ST_NUM]) walker_parser_st_num <= capture_value;
      if (element_field_q[FIELD_SQ_NUM]) walker_parser_sq_num <= capture_value;
      if (element_field_q[FIELD_CONF_REV]) walker_parser_conf_rev <= capture_value;
      if (element_field_q[FIELD_SIMULATION]) walker_parser_simulation <= capture_value != '0;
      if (element_field_q[FIELD_NDS_COM]) walker_parser_nds_com <= capture_value != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_parser_tal_update <= 1'b0;
    end else begin
      walker_parser_tal_update <= capture && element_field_q[FIELD_TAL];
    end
  end

endmodule
