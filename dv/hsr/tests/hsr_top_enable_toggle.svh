// ENABLE toggled at random cycles under traffic

class hsr_top_enable_toggle extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Toggle ENABLE until the traffic stops, changing CUT_THROUGH or the SeqNr while disabled
  task toggler(bit prp_mode);
    bit cut_through = 1'b1;
    int toggles = 0;
    while (traffic_running) begin
      env.wait_cycles($urandom_range(20, 400));
      env.write_ctrl(1'b0, prp_mode, cut_through);
      env.wait_cycles($urandom_range(1, 120));
      if (!prp_mode && $urandom_range(0, 3) == 0) begin
        cut_through = !cut_through;
        env.write_ctrl(1'b0, prp_mode, cut_through);
      end
      if ($urandom_range(0, 7) == 0) begin
        env.wait_cycles(24);
        interlink_seq = 16'($urandom);
        env.host.write(REG_SEQ_COUNTER, 32'(interlink_seq));
        env.wait_cycles(24);
      end
      if ($urandom_range(0, 5) == 0) env.host.write(REG_IRQ_STATUS, 32'hF);
      env.write_ctrl(1'b1, prp_mode, cut_through);
      toggles++;
    end
    progress($sformatf("%0d ENABLE toggles in %s", toggles, prp_mode ? "PRP" : "HSR"));
  endtask

  task run_mode(bit prp_mode, int frames);
    traffic_defaults();
    prp_traffic = prp_mode;
    skew_max = 60;
    spacing_min = 20;
    spacing_max = 90;
    env.configure(prp_mode);
    env.host.write(REG_IRQ_ENABLE, 32'hF);
    read_seq_counter(interlink_seq);
    traffic_running = 1'b1;
    fork
      traffic(frames);
      toggler(prp_mode);
    join
    env.wait_verdicts();
    env.read_counters();
    env.check_table(32);
  endtask

  task body();
    env.reset(8);
    env.wait_ready();
    run_mode(1'b0, 600);
    run_mode(1'b1, 400);
    env.require_cover('{"end token forwards after a disabled head token"});
  endtask
endclass
