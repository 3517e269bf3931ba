// Corrector unit tests

localparam bit [3:0] EVENT_TYPES[4] = '{MSG_SYNC, MSG_DELAY_REQ, MSG_PDELAY_REQ, MSG_PDELAY_RESP};

// Message with random padding so that both tkeep values end frames
function automatic dmp_tc_frame padded_message(bit [3:0] message_type, bit vlan, bit hsr, bit odd);
  dmp_tc_frame message;
  int          length;
  message = ptp_message(message_type, vlan, hsr);
  length  = message.octets().size();
  if ((length % 2 == 1) != odd) message.payload.push_back(8'($urandom));
  return message;
endfunction

// Frame that is not PTP
function automatic dmp_tc_frame other_frame(int length);
  dmp_tc_frame message;
  message            = ptp_message(MSG_SYNC, 1'($urandom), 1'b0);
  message.ptp        = 1'b0;
  message.ethertype  = 16'h0800;
  message.min_length = length;
  for (int index = 0; index < 8; index++) message.payload.push_back(8'($urandom));
  return message;
endfunction

// Random frame of any kind the corrector sees
function automatic dmp_tc_unit_frame random_frame();
  dmp_tc_frame      message;
  dmp_tc_unit_frame frame;
  int               kind;
  int               ingress_port;
  kind = $urandom_range(99);
  if (kind < 55) begin
    message =
        padded_message(EVENT_TYPES[$urandom_range(3)], 1'($urandom), 1'($urandom), 1'($urandom));
  end else if (kind < 70) begin
    message = padded_message(4'($urandom_range(MSG_MANAGEMENT, MSG_FOLLOW_UP)), 1'($urandom),
                             1'($urandom), 1'($urandom));
  end else if (kind < 78) begin
    message =
        padded_message(EVENT_TYPES[$urandom_range(3)], 1'($urandom), 1'($urandom), 1'($urandom));
    message.domain = 8'($urandom);
  end else if (kind < 82) begin
    message =
        padded_message(EVENT_TYPES[$urandom_range(3)], 1'($urandom), 1'($urandom), 1'($urandom));
    message.version = 4'd1;
  end else if (kind < 88) begin
    message =
        padded_message(EVENT_TYPES[$urandom_range(3)], 1'($urandom), 1'($urandom), 1'($urandom));
    message.truncate = $urandom_range(60, 14);
  end else begin
    message = other_frame($urandom_range(120, 60));
  end
  if ($urandom_range(99) < 3) message.fcs_corrupt = regs_units_config.fcs_present;
  ingress_port = $urandom_range(99) < 25 ? $urandom_range(15, 8) : $urandom_range(7);
  frame = unit_frame(message.octets(), switch_sideband(ingress_port, $urandom_range(900_000, 1)),
                     "random");
  if (ingress_port >= NUM_PORTS) frame.sideband.ingress_port = SOURCE_PORT_W'(HOST_PORT);
  if (ingress_port > NUM_PORTS && $urandom_range(3) == 0) begin
    frame.sideband.ingress_port = SOURCE_PORT_W'(ingress_port);
  end
  if ($urandom_range(99) < 3) frame.sideband.stamp_valid = 1'b0;
  if ($urandom_range(99) < 3) frame.sideband.epoch = frame.sideband.epoch + 1'b1;
  if ($urandom_range(99) < 3) frame.user_beat = $urandom_range(frame.beats() - 1);
  return frame;
endfunction

// Target 2: fixed latency with a busy stream and a ready MAC
task automatic test_latency();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  int               variation;
  for (int index = 0; index < 160; index++) begin
    if (index % 8 == 7) message = other_frame($urandom_range(90, 60));
    else if (index % 8 == 6) message = padded_message(MSG_ANNOUNCE, index[0], index[1], index[2]);
    else message = padded_message(EVENT_TYPES[index%4], index[2], index[3], index[4]);
    if (index == 40) message.fcs_corrupt = 1'b1;
    frame = unit_frame(message.octets(), switch_sideband(index % NUM_PORTS, 20_000), "latency");
    if (index == 80) frame.user_beat = frame.cf_first_beat;
    if (index % 16 == 5) frame.sideband = host_sideband(1'b1, 1'b1, 15_000);
    send(frame);
  end
  wait_idle();
  variation = int'(latency_max - latency_min);
  check(latency_min == DELAY_CYCLES && latency_max == DELAY_CYCLES, $sformatf(
        "latency %0d to %0d cycles, expected %0d", latency_min, latency_max, DELAY_CYCLES));
  check(busy_idle_cycles == 0, $sformatf("%0d idle cycles put into a busy stream", busy_idle_cycles
        ));
  check(fcs_bad_out == bad_in, $sformatf(
        "%0d bad FCS out for %0d damaged frames in", fcs_bad_out, bad_in));
  $display(
      "MEASURE latency_min=%0d latency_max=%0d variation=%0d beats=%0d idle_cycles=%0d fcs_good=%0d fcs_bad=%0d damaged_in=%0d frames=%0d",
      latency_min, latency_max, variation, latency_beats, busy_idle_cycles, fcs_good_out,
      fcs_bad_out, bad_in, frames_checked);
endtask

// correctionField at every tag layout and both tkeep endings
task automatic test_alignment();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  for (int fcs = 1; fcs >= 0; fcs--) begin
    wait_idle();
    regs_units_config.fcs_present = fcs[0];
    for (int mode = 0; mode < 2; mode++) begin
      wait_idle();
      regs_units_config.mode = dmp_tc_mode_e'(mode);
      for (int layout = 0; layout < 4; layout++) begin
        for (int odd = 0; odd < 2; odd++) begin
          foreach (EVENT_TYPES[type_index]) begin
            message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], odd[0]);
            frame = unit_frame(
                message.octets(),
                switch_sideband(
                    type_index * 2, 40_000
                ),
                $sformatf(
                    "layout %0d odd %0d fcs %0d", layout, odd, fcs)
            );
            frame.gap_percent = 20;
            send(frame);
            message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], odd[0]);
            frame = unit_frame(
                message.octets(),
                host_sideband(
                    1'b1, 1'b1, 3_000
                ),
                $sformatf(
                    "host layout %0d odd %0d fcs %0d", layout, odd, fcs)
            );
            send(frame);
          end
        end
      end
      mac_ready_percent = 70;
    end
  end
  wait_idle();
  check(result_count[RESULT_CORRECTED] >= 100, $sformatf(
        "only %0d frames corrected", result_count[RESULT_CORRECTED]));
  $display("MEASURE alignment_frames=%0d corrected=%0d unchanged=%0d records=%0d", frames_checked,
           result_count[RESULT_CORRECTED], result_count[RESULT_UNCHANGED], records_checked);
endtask

// Frames that end inside or just after the correctionField
task automatic test_truncated();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  dmp_tc_walk_t     walk;
  for (int fcs = 1; fcs >= 0; fcs--) begin
    wait_idle();
    regs_units_config.fcs_present = fcs[0];
    for (int layout = 0; layout < 4; layout++) begin
      message = ptp_message(MSG_SYNC, layout[0], layout[1]);
      walk    = walk_frame(message.octets());
      for (
          int length = walk.correction_offset - 5; length <= walk.correction_offset + 26; length++
      ) begin
        message.truncate = length;
        frame = unit_frame(
            message.octets(),
            switch_sideband(
                1, 10_000
            ),
            $sformatf(
                "layout %0d cut at %0d fcs %0d", layout, length, fcs)
        );
        frame.gap_percent = length % 3 == 0 ? 30 : 0;
        send(frame);
      end
    end
    mac_ready_percent = 80;
  end
  wait_idle();
  $display("MEASURE truncated_frames=%0d corrected=%0d unchanged=%0d", frames_checked,
           result_count[RESULT_CORRECTED], result_count[RESULT_UNCHANGED]);
endtask

// correctionField near the positive limit and a signed overflow
task automatic test_limit();
  dmp_tc_unit_frame        frame;
  dmp_tc_frame             message;
  longint unsigned         age_ns;
  logic             [63:0] values  [$];
  age_ns = 5_000;

  // Margins of several microseconds on either side of the limit, as R is known only to a few
  // hundred ns before the frame leaves
  values.push_back(64'h7FFF_FFFF_FFFF_FFFF - ((age_ns + 4_000) << 16));
  values.push_back(64'h7FFF_FFFF_FFFF_FFFF - ((age_ns - 1_000) << 16));
  values.push_back(64'h7FFF_FFFF_FFFF_FFFF);
  values.push_back(64'h7FFF_FFFF_FFFF_0000);
  values.push_back(64'h8000_0000_0000_0000);
  values.push_back(64'hFFFF_FFFF_FFFF_FFFF);
  values.push_back(64'hFFFF_FFFF_0000_0000);
  values.push_back(64'h0000_0000_0000_0000);
  for (int layout = 0; layout < 4; layout++) begin
    foreach (values[index]) begin
      message = padded_message(MSG_SYNC, layout[0], layout[1], index[0]);
      message.correction = values[index];
      frame = unit_frame(
          message.octets(),
          switch_sideband(
              2, age_ns
          ),
          $sformatf(
              "layout %0d C %h", layout, values[index])
      );
      send(frame);
    end
  end

  // Peer-to-peer Sync whose link delay carries it over the limit
  wait_idle();
  regs_units_config.mode = MODE_P2P;
  regs_units_port_config[4].link_delay = 32'hFFFF_FFFF;
  foreach (values[index]) begin
    message = padded_message(MSG_SYNC, 1'b0, 1'b0, 1'b0);
    message.correction = values[index] - 64'h0000_0000_FFFF_0000;
    frame = unit_frame(message.octets(), switch_sideband(4, age_ns),
                       $sformatf("P2P C %h", message.correction));
    send(frame);
  end
  wait_idle();
  check(saturate_count[SATURATE_OVERFLOW] >= 8, $sformatf(
        "only %0d overflows saturated", saturate_count[SATURATE_OVERFLOW]));
  $display("MEASURE limit_frames=%0d corrected=%0d overflow=%0d", frames_checked,
           result_count[RESULT_CORRECTED], saturate_count[SATURATE_OVERFLOW]);
endtask

// Residence over the limit, an epoch change and an invalid stamp
task automatic test_saturate();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  longint unsigned  limit_ns;
  limit_ns = 20_000;
  regs_units_config.max_residence = RESIDENCE_W'(limit_ns);
  for (int layout = 0; layout < 4; layout++) begin
    foreach (EVENT_TYPES[type_index]) begin
      message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], 1'b0);
      send(unit_frame(message.octets(), switch_sideband(0, limit_ns + 3_000), "over limit"));
      message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], 1'b1);
      send(unit_frame(message.octets(), switch_sideband(0, limit_ns - 3_000), "under limit"));
      message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], 1'b0);
      frame = unit_frame(message.octets(), switch_sideband(1, 0), "negative residence");
      frame.sideband.ingress_time = frame.sideband.ingress_time + 48'(64'd50_000 << 16);
      send(frame);
      message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], 1'b1);
      frame = unit_frame(message.octets(), switch_sideband(2, 1_000), "invalid stamp");
      frame.sideband.stamp_valid = 1'b0;
      send(frame);
      message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], 1'b0);
      frame = unit_frame(message.octets(), host_sideband(1'b1, 1'b0, limit_ns + 1_000),
                         "host over limit");
      send(frame);
    end
  end
  wait_idle();

  // Change the epoch while frames wait behind a stalled MAC
  for (int round = 0; round < 4; round++) begin
    mac_ready_percent = 0;
    for (int index = 0; index < 3; index++) begin
      message = padded_message(EVENT_TYPES[index], round[0], round[1], index[0]);
      send(unit_frame(message.octets(), switch_sideband(3, 2_000), "epoch change"));
    end
    wait_cycles(30);
    step_units_epoch_q = step_units_epoch_q + 1'b1;
    wait_cycles(10);
    mac_ready_percent = 100;
    wait_idle();
  end
  check(
      saturate_count[SATURATE_RESIDENCE] >= 16 && saturate_count[SATURATE_STAMP_INVALID] >= 16
        && saturate_count[SATURATE_EPOCH] >= 8,
      "the test did not reach every saturation reason");
  $display(
      "MEASURE saturate_frames=%0d residence=%0d epoch=%0d invalid_stamp=%0d overflow=%0d corrected=%0d",
      frames_checked, saturate_count[SATURATE_RESIDENCE], saturate_count[SATURATE_EPOCH],
      saturate_count[SATURATE_STAMP_INVALID], saturate_count[SATURATE_OVERFLOW],
      result_count[RESULT_CORRECTED]);
endtask

// MAC stalls on the first beat and on every correctionField beat
task automatic test_stalls();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  int               first_stalls[4] = '{1, 3, 12, 40};
  int               cf_stalls   [4] = '{1, 2, 5, 0};
  for (int round = 0; round < 4; round++) begin
    wait_idle();
    stall_first_cycles = first_stalls[round];
    stall_cf_cycles    = cf_stalls[round];
    for (int layout = 0; layout < 4; layout++) begin
      foreach (EVENT_TYPES[type_index]) begin
        message = padded_message(EVENT_TYPES[type_index], layout[0], layout[1], type_index[0]);
        frame = unit_frame(
            message.octets(),
            switch_sideband(
                type_index, 30_000
            ),
            $sformatf(
                "stall %0d/%0d layout %0d", first_stalls[round], cf_stalls[round], layout)
        );
        frame.gap_percent = round == 2 ? 15 : 0;
        send(frame);
      end
    end
  end
  wait_idle();
  $display("MEASURE stall_frames=%0d corrected=%0d latency_max=%0d", frames_checked,
           result_count[RESULT_CORRECTED], latency_max);
endtask

// Frames with no gap, short and long
task automatic test_back_to_back();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  for (int round = 0; round < 3; round++) begin
    wait_idle();
    mac_ready_percent = round == 0 ? 100 : round == 1 ? 85 : 50;
    for (int index = 0; index < 60; index++) begin
      if (index % 3 == 2) begin
        message = other_frame($urandom_range(64, 60));
        message.truncate = $urandom_range(40, 11);
      end else begin
        message = padded_message(EVENT_TYPES[index%4], index[2], index[3], index[0]);
      end
      frame = unit_frame(
          message.octets(),
          switch_sideband(
              index % NUM_PORTS, 8_000
          ),
          $sformatf(
              "back to back %0d", index)
      );
      send(frame);
    end
  end
  wait_idle();
  $display("MEASURE back_to_back_frames=%0d corrected=%0d latency_min=%0d latency_max=%0d",
           frames_checked, result_count[RESULT_CORRECTED], latency_min, latency_max);
endtask

// Bad FCS and tuser errors on event messages
task automatic test_damaged();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  for (int fcs = 1; fcs >= 0; fcs--) begin
    wait_idle();
    regs_units_config.fcs_present = fcs[0];
    for (int layout = 0; layout < 4; layout++) begin
      for (int variant = 0; variant < 5; variant++) begin
        message = padded_message(EVENT_TYPES[variant%4], layout[0], layout[1], variant[0]);
        if (variant == 0) message.fcs_corrupt = fcs[0];
        frame = unit_frame(
            message.octets(),
            switch_sideband(
                variant, 12_000
            ),
            $sformatf(
                "damaged %0d layout %0d fcs %0d", variant, layout, fcs)
        );
        case (variant)
          1: frame.user_beat = 0;
          2: frame.user_beat = frame.cf_first_beat;
          3: frame.user_beat = frame.beats() - 1;
          4: frame.user_beat = frame.beats() - 3;
          default: ;
        endcase
        send(frame);
        message = padded_message(MSG_SYNC, layout[0], layout[1], variant[1]);
        send(unit_frame(message.octets(), switch_sideband(variant, 12_000), "good neighbour"));
      end
    end
  end
  wait_idle();
  check(damaged_count == 36, $sformatf("%0d damaged frames, expected 36", damaged_count));
  $display("MEASURE damaged_frames=%0d damaged=%0d fcs_good=%0d fcs_bad=%0d", frames_checked,
           damaged_count, fcs_good_out, fcs_bad_out);
endtask

// ENABLE 0 pass-through and configuration changes at frame boundaries
task automatic test_config();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  dmp_tc_config_t   settings;

  // Pass everything through unchanged, damage marked by tuser only
  regs_units_config.enable = 1'b0;
  for (int index = 0; index < 24; index++) begin
    message = padded_message(EVENT_TYPES[index%4], index[2], index[3], index[0]);
    if (index % 6 == 1) message.fcs_corrupt = 1'b1;
    frame = unit_frame(message.octets(), host_sideband(1'b1, 1'b1, 4_000), "disabled");
    if (index % 6 == 3) frame.user_beat = frame.beats() - 1;
    if (index % 6 == 4) frame.user_beat = 2;
    frame.gap_percent = 10;
    send(frame);
  end
  wait_idle();
  check(records_checked == 0, "transmit record made while disabled");

  // Change the configuration in the cycle a first beat is offered and in mid-frame
  for (int round = 0; round < 40; round++) begin
    message = padded_message(EVENT_TYPES[round%4], round[1], round[2], round[0]);
    frame = unit_frame(
        message.octets(),
        switch_sideband(
            round % NUM_PORTS, 6_000
        ),
        $sformatf(
            "config round %0d", round)
    );
    settings = regs_units_config;
    settings.enable = round % 5 != 2;
    settings.mode = dmp_tc_mode_e'(round[1]);
    settings.fcs_present = regs_units_config.fcs_present;
    settings.domain_filter = round % 7 == 3;
    settings.domain = round % 14 == 3 ? 8'h44 : 8'h00;
    settings.max_residence = round % 9 == 4 ? RESIDENCE_W'(100) : MAX_RESIDENCE_RESET;
    frame.apply_at_beat = round % 2 == 0 ? 0 : $urandom_range(frame.beats() - 1, 1);
    frame.settings_to_apply = settings;
    frame.tx_latency_to_apply = 32'($urandom);
    frame.link_delay_to_apply = 32'($urandom_range(32'h00FF_FFFF));
    send(frame);
  end
  wait_idle();

  // Switch the FCS option between two back-to-back frames
  settings = regs_units_config;
  for (int round = 0; round < 8; round++) begin
    settings.fcs_present = !settings.fcs_present;
    message = padded_message(MSG_SYNC, round[0], round[1], round[2]);
    message.fcs = settings.fcs_present;
    frame = unit_frame(message.octets(), switch_sideband(0, 6_000), "FCS option change");
    frame.apply_at_beat = 0;
    frame.settings_to_apply = settings;
    frame.tx_latency_to_apply = regs_units_port_config[PORT].tx_latency;
    frame.link_delay_to_apply = regs_units_port_config[0].link_delay;
    send(frame);
  end
  wait_idle();
  $display("MEASURE config_frames=%0d corrected=%0d unchanged=%0d saturated=%0d", frames_checked,
           result_count[RESULT_CORRECTED], result_count[RESULT_UNCHANGED],
           result_count[RESULT_SATURATED]);
endtask

// Reset in mid-frame, when idle and with a first beat in the first cycle after it
task automatic test_reset();
  dmp_tc_unit_frame frame;
  dmp_tc_frame      message;
  int               drops;
  int               resets;
  drops  = 0;
  resets = 0;
  for (int round = 0; round < 8; round++) begin
    mac_ready_percent = round % 2 == 0 ? 100 : 60;
    for (int index = 0; index < 6; index++) begin
      message = padded_message(EVENT_TYPES[index%4], round[0], round[1], index[0]);
      frame = unit_frame(message.octets(), switch_sideband(index, 9_000), "before reset");
      frame.gap_percent = round >= 4 ? 20 : 0;
      send(frame);
    end
    wait_cycles(40 + 7 * round);
    do_reset(2 + round % 3);
    resets++;
    for (int index = 0; index < 4; index++) begin
      message = padded_message(EVENT_TYPES[index], round[1], round[0], index[1]);
      send(unit_frame(message.octets(), switch_sideband(index, 9_000), "after reset"));
    end
    wait_idle();
    drops += fragment_drops;
    check(
        events_seen[3] == fragment_drops, $sformatf(
        "round %0d: %0d reset drop events for %0d fragments", round, events_seen[3], fragment_drops
        ));
  end

  // Reset while idle
  wait_idle();
  mac_ready_percent = 100;
  do_reset(3);
  resets++;
  wait_idle();

  // Offer a first beat in reset so that it is taken in the first cycle after it
  @(posedge clk);
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  clear_in_flight();
  message = padded_message(MSG_SYNC, 1'b1, 1'b1, 1'b1);
  frame   = unit_frame(message.octets(), switch_sideband(0, 5_000), "first cycle");
  send(frame);
  repeat (3) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  resets++;
  wait_idle();
  check(frame.first_accepted == ready_cycle, $sformatf(
        "first beat accepted in cycle %0d, first cycle after reset %0d",
        frame.first_accepted,
        ready_cycle
        ));
  $display("MEASURE resets=%0d fragments_dropped=%0d frames_after=%0d", resets, drops,
           frames_checked);
endtask

// Long random run
task automatic test_random();
  dmp_tc_unit_frame frame;
  dmp_tc_config_t   settings;
  for (int index = 0; index < 2500; index++) begin
    if (index % 250 == 0) begin
      wait_idle();
      mac_ready_percent = $urandom_range(100, 40);
      regs_units_config.mode = dmp_tc_mode_e'($urandom_range(1));
      regs_units_config.domain_filter = 1'($urandom);
    end
    if (index % 500 == 499) begin
      wait_idle();
      regs_units_config.fcs_present = !regs_units_config.fcs_present;
    end
    if (index % 400 == 200) begin
      mac_ready_percent = 0;
      wait_cycles(20);
      step_units_epoch_q = step_units_epoch_q + 1'b1;
      wait_cycles(6);
      mac_ready_percent = $urandom_range(100, 40);
    end
    if (index % 300 == 150) tod_step_ns = $urandom_range(5_000, 100);
    frame = random_frame();
    frame.gap_before = $urandom_range(99) < 30 ? $urandom_range(6) : 0;
    frame.gap_percent = $urandom_range(99) < 30 ? 10 : 0;
    if ($urandom_range(99) < 4) begin
      settings = regs_units_config;
      settings.enable = $urandom_range(99) < 85;
      settings.max_residence = $urandom_range(99) < 10 ? RESIDENCE_W'(2_000) : MAX_RESIDENCE_RESET;
      frame.apply_at_beat = $urandom_range(frame.beats() - 1);
      frame.settings_to_apply = settings;
      frame.tx_latency_to_apply = 32'($urandom);
      frame.link_delay_to_apply = 32'($urandom_range(32'h00FF_FFFF));
    end
    send(frame);
    while (send_q.size() > 4) @(posedge clk);
  end
  wait_idle();
  $display(
      "MEASURE random_frames=%0d corrected=%0d unchanged=%0d saturated=%0d damaged=%0d records=%0d",
      frames_checked, result_count[RESULT_CORRECTED], result_count[RESULT_UNCHANGED],
      result_count[RESULT_SATURATED], damaged_count, records_checked);
endtask

// Short frames right before and after frames whose correction or record is used
task automatic test_runt_next();
  dmp_tc_frame  message;
  dmp_tc_walk_t walk;
  int           first_stalls  [3] = '{0, 12, 0};
  int           ready_percents[3] = '{100, 100, 60};
  int           used_frames;
  string        label;
  used_frames = 0;
  for (int fcs = 1; fcs >= 0; fcs--) begin
    wait_idle();
    regs_units_config.fcs_present = fcs[0];
    message = ptp_message(MSG_SYNC, 1'b0, 1'b0);
    walk = walk_frame(message.octets());
    for (int round = 0; round < 3; round++) begin
      wait_idle();
      stall_first_cycles = first_stalls[round];
      mac_ready_percent  = ready_percents[round];
      $display("cycle %0d: FCS_PRESENT %0d, first-beat stall %0d, MAC ready %0d percent", cycle,
               fcs, first_stalls[round], ready_percents[round]);

      // Cut frames from one octet to past the correctionField, each with no gap on either side
      for (int length = 1; length <= walk.correction_offset + 12; length++) begin
        message = ptp_message(EVENT_TYPES[length%4], 1'b0, 1'b0);
        message.truncate = length;
        label = $sformatf("cut at %0d fcs %0d round %0d", length, fcs, round);
        send(unit_frame(message.octets(), switch_sideband(length % NUM_PORTS, 7_000), label));

        message = padded_message(MSG_SYNC, 1'b0, 1'b0, length[0]);
        label   = $sformatf("corrected after cut %0d", length);
        send(unit_frame(message.octets(), switch_sideband((length + 1) % NUM_PORTS, 7_000), label));

        message = ptp_message(MSG_SYNC, 1'b0, 1'b0);
        message.truncate = length;
        label = $sformatf("host cut at %0d", length);
        send(unit_frame(message.octets(), host_sideband(1'b1, 1'b1, 2_000), label));

        message = ptp_message(EVENT_TYPES[(length+1)%4], 1'b0, 1'b0);
        message.truncate = length;
        label = $sformatf("second cut at %0d", length);
        send(unit_frame(message.octets(), switch_sideband(length % NUM_PORTS, 7_000), label));

        message = padded_message(MSG_DELAY_REQ, 1'b0, 1'b0, length[1]);
        label   = $sformatf("recorded after cut %0d", length);
        send(unit_frame(message.octets(), host_sideband(1'b1, 1'b1, 3_000), label));
        used_frames += 2;
        while (send_q.size() > 4) @(posedge clk);
      end
    end
  end
  wait_idle();
  check(result_count[RESULT_CORRECTED] >= used_frames, $sformatf(
        "%0d frames corrected, expected %0d or more", result_count[RESULT_CORRECTED], used_frames));
  check(records_checked >= used_frames / 2, $sformatf(
        "%0d records, expected %0d or more", records_checked, used_frames / 2));
  $display("MEASURE runt_next_frames=%0d corrected=%0d unchanged=%0d saturated=%0d records=%0d",
           frames_checked, result_count[RESULT_CORRECTED], result_count[RESULT_UNCHANGED],
           result_count[RESULT_SATURATED], records_checked);
endtask

task automatic run_test(string name);
  case (name)
    "tc_corrector_latency": test_latency();
    "tc_corrector_alignment": test_alignment();
    "tc_corrector_truncated": test_truncated();
    "tc_corrector_limit": test_limit();
    "tc_corrector_saturate": test_saturate();
    "tc_corrector_stalls": test_stalls();
    "tc_corrector_back_to_back": test_back_to_back();
    "tc_corrector_damaged": test_damaged();
    "tc_corrector_config": test_config();
    "tc_corrector_reset": test_reset();
    "tc_corrector_random": test_random();
    "tc_corrector_runt_next": test_runt_next();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
