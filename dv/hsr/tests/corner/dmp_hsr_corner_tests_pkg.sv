// HSR/PRP corner-case tests

package dmp_hsr_corner_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;
  import dmp_hsr_model_pkg::*;
  import dmp_hsr_tb_pkg::*;
  import dmp_hsr_publishers_pkg::*;
  import dmp_hsr_pcap_pkg::*;
  import dmp_hsr_top_tests_pkg::*;

  `include "dmp_hsr_corner_test.svh"
  `include "hsr_corner_adjacent_slots.svh"
  `include "hsr_corner_mac_error.svh"
  `include "hsr_corner_writeback_distance.svh"
  `include "hsr_corner_bucket_full.svh"
  `include "hsr_corner_expiry.svh"
  `include "hsr_corner_rollover.svh"
  `include "hsr_corner_truncated.svh"
  `include "hsr_corner_runt.svh"
  `include "hsr_corner_flush_enable.svh"
  `include "hsr_corner_mode_change.svh"
  `include "hsr_corner_prp_load.svh"
  `include "hsr_corner_pcap_tshark.svh"
  `include "hsr_corner_publishers.svh"
  `include "hsr_corner_duplicate_target.svh"
  `include "hsr_corner_model_cases.svh"
  `include "hsr_corner_header_rules.svh"
  `include "hsr_corner_sweep_adjacent.svh"
  `include "hsr_corner_config_edge.svh"
  `include "hsr_corner_irq_clear.svh"
  `include "hsr_corner_da_class.svh"
  `include "hsr_corner_seq_write.svh"
  `include "hsr_corner_tag_compare.svh"
  `include "hsr_corner_flush_edge.svh"
  `include "hsr_corner_cover_gaps.svh"
  `include "hsr_corner_long_frames.svh"
  `include "hsr_corner_lost_descriptors.svh"
  `include "hsr_corner_forget_raise.svh"
  `include "hsr_corner_options_timing.svh"
  `include "hsr_corner_interlink_seq.svh"

  function automatic dmp_hsr_corner_test create_corner_test(string name, dmp_hsr_env env);
    case (name)
      "hsr_corner_adjacent_slots": begin
        hsr_corner_adjacent_slots test = new(env, name);
        return test;
      end
      "hsr_corner_mac_error": begin
        hsr_corner_mac_error test = new(env, name);
        return test;
      end
      "hsr_corner_writeback_distance": begin
        hsr_corner_writeback_distance test = new(env, name);
        return test;
      end
      "hsr_corner_bucket_full": begin
        hsr_corner_bucket_full test = new(env, name);
        return test;
      end
      "hsr_corner_expiry": begin
        hsr_corner_expiry test = new(env, name);
        return test;
      end
      "hsr_corner_rollover": begin
        hsr_corner_rollover test = new(env, name);
        return test;
      end
      "hsr_corner_truncated": begin
        hsr_corner_truncated test = new(env, name);
        return test;
      end
      "hsr_corner_runt": begin
        hsr_corner_runt test = new(env, name);
        return test;
      end
      "hsr_corner_flush_enable": begin
        hsr_corner_flush_enable test = new(env, name);
        return test;
      end
      "hsr_corner_mode_change": begin
        hsr_corner_mode_change test = new(env, name);
        return test;
      end
      "hsr_corner_prp_load": begin
        hsr_corner_prp_load test = new(env, name);
        return test;
      end
      "hsr_corner_pcap_tshark": begin
        hsr_corner_pcap_tshark test = new(env, name);
        return test;
      end
      "hsr_corner_publishers": begin
        hsr_corner_publishers test = new(env, name);
        return test;
      end
      "hsr_corner_duplicate_target": begin
        hsr_corner_duplicate_target test = new(env, name);
        return test;
      end
      "hsr_corner_model_cases": begin
        hsr_corner_model_cases test = new(env, name);
        return test;
      end
      "hsr_corner_header_rules": begin
        hsr_corner_header_rules test = new(env, name);
        return test;
      end
      "hsr_corner_sweep_adjacent": begin
        hsr_corner_sweep_adjacent test = new(env, name);
        return test;
      end
      "hsr_corner_config_edge": begin
        hsr_corner_config_edge test = new(env, name);
        return test;
      end
      "hsr_corner_irq_clear": begin
        hsr_corner_irq_clear test = new(env, name);
        return test;
      end
      "hsr_corner_da_class": begin
        hsr_corner_da_class test = new(env, name);
        return test;
      end
      "hsr_corner_seq_write": begin
        hsr_corner_seq_write test = new(env, name);
        return test;
      end
      "hsr_corner_tag_compare": begin
        hsr_corner_tag_compare test = new(env, name);
        return test;
      end
      "hsr_corner_flush_edge": begin
        hsr_corner_flush_edge test = new(env, name);
        return test;
      end
      "hsr_corner_reset_bounce": begin
        hsr_corner_reset_bounce test = new(env, name);
        return test;
      end
      "hsr_corner_five_pending": begin
        hsr_corner_five_pending test = new(env, name);
        return test;
      end
      "hsr_corner_long_frames": begin
        hsr_corner_long_frames test = new(env, name);
        return test;
      end
      "hsr_corner_lost_descriptors": begin
        hsr_corner_lost_descriptors test = new(env, name);
        return test;
      end
      "hsr_corner_forget_raise": begin
        hsr_corner_forget_raise test = new(env, name);
        return test;
      end
      "hsr_corner_options_timing": begin
        hsr_corner_options_timing test = new(env, name);
        return test;
      end
      "hsr_corner_interlink_seq": begin
        hsr_corner_interlink_seq test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
