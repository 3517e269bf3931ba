// Residence over MAX_RESIDENCE and a correctionField near the positive limit

class tc_top_saturation extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  task body();
    bit [1:0] epoch;
    setup();

    // MAX_RESIDENCE of 10 us against residences of 5 to 20 us
    env.host.write(REG_MAX_RESIDENCE, 32'd10_000);
    for (int i = 0; i < 40; i++) begin
      int p = i % NUM_PORTS;
      void'(env.send(
          p,
          message(
              4'(i % 4), sequence_of(p, 4'(i % 4)), 8'd0, i % 4
          ).octets(),
          only(
              other_port(p)
          ),
          "long residence",
          $urandom_range(
              400, 1600)
      ));
      env.wait_cycles(40);
    end
    env.drain();
    env.host.write(REG_MAX_RESIDENCE, 32'd10_000_000);

    // correctionField close to the largest positive value, and negative ones
    env.read_epoch(epoch);
    for (int i = 0; i < 32; i++) begin
      dmp_tc_frame frame = message(MSG_SYNC, 16'(i), 8'd0, i % 4);
      case (i % 4)
        0: frame.correction = 64'h7FFF_FFFF_FFFF_FFFF - 64'($urandom_range(0, 1 << 30));
        1: frame.correction = 64'h7FFF_FFFF_0000_0000;
        2: frame.correction = 64'h8000_0000_0000_0000 + 64'($urandom);
        default: frame.correction = -64'(longint'($urandom_range(1, 1 << 30)));
      endcase
      void'(env.send(
          i % NUM_PORTS, frame.octets(), only(other_port(i % NUM_PORTS)), "near the limit"
      ));
      void'(env.send_host(
          i % NUM_PORTS,
          frame.octets(),
          1'b1,
          1'b0,
          env.host_time(),
          epoch,
          1'b1,
          -1.0,
          0,
          "host near the limit"
      ));
    end
    env.drain();

    // Residence one unit over, exactly at and one unit under MAX_RESIDENCE
    boundary();
    wrap_up();
    measure($sformatf(
            "tc_saturation_saturated=%0d corrected=%0d frames=%0d",
            env.model.frames_saturated,
            env.model.frames_corrected,
            env.model.frames_checked
            ));
    if (env.model.frames_saturated == 0) dmp_tc_report::error(env.cycle(), "no frame saturated");
  endtask

  // Host frames on idle streams whose egress time the MAC models predict, so that the
  // sideband time puts the residence right at the limit
  task boundary();
    localparam int LIMIT_NS = 20_000;
    int saturated_before;
    int corrected_before;
    int over = 0;
    bit [1:0] epoch;
    env.host.write(REG_MAX_RESIDENCE, LIMIT_NS);
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;
    env.read_epoch(epoch);
    saturated_before = env.model.frames_saturated;
    corrected_before = env.model.frames_corrected;
    for (int i = 0; i < 3 * NUM_PORTS; i++) begin
      int p = i % NUM_PORTS;
      int delta = i / NUM_PORTS - 1;
      longint release_cycle = env.cycle() + 20;
      longint accept = release_cycle + DELAY_CYCLES;
      real edge_time = dmp_tc_tod::edge_ps(accept);
      real delimiter = env.tx[p].mac_edge(edge_time + env.tx[p].latency_ps);
      longint offset = longint'((delimiter - edge_time - env.tx[p].latency_ps) * 65.536);
      bit [63:0] t_out = egress_wire_time(
          env.tod.value(accept), env.tx[p].latency_units, 20'(offset)
      );
      bit [47:0] ingress = t_out[47:0] - {1'b0, 31'(LIMIT_NS), 16'h0} + 48'(delta);
      void'(env.send_host(
          p,
          message(
              MSG_SYNC, 16'(i)
          ).octets(),
          1'b1,
          1'b0,
          ingress,
          epoch,
          1'b1,
          -1.0,
          release_cycle,
          "residence at the limit"
      ));
      if (delta < 0) over++;
      env.wait_cycles(80);
    end
    env.drain();
    env.host.write(REG_MAX_RESIDENCE, 32'd10_000_000);
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b0;
    measure($sformatf(
            "tc_saturation_boundary_over=%0d saturated=%0d corrected=%0d",
            over,
            env.model.frames_saturated - saturated_before,
            env.model.frames_corrected - corrected_before
            ));
    if (env.model.frames_saturated - saturated_before != over ||
        env.model.frames_corrected - corrected_before != 3 * NUM_PORTS - over)
      dmp_tc_report::error(env.cycle(), "residences at the limit were not placed as predicted");
  endtask
endclass
