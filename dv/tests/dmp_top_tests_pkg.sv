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
    function octets_t goose(key_t key, bit [31:0] st_num, bit [31:0] sq_num, bit [31:0] conf_rev,
                            bit [31:0] tal = 32'd2000);
      dmp_goose_frame frame = new();
      frame.da = key[75:28];
      frame.vlan_tagged = key[27:16] != 0;
      frame.vid = key[27:16];
      frame.appid = key[15:0];
      frame.st_num = st_num;
      frame.sq_num = sq_num;
      frame.conf_rev = conf_rev;
      frame.tal = tal;
      return frame.octets();
    endfunction

    function key_t subscription_key(int sub);
      return
          make_key(48'h010C_CD01_0000 | 48'(sub), 12'(sub % 5 == 0 ? 0 : sub % 4095), 16'(sub + 1));
    endfunction
  endclass

  `include "top_smoke.svh"

  function automatic dmp_top_test create_test(string name, dmp_env env);
    case (name)
      "top_smoke": begin
        top_smoke test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
