// HSR/PRP top-level tests

package dmp_hsr_top_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;
  import dmp_hsr_model_pkg::*;
  import dmp_hsr_tb_pkg::*;
  import dmp_hsr_publishers_pkg::*;

  virtual class dmp_hsr_top_test;
    dmp_hsr_env env;
    bit fcs;

    function new(dmp_hsr_env env);
      this.env = env;
    endfunction

    pure virtual task body();

    function void progress(string text);
      $display("[%0d] %s", env.cycle(), text);
    endfunction

    // Frames of the given length on the tap, FCS included when fcs is set
    function dmp_hsr_frame frame(dmp_hsr_encap_e encap, bit [47:0] source, bit [15:0] seq,
                                 int length = 64);
      dmp_hsr_frame result = new();
      result.encap = encap;
      result.source = source;
      result.seq = seq;
      result.fcs_octets = fcs ? 4 : 0;
      result.min_length = length - result.fcs_octets;
      result.fill(0, 8'($urandom));
      return result;
    endfunction

    function dmp_hsr_model_octets_t hsr(bit [47:0] source, bit [15:0] seq, int length = 64,
                                        bit [3:0] path = 4'h0);
      dmp_hsr_frame result = frame(ENCAP_HSR, source, seq, length);
      result.path = path;
      return result.octets();
    endfunction

    function dmp_hsr_model_octets_t prp(bit [47:0] source, bit [15:0] seq, bit [3:0] lan_id,
                                        int length = 64);
      dmp_hsr_frame result = frame(ENCAP_PRP, source, seq, length);
      result.lan_id = lan_id;
      return result.octets();
    endfunction

    function dmp_hsr_model_octets_t plain(bit [47:0] source, int length = 64,
                                          bit [47:0] destination = 48'h010C_CD01_0001);
      dmp_hsr_frame result = frame(ENCAP_NONE, source, 16'h0, length);
      result.destination = destination;
      return result.octets();
    endfunction

    // Source addresses of ring nodes
    function bit [47:0] node(int index);
      return 48'h0250_C200_0000 | 48'(index);
    endfunction

    // Both copies of a ring frame, B some cycles after A (before it when negative)
    task pair(bit [47:0] source, bit [15:0] seq, int skew = 0, int length = 64);
      dmp_hsr_model_octets_t octets = hsr(source, seq, length);
      longint start = env.cycle() + 2;
      void'(env.send(PORT_A, octets, skew >= 0 ? start : start - skew));
      void'(env.send(PORT_B, octets, skew >= 0 ? start + skew : start));
    endtask

    // Frame from I, which the engine tags or trails
    function dmp_hsr_model_octets_t interlink(bit [47:0] source, int length = 64,
                                              bit [47:0] destination = 48'h010C_CD01_0001);
      return plain(source, length, destination);
    endfunction

    task read_seq_counter(output bit [15:0] seq);
      bit [31:0] data;
      env.host.read(REG_SEQ_COUNTER, data);
      seq = data[15:0];
    endtask

    // Random traffic with faults on the ring or LAN ports and frames from I.
    // Copies keep the tap rule unless overrun_percent asks for breaks.
    int fault_percent;
    int overrun_percent;
    int interlink_percent;
    int runt_percent;
    int vlan_percent;
    int skew_max;
    int spacing_min;
    int spacing_max;
    int sources;
    bit prp_traffic;
    bit [15:0] next_seq[int];
    bit [15:0] interlink_seq;
    int frames_made;
    bit stop_traffic;
    bit traffic_running;

    function void traffic_defaults();
      fault_percent = 20;
      overrun_percent = 0;
      interlink_percent = 15;
      runt_percent = 5;
      vlan_percent = 20;
      skew_max = 150;
      spacing_min = 30;
      spacing_max = 120;
      sources = 12;
    endfunction

    function dmp_hsr_frame ring_frame(bit [47:0] source, bit [15:0] seq, int length, bit [3:0] lan);
      dmp_hsr_frame result = frame(prp_traffic ? ENCAP_PRP : ENCAP_HSR, source, seq, length);
      result.vlan_tagged = $urandom_range(0, 99) < vlan_percent;
      result.vid = 12'($urandom_range(1, 4094));
      result.lan_id = lan;
      result.path = {3'($urandom), lan == LAN_ID_B};
      return result;
    endfunction

    task traffic(int count);
      longint now = env.cycle() + 8;
      traffic_running = 1'b1;
      for (int i = 0; i < count && !stop_traffic; i++) begin
        int choice = $urandom_range(0, 99);
        int source_index = $urandom_range(1, sources);
        bit [47:0] source = node(source_index);
        bit [15:0] seq;
        int length = $urandom_range(60, 160);
        int skew = $urandom_range(0, skew_max);
        bit b_first = $urandom_range(0, 1);
        dmp_hsr_frame copy_a;
        dmp_hsr_frame copy_b;
        bit bad_a = $urandom_range(0, 99) < fault_percent / 3;
        bit bad_b = $urandom_range(0, 99) < fault_percent / 3;
        if (!next_seq.exists(source_index)) next_seq[source_index] = 16'($urandom);
        seq = next_seq[source_index]++;
        if ($urandom_range(0, 99) < runt_percent) length = $urandom_range(24, 40);
        copy_a = ring_frame(source, seq, length, LAN_ID_A);
        copy_b = ring_frame(source, seq, length, LAN_ID_B);
        copy_b.vlan_tagged = copy_a.vlan_tagged;
        copy_b.vid = copy_a.vid;
        copy_b.payload = copy_a.payload;
        frames_made++;

        // Frame from I, and its own copies coming back around the ring
        if ($urandom_range(0, 99) < interlink_percent) begin
          dmp_hsr_frame host_frame = frame(ENCAP_NONE, node(100), 16'h0, length);
          bit bad = $urandom_range(0, 99) < fault_percent / 4;
          void'(env.send(PORT_I, host_frame.octets(), now, bad));
          if (!bad) begin
            if (!prp_traffic && $urandom_range(0, 3) != 0) begin
              dmp_hsr_frame back = ring_frame(node(100), interlink_seq, length + 6, LAN_ID_A);
              void'(env.send(PORT_A, back.octets(), now + 200 + $urandom_range(0, 100)));
              void'(env.send(PORT_B, back.octets(), now + 200 + $urandom_range(0, 100)));
            end
            interlink_seq++;
          end
        end

        // Faults
        if ($urandom_range(0, 99) < fault_percent) begin
          case ($urandom_range(
              0, 7
          ))
            0: copy_a = null;
            1: copy_b = null;
            2: begin
              dmp_hsr_frame again = b_first ? copy_b : copy_a;
              void'(env.send(b_first ? PORT_B : PORT_A, again.octets(), now + skew / 2 + 40));
            end
            3: begin
              if (b_first) copy_b.lsdu_error = $urandom_range(1, 3);
              else copy_a.lsdu_error = -1;
            end
            4: begin
              copy_a.encap = ENCAP_NONE;
              copy_b.encap = ENCAP_NONE;
              if ($urandom_range(0, 1)) begin
                copy_a.destination = 48'h0180_C200_000E;
                copy_b.destination = 48'h0180_C200_000E;
              end
            end
            5: begin
              if (prp_traffic) copy_a.lan_id = LAN_ID_B;
              else begin
                copy_a.seq ^= 16'h0001;
                bad_a = 1'b1;
              end
            end
            6: copy_a.truncate_to = $urandom_range(20, 40);
            default: begin
              if (prp_traffic) copy_b.suffix = 16'h88FC;
              else copy_b.truncate_to = $urandom_range(14 + copy_b.vlan_octets(), 19);
            end
          endcase
        end

        // Copies, one with a MAC error now and then
        if (copy_a != null)
          void'(env.send(PORT_A, copy_a.octets(), b_first ? now + skew : now, bad_a));
        if (copy_b != null)
          void'(env.send(PORT_B, copy_b.octets(), b_first ? now : now + skew, bad_b));

        // Now and then a burst of short frames that breaks the tap rule
        if ($urandom_range(0, 99) < overrun_percent) begin
          int port = $urandom_range(0, 2);
          for (int k = 0; k < 3; k++) begin
            dmp_hsr_frame   short_frame = ring_frame(source, seq + 16'(100 + k), 18, LAN_ID_A);
            dmp_hsr_tap_job job;
            short_frame.truncate_to = 18;
            job = env.send(port, short_frame.octets(), now);
            job.break_tap_rule = 1'b1;
          end
        end

        now += $urandom_range(spacing_min, spacing_max);
        while (now > env.cycle() + 400 && !stop_traffic) env.wait_cycles(50);
      end
      traffic_running = 1'b0;
    endtask
  endclass

  `include "hsr_top_smoke.svh"
  `include "hsr_top_registers.svh"
  `include "hsr_top_hsr_basic.svh"
  `include "hsr_top_prp_basic.svh"
  `include "hsr_top_disabled.svh"
  `include "hsr_top_counters_table.svh"
  `include "hsr_top_reset_mid_traffic.svh"
  `include "hsr_top_line_rate.svh"
  `include "hsr_top_random.svh"
  `include "hsr_top_stamps.svh"
  `include "hsr_top_sweeper.svh"
  `include "hsr_top_tap_rule.svh"
  `include "hsr_top_maintenance.svh"
  `include "hsr_top_take_back.svh"
  `include "hsr_top_read_wrap.svh"
  `include "hsr_top_reset_edges.svh"
  `include "hsr_top_forget_max.svh"
  `include "hsr_top_beat_gaps.svh"
  `include "hsr_top_way_choice.svh"
  `include "hsr_top_enable_toggle.svh"
  `include "hsr_top_reset_random.svh"
  `include "hsr_top_random_limits.svh"
  `include "hsr_top_random_forget.svh"

  function automatic dmp_hsr_top_test create_test(string name, dmp_hsr_env env);
    case (name)
      "hsr_top_smoke": begin
        hsr_top_smoke test = new(env);
        return test;
      end
      "hsr_top_registers": begin
        hsr_top_registers test = new(env);
        return test;
      end
      "hsr_top_hsr_basic": begin
        hsr_top_hsr_basic test = new(env);
        return test;
      end
      "hsr_top_prp_basic": begin
        hsr_top_prp_basic test = new(env);
        return test;
      end
      "hsr_top_disabled": begin
        hsr_top_disabled test = new(env);
        return test;
      end
      "hsr_top_counters_table": begin
        hsr_top_counters_table test = new(env);
        return test;
      end
      "hsr_top_reset_mid_traffic": begin
        hsr_top_reset_mid_traffic test = new(env);
        return test;
      end
      "hsr_top_line_rate": begin
        hsr_top_line_rate test = new(env);
        return test;
      end
      "hsr_top_random": begin
        hsr_top_random test = new(env);
        return test;
      end
      "hsr_top_stamps": begin
        hsr_top_stamps test = new(env);
        return test;
      end
      "hsr_top_sweeper": begin
        hsr_top_sweeper test = new(env);
        return test;
      end
      "hsr_top_tap_rule": begin
        hsr_top_tap_rule test = new(env);
        return test;
      end
      "hsr_top_maintenance": begin
        hsr_top_maintenance test = new(env);
        return test;
      end
      "hsr_top_take_back": begin
        hsr_top_take_back test = new(env);
        return test;
      end
      "hsr_top_read_wrap": begin
        hsr_top_read_wrap test = new(env);
        return test;
      end
      "hsr_top_reset_edges": begin
        hsr_top_reset_edges test = new(env);
        return test;
      end
      "hsr_top_forget_max": begin
        hsr_top_forget_max test = new(env);
        return test;
      end
      "hsr_top_beat_gaps": begin
        hsr_top_beat_gaps test = new(env);
        return test;
      end
      "hsr_top_way_choice": begin
        hsr_top_way_choice test = new(env);
        return test;
      end
      "hsr_top_enable_toggle": begin
        hsr_top_enable_toggle test = new(env);
        return test;
      end
      "hsr_top_reset_random": begin
        hsr_top_reset_random test = new(env);
        return test;
      end
      "hsr_top_random_limits": begin
        hsr_top_random_limits test = new(env);
        return test;
      end
      "hsr_top_random_forget": begin
        hsr_top_random_forget test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
