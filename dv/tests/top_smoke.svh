// Smoke test

class top_smoke extends dmp_top_test;
  function new(dmp_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] data;
    key_t keys[4];

    // Reset and register reset values
    env.reset(10);
    env.wait_ready();
    for (bit [11:0] offset = 12'h000; offset <= 12'h2BC; offset += 4) begin
      if (offset != REG_QUEUE_POP) env.host.read(offset, data);
    end
    $display("[%0d] register reset values read", env.vif.cycle);

    // A few subscriptions
    for (int i = 0; i < 4; i++) begin
      keys[i] = subscription_key(i * 37 + 3);
      env.add_subscription(keys[i], i * 37 + 3, 32'd7 + i);
    end
    $display("[%0d] %0d subscriptions programmed", env.vif.cycle, 4);

    // Valid frames on every port
    env.reader.enabled = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int i = (p + round) % 4;
        void'(env.send(p, goose(keys[i], 32'd1, 32'(round * 8 + p), 32'd7 + i)));
      end
      env.wait_verdicts();
      $display("[%0d] round %0d sent on all ports", env.vif.cycle, round);
    end
    foreach (keys[i]) env.check_state(i * 37 + 3);
  endtask
endclass
