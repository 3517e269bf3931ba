// Transparent-clock test environment

class dmp_tc_env;
  virtual dmp_tc_tb_if vif;
  string test_name;
  string build_dir;
  dmp_tc_model model;
  dmp_tc_tod tod;
  dmp_tc_rx_mac rx[NUM_PORTS];
  dmp_tc_tx_mac tx[NUM_PORTS];
  dmp_tc_switch switcher;
  dmp_tc_host host;
  dmp_tc_cover coverage;
  dmp_tc_pcap pcap_in;
  dmp_tc_pcap pcap_out;
  longint max_cycles;
  bit finished;
  bit last_rst_n;

  // Correction against the wire: worst error in ns and messages checked
  real wire_error_max;
  int wire_checked;
  bit wire_check = 1'b1;

  // Record times against the wire
  real record_error_max;
  int record_wire_checked;

  // Peers on the wire side that answer Pdelay_Req from the host
  bit peer_answers[NUM_PORTS];
  real cable_ps[NUM_PORTS];
  real turnaround_ps[NUM_PORTS];
  int peer_answers_sent;

  // Host side: records read, frames for the host, the one-step responder
  dmp_tc_record_t records[$];
  bit responder_on;
  int responder_answers;
  bit [7:0] next_tag;
  dmp_tc_tx_job host_jobs[int];
  dmp_tc_packet rx_sent[string][$];
  real job_delimiter[dmp_tc_tx_job];

  // Busy-stream latency
  bit latency_strict;

  function new(virtual dmp_tc_tb_if vif, string test_name);
    this.vif = vif;
    this.test_name = test_name;
    build_dir = dmp_tc_getenv("DMP_BUILD");
    if (build_dir == "") build_dir = "build";
    model = new();
    tod   = new(vif);
    foreach (rx[p]) rx[p] = new(vif, p);
    foreach (tx[p]) tx[p] = new(vif, p);
    switcher = new(vif);
    host = new(vif);
    coverage = new();
    pcap_in = new({build_dir, "/pcap/", test_name, "_in.pcap"});
    pcap_out = new({build_dir, "/pcap/", test_name, "_out.pcap"});
    max_cycles = 3_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    foreach (cable_ps[p]) begin
      cable_ps[p] = real'($urandom_range(20_000, 400_000));
      turnaround_ps[p] = real'($urandom_range(2_000_000, 20_000_000));
    end
  endfunction

  function longint cycle();
    return vif.cycle;
  endfunction

  function void progress(string text);
    $display("[%0d] %s", vif.cycle, text);
  endfunction

  // Every model and driver acts at the falling edge
  task main_loop();
    forever begin
      @(negedge vif.clk);
      process(vif.sample);
      for (int p = 0; p < NUM_PORTS; p++) tx[p].drive(vif.cycle);
      tod.drive(vif.cycle);
      for (int p = 0; p < NUM_PORTS; p++) begin
        rx[p].drive(vif.cycle, $realtime);
        while (rx[p].finished.size() != 0) switcher.frame_received(rx[p].finished.pop_front());
      end
      switcher.drive(vif.cycle);
      if (vif.cycle > max_cycles && !finished) begin
        $display("ERROR cycle %0d: watchdog, the test did not finish", vif.cycle);
        $display("TEST FAILED %s", test_name);
        $finish;
      end
    end
  endtask

  function void process(dmp_tc_sample_t sample);
    int aborts_before = model.aborts_seen;
    int fragments_before = model.fragments_dropped;
    model.step(sample);

    // Reset edges for the switch and the MACs
    if (!sample.rst_n && last_rst_n) begin
      switcher.lose_stamps(NEVER);
      switcher.reset_seen();
      foreach (tx[p]) tx[p].reset_seen();
    end
    if (sample.rst_n && sample.cycle == model.ready_cycle) switcher.lose_stamps(sample.cycle);
    last_rst_n = sample.rst_n;

    if (model.out_of_reset()) switcher.observe(sample);
    foreach (tx[p]) begin
      int mid = tx[p].aborts_mid_frame;
      int idle = tx[p].aborts_ignored;
      tx[p].observe(sample);
      if (tx[p].aborts_mid_frame != mid)
        coverage.sample_event(dmp_tc_cover::EVENT_ABORT_MID_FRAME, "abort mid-frame");
      if (tx[p].aborts_ignored != idle)
        coverage.sample_event(dmp_tc_cover::EVENT_ABORT_IDLE, "abort ignored when idle");
      while (tx[p].sent.size() != 0) on_wire(p, tx[p].sent.pop_front());
    end
    if (model.fragments_dropped != fragments_before)
      coverage.sample_event(dmp_tc_cover::EVENT_FRAGMENT_DROPPED, "fragment dropped");
    while (model.results.size() != 0) score(model.results.pop_front());
  endfunction

  // Correction against the true delimiter-to-delimiter time
  function void score(dmp_tc_frame_result result);
    dmp_tc_tx_job job;
    real delimiter = -1.0;
    int p = result.port;
    if (switcher.by_first[p].exists(result.in_first_cycle)) begin
      job = switcher.by_first[p][result.in_first_cycle];
      switcher.by_first[p].delete(result.in_first_cycle);
      job.delivered = 1'b1;
    end else
      dmp_tc_report::error(vif.cycle, $sformatf("port %0d: frame out with no switch frame", p));
    if (tx[p].delimiters.exists(result.out_first_cycle)) begin
      delimiter = tx[p].delimiters[result.out_first_cycle];
      tx[p].delimiters.delete(result.out_first_cycle);
      if (job != null) job_delimiter[job] = delimiter;
    end else dmp_tc_report::error(vif.cycle, $sformatf("port %0d: frame out with no wire time", p));
    pcap_in.add(result.in_octets, result.in_first_cycle);
    pcap_out.add(result.out_octets, result.out_first_cycle);
    coverage.sample_result(result);
    if (result.sideband.ingress_port < NUM_PORTS && !result.sideband.stamp_valid)
      coverage.sample_event(dmp_tc_cover::EVENT_STAMP_INVALID, "invalid stamp corrected");

    if (wire_check && result.expected.result == RESULT_CORRECTED && job != null &&
        job.ingress_wire_ps >= 0.0 && delimiter >= 0.0) begin
      real measured = real'(longint'(result.expected.correction_out - result.expected.correction_in))
          / 65536.0;
      real truth = (delimiter - job.ingress_wire_ps) / 1000.0;
      real error;
      if (result.expected.add_link_delay) truth += real'(result.link_delay) / 65536.0;
      error = measured - truth;
      if (error < 0.0) error = -error;
      wire_checked++;
      if (error > wire_error_max) wire_error_max = error;
      if (error > 1.0)
        dmp_tc_report::error(
            vif.cycle, $sformatf(
            "port %0d: correction %.3f ns against %.3f ns on the wire", p, measured, truth));
    end
  endfunction

  // Wire-side peers answer a Pdelay_Req in one step, turnaround in correctionField
  function void on_wire(int p, dmp_tc_wire_frame_t frame);
    dmp_tc_walk_t walk;
    dmp_tc_frame answer;
    dmp_tc_packet packet;
    real arrival;
    if (frame.aborted || !peer_answers[p]) return;
    walk = walk_frame(frame.octets);
    if (!walk.ptp || walk.message_type != MSG_PDELAY_REQ) return;
    arrival = rx[p].partner_edge(frame.delimiter_ps + 2.0 * cable_ps[p] + turnaround_ps[p]);
    if (arrival < rx[p].wire_free_ps) arrival = rx[p].partner_edge(rx[p].wire_free_ps);
    answer = new();
    answer.destination = PTP_PEER_ADDRESS;
    answer.source = 48'h0250_C2AA_0000 | 48'(p);
    answer.message_type = MSG_PDELAY_RESP;
    answer.domain = walk.domain;
    answer.sequence_id = walk.sequence_id;
    answer.correction = 64'(longint'((arrival - frame.delimiter_ps - 2.0 * cable_ps[p]) * 65.536));
    answer.min_length = 64;
    packet = new("peer Pdelay_Resp");
    packet.octets = answer.octets();
    packet.destinations = 1 << NUM_PORTS;
    packet.not_before_ps = arrival;
    send_packet(p, packet);
    peer_answers_sent++;
  endfunction

  task start();
    host.idle_bus();
    vif.rst_n = 1'b1;
    foreach (rx[p]) rx[p].idle_outputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      switcher.idle_stream(p);
      vif.tx_out_tready[p] = 1'b0;
      vif.tx_out_offset[p] = '0;
    end
    tod.drive(0);
    #1;
    vif.rst_n  = 1'b0;
    last_rst_n = 1'b0;
    void'(pcap_in.open());
    void'(pcap_out.open());
    fork
      main_loop();
    join_none
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  task wait_until(longint target);
    while (vif.cycle < target) @(negedge vif.clk);
  endtask

  // Hold rst_n low, release it and return the first cycle after reset
  task reset(int cycles = 8, output longint first_cycle);
    host.sync();
    vif.rst_n = 1'b0;
    wait_cycles(cycles);
    vif.rst_n   = 1'b1;
    first_cycle = vif.cycle + RESET_SYNC_CYCLES;
    progress($sformatf("reset released, first cycle after reset is %0d", first_cycle));
  endtask

  task reset_and_wait(int cycles = 8);
    longint first_cycle;
    reset(cycles, first_cycle);
    wait_ready();
  endtask

  task wait_ready();
    int waited = 0;
    host.sync();
    while (vif.sample.ready !== 1'b1 && waited < 100) begin
      @(negedge vif.clk);
      waited++;
    end
    if (vif.sample.ready !== 1'b1) dmp_tc_report::error(vif.cycle, "ready did not rise");
  endtask

  // Registers
  task write_ctrl(bit enable, bit p2p = 1'b0, bit fcs = 1'b1);
    host.write(REG_CTRL, {29'h0, fcs, p2p, enable});
    switcher.fcs_in_stream = fcs;
    foreach (tx[p]) tx[p].fcs_in_stream = fcs;
  endtask

  task program_latencies();
    for (int p = 0; p < NUM_PORTS; p++) begin
      host.write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_RX_LATENCY, rx[p].latency_units);
      host.write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_TX_LATENCY, tx[p].latency_units);
    end
  endtask

  task write_link_delay(int p, bit [31:0] value);
    host.write(REG_PORT_BASE + REG_PORT_STRIDE * p + REG_PORT_LINK_DELAY, value);
  endtask

  task configure(bit enable = 1'b1, bit p2p = 1'b0, bit fcs = 1'b1);
    write_ctrl(1'b0, p2p, fcs);
    program_latencies();
    write_ctrl(enable, p2p, fcs);
    progress($sformatf("configured: enable %0d, %s, FCS %0d", enable, p2p ? "P2P" : "E2E", fcs));
  endtask

  // Stamp time of the current cycle, as a host gives it for a one-step frame
  function bit [47:0] host_time(int ahead = 0);
    bit [63:0] now = tod.value(vif.cycle + ahead);
    return {now[31:0], 16'h0};
  endfunction

  task read_epoch(output bit [1:0] epoch);
    bit [31:0] data;
    host.read(REG_TOD_EPOCH, data);
    epoch = data[1:0];
  endtask

  // Traffic into a receive tap
  function void send_packet(int port, dmp_tc_packet packet);
    dmp_tc_walk_t walk = walk_frame(packet.octets);
    string key = $sformatf("%0d.%0d.%0d", port, walk.message_type, walk.sequence_id);
    if (walk.ptp) rx_sent[key].push_back(packet);
    rx[port].queue_job(packet);
  endfunction

  function dmp_tc_packet send(int port, dmp_tc_octets_t octets, bit [NUM_PORTS:0] destinations,
                              string kind = "", int residence = -1);
    dmp_tc_packet packet = new(kind);
    packet.octets = octets;
    packet.destinations = destinations;
    packet.residence = residence;
    send_packet(port, packet);
    return packet;
  endfunction

  // Host frame on transmit port q; its tag finds it again in a transmit record
  function dmp_tc_tx_job send_host(int q, dmp_tc_octets_t octets, bit one_step, bit capture,
                                   bit [47:0] time_value, bit [1:0] epoch, bit stamp_valid = 1'b1,
                                   real ingress_wire_ps = -1.0, longint release_cycle = 0,
                                   string kind = "host");
    dmp_tc_tx_job job;
    next_tag++;
    job = switcher.send_host(
        q,
        octets,
        one_step,
        capture,
        next_tag,
        time_value,
        epoch,
        stamp_valid,
        release_cycle,
        ingress_wire_ps,
        kind
    );
    host_jobs[int'(next_tag)] = job;
    return job;
  endfunction

  // Everything sent has left and the engine is empty
  task drain(int limit = 400_000);
    longint start = vif.cycle;
    bit busy = 1'b1;
    while (busy && vif.cycle - start < limit) begin
      busy = switcher.in_flight() != 0 || !model.idle();
      foreach (rx[p]) busy |= rx[p].busy();
      foreach (tx[p]) busy |= tx[p].in_frame;
      if (busy) wait_cycles(50);
    end
    wait_cycles(20);
    if (busy)
      dmp_tc_report::error(vif.cycle, $sformatf(
                           "traffic did not drain in %0d cycles (%0d frames in the switch)",
                           limit,
                           switcher.in_flight()
                           ));
  endtask

  // Every counter, checked by the model
  task read_counters();
    bit [31:0] data;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int offset = REG_PORT_CNT_CORRECTED; offset <= REG_PORT_CNT_DAMAGED; offset += 4)
        host.read(REG_PORT_BASE + REG_PORT_STRIDE * p + 12'(offset), data);
    host.read(REG_TOD_STEP_COUNT, data);
    host.read(REG_CAPTURE_DROP_COUNT, data);
    host.read(REG_INT_STATUS, data);
    host.read(REG_CAPTURE_LEVEL, data);
  endtask

  // Record time against the wire model, in ns
  function void check_record_wire(dmp_tc_record_t record);
    real truth = -1.0;
    longint difference;
    real error;
    bit [63:0] expected;
    string key = $sformatf("%0d.%0d.%0d", record.port, record.message_type, record.sequence_id);
    if (record.direction == DIRECTION_RX) begin
      if (rx_sent.exists(key) && rx_sent[key].size() != 0)
        truth = rx_sent[key].pop_front().rx_wire_ps;
    end else if (host_jobs.exists(
            int'(record.host_tag)
        ) && job_delimiter.exists(
            host_jobs[int'(record.host_tag)]
        ))
      truth = job_delimiter[host_jobs[int'(record.host_tag)]];
    if (truth < 0.0 || tod.drifting || tod.adjust != 0) return;
    expected = {tod.base[47:0], 16'h0} + 64'(longint'(truth * 65.536));
    difference = longint'(record.wire_time - expected);
    error = real'(difference) / 65536.0;
    if (error < 0.0) error = -error;
    record_wire_checked++;
    if (error > record_error_max) record_error_max = error;
    if (error > 1.0)
      dmp_tc_report::error(
          vif.cycle, $sformatf(
          "record %s is %.3f ns off the wire", record_text(record), real'(difference) / 65536.0));
  endfunction

  // Read the capture queue until it is empty
  task read_records(int limit = 100_000);
    bit valid = 1'b1;
    dmp_tc_record_t record;
    int count = 0;
    while (valid && count < limit) begin
      host.pop_record(valid, record);
      if (!valid) break;
      count++;
      records.push_back(record);
      coverage.sample_record(record);
      check_record_wire(record);
    end
  endtask

  // Host's peer-delay responder: a one-step Pdelay_Resp for every Pdelay_Req record
  task responder();
    while (responder_on) begin
      bit valid;
      dmp_tc_record_t record;
      host.pop_record(valid, record);
      if (!valid) begin
        wait_cycles(20);
        continue;
      end
      records.push_back(record);
      coverage.sample_record(record);
      if (record.direction == DIRECTION_RX && record.message_type == MSG_PDELAY_REQ) answer(record);
      check_record_wire(record);
    end
  endtask

  task answer(dmp_tc_record_t record);
    dmp_tc_frame response = new();
    bit [1:0] epoch;
    real ingress = -1.0;
    string key = $sformatf("%0d.%0d.%0d", record.port, record.message_type, record.sequence_id);
    foreach (rx_sent[key][i]) ingress = rx_sent[key][i].rx_wire_ps;
    read_epoch(epoch);
    response.destination = PTP_PEER_ADDRESS;
    response.source = 48'h0250_C2FF_0000 | 48'(record.port);
    response.message_type = MSG_PDELAY_RESP;
    response.domain = record.domain;
    response.sequence_id = record.sequence_id;
    response.min_length = 64;
    void'(send_host(
        int'(record.port),
        response.octets(),
        1'b1,
        1'b1,
        record.wire_time[47:0],
        epoch,
        1'b1,
        ingress,
        0,
        "one-step Pdelay_Resp"
    ));
    responder_answers++;
  endtask

  // Final checks and the verdict
  task finish();
    tx_summary();
    finished = 1'b1;
    begin
      dmp_tc_tshark_check check_in = new();
      dmp_tc_tshark_check check_out = new();
      check_in.run(pcap_in);
      check_out.run(pcap_out);
    end
    $display(
        "[%0d] model: %0d frames compared (%0d corrected, %0d saturated, %0d damaged), %0d stamps, %0d records read, %0d register reads",
        vif.cycle, model.frames_checked, model.frames_corrected, model.frames_saturated,
        model.frames_damaged, model.stamps_checked, model.records_read, model.reads_checked);
    if (wire_checked != 0)
      $display(
          "[%0d] wire: %0d corrections within %.3f ns of the wire",
          vif.cycle,
          wire_checked,
          wire_error_max
      );
    foreach (coverage.seen[name]) $display("cover: %s %0d", name, coverage.seen[name]);
    if (dmp_tc_report::errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, dmp_tc_report::errors);
  endtask

  function void tx_summary();
    int aborts = 0, ignored = 0, underruns = 0, fragments = 0;
    foreach (tx[p]) begin
      aborts += tx[p].aborts_mid_frame;
      ignored += tx[p].aborts_ignored;
      underruns += tx[p].underruns;
      fragments += tx[p].fragments;
    end
    $display(
        "[%0d] MACs: %0d aborted mid-frame, %0d aborts ignored while idle, %0d underruns, %0d fragments on the wire",
        vif.cycle, aborts, ignored, underruns, fragments);
  endfunction
endclass
