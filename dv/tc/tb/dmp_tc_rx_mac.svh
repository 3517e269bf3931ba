// Receive MAC of one port and its wire

class dmp_tc_rx_mac;
  virtual dmp_tc_tb_if vif;
  int port;

  // Link partner's octet time and phase, and the MAC's fixed latency
  real octet_ps;
  real phase_ps;
  real latency_ps;
  bit [31:0] latency_units;

  // Random holds inside a frame, as a bursty MAC makes them
  int hold_percent;

  dmp_tc_packet jobs[$];
  dmp_tc_packet current;
  int beat;
  longint first_cycle;
  real wire_free_ps;
  int idle_run;

  // Frames whose tlast went out, for the switch
  dmp_tc_packet finished[$];
  int frames_sent;

  function new(virtual dmp_tc_tb_if vif, int port);
    this.vif  = vif;
    this.port = port;
    set_clock($urandom_range(0, 100) - 50);
    set_latency(32'($urandom_range(300, 900)) << 16 | 32'($urandom_range(0, 65535)));
  endfunction

  function void set_clock(int ppm);
    octet_ps = 8000.0 * (1.0 + real'(ppm) * 1.0e-6);
    phase_ps = real'($urandom_range(0, 7999));
  endfunction

  function void set_latency(bit [31:0] value);
    latency_units = value;
    latency_ps = real'(value) * 1000.0 / 65536.0;
  endfunction

  // First edge of the partner's clock at or after t
  function real partner_edge(real t);
    real count = $ceil((t - phase_ps) / octet_ps - 1.0e-9);
    return phase_ps + count * octet_ps;
  endfunction

  function void queue_job(dmp_tc_packet packet);
    packet.ingress_port = port;
    jobs.push_back(packet);
  endfunction

  function bit busy();
    return current != null || jobs.size() != 0;
  endfunction

  function void idle_outputs();
    vif.rx_tvalid[port] = 1'b0;
    vif.rx_tdata[port]  = 16'($urandom);
    vif.rx_tkeep[port]  = 2'($urandom);
    vif.rx_tlast[port]  = 1'($urandom);
    vif.rx_tuser[port]  = 1'($urandom);
    vif.rx_offset[port] = 20'($urandom);
  endfunction

  // Wire time and first cycle of the next frame
  function bit start_job(longint cycle, real now_ps);
    dmp_tc_packet packet = jobs[0];
    real edge_time = dmp_tc_tod::edge_ps(cycle);
    real t_d;
    real offset_ps;
    if (packet.exact_cycle >= 0) begin
      if (cycle < packet.exact_cycle) return 1'b0;
      offset_ps = real'($urandom_range(0, 12499));
      t_d = edge_time - latency_ps - offset_ps;
      first_cycle = cycle;
    end else begin
      t_d = packet.not_before_ps;
      if (t_d < wire_free_ps) t_d = wire_free_ps;
      if (t_d < now_ps - latency_ps + 1.0) t_d = now_ps - latency_ps + 1.0;
      t_d = partner_edge(t_d);
      first_cycle = longint'($ceil((t_d + latency_ps - 6250.0) / 12500.0 - 1.0e-9));
      if (first_cycle < cycle) first_cycle = cycle;
    end
    void'(jobs.pop_front());
    current = packet;
    beat = 0;
    packet.rx_wire_ps = t_d;
    wire_free_ps = t_d + real'(packet.octets.size() + 20) * octet_ps;
    return 1'b1;
  endfunction

  function void drive(longint cycle, real now_ps);
    real edge_time = dmp_tc_tod::edge_ps(cycle);
    bit  send;
    int  n;
    idle_outputs();
    if (current == null && jobs.size() != 0) void'(start_job(cycle, now_ps));
    if (current == null) return;

    // First beat exactly at its time, the rest as the octets come in
    if (beat == 0) send = cycle == first_cycle;
    else begin
      send = dmp_tc_tod::edge_ps(first_cycle) + real'(2 * beat) * octet_ps <= edge_time;
      if (send && hold_percent > 0 && idle_run < MAX_FRAME_GAP && $urandom_range(
              0, 99
          ) < hold_percent)
        send = 1'b0;
    end
    if (!send) begin
      if (beat != 0) idle_run++;
      return;
    end
    idle_run = 0;
    n = current.octets.size();
    vif.rx_tvalid[port] = 1'b1;
    vif.rx_tdata[port][7:0] = current.octets[2*beat];
    vif.rx_tdata[port][15:8] = 2 * beat + 1 < n ? current.octets[2*beat+1] : 8'($urandom);
    vif.rx_tkeep[port] = 2 * beat + 1 < n ? 2'b11 : 2'b01;
    vif.rx_tlast[port] = 2 * beat + 2 >= n;
    vif.rx_tuser[port] = beat == current.error_beat;
    if (beat == 0) begin
      real offset_ps = edge_time - current.rx_wire_ps - latency_ps;
      longint offset_units = longint'(offset_ps * 65.536);
      if (offset_units < 0) offset_units = 0;
      if (offset_units > 819199) offset_units = 819199;
      vif.rx_offset[port] = 20'(offset_units);
      current.rx_first_cycle = cycle;
    end
    if (vif.rx_tlast[port]) begin
      current.rx_last_cycle = cycle;
      finished.push_back(current);
      frames_sent++;
      current = null;
    end else beat++;
  endfunction
endclass
