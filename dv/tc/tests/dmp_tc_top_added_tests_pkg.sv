// Transparent-clock top-level tests of the added bench

package dmp_tc_top_added_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_pkg::*;
  import dmp_tc_model_pkg::*;
  import dmp_tc_tb_pkg::*;
  import dmp_tc_top_tests_pkg::*;

  `include "tc_top_domain_capture.svh"
  `include "tc_top_status_bits.svh"
  `include "tc_top_step_bounds.svh"

  function automatic dmp_tc_top_test create_added_test(string name, dmp_tc_env env);
    case (name)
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
      default: return null;
    endcase
  endfunction

endpackage
