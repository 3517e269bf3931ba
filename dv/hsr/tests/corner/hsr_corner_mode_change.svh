// Mode changes with traffic running

class hsr_corner_mode_change extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  bit current_prp;
  bit current_cut_through = 1'b1;

  task body();
    traffic_defaults();
    env.configure(1'b0, 1'b1);
    fork
      traffic(1500);
    join_none

    // Locked fields refused while enabled
    env.wait_cycles(2000);
    env.write_ctrl(1'b1, 1'b1, 1'b1, 1'b0, 1);
    env.write_ctrl(1'b1, 1'b0, 1'b0, 1'b0, 1);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b1, 1);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b0, 0);
    progress("mode, CUT_THROUGH and FCS_PRESENT refused while enabled");

    // Switch back and forth with the traffic following the mode now and then
    for (int round = 0; round < 8; round++) begin
      bit prp = round % 2 == 0;
      bit cut_through = round % 4 < 2;
      env.wait_cycles($urandom_range(500, 3000));
      env.write_ctrl(1'b0, current_prp, current_cut_through);
      if (round % 3 == 0) env.wait_cycles($urandom_range(0, 40));
      env.write_ctrl(1'b0, prp, cut_through);
      env.write_ctrl(1'b1, prp, cut_through);
      current_prp = prp;
      current_cut_through = cut_through;
      if (round % 2 == 1) prp_traffic = prp;
      progress($sformatf(
               "switched to %s, cut-through %0d, %s traffic",
               prp ? "PRP" : "HSR",
               cut_through,
               prp_traffic ? "PRP" : "HSR"
               ));
    end
    stop_traffic = 1'b1;
    while (traffic_running) env.wait_cycles(20);
    env.wait_verdicts();
    env.read_counters();
    env.check_table(32);
  endtask
endclass
