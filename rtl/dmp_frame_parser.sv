// Frame parser and BER field walker

module dmp_frame_parser
  import dmp_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_parser_ready,
    input  logic      [     TOD_W-1:0] tod_ns,
    input  logic                       tap_tvalid,
    input  logic      [TAP_DATA_W-1:0] tap_tdata,
    input  logic      [TAP_KEEP_W-1:0] tap_tkeep,
    input  logic                       tap_tlast,
    input  logic                       tap_tuser,
    output logic                       parser_sched_valid_p2,
    output dmp_desc_t                  parser_sched_desc_p2,
    output logic                       parser_regs_overrun
);

  localparam int unsigned BEAT_INDEX_W = FRAME_LEN_W - 1;
  localparam int unsigned TAL_PART_W = TAL_MS_W + 9;
  localparam int unsigned GAP_W = $clog2(TAP_MIN_SPACING + 1);
  localparam logic [TAP_KEEP_W-1:0] KEEP_FULL = 2'b11;
  localparam logic [TAP_KEEP_W-1:0] KEEP_LAST_ONE = 2'b01;

  // Tap input register
  logic                           beat_tvalid_p0;
  logic        [  TAP_DATA_W-1:0] beat_tdata_p0;
  logic        [  TAP_KEEP_W-1:0] beat_tkeep_p0;
  logic                           beat_tlast_p0;
  logic                           beat_tuser_p0;
  logic        [       TOD_W-1:0] beat_tod_ns_p0;
  logic                           beat_ready_p0;

  // Frame framing and acceptance
  logic                           in_frame_q;
  logic                           frame_ready_q;
  logic                           mac_error_q;
  logic        [BEAT_INDEX_W-1:0] beat_index_q;
  logic        [       GAP_W-1:0] tap_gap_q;
  logic                           frame_ready;
  logic                           keep_bad;
  logic                           frame_too_long;
  logic                           mac_error;
  logic                           frame_end;
  logic                           tap_spacing_ok;

  // Walker results
  logic        [       MAC_W-1:0] walker_parser_dst_mac;
  logic        [       VID_W-1:0] walker_parser_vid;
  logic        [     APPID_W-1:0] walker_parser_appid;
  logic        [    TAL_MS_W-1:0] walker_parser_tal_ms;
  logic                           walker_parser_tal_update;
  logic        [     COUNT_W-1:0] walker_parser_st_num;
  logic        [     COUNT_W-1:0] walker_parser_sq_num;
  logic        [     COUNT_W-1:0] walker_parser_conf_rev;
  logic                           walker_parser_simulation;
  logic                           walker_parser_nds_com;
  logic                           walker_parser_error_p0;
  dmp_reason_e                    walker_parser_reason_p0;
  logic                           walker_parser_complete_p0;
  logic                           walker_parser_fit_check_p0;
  logic                           walker_parser_pdu_check_p0;
  logic                           walker_parser_fit_fail;
  logic                           walker_parser_pdu_mismatch;

  // Final checks, the cycle after tlast
  logic                           end_valid_p1;
  logic                           end_overrun_p1;
  logic        [       TOD_W-1:0] end_timestamp_p1;
  logic                           end_mac_error_p1;
  logic                           end_error_p1;
  dmp_reason_e                    end_reason_p1;
  logic                           end_complete_p1;
  logic                           end_fit_check_p1;
  logic                           end_pdu_check_p1;
  logic                           end_length_fail_p1;
  logic                           end_goose_ok_p1;
  dmp_reason_e                    end_parse_reason_p1;
  dmp_key_t                       end_key_p1;
  dmp_desc_t                      end_desc_p1;
  logic        [    TAL_NS_W-1:0] tal_ns_q;
  logic        [  TAL_PART_W-1:0] tal_high_q;
  logic        [  TAL_PART_W-1:0] tal_low_q;
  logic                           tal_sum_update_q;

  // Register the tap, ready and the tlast time of day
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_tvalid_p0 <= 1'b0;
      beat_ready_p0  <= 1'b0;
    end else begin
      beat_tvalid_p0 <= tap_tvalid;
      beat_ready_p0  <= init_parser_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_tvalid) begin
      beat_tdata_p0 <= tap_tdata;
      beat_tkeep_p0 <= tap_tkeep;
      beat_tlast_p0 <= tap_tlast;
      beat_tuser_p0 <= tap_tuser;
    end
    if (tap_tvalid && tap_tlast) begin
      beat_tod_ns_p0 <= tod_ns;
    end
  end

  // Check the beat for MAC errors
  assign keep_bad = beat_tkeep_p0 != KEEP_FULL
      && !(beat_tlast_p0 && beat_tkeep_p0 == KEEP_LAST_ONE);
  assign frame_too_long = beat_index_q == '1 && beat_tkeep_p0[1];
  assign mac_error = mac_error_q || beat_tuser_p0 || keep_bad || frame_too_long;

  // Accept a frame by the ready level at its first beat
  assign frame_ready = in_frame_q ? frame_ready_q : beat_ready_p0;
  assign frame_end = beat_tvalid_p0 && beat_tlast_p0 && frame_ready;
  assign tap_spacing_ok = tap_gap_q == GAP_W'(TAP_MIN_SPACING);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q    <= 1'b0;
      frame_ready_q <= 1'b0;
      mac_error_q   <= 1'b0;
      beat_index_q  <= '0;
    end else if (beat_tvalid_p0) begin
      in_frame_q    <= !beat_tlast_p0;
      frame_ready_q <= frame_ready;
      mac_error_q   <= !beat_tlast_p0 && mac_error;
      beat_index_q  <= beat_tlast_p0 ? '0 : beat_index_q + 1'b1;
    end
  end

  // Count cycles since the last accepted tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_gap_q <= GAP_W'(TAP_MIN_SPACING);
    end else if (frame_end && tap_spacing_ok) begin
      tap_gap_q <= GAP_W'(1);
    end else if (!tap_spacing_ok) begin
      tap_gap_q <= tap_gap_q + 1'b1;
    end
  end

  dmp_parser_walker u_walker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tap_tvalid                 (beat_tvalid_p0),
      .tap_tdata                  (beat_tdata_p0),
      .parser_walker_octet_b_valid(beat_tkeep_p0[1]),
      .tap_tlast                  (beat_tlast_p0),
      .walker_parser_dst_mac      (walker_parser_dst_mac),
      .walker_parser_vid          (walker_parser_vid),
      .walker_parser_appid        (walker_parser_appid),
      .walker_parser_tal_ms       (walker_parser_tal_ms),
      .walker_parser_tal_update   (walker_parser_tal_update),
      .walker_parser_st_num       (walker_parser_st_num),
      .walker_parser_sq_num       (walker_parser_sq_num),
      .walker_parser_conf_rev     (walker_parser_conf_rev),
      .walker_parser_simulation   (walker_parser_simulation),
      .walker_parser_nds_com      (walker_parser_nds_com),
      .walker_parser_error_p0     (walker_parser_error_p0),
      .walker_parser_reason_p0    (walker_parser_reason_p0),
      .walker_parser_complete_p0  (walker_parser_complete_p0),
      .walker_parser_fit_check_p0 (walker_parser_fit_check_p0),
      .walker_parser_pdu_check_p0 (walker_parser_pdu_check_p0),
      .walker_parser_fit_fail     (walker_parser_fit_fail),
      .walker_parser_pdu_mismatch (walker_parser_pdu_mismatch)
  );

  // Scale TAL to ns in two steps, as 2^16 x 15 + 2^6 x 265 = 1,000,000
  always_ff @(posedge clk) begin
    if (walker_parser_tal_update) begin
      tal_high_q <= (TAL_PART_W'(walker_parser_tal_ms) << 4) - TAL_PART_W'(walker_parser_tal_ms);
      tal_low_q <= (TAL_PART_W'(walker_parser_tal_ms) << 8) + (TAL_PART_W'(walker_parser_tal_ms) << 3)
          + TAL_PART_W'(walker_parser_tal_ms);
    end
    if (tal_sum_update_q) begin
      tal_ns_q <= (TAL_NS_W'(tal_high_q) << 16) + (TAL_NS_W'(tal_low_q) << 6);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tal_sum_update_q <= 1'b0;
    end else begin
      tal_sum_update_q <= walker_parser_tal_update;
    end
  end

  // Hold the tlast beat results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_p1   <= 1'b0;
      end_overrun_p1 <= 1'b0;
    end else begin
      end_valid_p1   <= frame_end && tap_spacing_ok;
      end_overrun_p1 <= frame_end && !tap_spacing_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end && tap_spacing_ok) begin
      end_timestamp_p1 <= beat_tod_ns_p0;
      end_mac_error_p1 <= mac_error;
      end_error_p1     <= walker_parser_error_p0;
      end_reason_p1    <= walker_parser_reason_p0;
      end_complete_p1  <= walker_parser_complete_p0;
      end_fit_check_p1 <= walker_parser_fit_check_p0;
      end_pdu_check_p1 <= walker_parser_pdu_check_p0;
    end
  end

  // Settle the reason, MAC errors first and then the wire order
  assign end_length_fail_p1 = (end_fit_check_p1 && walker_parser_fit_fail)
      || (end_pdu_check_p1 && walker_parser_pdu_mismatch);

  always_comb begin
    end_goose_ok_p1 = 1'b0;
    if (end_mac_error_p1) begin
      end_parse_reason_p1 = REASON_MAC_ERROR;
    end else if (end_length_fail_p1) begin
      end_parse_reason_p1 = REASON_BAD_LENGTH;
    end else if (end_error_p1) begin
      end_parse_reason_p1 = end_reason_p1;
    end else if (!end_complete_p1) begin
      end_parse_reason_p1 = REASON_TRUNCATED;
    end else begin
      end_parse_reason_p1 = REASON_INITIAL;
      end_goose_ok_p1 = 1'b1;
    end
  end

  // Build the descriptor, with every frame field zero unless the frame parsed
  assign end_key_p1 = '{
          dst_mac: walker_parser_dst_mac,
          vid: walker_parser_vid,
          appid: walker_parser_appid
      };

  always_comb begin
    end_desc_p1 = '0;
    end_desc_p1.timestamp = end_timestamp_p1;
    end_desc_p1.goose_ok = end_goose_ok_p1;
    end_desc_p1.parse_reason = end_parse_reason_p1;
    if (end_goose_ok_p1) begin
      end_desc_p1.key        = end_key_p1;
      end_desc_p1.hash0      = dmp_hash0(end_key_p1);
      end_desc_p1.hash1      = dmp_hash1(end_key_p1);
      end_desc_p1.st_num     = walker_parser_st_num;
      end_desc_p1.sq_num     = walker_parser_sq_num;
      end_desc_p1.conf_rev   = walker_parser_conf_rev;
      end_desc_p1.simulation = walker_parser_simulation;
      end_desc_p1.nds_com    = walker_parser_nds_com;
      end_desc_p1.tal_ns     = tal_ns_q;
    end
  end

  // Descriptor and pulses, three cycles after tlast at the tap
  always_ff @(posedge clk) begin
    if (end_valid_p1) begin
      parser_sched_desc_p2 <= end_desc_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_sched_valid_p2 <= 1'b0;
      parser_regs_overrun   <= 1'b0;
    end else begin
      parser_sched_valid_p2 <= end_valid_p1;
      parser_regs_overrun   <= end_overrun_p1;
    end
  end

endmodule
