// Reset in mid-traffic

class hsr_top_reset_mid_traffic extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    longint ready_cycle;

    env.reset(8);
    env.wait_ready();
    traffic_defaults();
    env.configure(1'b0, 1'b1, 1'b0, 1'b1, 3'd5);
    env.host.write(REG_IRQ_ENABLE, 32'hF);
    env.host.write(REG_FORGET_TIME, 32'd4000);
    read_seq_counter(interlink_seq);

    for (int round = 0; round < 3; round++) begin
      // Traffic, then a reset at a random point while frames are on the taps
      stop_traffic = 1'b0;
      fork
        traffic(60);
      join_none
      env.wait_cycles($urandom_range(500, 2000));
      env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'($urandom_range(0, 1023)));
      env.wait_cycles($urandom_range(0, 11));
      progress($sformatf("reset %0d with traffic running", round));
      fork
        env.host.read(REG_COUNTERS, data);
      join_none
      env.reset($urandom_range(1, 20));

      // An access in the first cycle after reset, and a frame whose first beat comes
      // with ready
      env.host.read(REG_CTRL, data);
      stop_traffic = 1'b1;
      while (traffic_running) env.wait_cycles(1);
      foreach (env.taps[p]) env.taps[p].flush(1'b0);
      env.wait_taps_idle();
      ready_cycle = env.model.ready_cycle;
      void'(env.send_at(PORT_A, hsr(node(20), 16'(round)), ready_cycle));
      void'(env.send_at(PORT_I, interlink(node(21), 64), ready_cycle));
      env.wait_ready();
      for (bit [11:0] offset = 12'h000; offset <= REG_TABLE_CMD; offset += 4)
      env.host.read(offset, data);
      env.wait_verdicts();
      env.read_counters();
      for (int i = 0; i < 6; i++) env.read_bucket($urandom_range(0, 1023));
      progress("state after reset checked");

      // Normal operation again
      env.configure(1'b0, 1'b1, 1'b0, 1'b1, 3'd5);
      env.host.write(REG_IRQ_ENABLE, 32'hF);
      read_seq_counter(interlink_seq);
      stop_traffic = 1'b0;
      traffic(40);
      env.wait_verdicts();
      env.read_counters();
      env.check_table(16);
    end
  endtask
endclass
