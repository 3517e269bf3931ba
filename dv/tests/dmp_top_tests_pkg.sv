// Top-level tests

package dmp_top_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_ref_model_pkg::*;
  import dmp_tb_pkg::*;

  virtual class dmp_top_test;
    dmp_env env;

    function new(dmp_env env);
      this.env = env;
    endfunction

    pure virtual task body();

    // Frame of a subscription with the given counters
    function dmp_goose_frame goose_frame(key_t key, bit [31:0] st_num, bit [31:0] sq_num,
                                         bit [31:0] conf_rev, bit [31:0] tal = 32'd2000);
      dmp_goose_frame frame = new();
      frame.da = key[75:28];
      frame.vlan_tagged = key[27:16] != 0;
      frame.vid = key[27:16];
      frame.appid = key[15:0];
      frame.st_num = st_num;
      frame.sq_num = sq_num;
      frame.conf_rev = conf_rev;
      frame.tal = tal;
      return frame;
    endfunction

    function octets_t goose(key_t key, bit [31:0] st_num, bit [31:0] sq_num, bit [31:0] conf_rev,
                            bit [31:0] tal = 32'd2000);
      dmp_goose_frame frame = goose_frame(key, st_num, sq_num, conf_rev, tal);
      return frame.octets();
    endfunction

    // GOOSE frame of exactly 64 octets
    function octets_t goose64(key_t key, bit [31:0] st_num, bit [31:0] sq_num, bit [31:0] conf_rev);
      dmp_goose_frame frame = goose_frame(key, st_num, sq_num, conf_rev, 32'd100);
      frame.gocb_ref = "G";
      frame.dat_set = "D";
      frame.all_data_octets = 2;
      frame.pad_to = 0;
      frame.all_data_octets += 64 - frame.octets().size();
      frame.build_children();
      return frame.octets();
    endfunction

    function key_t subscription_key(int sub);
      return make_key(48'h010C_CD01_0000 | 48'(sub), 12'((sub % 5 == 0) ? 0 : sub), 16'(sub + 1));
    endfunction

    function octets_t non_goose(int length);
      octets_t octets;
      for (int i = 0; i < length; i++) octets.push_back(8'($urandom));
      octets[12] = 8'h08;
      octets[13] = 8'h00;
      return octets;
    endfunction

    // Slot arithmetic from the cycle ready rose
    function int slot_of(longint cycle);
      return env.model.slot_of(cycle);
    endfunction

    // A tlast cycle and port whose frame reaches S5 in the target cycle, or 0 when the
    // slot there belongs to the host
    function bit tlast_for_s5(longint target, output int port, output longint tlast);
      longint s0 = target - S0_TO_S5;
      port  = slot_of(s0);
      tlast = s0 - TLAST_TO_S0;
      return port != HOST_SLOT;
    endfunction

    // First cycle at or after the given one in which the sweeper decides for sub
    function longint next_visit(int sub, longint after);
      longint first = env.model.c_ready + SWEEP_DELAY + sub;
      if (after <= first) return first;
      return first + ((after - first + NUM_SUBS - 1) / NUM_SUBS) * NUM_SUBS;
    endfunction

    // Counters are compared with the model when no frame is near
    task read_counters();
      bit [31:0] data;
      env.wait_verdicts();
      env.wait_cycles(30);
      for (int r = 0; r < NUM_REASONS; r++) env.host.read(REG_REASON_COUNT + 12'(4 * r), data);
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.host.read(REG_PORT_VERDICT_COUNT + 12'(4 * p), data);
        env.host.read(REG_PORT_OVERRUN_COUNT + 12'(4 * p), data);
      end
      env.host.read(REG_INT_STATUS, data);
      env.host.read(REG_QUEUE_DROP_COUNT, data);
    endtask
  endclass

  `include "top_smoke.svh"
  `include "top_line_rate.svh"
  `include "top_random.svh"
  `include "top_adjacent_slots.svh"
  `include "top_host_rewrite.svh"
  `include "top_reset_mid_traffic.svh"
  `include "top_supervision_basic.svh"
  `include "top_host_reads.svh"
  `include "top_traffic_line_rate_mix.svh"
  `include "top_reset_held_beats.svh"

  function automatic dmp_top_test create_test(string name, dmp_env env);
    case (name)
      "top_smoke": begin
        top_smoke test = new(env);
        return test;
      end
      "top_line_rate": begin
        top_line_rate test = new(env);
        return test;
      end
      "top_random": begin
        top_random test = new(env);
        return test;
      end
      "top_adjacent_slots": begin
        top_adjacent_slots test = new(env);
        return test;
      end
      "top_host_rewrite": begin
        top_host_rewrite test = new(env);
        return test;
      end
      "top_reset_mid_traffic": begin
        top_reset_mid_traffic test = new(env);
        return test;
      end
      "top_supervision_basic": begin
        top_supervision_basic test = new(env);
        return test;
      end
      "top_host_reads": begin
        top_host_reads test = new(env);
        return test;
      end
      "top_traffic_line_rate_mix": begin
        top_traffic_line_rate_mix test = new(env);
        return test;
      end
      "top_reset_held_beats": begin
        top_reset_held_beats test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
