// Resets at random points: in traffic, in a flush, in a host read, in the initialization pass

class hsr_top_reset_random extends dmp_hsr_top_test;
  localparam int ROUNDS = 10;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Random access to a listed register in the first cycle out of reset
  task first_access();
    bit [31:0] data;
    case ($urandom_range(
        0, 4
    ))
      0: env.host.read(REG_ID, data);
      1: env.host.write(REG_OPTIONS, 32'($urandom_range(0, 31)));
      2: env.host.read(REG_COUNTERS + 12'(4 * $urandom_range(0, NUM_COUNTERS - 1)), data);
      3: env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'($urandom_range(0, 1023)), 1);
      default: env.host.read(REG_TABLE_DATA + 12'(4 * $urandom_range(0, 4 * NUM_WAYS - 1)), data);
    endcase
  endtask

  task stop_taps();
    stop_traffic = 1'b1;
    while (traffic_running) env.wait_cycles(1);
    foreach (env.taps[p]) env.taps[p].flush(1'b0);
  endtask

  task body();
    bit [31:0] data;
    env.reset(8);
    env.wait_ready();
    for (int round = 0; round < ROUNDS; round++) begin
      int action = $urandom_range(0, 3);
      bit prp_mode = $urandom_range(0, 2) == 0;
      traffic_defaults();
      prp_traffic = prp_mode;
      env.configure(prp_mode, $urandom_range(0, 3) != 0);
      env.host.write(REG_IRQ_ENABLE, 32'($urandom_range(0, 15)));
      read_seq_counter(interlink_seq);
      stop_traffic = 1'b0;
      fork
        traffic(200);
      join_none
      env.wait_cycles($urandom_range(200, 1500));

      // Something under way when the reset comes
      case (action)
        0: begin
          env.disable_engine();
          env.wait_cycles(30);
          env.host.write(REG_TABLE_CMD, 32'h0002_0000);
          env.wait_cycles($urandom_range(0, 1100));
        end
        1: begin
          env.host.write(REG_TABLE_CMD, 32'h0001_0000 | 32'($urandom_range(0, 1023)));
          env.wait_cycles($urandom_range(0, 14));
        end
        2: begin
          env.host.write(REG_COUNT_CLEAR, 32'h1);
          env.wait_cycles($urandom_range(0, 30));
        end
        default: ;
      endcase
      progress($sformatf("round %0d: reset after action %0d", round, action));
      env.reset($urandom_range(1, 6));
      first_access();
      stop_taps();

      // Now and then a second reset inside the initialization pass
      if ($urandom_range(0, 2) == 0) begin
        env.wait_cycles($urandom_range(0, 1030));
        progress("second reset in the initialization pass");
        env.reset($urandom_range(1, 3));
        first_access();
      end
      env.wait_ready();
      for (bit [11:0] offset = 12'h000; offset <= REG_COUNT_CLEAR; offset += 4)
      env.host.read(offset, data);
      env.read_counters();
      for (int i = 0; i < 4; i++) env.read_bucket($urandom_range(0, NUM_BUCKETS - 1));
    end

    // Traffic once more after the last reset
    traffic_defaults();
    env.configure(1'b0);
    read_seq_counter(interlink_seq);
    stop_traffic = 1'b0;
    traffic(100);
    env.wait_verdicts();
    env.read_counters();
    env.check_table(32);
  endtask
endclass
