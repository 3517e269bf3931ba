// Corner-case tests

package dmp_corner_tests_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_ref_model_pkg::*;
  import dmp_tb_pkg::*;
  import dmp_ied_pkg::*;
  import dmp_pcap_pkg::*;

  `include "dmp_corner_test.svh"
  `include "corner_pcap_tshark.svh"

  function automatic dmp_corner_test create_corner_test(string name, dmp_env env);
    case (name)
      "corner_pcap_tshark": begin
        corner_pcap_tshark test = new(env, name);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
