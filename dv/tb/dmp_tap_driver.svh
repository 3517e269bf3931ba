// Receive tap driver

class dmp_tap_job;
  byte unsigned octets[$];
  longint start_cycle;
  int gap_percent;
  int gaps_before[int];
  int tuser_beat;
  int bad_keep_beat;
  bit [1:0] bad_keep;
  longint cut_cycle;
  longint first_cycle;
  longint tlast_cycle;
  bit started;
  bit done;

  function new(octets_t octets);
    this.octets = octets;
    start_cycle = 0;
    tuser_beat = -1;
    bad_keep_beat = -1;
    bad_keep = 2'b10;
    cut_cycle = -1;
  endfunction

  function int beats();
    return (octets.size() + 1) / 2;
  endfunction
endclass

class dmp_tap_driver;
  virtual dmp_tb_if vif;
  int port;
  dmp_tap_job jobs[$];
  dmp_tap_job current;
  int beat;
  int gap_left;
  int frames_sent;

  function new(virtual dmp_tb_if vif, int port);
    this.vif  = vif;
    this.port = port;
  endfunction

  // Random data and keep on idle cycles, which the block must ignore
  function void idle();
    vif.tap_tvalid[port] = 1'b0;
    vif.tap_tlast[port]  = 1'($urandom);
    vif.tap_tuser[port]  = 1'($urandom);
    vif.tap_tkeep[port]  = 2'($urandom);
    vif.tap_tdata[port]  = 16'($urandom);
  endfunction

  function void queue_job(dmp_tap_job job);
    jobs.push_back(job);
  endfunction

  function bit busy();
    return current != null || jobs.size() != 0;
  endfunction

  // Drive one cycle, called at every falling edge
  function void drive();
    bit last;
    if (current == null && jobs.size() != 0 && jobs[0].start_cycle <= vif.cycle) begin
      current = jobs.pop_front();
      current.started = 1'b1;
      beat = 0;
      gap_left = 0;
    end
    if (current == null) begin
      idle();
      return;
    end

    // Stop the frame without its tlast, as a link that goes down
    if (current.cut_cycle >= 0 && vif.cycle >= current.cut_cycle) begin
      current.done = 1'b1;
      current = null;
      idle();
      return;
    end
    if (gap_left > 0) begin
      gap_left--;
      idle();
      return;
    end

    // Present one beat
    if (beat == 0) current.first_cycle = vif.cycle;
    last = beat == current.beats() - 1;
    vif.tap_tvalid[port] = 1'b1;
    vif.tap_tdata[port][7:0] = current.octets[2*beat];
    if (2 * beat + 1 < current.octets.size()) begin
      vif.tap_tdata[port][15:8] = current.octets[2*beat+1];
      vif.tap_tkeep[port] = 2'b11;
    end else begin
      vif.tap_tdata[port][15:8] = 8'($urandom);
      vif.tap_tkeep[port] = 2'b01;
    end
    if (beat == current.bad_keep_beat) vif.tap_tkeep[port] = current.bad_keep;
    vif.tap_tlast[port] = last;
    vif.tap_tuser[port] = beat == current.tuser_beat;

    // Advance to the next beat or finish
    if (last) begin
      current.tlast_cycle = vif.cycle;
      current.done = 1'b1;
      frames_sent++;
      current = null;
    end else begin
      beat++;
      if (current.gaps_before.exists(beat)) gap_left = current.gaps_before[beat];
      else if (current.gap_percent > 0 && $urandom_range(0, 99) < current.gap_percent)
        gap_left = $urandom_range(1, 3);
      else gap_left = 0;
    end
  endfunction
endclass
