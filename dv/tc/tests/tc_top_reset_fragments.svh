// The rest of a frame cut by reset, from one beat in the first cycle after reset up to nine,
// counted once, then normal frames

class tc_top_reset_fragments extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  task body();
    longint first_cycle;
    int fragments[NUM_PORTS];
    bit [31:0] data;
    setup();

    for (int round = 0; round < 2; round++) begin
      progress($sformatf("round %0d: reset, then the rest of a cut frame on most streams", round));
      env.reset(4, first_cycle);

      // The switch sends at most one cut frame per stream; its first beat comes in cycle r,
      // and a one-beat rest is its own tlast
      for (int p = 0; p < NUM_PORTS; p++) begin
        fragments[p] = (p + round) % 4 != 3;
        if (fragments[p] != 0) begin
          dmp_tc_tx_job job = env.send_host(
              p,
              plain(
                  64
              ).octets(),
              1'b0,
              1'b0,
              48'h0,
              2'd0,
              1'b1,
              -1.0,
              first_cycle,
              "rest of a cut frame"
          );
          dmp_tc_octets_t cut = job.octets;
          while (cut.size() > 1 + 2 * (p + round)) void'(cut.pop_back());
          job.octets = cut;
          job.sideband.start = 1'b0;
          if (p % 3 == 1) job.tuser_beat = 0;
        end
        void'(env.send_host(
            p,
            message(
                MSG_SYNC, 16'(p)
            ).octets(),
            1'b1,
            1'b0,
            48'h0,
            2'd0,
            1'b1,
            -1.0,
            first_cycle,
            "first frame after the fragments"
        ));
      end
      env.wait_ready();
      env.wait_cycles(200);

      // Counted within 3 cycles, so a quiet read is exact
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.host.read(port_register(p, REG_PORT_CNT_RESET_DROP), data);
        progress($sformatf("port %0d: CNT_RESET_DROP %0d for %0d cut frames", p, data, fragments[p]
                 ));
        if (data != fragments[p])
          dmp_tc_report::error(
              env.cycle(), $sformatf(
              "port %0d: CNT_RESET_DROP %0d after %0d fragments", p, data, fragments[p]));
      end
      env.host.read(REG_INT_STATUS, data);
      if (!data[INT_RESET_DROP])
        dmp_tc_report::error(env.cycle(), $sformatf("INT_STATUS 0x%02h after the fragments", data));
      env.program_latencies();
      env.write_ctrl(1'b1);
      for (int p = 0; p < NUM_PORTS; p++) grandmaster(p, 1'b0, only(other_port(p)));
      env.drain();
    end
    wrap_up();
    measure($sformatf(
            "tc_reset_fragments_dropped=%0d frames=%0d",
            env.model.fragments_dropped,
            env.model.frames_checked
            ));
  endtask
endclass
