// Host rewriting and moving an entry with frames in flight

class top_host_rewrite extends dmp_top_test;
  localparam int SUB_A = 20;
  localparam int SUB_B = 21;

  key_t key;
  bit running;
  bit [31:0] sq;
  bit [31:0] conf_rev;

  function new(dmp_env env);
    super.new(env);
  endfunction

  // Frames of the key on ports 0 to 3, each port every 12 to 20 cycles
  task traffic();
    int port = 0;
    while (running) begin
      if (env.taps[port].jobs.size() == 0) begin
        sq++;
        void'(env.send(port, goose(key, 32'd1, sq, conf_rev)));
      end
      port = (port + 1) % 4;
      env.wait_cycles($urandom_range(2, 6));
    end
  endtask

  task body();
    location_t place;
    location_t other;
    bit [8:0] index[2];

    env.reset(10);
    env.wait_ready();
    env.reader.enabled = 1'b1;
    key = subscription_key(SUB_A);
    conf_rev = 32'd9;
    env.add_subscription(key, SUB_A, conf_rev);
    env.host.config_write(SUB_B, conf_rev, 1'b0, 1'b1, 1'b1);
    env.used_subs[SUB_B] = 1'b1;
    index[0] = hash0(key);
    index[1] = hash1(key);

    running = 1'b1;
    fork
      traffic();
    join_none
    env.wait_cycles(200);

    // Point the key at another subscription
    void'(env.host.find_key(key, place));
    env.host.entry_write(place, key, 1'b1, SUB_B);
    $display("[%0d] entry rewritten to subscription %0d", env.vif.cycle, SUB_B);
    env.wait_cycles(150);

    // Move between the ways, new place first
    other = env.host.way_place(place.way == 0 ? 1 : 0, index[place.way==0?1 : 0], 1);
    env.host.move(key, other);
    $display("[%0d] entry moved to way %0d", env.vif.cycle, other.way);
    env.wait_cycles(150);

    // Into the stash and back to way 0
    env.host.move(key, env.host.stash_place(5));
    env.wait_cycles(100);
    env.host.move(key, env.host.way_place(0, index[0], 0));
    $display("[%0d] entry moved through the stash", env.vif.cycle);
    env.wait_cycles(150);

    // The same key valid in two places with different subscriptions
    env.host.entry_write(env.host.way_place(1, index[1], 0), key, 1'b1, SUB_A);
    env.wait_cycles(100);
    env.host.entry_write(env.host.way_place(0, index[0], 0), key, 1'b0, SUB_B);
    $display("[%0d] priority between the ways exercised", env.vif.cycle);
    env.wait_cycles(150);

    // Atomic mode change: new confRev with the clear option
    conf_rev = 32'd10;
    env.host.config_write(SUB_A, conf_rev, 1'b0, 1'b1, 1'b1);
    env.wait_cycles(150);

    // Delete, then insert again
    env.host.remove(key);
    env.wait_cycles(100);
    env.host.insert(key, SUB_A);
    env.host.lookup(key);
    $display("[%0d] entry deleted and inserted again", env.vif.cycle);
    env.wait_cycles(150);

    running = 1'b0;
    env.wait_verdicts();
    env.check_state(SUB_A);
    env.check_state(SUB_B);
  endtask
endclass
