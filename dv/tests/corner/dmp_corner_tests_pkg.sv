// Corner-case tests

package dmp_corner_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_ref_model_pkg::*;
  import dmp_tb_pkg::*;
  import dmp_ied_pkg::*;
  import dmp_pcap_pkg::*;

  `include "dmp_corner_test.svh"
  `include "corner_pcap_tshark.svh"
  `include "corner_optional_fields.svh"
  `include "corner_truncated.svh"
  `include "corner_length_forms.svh"
  `include "corner_rollover.svh"
  `include "corner_tal_limits.svh"
  `include "corner_irq.svh"
  `include "corner_storm.svh"
  `include "corner_timestamps.svh"
  `include "corner_publishers.svh"
  `include "corner_review.svh"
  `include "corner_queue_overflow.svh"
  `include "corner_model_cases.svh"
  `include "corner_sweep_window.svh"
  `include "corner_stash_order.svh"
  `include "corner_registers.svh"
  `include "corner_traffic_fields.svh"
  `include "corner_traffic_long_frames.svh"
  `include "corner_traffic_mac_errors.svh"
  `include "corner_traffic_slot_chain.svh"
  `include "corner_traffic_no_refresh.svh"
  `include "corner_host_cmd_timing.svh"
  `include "corner_host_table_order.svh"
  `include "corner_host_reset.svh"
  `include "corner_host_queue_timing.svh"
  `include "corner_host_age_limits.svh"
  `include "corner_host_random_apb.svh"
  `include "corner_review_rtl.svh"
  `include "corner_queue_entry.svh"
  `include "corner_tod_step_back.svh"

  function automatic dmp_corner_test create_corner_test(string name, dmp_env env);
    case (name)
      "corner_pcap_tshark": begin
        corner_pcap_tshark test = new(env, name);
        return test;
      end
      "corner_optional_fields": begin
        corner_optional_fields test = new(env, name);
        return test;
      end
      "corner_truncated": begin
        corner_truncated test = new(env, name);
        return test;
      end
      "corner_length_forms": begin
        corner_length_forms test = new(env, name);
        return test;
      end
      "corner_rollover": begin
        corner_rollover test = new(env, name);
        return test;
      end
      "corner_tal_limits": begin
        corner_tal_limits test = new(env, name);
        return test;
      end
      "corner_irq": begin
        corner_irq test = new(env, name);
        return test;
      end
      "corner_queue_overflow": begin
        corner_queue_overflow test = new(env, name);
        return test;
      end
      "corner_storm": begin
        corner_storm test = new(env, name);
        return test;
      end
      "corner_timestamps": begin
        corner_timestamps test = new(env, name);
        return test;
      end
      "corner_publishers": begin
        corner_publishers test = new(env, name);
        return test;
      end
      "corner_review": begin
        corner_review test = new(env, name);
        return test;
      end
      "corner_model_cases": begin
        corner_model_cases test = new(env, name);
        return test;
      end
      "corner_sweep_window": begin
        corner_sweep_window test = new(env, name);
        return test;
      end
      "corner_stash_order": begin
        corner_stash_order test = new(env, name);
        return test;
      end
      "corner_registers": begin
        corner_registers test = new(env, name);
        return test;
      end
      "corner_host_cmd_timing": begin
        corner_host_cmd_timing test = new(env, name);
        return test;
      end
      "corner_host_table_order": begin
        corner_host_table_order test = new(env, name);
        return test;
      end
      "corner_host_reset": begin
        corner_host_reset test = new(env, name);
        return test;
      end
      "corner_host_queue_timing": begin
        corner_host_queue_timing test = new(env, name);
        return test;
      end
      "corner_queue_entry": begin
        corner_queue_entry test = new(env, name);
        return test;
      end
      "corner_host_age_limits": begin
        corner_host_age_limits test = new(env, name);
        return test;
      end
      "corner_host_random_apb": begin
        corner_host_random_apb test = new(env, name);
        return test;
      end
      "corner_traffic_fields": begin
        corner_traffic_fields test = new(env, name);
        return test;
      end
      "corner_traffic_long_frames": begin
        corner_traffic_long_frames test = new(env, name);
        return test;
      end
      "corner_traffic_mac_errors": begin
        corner_traffic_mac_errors test = new(env, name);
        return test;
      end
      "corner_traffic_slot_chain": begin
        corner_traffic_slot_chain test = new(env, name);
        return test;
      end
      "corner_traffic_no_refresh": begin
        corner_traffic_no_refresh test = new(env, name);
        return test;
      end
      "corner_review_rtl": begin
        corner_review_rtl test = new(env, name);
        return test;
      end
      "corner_tod_step_back": begin
        corner_tod_step_back test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
