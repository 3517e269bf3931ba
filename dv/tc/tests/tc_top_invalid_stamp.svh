// Frames stamped before their tap was armed, and host frames with an invalid stamp

class tc_top_invalid_stamp extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    longint first_cycle;
    bit [1:0] epoch;
    env.reset(8, first_cycle);

    // Port p starts a frame after p + 1 idle cycles: only the eighth idle cycle arms the tap
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_packet packet = new("early Sync");
      packet.octets = message(MSG_SYNC, 16'(p)).octets();
      packet.destinations = only(other_port(p));
      packet.exact_cycle = first_cycle + p + 1;
      packet.residence = 3000;
      env.send_packet(p, packet);
    end
    env.wait_ready();
    env.configure();
    env.drain();

    // Back to back after a tlast: armed in the next cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      grandmaster(p, 1'b0, only(other_port(p)));
      grandmaster(p, 1'b0, only(other_port(p)));
    end

    // Host frames whose stamp is not valid
    env.read_epoch(epoch);
    for (int p = 0; p < NUM_PORTS; p++)
      void'(env.send_host(
          p,
          message(
              4'(p % 4), 16'(p)
          ).octets(),
          1'b1,
          1'b0,
          48'h0,
          epoch,
          1'b0,
          -1.0,
          0,
          "host frame with an invalid stamp"
      ));
    wrap_up();
    measure($sformatf(
            "tc_invalid_stamp_saturated=%0d frames=%0d stamps=%0d valid=%0d",
            env.model.frames_saturated,
            env.model.frames_checked,
            env.model.stamps_checked,
            env.model.stamps_valid
            ));
  endtask
endclass
