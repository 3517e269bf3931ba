// Age stamps of tokens around a stamp unit boundary

class hsr_top_stamps extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    longint ready;
    longint boundary;
    bit [47:0] source;

    env.reset(8);
    env.wait_ready();
    ready = env.model.ready_cycle;

    // Head tokens of A and B and the end token of I around the first boundary
    env.configure(1'b0, 1'b1);
    boundary = ready + 4096;
    source   = node(30);
    void'(env.send_seq_at(PORT_A, hsr(source, 16'h0001), boundary - 4 - 4));
    void'(env.send_seq_at(PORT_B, hsr(source, 16'h0002), boundary - 4));
    void'(env.send_tlast_at(PORT_I, interlink(node(31)), boundary + 4 - 4));
    env.wait_verdicts();
    env.read_bucket(int'(dmp_hsr_bucket(source, 16'h0001)));
    env.read_bucket(int'(dmp_hsr_bucket(source, 16'h0002)));
    env.read_bucket(int'(dmp_hsr_bucket(node(31), 16'h0000)));
    progress("stamps around the first boundary");

    // End tokens without cut-through around the second boundary
    env.configure(1'b0, 1'b0);
    boundary = ready + 8192;
    void'(env.send_tlast_at(PORT_A, hsr(source, 16'h0003), boundary - 6 - 4));
    void'(env.send_tlast_at(PORT_B, hsr(source, 16'h0004), boundary - 2 - 4));
    void'(env.send_tlast_at(PORT_I, interlink(node(31)), boundary - 4));
    env.wait_verdicts();
    env.read_bucket(int'(dmp_hsr_bucket(source, 16'h0003)));
    env.read_bucket(int'(dmp_hsr_bucket(source, 16'h0004)));
    env.read_bucket(int'(dmp_hsr_bucket(node(31), 16'h0001)));
    progress("stamps around the second boundary");
  endtask
endclass
