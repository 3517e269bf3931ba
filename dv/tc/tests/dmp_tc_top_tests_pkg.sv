// Transparent-clock top-level tests

package dmp_tc_top_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_pkg::*;
  import dmp_tc_model_pkg::*;
  import dmp_tc_tb_pkg::*;

  virtual class dmp_tc_top_test;
    dmp_tc_env env;
    bit [15:0] next_sequence[int];

    function new(dmp_tc_env env);
      this.env = env;
    endfunction

    pure virtual task body();

    function void progress(string text);
      env.progress(text);
    endfunction

    function void measure(string text);
      $display("MEASURE %s", text);
    endfunction

    function bit [15:0] sequence_of(int source, bit [3:0] message_type);
      int key = source * 16 + int'(message_type);
      if (!next_sequence.exists(key)) next_sequence[key] = 16'($urandom);
      return next_sequence[key]++;
    endfunction

    // PTP message; tags 0 none, 1 802.1Q, 2 HSR, 3 both
    function dmp_tc_frame message(bit [3:0] message_type, bit [15:0] sequence_id,
                                  bit [7:0] domain = 8'd0, int tags = 0, int length = 64);
      dmp_tc_frame frame = new();
      frame.message_type = message_type;
      frame.sequence_id = sequence_id;
      frame.domain = domain;
      frame.vlan = tags[0];
      frame.hsr = tags[1];
      frame.hsr_sequence = sequence_id;
      frame.hsr_path_size = 16'h1000 | 16'(frame.message_length() + 6);
      frame.vlan_tci = 16'hA000 | 16'($urandom_range(1, 4094));
      frame.destination = message_type inside {MSG_PDELAY_REQ, MSG_PDELAY_RESP,
                                               MSG_PDELAY_RESP_FOLLOW_UP} ?
          PTP_PEER_ADDRESS : PTP_PRIMARY_ADDRESS;
      frame.timestamp = {16'h0, 32'($urandom), 32'($urandom_range(0, 999_999_999))};
      frame.min_length = length;
      return frame;
    endfunction

    function dmp_tc_frame plain(int length = 64);
      dmp_tc_frame frame = new();
      frame.ptp = 1'b0;
      frame.ethertype = 16'h88B8;
      frame.destination = 48'h010C_CD01_0001;
      repeat (length - 18) frame.payload.push_back(8'($urandom));
      frame.min_length = length;
      return frame;
    endfunction

    // Sync carried over UDP, which passes unchanged
    function dmp_tc_frame udp_event(bit [15:0] sequence_id);
      dmp_tc_frame frame = plain(0);
      dmp_tc_frame inner = message(MSG_SYNC, sequence_id);
      dmp_tc_octets_t header;
      frame.ethertype = 16'h0800;
      frame.destination = 48'h0100_5E00_0181;
      frame.payload = '{
          8'h45,
          8'h00,
          8'h00,
          8'h48,
          8'h00,
          8'h00,
          8'h40,
          8'h00,
          8'h01,
          8'h11,
          8'h00,
          8'h00,
          8'hC0,
          8'hA8,
          8'h00,
          8'h01,
          8'hE0,
          8'h00,
          8'h01,
          8'h81,
          8'h01,
          8'h3F,
          8'h01,
          8'h3F,
          8'h00,
          8'h34,
          8'h00,
          8'h00
      };
      inner.ptp = 1'b1;
      inner.fcs = 1'b0;
      inner.min_length = 0;
      header = inner.octets();
      for (int i = 14; i < header.size(); i++) frame.payload.push_back(header[i]);
      frame.min_length = 64;
      return frame;
    endfunction

    function bit [NUM_PORTS:0] others(int port);
      bit [NUM_PORTS:0] result = '0;
      for (int q = 0; q < NUM_PORTS; q++) if (q != port) result[q] = 1'b1;
      return result;
    endfunction

    function bit [NUM_PORTS:0] only(int port);
      return (NUM_PORTS + 1)'(1) << port;
    endfunction

    function int other_port(int port);
      int q = $urandom_range(0, NUM_PORTS - 2);
      return q >= port ? q + 1 : q;
    endfunction

    // Grandmaster: Sync in one or two steps with Follow_Up, and Announce
    function void grandmaster(int port, bit two_step, bit [NUM_PORTS:0] destinations, int tags = 0,
                              bit [7:0] domain = 8'd0, bit announce = 1'b0);
      bit [15:0] sequence_id = sequence_of(port, MSG_SYNC);
      dmp_tc_frame sync = message(MSG_SYNC, sequence_id, domain, tags);
      if (two_step) sync.flags = 16'h0200;
      void'(env.send(
          port, sync.octets(), destinations, two_step ? "two-step Sync" : "one-step Sync"
      ));
      if (two_step)
        void'(env.send(
            port,
            message(
                MSG_FOLLOW_UP, sequence_id, domain, tags
            ).octets(),
            destinations,
            "Follow_Up"
        ));
      if (announce)
        void'(env.send(
            port,
            message(
                MSG_ANNOUNCE, sequence_of(port, MSG_ANNOUNCE), domain, tags
            ).octets(),
            destinations,
            "Announce"
        ));
    endfunction

    // Slave: Delay_Req towards the master's port, and the master's Delay_Resp
    function void slave(int port, int master, int tags = 0, bit [7:0] domain = 8'd0);
      bit [15:0] sequence_id = sequence_of(port, MSG_DELAY_REQ);
      void'(env.send(
          port,
          message(
              MSG_DELAY_REQ, sequence_id, domain, tags
          ).octets(),
          only(
              master
          ),
          "Delay_Req"
      ));
      void'(env.send(
          master,
          message(
              MSG_DELAY_RESP, sequence_id, domain, tags
          ).octets(),
          only(
              port
          ),
          "Delay_Resp"
      ));
    endfunction

    // Peer delay request into a port
    function void peer_request(int port, bit [NUM_PORTS:0] destinations, int tags = 0,
                               bit [7:0] domain = 8'd0);
      void'(env.send(
          port,
          message(
              MSG_PDELAY_REQ, sequence_of(port, MSG_PDELAY_REQ), domain, tags
          ).octets(),
          destinations,
          "Pdelay_Req"
      ));
    endfunction

    // Drive one frame on tap p from the next cycle on, with gaps[i] idle cycles before beat i,
    // and hand it to the switch; the rx MAC of that port must be idle, because these values
    // replace its idle ones
    task drive_tap(int p, dmp_tc_octets_t octets, int gaps[$] = {}, int tuser_beat = -1,
                   bit [OFFSET_W-1:0] offset = 20'd0);
      int beats = (octets.size() + 1) / 2;
      dmp_tc_packet packet = new("driven tap frame");
      packet.octets = octets;
      packet.ingress_port = p;
      packet.destinations = '0;
      for (int i = 0; i < beats; i++) begin
        int idle = i < gaps.size() ? gaps[i] : 0;
        env.wait_cycles(idle + 1);
        #1;
        env.vif.rx_tvalid[p] = 1'b1;
        env.vif.rx_tdata[p][7:0] = octets[2*i];
        env.vif.rx_tdata[p][15:8] = 2 * i + 1 < octets.size() ? octets[2*i+1] : 8'($urandom);
        env.vif.rx_tkeep[p] = 2 * i + 1 < octets.size() ? 2'b11 : 2'b01;
        env.vif.rx_tlast[p] = i == beats - 1;
        env.vif.rx_tuser[p] = i == tuser_beat;
        env.vif.rx_offset[p] = i == 0 ? offset : 20'($urandom);
        if (i == 0) packet.rx_first_cycle = env.cycle();
      end
      packet.rx_last_cycle = env.cycle();
      env.switcher.frame_received(packet);
    endtask

    task setup(bit p2p = 1'b0, bit fcs = 1'b1);
      env.reset_and_wait();
      env.configure(1'b1, p2p, fcs);
    endtask

    task wrap_up();
      env.drain();
      env.read_counters();
      env.read_records();
      env.read_counters();
    endtask
  endclass

  `include "tc_top_smoke.svh"
  `include "tc_top_registers.svh"
  `include "tc_top_e2e.svh"
  `include "tc_top_p2p.svh"
  `include "tc_top_host_one_step.svh"
  `include "tc_top_disabled.svh"
  `include "tc_top_line_rate.svh"
  `include "tc_top_stamps.svh"
  `include "tc_top_latency.svh"
  `include "tc_top_capture.svh"
  `include "tc_top_capture_full.svh"
  `include "tc_top_time_step.svh"
  `include "tc_top_invalid_stamp.svh"
  `include "tc_top_config_change.svh"
  `include "tc_top_saturation.svh"
  `include "tc_top_damaged.svh"
  `include "tc_top_reset_mid_traffic.svh"
  `include "tc_top_reset_idle.svh"
  `include "tc_top_random.svh"
  `include "tc_top_domain_capture.svh"
  `include "tc_top_status_bits.svh"
  `include "tc_top_step_bounds.svh"
  `include "tc_top_register_errors.svh"
  `include "tc_top_epoch_edges.svh"
  `include "tc_top_correction_limits.svh"
  `include "tc_top_counters_traffic.svh"
  `include "tc_top_event_timing.svh"
  `include "tc_top_reset_access.svh"
  `include "tc_top_message_types.svh"
  `include "tc_top_tap_edges.svh"
  `include "tc_top_short_frames.svh"
  `include "tc_top_capture_timing.svh"
  `include "tc_top_reset_fragments.svh"
  `include "tc_top_tx_record_timing.svh"
  `include "tc_top_irq_mask.svh"

  function automatic dmp_tc_top_test create_test(string name, dmp_tc_env env);
    case (name)
      "tc_top_smoke": begin
        tc_top_smoke test = new(env);
        return test;
      end
      "tc_top_registers": begin
        tc_top_registers test = new(env);
        return test;
      end
      "tc_top_e2e": begin
        tc_top_e2e test = new(env);
        return test;
      end
      "tc_top_p2p": begin
        tc_top_p2p test = new(env);
        return test;
      end
      "tc_top_host_one_step": begin
        tc_top_host_one_step test = new(env);
        return test;
      end
      "tc_top_disabled": begin
        tc_top_disabled test = new(env);
        return test;
      end
      "tc_top_line_rate": begin
        tc_top_line_rate test = new(env);
        return test;
      end
      "tc_top_stamps": begin
        tc_top_stamps test = new(env);
        return test;
      end
      "tc_top_latency": begin
        tc_top_latency test = new(env);
        return test;
      end
      "tc_top_capture": begin
        tc_top_capture test = new(env);
        return test;
      end
      "tc_top_capture_full": begin
        tc_top_capture_full test = new(env);
        return test;
      end
      "tc_top_time_step": begin
        tc_top_time_step test = new(env);
        return test;
      end
      "tc_top_invalid_stamp": begin
        tc_top_invalid_stamp test = new(env);
        return test;
      end
      "tc_top_config_change": begin
        tc_top_config_change test = new(env);
        return test;
      end
      "tc_top_saturation": begin
        tc_top_saturation test = new(env);
        return test;
      end
      "tc_top_damaged": begin
        tc_top_damaged test = new(env);
        return test;
      end
      "tc_top_reset_mid_traffic": begin
        tc_top_reset_mid_traffic test = new(env);
        return test;
      end
      "tc_top_reset_idle": begin
        tc_top_reset_idle test = new(env);
        return test;
      end
      "tc_top_random": begin
        tc_top_random test = new(env);
        return test;
      end
      "tc_top_domain_capture": begin
        tc_top_domain_capture test = new(env);
        return test;
      end
      "tc_top_status_bits": begin
        tc_top_status_bits test = new(env);
        return test;
      end
      "tc_top_step_bounds": begin
        tc_top_step_bounds test = new(env);
        return test;
      end
      "tc_top_register_errors": begin
        tc_top_register_errors test = new(env);
        return test;
      end
      "tc_top_epoch_edges": begin
        tc_top_epoch_edges test = new(env);
        return test;
      end
      "tc_top_correction_limits": begin
        tc_top_correction_limits test = new(env);
        return test;
      end
      "tc_top_counters_traffic": begin
        tc_top_counters_traffic test = new(env);
        return test;
      end
      "tc_top_event_timing": begin
        tc_top_event_timing test = new(env);
        return test;
      end
      "tc_top_reset_access": begin
        tc_top_reset_access test = new(env);
        return test;
      end
      "tc_top_message_types": begin
        tc_top_message_types test = new(env);
        return test;
      end
      "tc_top_tap_edges": begin
        tc_top_tap_edges test = new(env);
        return test;
      end
      "tc_top_short_frames": begin
        tc_top_short_frames test = new(env);
        return test;
      end
      "tc_top_capture_timing": begin
        tc_top_capture_timing test = new(env);
        return test;
      end
      "tc_top_reset_fragments": begin
        tc_top_reset_fragments test = new(env);
        return test;
      end
      "tc_top_tx_record_timing": begin
        tc_top_tx_record_timing test = new(env);
        return test;
      end
      "tc_top_irq_mask": begin
        tc_top_irq_mask test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
