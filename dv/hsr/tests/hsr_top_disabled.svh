// Verdicts while disabled

class hsr_top_disabled extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task traffic_set(bit [15:0] seq);
    pair(node(1), seq, 30);
    void'(env.send(PORT_A, plain(node(2), 64)));
    void'(env.send(PORT_B, hsr(node(2), seq, 80), 0, 1'b1));
    void'(env.send(PORT_I, interlink(node(9), 64)));
    void'(env.send(PORT_I, hsr(node(9), seq)));
    env.wait_verdicts();
  endtask

  task body();
    env.reset(8);
    env.wait_ready();

    // Disabled after reset, in HSR with and without cut-through and in PRP
    traffic_set(16'h0700);
    env.write_ctrl(1'b0, 1'b0, 1'b0);
    traffic_set(16'h0701);
    env.write_ctrl(1'b0, 1'b1, 1'b1);
    void'(env.send(PORT_A, prp(node(3), 16'h0702, LAN_ID_A)));
    void'(env.send(PORT_B, prp(node(3), 16'h0702, LAN_ID_B)));
    env.wait_verdicts();
    progress("disabled verdicts");

    // The table stays empty
    env.read_bucket(int'(dmp_hsr_bucket(node(1), 16'h0700)));
    env.read_bucket(int'(dmp_hsr_bucket(node(1), 16'h0701)));
    env.read_bucket(int'(dmp_hsr_bucket(node(3), 16'h0702)));
    env.read_counters();
    progress("table untouched");

    // The same frames enabled are first copies
    env.configure(1'b0);
    traffic_set(16'h0700);
    env.configure(1'b1);
    void'(env.send(PORT_B, prp(node(3), 16'h0702, LAN_ID_B)));
    env.wait_verdicts();
    progress("same frames enabled are first copies");

    // Disable with frames in flight; their tokens finish as enabled ones
    env.configure(1'b0);
    pair(node(4), 16'h0800, 0, 300);
    env.wait_cycles(100);
    env.write_ctrl(1'b0);
    pair(node(4), 16'h0801, 0, 300);
    env.wait_verdicts();
    env.read_bucket(int'(dmp_hsr_bucket(node(4), 16'h0800)));
    env.read_bucket(int'(dmp_hsr_bucket(node(4), 16'h0801)));
    progress("disable in mid-frame");
  endtask
endclass
