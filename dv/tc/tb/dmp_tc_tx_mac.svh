// Transmit MAC of one port and its wire

typedef struct {
  longint accept_cycle;
  real delimiter_ps;
  dmp_tc_octets_t octets;
  bit error;
  bit aborted;
} dmp_tc_wire_frame_t;

class dmp_tc_tx_mac;
  virtual dmp_tc_tb_if vif;
  int port;

  // Own 125 MHz clock, fixed latency and buffer
  real octet_ps;
  real phase_ps;
  real latency_ps;
  bit [31:0] latency_units;
  int fifo_beats = 8;
  int stall_percent;
  bit always_ready;
  bit fcs_in_stream = 1'b1;
  bit check_underrun = 1'b1;

  // Frame on the wire
  bit in_frame;
  dmp_tc_wire_frame_t frame;
  int accepted;
  real wire_free_ps;
  bit underrun_seen;
  bit after_reset;
  bit mid_frame_at_reset;

  // Offsets to present, by cycle
  bit [OFFSET_W-1:0] offsets[longint];

  // Wire record by acceptance cycle of the first beat
  real delimiters[longint];
  dmp_tc_wire_frame_t sent[$];
  int frames_sent;
  int aborts_mid_frame;
  int aborts_ignored;
  int underruns;
  int fragments;

  function new(virtual dmp_tc_tb_if vif, int port);
    this.vif  = vif;
    this.port = port;
    set_clock($urandom_range(0, 100) - 50);
    set_latency(32'($urandom_range(200, 700)) << 16 | 32'($urandom_range(0, 65535)));
  endfunction

  function void set_clock(int ppm);
    octet_ps = 8000.0 * (1.0 + real'(ppm) * 1.0e-6);
    phase_ps = real'($urandom_range(0, 7999));
  endfunction

  function void set_latency(bit [31:0] value);
    latency_units = value;
    latency_ps = real'(value) * 1000.0 / 65536.0;
  endfunction

  function real mac_edge(real t);
    real count = $ceil((t - phase_ps) / octet_ps - 1.0e-9);
    return phase_ps + count * octet_ps;
  endfunction

  // Beats the wire has taken by time t
  function int drained(real t);
    if (t < frame.delimiter_ps) return 0;
    return int'($floor((t - frame.delimiter_ps) / (2.0 * octet_ps))) + 1;
  endfunction

  function void reset_seen();
    after_reset = 1'b1;
    mid_frame_at_reset = in_frame;
  endfunction

  function void end_frame(real t_end_octets);
    wire_free_ps = frame.delimiter_ps + t_end_octets;
    sent.push_back(frame);
    in_frame = 1'b0;
  endfunction

  // Handshake of the last edge
  function void observe(dmp_tc_sample_t sample);
    bit null_beat;
    real t_d;
    longint offset_units;
    if (!(sample.tx_out_tvalid[port] && sample.tx_out_tready[port])) begin
      if (in_frame && check_underrun && !underrun_seen && drained(sample.time_ps) > accepted) begin
        underrun_seen = 1'b1;
        underruns++;
        dmp_tc_report::error(sample.cycle, $sformatf("tx MAC %0d: underrun inside a frame", port));
      end
      return;
    end
    null_beat = sample.tx_out_tkeep[port] == 2'b00 && sample.tx_out_tlast[port] &&
        sample.tx_out_tuser[port];

    // Reset abort: a MAC in mid-frame must get it before anything else
    if (after_reset) begin
      after_reset = 1'b0;
      if (mid_frame_at_reset && !null_beat) begin
        fragments++;
        dmp_tc_report::error(sample.cycle, $sformatf(
                             "tx MAC %0d: frame continued after reset without the abort beat", port
                             ));
      end
    end
    if (null_beat) begin
      if (in_frame) begin
        aborts_mid_frame++;
        frame.aborted = 1'b1;
        frame.error   = 1'b1;
        end_frame(real'(frame.octets.size() + 20) * octet_ps);
      end else aborts_ignored++;
      return;
    end

    // First beat: the delimiter leaves TX_LATENCY plus the offset after acceptance
    if (!in_frame) begin
      t_d = sample.time_ps + latency_ps;
      if (!always_ready && wire_free_ps > t_d) t_d = wire_free_ps;
      t_d = mac_edge(t_d);
      offset_units = longint'((t_d - sample.time_ps - latency_ps) * 65.536);
      if (offset_units > 819199) begin
        dmp_tc_report::error(sample.cycle, $sformatf(
                             "tx MAC %0d: offset %0d out of range", port, offset_units));
        offset_units = 819199;
      end
      offsets[sample.cycle+TX_OFFSET_DELAY] = 20'(offset_units);
      delimiters[sample.cycle] = t_d;
      frame.accept_cycle = sample.cycle;
      frame.delimiter_ps = t_d;
      frame.octets.delete();
      frame.error = 1'b0;
      frame.aborted = 1'b0;
      in_frame = 1'b1;
      accepted = 0;
      underrun_seen = 1'b0;
    end
    accepted++;
    frame.octets.push_back(sample.tx_out_tdata[port][7:0]);
    if (sample.tx_out_tkeep[port][1]) frame.octets.push_back(sample.tx_out_tdata[port][15:8]);
    if (sample.tx_out_tlast[port]) begin
      frame.error = sample.tx_out_tuser[port];
      frames_sent++;
      end_frame(real'(frame.octets.size() + (fcs_in_stream ? 0 : 4) + 20) * octet_ps);
    end
  endfunction

  function void drive(longint cycle);
    real edge_time = dmp_tc_tod::edge_ps(cycle);
    bit  ready;
    if (always_ready) ready = 1'b1;
    else if (!in_frame) begin
      // Take a first beat only when the delimiter can leave within a clock period
      ready = wire_free_ps < edge_time + latency_ps + 12000.0;
      if (ready && stall_percent > 0 && $urandom_range(0, 199) < stall_percent) ready = 1'b0;
    end else begin
      int held = accepted - drained(edge_time);
      ready = held < fifo_beats;
      if (ready && held >= 3 && stall_percent > 0 && $urandom_range(0, 99) < stall_percent)
        ready = 1'b0;
    end
    vif.tx_out_tready[port] = ready;
    if (offsets.exists(cycle)) begin
      vif.tx_out_offset[port] = offsets[cycle];
      offsets.delete(cycle);
    end else vif.tx_out_offset[port] = 20'($urandom);
  endfunction
endclass
