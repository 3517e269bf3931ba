// Counters and table contents after random traffic

class hsr_top_counters_table extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    env.reset(8);
    env.wait_ready();
    traffic_defaults();

    // HSR with cut-through, then without
    env.configure(1'b0, 1'b1);
    read_seq_counter(interlink_seq);
    traffic(400);
    env.wait_verdicts();
    progress($sformatf("%0d HSR frames with cut-through", frames_made));
    env.read_counters();
    env.print_counters();
    env.check_table(48);

    env.configure(1'b0, 1'b0);
    read_seq_counter(interlink_seq);
    traffic(300);
    env.wait_verdicts();
    progress($sformatf("%0d frames, the last 300 HSR without cut-through", frames_made));
    env.read_counters();
    env.check_table(48);

    // PRP with the FCS on the taps
    fcs = 1'b1;
    prp_traffic = 1'b1;
    env.configure(1'b1, 1'b1, 1'b1);
    traffic(400);
    env.wait_verdicts();
    progress($sformatf("%0d frames, the last 400 PRP", frames_made));
    env.read_counters();
    env.print_counters();
    env.check_table(48);
  endtask
endclass
