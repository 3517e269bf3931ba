// Corrector stream proof

module dmp_tc_corrector_properties
  import dmp_tc_pkg::*;
#(
    parameter int unsigned MAX_BEATS = 24
) (
    input logic                          clk,
    input logic                          rst_n,
    input dmp_tc_config_t                regs_units_config,
    input logic                          in_tvalid,
    input logic             [DATA_W-1:0] in_tdata,
    input logic             [KEEP_W-1:0] in_tkeep,
    input logic                          in_tlast,
    input logic                          in_tuser,
    input dmp_tc_sideband_t              in_sideband,
    input logic                          out_tready,
    input logic                          track_now,
    input logic                          mac_ready_start
);

  localparam int unsigned OCCUPANCY_W = $clog2(DELAY_LINE_BEATS + 2);
  localparam int unsigned INDEX_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned HELD_W = DATA_W + KEEP_W + 2 + $bits(dmp_tc_sideband_t);

  // Values chosen once for the whole trace and never written. The time, the epoch, the
  // latencies and the MAC offset are held constant to keep the proof small, because no property
  // here depends on them.
  logic                [    TOD_W-1:0] tod_ns;
  logic                [  EPOCH_W-1:0] step_units_epoch_q;
  dmp_tc_port_config_t [NUM_PORTS-1:0] regs_units_port_config;
  logic                [ OFFSET_W-1:0] out_offset;

  always_ff @(posedge clk) begin
    tod_ns                 <= tod_ns;
    step_units_epoch_q     <= step_units_epoch_q;
    regs_units_port_config <= regs_units_port_config;
    out_offset             <= out_offset;
  end

  logic                             in_tready;
  logic                             out_tvalid;
  logic                [DATA_W-1:0] out_tdata;
  logic                [KEEP_W-1:0] out_tkeep;
  logic                             out_tlast;
  logic                             out_tuser;
  logic                             corrector_queue_valid;
  dmp_tc_record_t                   corrector_queue_record;
  dmp_tc_port_events_t              corrector_regs_events;

  dmp_tc_corrector #(
      .PORT(3)
  ) u_corrector (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tod_ns                (tod_ns),
      .step_units_epoch_q    (step_units_epoch_q),
      .regs_units_config     (regs_units_config),
      .regs_units_port_config(regs_units_port_config),
      .in_tvalid             (in_tvalid),
      .in_tdata              (in_tdata),
      .in_tkeep              (in_tkeep),
      .in_tlast              (in_tlast),
      .in_tuser              (in_tuser),
      .in_sideband           (in_sideband),
      .in_tready             (in_tready),
      .out_tvalid            (out_tvalid),
      .out_tdata             (out_tdata),
      .out_tkeep             (out_tkeep),
      .out_tlast             (out_tlast),
      .out_tuser             (out_tuser),
      .out_tready            (out_tready),
      .out_offset            (out_offset),
      .corrector_queue_valid (corrector_queue_valid),
      .corrector_queue_record(corrector_queue_record),
      .corrector_regs_events (corrector_regs_events)
  );

  logic                   started_q = 1'b0;
  logic                   accepted;
  logic                   taken;
  logic                   leaving;
  logic                   abort_done_q;
  logic [OCCUPANCY_W-1:0] occupancy_q;
  logic                   stalled_q;
  logic [     HELD_W-1:0] held_beat_q;
  logic                   mac_ready_q;

  // Frame walk of the input
  logic                   in_frame_q;
  logic [    INDEX_W-1:0] in_index_q;
  logic [           15:0] type_first_q;
  logic [           15:0] type_second_q;
  logic [           15:0] beat_type;
  logic [            5:0] header_q;
  logic                   ptp_q;
  logic [            5:0] header_next;
  logic                   ptp_next;
  logic                   frame_enable_q;
  logic                   frame_fcs_q;

  // Tracked beat
  logic                   tracked_q;
  logic                   tracked_open_q;
  logic [OCCUPANCY_W-1:0] ahead_q;
  logic [     DATA_W-1:0] tracked_data_q;
  logic [     KEEP_W-1:0] tracked_keep_q;
  logic                   tracked_last_q;
  logic [    INDEX_W-1:0] tracked_index_q;
  logic                   tracked_enable_q;
  logic                   tracked_fcs_q;
  logic [            5:0] tracked_header_q;
  logic                   tracked_ptp_q;
  logic                   length_known_q;
  logic [    INDEX_W+1:0] length_q;
  logic                   two_on_q;
  logic                   cf_done_q;
  logic                   settle_done_q;
  logic                   out_seen_q;
  logic [     DATA_W-1:0] out_data_q;
  logic                   offered_now;
  logic                   in_cf;
  logic                   fcs_settled;
  logic [            1:0] lane_in_window;
  logic                   free;
  logic [     WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) started_q <= 1'b1;

  // Start in reset and stay out of it
  always_comb begin
    if (!started_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  assign accepted = in_tvalid && in_tready;
  assign taken    = out_tvalid && out_tready;
  assign leaving  = taken && abort_done_q;

  // Switch stream rules, with frames of at most MAX_BEATS beats
  always_ff @(posedge clk) begin
    stalled_q   <= rst_n && in_tvalid && !in_tready;
    held_beat_q <= {in_tdata, in_tkeep, in_tlast, in_tuser, in_sideband};
  end

  always_comb begin
    if (started_q && stalled_q) begin
      assume (in_tvalid);
      assume ({in_tdata, in_tkeep, in_tlast, in_tuser, in_sideband} == held_beat_q);
    end
    if (in_tvalid) begin
      assume (in_tkeep == 2'b11 || (in_tkeep == 2'b01 && in_tlast));
      assume (in_sideband.start == !in_frame_q);
      if (in_index_q == INDEX_W'(MAX_BEATS - 1)) assume (in_tlast);
    end
  end

`ifdef BUSY_INPUT
  // A busy stream from the switch
  always_comb begin
    if (started_q) assume (in_tvalid);
  end
`endif
`ifdef READY_MAC
  // A MAC that is always ready
  always_comb begin
    if (started_q) begin
      assume (out_tready);
      assume (mac_ready_start);
    end
  end
`endif

  // The MAC stays ready once it starts to be
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mac_ready_q <= 1'b0;
    else if (mac_ready_start) mac_ready_q <= 1'b1;
  end

  always_comb begin
    if (mac_ready_q || mac_ready_start) assume (out_tready);
  end

  // Walk the tags of each input frame
  assign beat_type = {in_tdata[7:0], in_tdata[15:8]};

  always_comb begin
    header_next = header_q;
    ptp_next    = ptp_q;
    if (in_index_q == INDEX_W'(6) && beat_type != TPID_VLAN && beat_type != ETHERTYPE_HSR) begin
      header_next = 6'd14;
      ptp_next    = beat_type == ETHERTYPE_PTP;
    end
    if (in_index_q == INDEX_W'(8) && type_first_q == TPID_VLAN && beat_type != ETHERTYPE_HSR) begin
      header_next = 6'd18;
      ptp_next    = beat_type == ETHERTYPE_PTP;
    end
    if (in_index_q == INDEX_W'(9) && type_first_q == ETHERTYPE_HSR) begin
      header_next = 6'd20;
      ptp_next    = beat_type == ETHERTYPE_PTP;
    end
    if (in_index_q == INDEX_W'(11) && type_first_q == TPID_VLAN
        && type_second_q == ETHERTYPE_HSR) begin
      header_next = 6'd24;
      ptp_next    = beat_type == ETHERTYPE_PTP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q     <= 1'b0;
      in_index_q     <= '0;
      type_first_q   <= '0;
      type_second_q  <= '0;
      header_q       <= '0;
      ptp_q          <= 1'b0;
      frame_enable_q <= 1'b0;
      frame_fcs_q    <= 1'b0;
    end else if (accepted) begin
      in_frame_q <= !in_tlast;
      in_index_q <= in_tlast ? '0 : in_index_q + 1'b1;
      if (in_index_q == INDEX_W'(6)) type_first_q <= beat_type;
      if (in_index_q == INDEX_W'(8)) type_second_q <= beat_type;
      header_q <= in_tlast ? '0 : header_next;
      ptp_q    <= in_tlast ? 1'b0 : ptp_next;
      if (!in_frame_q) begin
        frame_enable_q <= regs_units_config.enable;
        frame_fcs_q    <= regs_units_config.fcs_present;
      end
    end
  end

  // Count the beats held, the abort beat apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_q <= 1'b0;
      occupancy_q  <= '0;
    end else begin
      if (taken) abort_done_q <= 1'b1;
      occupancy_q <= occupancy_q + OCCUPANCY_W'(accepted) - OCCUPANCY_W'(leaving);
    end
  end

  // Take one beat, chosen freely, with the number of beats ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q      <= 1'b0;
      tracked_open_q <= 1'b0;
      ahead_q        <= '0;
      length_known_q <= 1'b0;
      two_on_q       <= 1'b0;
      cf_done_q      <= 1'b0;
      settle_done_q  <= 1'b0;
    end else begin
      if (accepted && track_now && !tracked_q) begin
        tracked_q        <= 1'b1;
        tracked_open_q   <= !in_tlast;
        ahead_q          <= occupancy_q - OCCUPANCY_W'(leaving);
        tracked_data_q   <= in_tdata;
        tracked_keep_q   <= in_tkeep;
        tracked_last_q   <= in_tlast;
        tracked_index_q  <= in_index_q;
        tracked_enable_q <= in_frame_q ? frame_enable_q : regs_units_config.enable;
        tracked_fcs_q    <= in_frame_q ? frame_fcs_q : regs_units_config.fcs_present;
        tracked_header_q <= header_q;
        tracked_ptp_q    <= ptp_q;
        length_known_q   <= in_tlast;
        length_q         <= {in_index_q, 1'b0} + (in_tkeep == 2'b11 ? 2'd2 : 2'd1);
        cf_done_q        <= header_q != '0 && {in_index_q, 1'b0} >= header_q + 6'd14;
        settle_done_q    <= header_q != '0 && {in_index_q, 1'b0} >= header_q + 6'd18;
      end else begin
        if (tracked_q && leaving && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
        if (accepted && tracked_open_q) begin
          tracked_open_q <= !in_tlast;
          if (in_tlast) begin
            length_known_q <= 1'b1;
            length_q       <= {in_index_q, 1'b0} + (in_tkeep == 2'b11 ? 2'd2 : 2'd1);
          end
          if (in_index_q == tracked_index_q + INDEX_W'(2)) two_on_q <= 1'b1;
          if (header_q != '0 && {in_index_q, 1'b0} >= header_q + 6'd14) cf_done_q <= 1'b1;
          if (header_q != '0 && {in_index_q, 1'b0} >= header_q + 6'd18) settle_done_q <= 1'b1;
        end
      end
    end
  end

  // Keep the tracked beat's output for the check once its FCS window is known
  assign offered_now = tracked_q && !out_seen_q && ahead_q == '0 && out_tvalid && abort_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seen_q <= 1'b0;
    end else if (offered_now && out_tready) begin
      out_seen_q <= 1'b1;
      out_data_q <= out_tdata;
    end
  end

  // Octet windows the corrector may write
  assign in_cf = tracked_enable_q && tracked_ptp_q && tracked_header_q != '0
      && {tracked_index_q, 1'b1} >= tracked_header_q + 6'd8
      && {tracked_index_q, 1'b0} <= tracked_header_q + 6'd15;
  assign fcs_settled = !(tracked_enable_q && tracked_fcs_q) || length_known_q || two_on_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_in_window[lane] = tracked_enable_q && tracked_ptp_q && tracked_header_q != '0
          && {tracked_index_q, 1'(lane)} >= tracked_header_q + 6'd8
          && {tracked_index_q, 1'(lane)} <= tracked_header_q + 6'd15;
      if (tracked_enable_q && tracked_fcs_q && length_known_q
          && {1'b0, tracked_index_q, 1'(lane)} + (INDEX_W + 2)'(FCS_OCTETS) >= length_q) begin
        lane_in_window[lane] = 1'b1;
      end
    end
  end

  // Count the cycles since nothing may hold the tracked beat
  assign free = tracked_q && (!tracked_fcs_q || tracked_last_q || length_known_q || two_on_q)
      && (!in_cf || length_known_q || (cf_done_q && (!tracked_fcs_q || settle_done_q)))
      && mac_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (free && !out_seen_q && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
`ifdef PROVE_COUNT
      // Nothing leaves that did not come in, and the line holds at most its beats
      if (out_tvalid && abort_done_q) assert (occupancy_q != '0);
      if (out_tvalid && abort_done_q) assert (out_tkeep != 2'b00);
      assert (occupancy_q <= OCCUPANCY_W'(DELAY_LINE_BEATS));
`endif
`ifdef PROVE_FRAMING
      // The tracked beat leaves in its place with its framing
      if (offered_now) begin
        assert (out_tkeep == tracked_keep_q);
        assert (out_tlast == tracked_last_q);
      end
`endif
`ifdef PROVE_OCTETS
      // Octets outside the windows leave unchanged
      if (out_seen_q && fcs_settled) begin
        if (tracked_keep_q[0] && !lane_in_window[0])
          assert (out_data_q[7:0] == tracked_data_q[7:0]);
        if (tracked_keep_q[1] && !lane_in_window[1])
          assert (out_data_q[15:8] == tracked_data_q[15:8]);
      end
`endif
`ifdef PROVE_BOUND
      // Offered within DELAY_CYCLES + 1 once free
      if (free && !out_seen_q && wait_q >= WAIT_W'(DELAY_CYCLES)) assert (offered_now);
`endif
    end
  end

endmodule
