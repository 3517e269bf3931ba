// Take-back of an entry that left the table

class hsr_top_take_back extends dmp_hsr_top_test;
  localparam int ROUNDS = 4;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    env.reset(8);
    env.wait_ready();
    env.configure(1'b0);

    for (int round = 0; round < ROUNDS; round++) begin
      int bucket = $urandom_range(0, NUM_BUCKETS - 1);
      bit [47:0] source = node(300 + 8 * round);

      // Send a long frame on A that ends with a MAC error
      void'(env.send(
          PORT_A, hsr(source, dmp_hsr_seq_in_bucket(source, 6'(round), 10'(bucket)), 1500), 0, 1'b1
      ));
      env.wait_cycles(40);

      // Evict its entry with five keys of the same bucket on B before it ends
      for (int j = 0; j < NUM_WAYS; j++) begin
        bit [47:0] other = node(301 + 8 * round + j);
        void'(env.send(PORT_B, hsr(other, dmp_hsr_seq_in_bucket(other, 6'(j), 10'(bucket)))));
        env.wait_cycles(60);
      end
      env.wait_verdicts();
      env.read_bucket(bucket);
      progress($sformatf("bucket %0d filled behind a frame with a MAC error", bucket));
    end
    env.read_counters();
    env.require_cover('{"take-back finds no entry"});
  endtask
endclass
