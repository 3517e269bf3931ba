// Smoke test

class hsr_top_smoke extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;

    // Reset and register reset values
    env.reset(10);
    env.wait_ready();
    for (bit [11:0] offset = 12'h000; offset <= REG_TABLE_CMD; offset += 4)
      env.host.read(offset, data);
    progress("register reset values read");

    // One frame pair
    env.configure(1'b0);
    pair(node(1), 16'h0123, 30);
    env.wait_verdicts();
    progress("HSR pair decided");
    env.read_counters();
    env.read_bucket(int'(dmp_hsr_bucket(node(1), 16'h0123)));
  endtask
endclass
