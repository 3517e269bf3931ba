// Switch: keeps each frame's stamp and releases it to egress ports after a residence

class dmp_tc_switch;
  virtual dmp_tc_tb_if vif;

  // Residence in cycles, and in-frame holds on the transmit streams
  int residence_min = 20;
  int residence_max = 400;
  int gap_percent;
  bit fcs_in_stream = 1'b1;
  bit drop_errored = 1'b1;

  // Frames that wait for their stamp, in tlast order per port
  dmp_tc_packet waiting[NUM_PORTS][$];

  // Egress queues by release cycle, then in order
  dmp_tc_tx_job scheduled[NUM_PORTS][longint][$];
  int scheduled_count[NUM_PORTS];
  dmp_tc_tx_job fifo[NUM_PORTS][$];
  dmp_tc_tx_job current[NUM_PORTS];
  int beat[NUM_PORTS];
  bit holding[NUM_PORTS];

  // Jobs by port and the cycle their first beat was accepted
  dmp_tc_tx_job by_first[NUM_PORTS][longint];

  // Frames for the host, with their stamps
  dmp_tc_packet host_inbox[$];

  int stamps_taken;
  int stamp_latency_min = 1 << 30;
  int stamp_latency_max = -1;
  int stamps_lost;
  int jobs_made;
  int jobs_sent;
  int dropped_errored;

  function new(virtual dmp_tc_tb_if vif);
    this.vif = vif;
  endfunction

  function void frame_received(dmp_tc_packet packet);
    waiting[packet.ingress_port].push_back(packet);
  endfunction

  // Stamps that can no longer come are not valid
  function void lose_stamps(longint before_cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (waiting[p].size() != 0 && waiting[p][0].rx_last_cycle < before_cycle) begin
        dmp_tc_packet packet = waiting[p].pop_front();
        packet.stamp = '0;
        packet.stamp_lost = 1'b1;
        stamps_lost++;
        route(packet, vif.cycle);
      end
    end
  endfunction

  function int pick_residence(dmp_tc_packet packet);
    if (packet != null && packet.residence >= 0) return packet.residence;
    return $urandom_range(residence_min, residence_max);
  endfunction

  function dmp_tc_octets_t stream_octets(dmp_tc_octets_t octets);
    dmp_tc_octets_t result = octets;
    if (!fcs_in_stream) repeat (FCS_OCTETS) void'(result.pop_back());
    return result;
  endfunction

  function void route(dmp_tc_packet packet, longint cycle);
    if (packet.error_beat >= 0 && drop_errored) begin
      dropped_errored++;
      return;
    end
    for (int q = 0; q <= NUM_PORTS; q++) begin
      dmp_tc_tx_job job;
      if (!packet.destinations[q]) continue;
      if (q == NUM_PORTS) begin
        host_inbox.push_back(packet);
        continue;
      end
      job = new();
      job.id = packet.id;
      job.source = packet;
      job.kind = packet.kind;
      job.egress = q;
      job.octets = stream_octets(packet.octets);
      job.sideband = '0;
      job.sideband.start = 1'b1;
      job.sideband.ingress_port = 4'(packet.ingress_port);
      job.sideband.stamp_valid = packet.stamp.valid;
      job.sideband.epoch = packet.stamp.epoch;
      job.sideband.ingress_time = packet.stamp.ingress_time;
      job.tuser_beat = packet.error_beat >= 0 ? job.beats() - 1 : -1;
      job.ingress_wire_ps = packet.stamp_lost ? -1.0 : packet.rx_wire_ps;
      schedule(job, cycle + pick_residence(packet));
    end
  endfunction

  function void schedule(dmp_tc_tx_job job, longint release_cycle);
    if (release_cycle <= vif.cycle) release_cycle = vif.cycle + 1;
    job.release_cycle = release_cycle;
    scheduled[job.egress][release_cycle].push_back(job);
    scheduled_count[job.egress]++;
    jobs_made++;
  endfunction

  // A host frame on transmit port q
  function dmp_tc_tx_job send_host(int q, dmp_tc_octets_t octets, bit one_step, bit capture,
                                   bit [7:0] tag, bit [47:0] time_value, bit [1:0] epoch,
                                   bit stamp_valid = 1'b1, longint release_cycle = 0,
                                   real ingress_wire_ps = -1.0, string kind = "host");
    dmp_tc_tx_job job = new();
    job.id = -1;
    job.kind = kind;
    job.egress = q;
    job.octets = octets;
    job.sideband = '0;
    job.sideband.start = 1'b1;
    job.sideband.ingress_port = HOST_PORT;
    job.sideband.stamp_valid = stamp_valid;
    job.sideband.epoch = epoch;
    job.sideband.ingress_time = time_value;
    job.sideband.one_step = one_step;
    job.sideband.capture = capture;
    job.sideband.host_tag = tag;
    job.ingress_wire_ps = ingress_wire_ps;
    schedule(job, release_cycle);
    return job;
  endfunction

  // Stamps and handshakes of the last edge
  function void observe(dmp_tc_sample_t sample);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sample.stamp_valid[p]) begin
        if (waiting[p].size() == 0)
          dmp_tc_report::error(sample.cycle, $sformatf("switch: stamp on port %0d for no frame", p
                               ));
        else begin
          dmp_tc_packet packet = waiting[p].pop_front();
          packet.stamp = sample.stamp[p];
          packet.stamp_seen = 1'b1;
          packet.stamp_cycle = sample.cycle;
          stamps_taken++;
          if (sample.cycle - packet.rx_last_cycle < stamp_latency_min)
            stamp_latency_min = int'(sample.cycle - packet.rx_last_cycle);
          if (sample.cycle - packet.rx_last_cycle > stamp_latency_max)
            stamp_latency_max = int'(sample.cycle - packet.rx_last_cycle);
          route(packet, sample.cycle);
        end
      end
      if (sample.tx_in_tvalid[p] && sample.tx_in_tready[p] && current[p] != null && holding[p]) begin
        holding[p] = 1'b0;
        if (beat[p] == 0) begin
          current[p].in_first_cycle = sample.cycle;
          by_first[p][sample.cycle] = current[p];
        end
        beat[p]++;
        if (beat[p] == current[p].beats()) begin
          jobs_sent++;
          current[p] = null;
        end
      end
    end
  endfunction

  function void idle_stream(int p);
    dmp_tc_sideband_t noise = dmp_tc_sideband_t'({$urandom, $urandom, $urandom});
    vif.tx_in_tvalid[p] = 1'b0;
    vif.tx_in_tdata[p] = 16'($urandom);
    vif.tx_in_tkeep[p] = 2'($urandom);
    vif.tx_in_tlast[p] = 1'($urandom);
    vif.tx_in_tuser[p] = 1'($urandom);
    vif.tx_in_sideband[p] = noise;
  endfunction

  function void drive(longint cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_tx_job job;
      dmp_tc_sideband_t sideband;
      int n;
      if (scheduled[p].exists(cycle)) begin
        foreach (scheduled[p][cycle][i]) fifo[p].push_back(scheduled[p][cycle][i]);
        scheduled_count[p] -= scheduled[p][cycle].size();
        scheduled[p].delete(cycle);
      end
      if (holding[p]) continue;
      if (current[p] == null && fifo[p].size() != 0) begin
        current[p] = fifo[p].pop_front();
        beat[p] = 0;
      end
      job = current[p];
      if (job == null || (beat[p] != 0 && gap_percent > 0 && $urandom_range(
              0, 99
          ) < gap_percent)) begin
        idle_stream(p);
        continue;
      end

      // Drive the beat until the corrector takes it
      n = job.octets.size();
      sideband = dmp_tc_sideband_t'({$urandom, $urandom, $urandom});
      sideband.start = 1'b0;
      if (beat[p] == 0) sideband = job.sideband;
      vif.tx_in_tvalid[p] = 1'b1;
      vif.tx_in_tdata[p][7:0] = job.octets[2*beat[p]];
      vif.tx_in_tdata[p][15:8] = 2 * beat[p] + 1 < n ? job.octets[2*beat[p]+1] : 8'($urandom);
      vif.tx_in_tkeep[p] = 2 * beat[p] + 1 < n ? 2'b11 : 2'b01;
      vif.tx_in_tlast[p] = beat[p] == job.beats() - 1;
      vif.tx_in_tuser[p] = beat[p] == job.tuser_beat;
      vif.tx_in_sideband[p] = sideband;
      holding[p] = 1'b1;
    end
  endfunction

  // Frames still in the switch
  function int in_flight();
    int count = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      count += waiting[p].size() + scheduled_count[p] + fifo[p].size();
      if (current[p] != null) count++;
    end
    return count;
  endfunction

  // A reset of the engine: the stream in progress goes on after it
  function void reset_seen();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (current[p] != null && beat[p] != 0) current[p].lost = 1'b1;
    end
  endfunction
endclass
