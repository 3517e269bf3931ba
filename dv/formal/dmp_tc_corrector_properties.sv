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

  // Delay line state that the induction helpers compare with
  localparam int unsigned LINE_INDEX_W = $clog2(DELAY_LINE_BEATS);
  logic [   OCCUPANCY_W-1:0] line_held;
  logic [   OCCUPANCY_W-1:0] line_fill;
  logic                      line_out_beat;
  logic [   OCCUPANCY_W-1:0] tracked_place;
  logic [  LINE_INDEX_W-1:0] tracked_slot;
  logic                      tracked_held;
  logic                      tracked_in_slot;
  logic                      tracked_in_output;
  logic [   OCCUPANCY_W-1:0] behind;
  logic [  LINE_INDEX_W-1:0] next_slot;
  logic [  LINE_INDEX_W-1:0] after_slot;
  logic [               3:0] type_index;

  // First-beat context of the frame in the correction stage
  logic                      out_frame_q;
  logic                      first_taken;
  logic                      context_write;
  logic                      result_used;
  logic [   OCCUPANCY_W-1:0] starts_waiting_q;
  logic [               3:0] reads_left_q;
  logic                      context_overwritten_q;
  logic                      input_in_stage;
  logic                      result_kept;
  logic [DELAY_LINE_BEATS:0] place_held;
  logic [DELAY_LINE_BEATS:0] place_first;
  logic [DELAY_LINE_BEATS:0] place_last;
  logic [   OCCUPANCY_W-1:0] firsts_held;
  logic [   OCCUPANCY_W-1:0] input_place;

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

  // Follow the context from its capture to the correction stage's last read in cycle a + 7
  assign first_taken = leaving && !out_frame_q;
  assign context_write = accepted && in_sideband.start;
  assign result_used   = leaving && out_tlast &&
      (u_corrector.corrector_line_correct_q || u_corrector.record_pending_q);

  assign input_in_stage = in_frame_q && starts_waiting_q == '0;

  // Framing flags of the held beats in order, the output register first
  always_comb begin
    logic [LINE_INDEX_W-1:0] slot;
    logic [ OCCUPANCY_W-1:0] fill_place;
    place_held  = '0;
    place_first = '0;
    place_last  = '0;
    firsts_held = '0;
    input_place = '0;
    if (line_out_beat) begin
      place_held[0]  = 1'b1;
      place_first[0] = u_corrector.u_delay_line.out_first_q;
      place_last[0]  = u_corrector.u_delay_line.out_last_q;
    end
    for (int place = 0; place < DELAY_LINE_BEATS; place++) begin
      slot = u_corrector.u_delay_line.read_index_q + LINE_INDEX_W'(place);
      fill_place = OCCUPANCY_W'(place) + OCCUPANCY_W'(line_out_beat);
      if (OCCUPANCY_W'(place) < line_fill) begin
        place_held[fill_place]  = 1'b1;
        place_first[fill_place] = u_corrector.u_delay_line.slot_q[slot].first;
        place_last[fill_place]  = u_corrector.u_delay_line.slot_q[slot].last;
      end
    end
    for (int place = 0; place <= DELAY_LINE_BEATS; place++) begin
      if (place_held[place] && place_first[place]) begin
        firsts_held = firsts_held + 1'b1;
        input_place = OCCUPANCY_W'(place);
      end
    end
  end

  assign result_kept = !context_overwritten_q && reads_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_frame_q           <= 1'b0;
      starts_waiting_q      <= '0;
      reads_left_q          <= '0;
      context_overwritten_q <= 1'b0;
    end else begin
      if (leaving) out_frame_q <= !out_tlast;
      starts_waiting_q <= starts_waiting_q + OCCUPANCY_W'(context_write) -
          OCCUPANCY_W'(first_taken);
      if (first_taken) begin
        reads_left_q          <= 4'(TX_OFFSET_DELAY + 4);
        context_overwritten_q <= starts_waiting_q > OCCUPANCY_W'(1) || context_write;
      end else begin
        if (reads_left_q != '0) reads_left_q <= reads_left_q - 1'b1;
        if (context_write && reads_left_q > 4'd1) context_overwritten_q <= 1'b1;
      end
    end
  end

  // Where the tracked beat is, in the output register or in a slot
  assign line_held = OCCUPANCY_W'(u_corrector.u_delay_line.held_q);
  assign line_fill = OCCUPANCY_W'(u_corrector.u_delay_line.fill_q);
  assign line_out_beat = u_corrector.u_delay_line.out_valid_q &&
      !u_corrector.u_delay_line.out_abort_q;
  assign tracked_place = ahead_q - OCCUPANCY_W'(line_out_beat);
  assign tracked_slot = u_corrector.u_delay_line.read_index_q + tracked_place[LINE_INDEX_W-1:0];

  assign tracked_held = tracked_q && !out_seen_q;
  assign tracked_in_output = tracked_held && ahead_q == '0 && line_out_beat;
  assign tracked_in_slot = tracked_held && !tracked_in_output;
  assign behind = occupancy_q - ahead_q - 1'b1;
  assign next_slot = tracked_slot + 1'b1;
  assign after_slot = tracked_slot + 2'd2;
  assign type_index        = 4'd6 + (u_corrector.u_walker.vlan_q ? 4'd2 : 4'd0) +
      (u_corrector.u_walker.hsr_q ? 4'd3 : 4'd0);

  // Octets in a tracked beat's keep count
  function automatic logic [INDEX_W+1:0] keep_octets(logic [KEEP_W-1:0] keep);
    return keep == 2'b11 ? (INDEX_W + 2)'(2) : (INDEX_W + 2)'(1);
  endfunction

  always_comb begin
    if (started_q && rst_n) begin
`ifdef OCTET_INVARIANTS
      // The corrector's walker agrees with the harness's
      if (header_q == '0) assert (!ptp_q);
      if (in_frame_q) begin
        assert (u_corrector.u_walker.index_q == 5'(in_index_q));
        assert (u_corrector.u_walker.vlan_q == (in_index_q > INDEX_W'(6) &&
            type_first_q == TPID_VLAN));
        assert (u_corrector.u_walker.hsr_q == ((in_index_q > INDEX_W'(6) &&
            type_first_q == ETHERTYPE_HSR) || (in_index_q > INDEX_W'(8) &&
            type_first_q == TPID_VLAN && type_second_q == ETHERTYPE_HSR)));
        assert (u_corrector.u_walker.type_ptp_q == ptp_q);
        assert (header_q == (5'(in_index_q) > 5'(type_index) ?
            {5'(type_index) + 5'd1, 1'b0} : 6'd0));
        if (u_corrector.u_walker.walker_corrector_event_q) assert (ptp_q && header_q != '0);
        if (u_corrector.candidate_q) assert (frame_enable_q && ptp_q && header_q != '0);
        assert (u_corrector.frame_config_q.enable == frame_enable_q);
        assert (u_corrector.frame_config_q.fcs_present == frame_fcs_q);
      end

      // The tracked frame's length is known once its tlast is in
      assert (header_q inside {6'd0, 6'd14, 6'd18, 6'd20, 6'd24});
      if (tracked_q) begin
        assert (tracked_header_q inside {6'd0, 6'd14, 6'd18, 6'd20, 6'd24});
        assert (tracked_keep_q == 2'b11 || (tracked_keep_q == 2'b01 && tracked_last_q));
        if (tracked_last_q) begin
          assert (length_q ==
                  (INDEX_W + 2)'({tracked_index_q, 1'b0}) + keep_octets(tracked_keep_q));
        end else if (length_known_q) begin
          assert (length_q >= (INDEX_W + 2)'({tracked_index_q, 1'b0}) + (INDEX_W + 2)'(3));
        end
      end
      if (out_seen_q || tracked_open_q || two_on_q || length_known_q) assert (tracked_q);
      if (tracked_q) assert (length_known_q == !tracked_open_q);
      if (tracked_last_q) assert (!tracked_open_q);
      if (tracked_open_q) begin
        assert (in_frame_q && in_index_q > tracked_index_q);
        if (tracked_held) assert (INDEX_W'(behind) == in_index_q - tracked_index_q - 1'b1);
        assert (two_on_q == (in_index_q > tracked_index_q + INDEX_W'(2)));
      end

      // The tracked beat's slot, and the two beats behind it while they settle its FCS window
      if (tracked_in_slot) begin
        assert (u_corrector.u_delay_line.slot_q[tracked_slot].data == tracked_data_q);
        assert (u_corrector.u_delay_line.slot_q[tracked_slot].enable == tracked_enable_q);
        assert (u_corrector.u_delay_line.slot_q[tracked_slot].fcs == tracked_fcs_q);
        if (u_corrector.u_delay_line.slot_q[tracked_slot].cf) assert (in_cf);
        if (!tracked_last_q) begin
          if (behind == '0) begin
            assert (tracked_open_q && in_index_q == tracked_index_q + INDEX_W'(1));
          end else if (u_corrector.u_delay_line.slot_q[next_slot].last) begin
            assert (length_known_q);
            assert (length_q == (INDEX_W + 2)'({tracked_index_q, 1'b0}) + (INDEX_W + 2)'(2) +
                keep_octets(
                u_corrector.u_delay_line.slot_q[next_slot].keep
            ));
          end else if (behind == OCCUPANCY_W'(1)) begin
            assert (tracked_open_q && in_index_q == tracked_index_q + INDEX_W'(2));
          end else begin
            assert (two_on_q);
            if (u_corrector.u_delay_line.slot_q[after_slot].last) begin
              assert (length_known_q);
              assert (length_q == (INDEX_W + 2)'({tracked_index_q, 1'b0}) + (INDEX_W + 2)'(4) +
                  keep_octets(
                  u_corrector.u_delay_line.slot_q[after_slot].keep
              ));
            end
          end
        end
      end

      // Once in the output register the window is settled and the octets outside it are kept
      if (out_seen_q) assert (fcs_settled);
      if (tracked_in_output) begin
        assert (fcs_settled);
        if (tracked_keep_q[0] && !lane_in_window[0]) begin
          assert (u_corrector.u_delay_line.out_data_q[7:0] == tracked_data_q[7:0]);
        end
        if (tracked_keep_q[1] && !lane_in_window[1]) begin
          assert (u_corrector.u_delay_line.out_data_q[15:8] == tracked_data_q[15:8]);
        end
      end
`endif
`ifdef LINE_INVARIANTS
      // Counts that must agree, stated so that induction can close
      assert (occupancy_q == line_held);
      if (in_frame_q) assert (u_corrector.in_synced_q);
      if (!in_frame_q) assert (in_index_q == '0 && header_q == '0);
      assert (in_index_q < INDEX_W'(MAX_BEATS));
      assert (line_held == line_fill + OCCUPANCY_W'(line_out_beat));
      assert (line_fill <= OCCUPANCY_W'(DELAY_LINE_BEATS));
      assert (occupancy_q <= OCCUPANCY_W'(DELAY_LINE_BEATS));
      if (in_frame_q) assert (in_index_q != '0);
      if (line_out_beat) assert (u_corrector.u_delay_line.out_keep_q != '0);
      for (int place = 0; place < DELAY_LINE_BEATS; place++) begin
        if (OCCUPANCY_W'(place) < line_fill) begin
          assert (u_corrector.u_delay_line.slot_q[u_corrector.u_delay_line.read_index_q +
              LINE_INDEX_W'(place)].keep != '0);
        end
      end
      assert (LINE_INDEX_W'(u_corrector.u_delay_line.write_index_q -
          u_corrector.u_delay_line.read_index_q) == line_fill[LINE_INDEX_W-1:0]);
      if (!abort_done_q) begin
        assert (u_corrector.u_delay_line.out_valid_q && u_corrector.u_delay_line.out_abort_q);
      end else if (u_corrector.u_delay_line.out_abort_q) begin
        assert (!u_corrector.u_delay_line.out_valid_q);
      end

      // The tracked beat keeps its framing wherever it is held
      if (tracked_q && !out_seen_q) begin
        assert (ahead_q < occupancy_q);
        if (ahead_q == '0 && line_out_beat) begin
          assert (u_corrector.u_delay_line.out_keep_q == tracked_keep_q);
          assert (u_corrector.u_delay_line.out_last_q == tracked_last_q);
        end else begin
          assert (u_corrector.u_delay_line.slot_q[tracked_slot].keep == tracked_keep_q);
          assert (u_corrector.u_delay_line.slot_q[tracked_slot].last == tracked_last_q);
        end
      end
`endif
`ifdef CONTEXT_INVARIANTS
      // Only the frame in the correction stage can be on the input once its first beat is
      // taken, and it then has at most 15 - reads_left_q beats in
      assert (u_corrector.u_delay_line.ready_q == (occupancy_q < OCCUPANCY_W'(DELAY_LINE_BEATS)));
      assert (starts_waiting_q + OCCUPANCY_W'(out_frame_q && !input_in_stage) <= occupancy_q);
      if (!out_frame_q && occupancy_q != '0) assert (starts_waiting_q != '0);
      assert (firsts_held == starts_waiting_q);
      if (place_held[0]) assert (place_first[0] == !out_frame_q);
      for (int place = 1; place <= DELAY_LINE_BEATS; place++) begin
        if (place_held[place]) assert (place_first[place] == place_last[place-1]);
      end
      if (occupancy_q != '0) assert (place_last[occupancy_q-1'b1] == !in_frame_q);
      if (in_frame_q && starts_waiting_q != '0) begin
        assert ((INDEX_W + 1)'(occupancy_q - input_place) == (INDEX_W + 1)'(in_index_q));
      end
      if (u_corrector.candidate_q && in_frame_q) assert (in_index_q >= INDEX_W'(10));
      if (in_frame_q && starts_waiting_q != '0) begin
        assert ((INDEX_W + 1)'(in_index_q) + (INDEX_W + 1)'(starts_waiting_q) - 1'b1 +
            (INDEX_W + 1)'(out_frame_q) <= (INDEX_W + 1)'(occupancy_q));
      end
      if (input_in_stage) begin
        assert (out_frame_q);
        assert (!context_overwritten_q);
        if (reads_left_q != '0) assert (in_index_q + INDEX_W'(reads_left_q) <= INDEX_W'(15));
      end
      if (in_frame_q) begin
        assert (u_corrector.u_walker.index_q == 5'(in_index_q));
        if (u_corrector.u_walker.walker_corrector_whole_q) assert (in_index_q >= INDEX_W'(24));
      end

      // A frame is marked for use only once it is long enough to be past the hazard
      if (u_corrector.corrector_line_correct_q || u_corrector.record_pending_q) begin
        assert (out_frame_q);
        assert (result_kept);
      end
`endif
`ifdef PROVE_CONTEXT
      // A used correction or record was computed from its own frame's context
      if (result_used) assert (result_kept);
      if (first_taken) assert (starts_waiting_q != '0);
`endif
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
