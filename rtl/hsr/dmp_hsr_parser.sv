// HSR/PRP frame parser

module dmp_hsr_parser
  import dmp_hsr_pkg::*;
#(
    parameter int unsigned PORT_ID = PORT_A
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                table_units_ready,
    input  dmp_hsr_config_t                     regs_units_config,
    input  logic                                tap_tvalid,
    input  logic               [TAP_DATA_W-1:0] tap_tdata,
    input  logic               [TAP_KEEP_W-1:0] tap_tkeep,
    input  logic                                tap_tlast,
    input  logic                                tap_tuser,
    output logic                                parser_sched_head_valid_p2,
    output dmp_hsr_head_desc_t                  parser_sched_head_p2,
    output logic                                parser_sched_end_valid_p2,
    output dmp_hsr_end_desc_t                   parser_sched_end_p2,
    output logic                                parser_units_overrun
);

  localparam int unsigned OCTET_W = 8;
  localparam int unsigned WORD_W = 2 * OCTET_W;
  localparam int unsigned GAP_W = $clog2(TAP_MIN_SPACING + 1);
  localparam int unsigned WINDOW_OCTETS = PRP_TRAILER_OCTETS + FCS_OCTETS;
  localparam bit HEAD_ENABLED = PORT_ID != PORT_I;

  // The tap count has room for the FCS on top of the longest frame length
  localparam int unsigned TAP_LEN_W = FRAME_LEN_W + 1;

  // Octet offsets of the header words on the tap, before any 802.1Q shift
  localparam logic [TAP_LEN_W-1:0] OFFSET_DA_0 = 13'd0;
  localparam logic [TAP_LEN_W-1:0] OFFSET_DA_1 = 13'd2;
  localparam logic [TAP_LEN_W-1:0] OFFSET_DA_2 = 13'd4;
  localparam logic [TAP_LEN_W-1:0] OFFSET_SA_0 = 13'd6;
  localparam logic [TAP_LEN_W-1:0] OFFSET_SA_1 = 13'd8;
  localparam logic [TAP_LEN_W-1:0] OFFSET_SA_2 = 13'd10;
  localparam logic [TAP_LEN_W-1:0] OFFSET_TYPE = 13'd12;
  localparam logic [TAP_LEN_W-1:0] OFFSET_TAG_INFO = 13'd14;
  localparam logic [TAP_LEN_W-1:0] OFFSET_TAG_SEQ = 13'd16;
  localparam logic [TAP_LEN_W-1:0] VLAN_SHIFT = 13'd4;
  localparam logic [FRAME_LEN_W-1:0] VLAN_OCTETS = 12'd4;

  // Frame lengths of the tag and trailer checks
  localparam logic [FRAME_LEN_W-1:0] HEADER_OCTETS = 12'd14;
  localparam logic [FRAME_LEN_W-1:0] TAG_MIN_OCTETS = 12'd18;
  localparam logic [FRAME_LEN_W-1:0] TRAILER_MIN_OCTETS = 12'd20;
  localparam logic [TAP_LEN_W-1:0] FCS_LENGTH = TAP_LEN_W'(FCS_OCTETS);
  localparam logic [FRAME_LEN_W-1:0] TRAILER_LENGTH = FRAME_LEN_W'(PRP_TRAILER_OCTETS);

  // DA prefixes of the link-local and supervision classes
  localparam logic [WORD_W-1:0] LINK_LOCAL_DA_0 = 16'h0180;
  localparam logic [WORD_W-1:0] LINK_LOCAL_DA_1 = 16'hC200;
  localparam logic [WORD_W-1:0] LINK_LOCAL_DA_2 = 16'h0000;
  localparam logic [WORD_W-1:0] LINK_LOCAL_DA_2_MASK = 16'hFFF0;
  localparam logic [WORD_W-1:0] SUPERVISION_DA_0 = 16'h0115;
  localparam logic [WORD_W-1:0] SUPERVISION_DA_1 = 16'h4E00;
  localparam logic [OCTET_W-1:0] SUPERVISION_DA_2 = 8'h01;

  // Beat framing
  logic                                                        tap_full;
  logic                  [            WORD_W-1:0]              tap_word;
  logic                  [         TAP_LEN_W-1:0]              octet_count_q;
  logic                  [           TAP_LEN_W:0]              octets_plus_one;
  logic                  [           TAP_LEN_W:0]              octets_plus_two;
  logic                  [           TAP_LEN_W:0]              octet_total;
  logic                  [         TAP_LEN_W-1:0]              tap_octets;
  logic                                                        frame_start;
  logic                                                        frame_accepted_q;
  logic                                                        frame_accepted;
  logic                                                        frame_parity_q;

  // Header fields of the frame in progress
  logic                  [         TAP_LEN_W-1:0]              vlan_shift;
  logic                                                        at_da_0;
  logic                                                        at_da_1;
  logic                                                        at_da_2;
  logic                                                        at_sa_0;
  logic                                                        at_sa_1;
  logic                                                        at_sa_2;
  logic                                                        at_type;
  logic                                                        at_tag_type;
  logic                                                        at_tag_info;
  logic                                                        at_tag_seq;
  logic                                                        link_local_prefix_q;
  logic                                                        supervision_prefix_q;
  dmp_hsr_da_class_e                                           da_class_q;
  logic                  [             MAC_W-1:0]              sa_q;
  logic                  [          BUCKET_W-1:0]              sa_hash_q;
  logic                  [          BUCKET_W-1:0]              sa_word_hash;
  logic                                                        vlan_q;
  logic                                                        hsr_tagged_q;
  logic                  [            WORD_W-1:0]              tag_info_q;
  logic                  [             SEQ_W-1:0]              tag_seq_q;
  logic                                                        head_sent_q;
  logic                  [     WINDOW_OCTETS-1:0][OCTET_W-1:0] window_q;

  // Descriptor triggers and the tap rule
  logic                                                        head_fire;
  logic                                                        head_emit;
  logic                                                        end_fire;
  logic                                                        end_emit;
  logic                  [             GAP_W-1:0]              head_gap_q;
  logic                  [             GAP_W-1:0]              end_gap_q;
  logic                                                        head_spacing_ok;
  logic                                                        end_spacing_ok;
  dmp_hsr_frame_config_t                                       beat_config;

  // Stage 1, the cycle after the beat
  logic                                                        head_valid_p1;
  logic                                                        head_drop_p1;
  dmp_hsr_frame_config_t                                       head_config_p1;
  logic                                                        end_valid_p1;
  logic                                                        end_drop_p1;
  dmp_hsr_frame_config_t                                       end_config_p1;
  logic                                                        end_fcs_present_p1;
  logic                                                        end_mac_error_p1;
  logic                  [         TAP_LEN_W-1:0]              end_tap_octets_p1;
  logic                  [         TAP_LEN_W-1:0]              frame_end_p1;
  logic                  [       FRAME_LEN_W-1:0]              frame_octets_p1;
  logic                  [       FRAME_LEN_W-1:0]              vlan_octets_p1;
  logic                  [       FRAME_LEN_W-1:0]              lsdu_expected_p1;
  logic                  [            LSDU_W-1:0]              lsdu_interlink_p1;
  logic                                                        tag_good_p1;
  logic                  [PRP_TRAILER_OCTETS-1:0][OCTET_W-1:0] trailer_p1;
  logic                  [             SEQ_W-1:0]              trailer_seq_p1;
  logic                  [            WORD_W-1:0]              trailer_info_p1;
  logic                  [            WORD_W-1:0]              trailer_suffix_p1;
  logic                                                        trailer_good_p1;
  logic                  [             SEQ_W-1:0]              end_seq_p1;
  dmp_hsr_head_desc_t                                          head_desc_p1;
  dmp_hsr_end_desc_t                                           end_desc_p1;
  logic                                                        overrun_pending_q;

  logic                                                        unused_inputs;

  // Order the beat octets as a big-endian word
  assign tap_full = tap_tkeep[1];
  assign tap_word = {tap_tdata[OCTET_W-1:0], tap_full ? tap_tdata[WORD_W-1:OCTET_W] : 8'h00};

  // Count tap octets, the FCS included, saturating at 8,191. Both sums come
  // from the count alone so that tkeep only drives the final select.
  assign octets_plus_one = {1'b0, octet_count_q} + (TAP_LEN_W + 1)'(1);
  assign octets_plus_two = {1'b0, octet_count_q} + (TAP_LEN_W + 1)'(2);
  assign octet_total = tap_full ? octets_plus_two : octets_plus_one;
  assign tap_octets = octet_total[TAP_LEN_W] ? '1 : octet_total[TAP_LEN_W-1:0];
  assign frame_start = octet_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      octet_count_q <= '0;
    end else if (tap_tvalid) begin
      octet_count_q <= tap_tlast ? '0 : tap_octets;
    end
  end

  // Accept a frame by the ready level at its first beat
  assign frame_accepted = frame_start ? table_units_ready : frame_accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_accepted_q <= 1'b0;
      frame_parity_q   <= 1'b0;
    end else if (tap_tvalid && frame_start) begin
      frame_accepted_q <= table_units_ready;
      frame_parity_q   <= frame_parity_q ^ table_units_ready;
    end
  end

  // Locate the header words
  assign vlan_shift = vlan_q ? VLAN_SHIFT : '0;
  assign at_da_0 = octet_count_q == OFFSET_DA_0;
  assign at_da_1 = octet_count_q == OFFSET_DA_1;
  assign at_da_2 = octet_count_q == OFFSET_DA_2;
  assign at_sa_0 = octet_count_q == OFFSET_SA_0;
  assign at_sa_1 = octet_count_q == OFFSET_SA_1;
  assign at_sa_2 = octet_count_q == OFFSET_SA_2;
  assign at_type = octet_count_q == OFFSET_TYPE;
  assign at_tag_type = octet_count_q == OFFSET_TYPE + vlan_shift;
  assign at_tag_info = octet_count_q == OFFSET_TAG_INFO + vlan_shift;
  assign at_tag_seq = octet_count_q == OFFSET_TAG_SEQ + vlan_shift;

  // Classify the DA as its words arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_local_prefix_q  <= 1'b0;
      supervision_prefix_q <= 1'b0;
      da_class_q           <= DA_UNICAST;
    end else if (tap_tvalid) begin
      if (at_da_0) begin
        link_local_prefix_q  <= tap_full && tap_word == LINK_LOCAL_DA_0;
        supervision_prefix_q <= tap_full && tap_word == SUPERVISION_DA_0;
        da_class_q           <= tap_word[WORD_W-OCTET_W] ? DA_MULTICAST : DA_UNICAST;
      end
      if (at_da_1) begin
        link_local_prefix_q  <= link_local_prefix_q && tap_full && tap_word == LINK_LOCAL_DA_1;
        supervision_prefix_q <= supervision_prefix_q && tap_full && tap_word == SUPERVISION_DA_1;
      end
      if (at_da_2 && tap_full) begin
        if (link_local_prefix_q && (tap_word & LINK_LOCAL_DA_2_MASK) == LINK_LOCAL_DA_2) begin
          da_class_q <= DA_LINK_LOCAL;
        end else if (supervision_prefix_q && tap_word[WORD_W-1:OCTET_W] == SUPERVISION_DA_2) begin
          da_class_q <= DA_SUPERVISION;
        end
      end
    end
  end

  // Hash each SA word into its place of the key as it arrives
  always_comb begin
    sa_word_hash = '0;
    if (at_sa_0) begin
      sa_word_hash = dmp_hsr_tag_hash({tap_word, {(TAG_W - WORD_W) {1'b0}}});
    end else if (at_sa_1) begin
      sa_word_hash = dmp_hsr_tag_hash({{WORD_W{1'b0}}, tap_word, {(TAG_W - 2 * WORD_W) {1'b0}}});
    end else if (at_sa_2) begin
      sa_word_hash =
          dmp_hsr_tag_hash({{(2 * WORD_W) {1'b0}}, tap_word, {(TAG_W - 3 * WORD_W) {1'b0}}});
    end
  end

  // Capture the SA, zero where the frame ends early
  always_ff @(posedge clk) begin
    if (tap_tvalid && (frame_start || at_sa_0)) begin
      sa_q[MAC_W-1-:WORD_W] <= at_sa_0 ? tap_word : '0;
    end
    if (tap_tvalid && (frame_start || at_sa_1)) begin
      sa_q[MAC_W-1-WORD_W-:WORD_W] <= at_sa_1 ? tap_word : '0;
    end
    if (tap_tvalid && (frame_start || at_sa_2)) begin
      sa_q[WORD_W-1:0] <= at_sa_2 ? tap_word : '0;
    end
    if (tap_tvalid && (frame_start || at_sa_0 || at_sa_1 || at_sa_2)) begin
      sa_hash_q <= frame_start ? '0 : sa_hash_q ^ sa_word_hash;
    end
  end

  // Find the 802.1Q tag and the HSR tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_q       <= 1'b0;
      hsr_tagged_q <= 1'b0;
    end else if (tap_tvalid) begin
      if (frame_start) begin
        vlan_q       <= 1'b0;
        hsr_tagged_q <= 1'b0;
      end else begin
        if (at_type && tap_full && tap_word == TPID_VLAN) begin
          vlan_q <= 1'b1;
        end
        if (at_tag_type && tap_full && tap_word == ETHERTYPE_HSR) begin
          hsr_tagged_q <= 1'b1;
        end
      end
    end
  end

  // Keep the tag fields only when the frame holds them whole
  always_ff @(posedge clk) begin
    if (tap_tvalid && (frame_start || at_tag_info)) begin
      tag_info_q <= !frame_start && hsr_tagged_q && tap_full ? tap_word : '0;
    end
    if (tap_tvalid && (frame_start || at_tag_seq)) begin
      tag_seq_q <= !frame_start && hsr_tagged_q && tap_full ? tap_word : '0;
    end
  end

  // Keep the last octets for the trailer, the newest in element 0
  always_ff @(posedge clk) begin
    if (tap_tvalid) begin
      if (tap_full) begin
        window_q <= {
          window_q[WINDOW_OCTETS-3:0], tap_tdata[OCTET_W-1:0], tap_tdata[WORD_W-1:OCTET_W]
        };
      end else begin
        window_q <= {window_q[WINDOW_OCTETS-2:0], tap_tdata[OCTET_W-1:0]};
      end
    end
  end

  // Fire the head descriptor on the SeqNr beat and the end one on tlast
  assign beat_config = '{
          enable: regs_units_config.enable,
          mode: regs_units_config.mode,
          cut_through: regs_units_config.cut_through
      };
  assign head_fire = HEAD_ENABLED && tap_tvalid && frame_accepted && hsr_tagged_q && at_tag_seq
      && tap_full && regs_units_config.mode == MODE_HSR && regs_units_config.cut_through;
  assign end_fire = tap_tvalid && tap_tlast && frame_accepted;

  // Drop descriptors that come too close to the last one of their kind
  assign head_spacing_ok = head_gap_q == GAP_W'(TAP_MIN_SPACING);
  assign end_spacing_ok = end_gap_q == GAP_W'(TAP_MIN_SPACING);
  assign head_emit = head_fire && head_spacing_ok;
  assign end_emit = end_fire && end_spacing_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_gap_q <= GAP_W'(TAP_MIN_SPACING);
    end else if (head_emit) begin
      head_gap_q <= GAP_W'(1);
    end else if (!head_spacing_ok) begin
      head_gap_q <= head_gap_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_gap_q <= GAP_W'(TAP_MIN_SPACING);
    end else if (end_emit) begin
      end_gap_q <= GAP_W'(1);
    end else if (!end_spacing_ok) begin
      end_gap_q <= end_gap_q + 1'b1;
    end
  end

  // Remember a head descriptor for the end descriptor of its frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sent_q <= 1'b0;
    end else if (tap_tvalid && (frame_start || head_emit)) begin
      head_sent_q <= head_emit;
    end
  end

  // Register the beat state of both descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_p1 <= 1'b0;
      head_drop_p1  <= 1'b0;
      end_valid_p1  <= 1'b0;
      end_drop_p1   <= 1'b0;
    end else begin
      head_valid_p1 <= head_emit;
      head_drop_p1  <= head_fire && !head_spacing_ok;
      end_valid_p1  <= end_emit;
      end_drop_p1   <= end_fire && !end_spacing_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (head_emit) begin
      head_config_p1 <= beat_config;
    end
    if (end_emit) begin
      end_config_p1      <= beat_config;
      end_fcs_present_p1 <= regs_units_config.fcs_present;
      end_mac_error_p1   <= tap_tuser;
      end_tap_octets_p1  <= tap_octets;
    end
  end

  // Remove the FCS from the tap length, then saturate N at 4,095, and derive the LSDU size
  always_comb begin
    frame_end_p1 = end_tap_octets_p1;
    if (end_fcs_present_p1) begin
      frame_end_p1 = end_tap_octets_p1 > FCS_LENGTH ? end_tap_octets_p1 - FCS_LENGTH : '0;
    end
  end

  assign frame_octets_p1 = frame_end_p1[FRAME_LEN_W] ? '1 : frame_end_p1[FRAME_LEN_W-1:0];

  assign vlan_octets_p1 = vlan_q ? VLAN_OCTETS : '0;
  assign lsdu_expected_p1 = frame_octets_p1 - HEADER_OCTETS - vlan_octets_p1;
  assign lsdu_interlink_p1 = LSDU_W'(lsdu_expected_p1 + TRAILER_LENGTH);

  // Check the HSR tag length
  assign tag_good_p1 = hsr_tagged_q && frame_octets_p1 >= TAG_MIN_OCTETS + vlan_octets_p1
      && tag_info_q[LSDU_W-1:0] == LSDU_W'(lsdu_expected_p1);

  // Take the trailer from in front of the FCS
  assign trailer_p1 = end_fcs_present_p1 ? window_q[WINDOW_OCTETS-1:FCS_OCTETS]
      : window_q[PRP_TRAILER_OCTETS-1:0];
  assign trailer_seq_p1 = {trailer_p1[5], trailer_p1[4]};
  assign trailer_info_p1 = {trailer_p1[3], trailer_p1[2]};
  assign trailer_suffix_p1 = {trailer_p1[1], trailer_p1[0]};
  assign trailer_good_p1 = frame_octets_p1 >= TRAILER_MIN_OCTETS + vlan_octets_p1
      && trailer_suffix_p1 == PRP_SUFFIX && trailer_info_p1[LSDU_W-1:0] == LSDU_W'(lsdu_expected_p1);

  // Take the SeqNr from the tag or the trailer by the mode
  always_comb begin
    end_seq_p1 = tag_seq_q;
    if (end_config_p1.mode == MODE_PRP) begin
      end_seq_p1 = trailer_good_p1 ? trailer_seq_p1 : '0;
    end
  end

  // Build the head descriptor
  always_comb begin
    head_desc_p1 = '0;
    head_desc_p1.sa = sa_q;
    head_desc_p1.seq = tag_seq_q;
    head_desc_p1.bucket = sa_hash_q ^ dmp_hsr_tag_hash(TAG_W'(tag_seq_q[SEQ_W-1:BUCKET_W])) ^
        tag_seq_q[BUCKET_W-1:0];
    head_desc_p1.path = tag_info_q[WORD_W-1-:PATH_W];
    head_desc_p1.da_class = da_class_q;
    head_desc_p1.frame_config = head_config_p1;
    head_desc_p1.frame_parity = frame_parity_q;
  end

  // Build the end descriptor
  always_comb begin
    end_desc_p1 = '0;
    end_desc_p1.sa = sa_q;
    end_desc_p1.seq = end_seq_p1;
    end_desc_p1.bucket = sa_hash_q ^ dmp_hsr_tag_hash(TAG_W'(end_seq_p1[SEQ_W-1:BUCKET_W])) ^
        end_seq_p1[BUCKET_W-1:0];
    end_desc_p1.sa_hash = sa_hash_q;
    end_desc_p1.path = tag_info_q[WORD_W-1-:PATH_W];
    end_desc_p1.da_class = da_class_q;
    end_desc_p1.hsr_tagged = hsr_tagged_q;
    end_desc_p1.tag_good = tag_good_p1;
    end_desc_p1.trailer_good = trailer_good_p1;
    end_desc_p1.mac_error = end_mac_error_p1;
    end_desc_p1.head_sent = head_sent_q;
    end_desc_p1.frame_config = end_config_p1;
    end_desc_p1.frame_parity = frame_parity_q;
    if (trailer_good_p1) begin
      end_desc_p1.lan_id = trailer_info_p1[WORD_W-1-:LAN_ID_W];
    end
    if (PORT_ID == PORT_I) begin
      end_desc_p1.lsdu_size = lsdu_interlink_p1;
    end else if (end_config_p1.mode == MODE_HSR) begin
      end_desc_p1.lsdu_size = tag_info_q[LSDU_W-1:0];
    end else if (trailer_good_p1) begin
      end_desc_p1.lsdu_size = trailer_info_p1[LSDU_W-1:0];
    end
  end

  // Register the descriptors two cycles after their beat
  always_ff @(posedge clk) begin
    if (head_valid_p1) begin
      parser_sched_head_p2 <= head_desc_p1;
    end
    if (end_valid_p1) begin
      parser_sched_end_p2 <= end_desc_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_sched_head_valid_p2 <= 1'b0;
      parser_sched_end_valid_p2  <= 1'b0;
    end else begin
      parser_sched_head_valid_p2 <= head_valid_p1;
      parser_sched_end_valid_p2  <= end_valid_p1;
    end
  end

  // Pulse once per dropped descriptor. A head and an end dropped on one beat
  // pulse in two cycles in a row. The next SeqNr beat comes at least eight
  // beats later, so one held pulse is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_units_overrun <= 1'b0;
      overrun_pending_q    <= 1'b0;
    end else begin
      parser_units_overrun <= head_drop_p1 || end_drop_p1 || overrun_pending_q;
      overrun_pending_q    <= (head_drop_p1 && end_drop_p1)
          || (overrun_pending_q && (head_drop_p1 || end_drop_p1));
    end
  end

  // Inputs the parser does not need, the first octet being always present
  assign unused_inputs = ^{
      tap_tkeep[0],
      regs_units_config.net_id,
      regs_units_config.untagged_deliver,
      regs_units_config.forget_time
  };

endmodule
