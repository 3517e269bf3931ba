// Residence and correctionField at the edges of the saturation rules, with exact residences

class tc_top_correction_limits extends dmp_tc_top_test;
  localparam bit [63:0] POSITIVE_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam bit [47:0] SMALL_RESIDENCE = 48'h1_3880_0000;
  typedef enum int {
    KEEP,
    CORRECT,
    SATURATE
  } outcome_e;

  int next_port;
  int cases;
  int outcomes  [outcome_e];

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  // T_out of a first beat that an always-ready MAC accepts in cycle accept
  function bit [63:0] predict_t_out(int p, longint accept, bit [31:0] tx_latency);
    real edge_time = dmp_tc_tod::edge_ps(accept);
    real delimiter = env.tx[p].mac_edge(edge_time + env.tx[p].latency_ps);
    longint offset = longint'((delimiter - edge_time - env.tx[p].latency_ps) * 65.536);
    return egress_wire_time(env.tod.value(accept), tx_latency, 20'(offset));
  endfunction

  // One frame on the next port whose residence is exactly residence; the correctionField that
  // must leave comes from the Correction rules, not from the model
  task run_case(string what, bit [3:0] message_type, bit [63:0] correction, bit [47:0] residence,
                outcome_e outcome, bit [63:0] added = 64'h0, int ingress_port = HOST_PORT,
                bit one_step = 1'b1, longint latency_register = -1);
    int p = next_port;
    bit [31:0] count_before[3];
    bit [31:0] count_after[3];
    bit [1:0] epoch;
    longint release_cycle;
    bit [63:0] t_out;
    bit [63:0] expected;
    bit [63:0] seen;
    dmp_tc_frame frame = message(message_type, 16'(cases));
    dmp_tc_tx_job job;
    int at;
    bit [31:0] tx_latency;
    next_port  = (next_port + 1) % NUM_PORTS;
    tx_latency = latency_register < 0 ? env.tx[p].latency_units : 32'(latency_register);
    if (latency_register >= 0) env.host.write(port_register(p, REG_PORT_TX_LATENCY), tx_latency);
    for (int i = 0; i < 3; i++)
      env.host.read(port_register(p, REG_PORT_CNT_CORRECTED + 4 * i), count_before[i]);
    env.read_epoch(epoch);
    frame.correction = correction;
    release_cycle = env.cycle() + 20;
    t_out = predict_t_out(p, release_cycle + DELAY_CYCLES, tx_latency);
    // No record where TX_LATENCY is not the MAC's, because its time would be off the wire
    job = env.send_host(
        p,
        frame.octets(),
        one_step,
        latency_register < 0,
        t_out[47:0] - residence,
        epoch,
        1'b1,
        -1.0,
        release_cycle,
        what
    );
    job.sideband.ingress_port = 4'(ingress_port);
    env.wait_until(release_cycle + 90);

    // The correctionField that left on the wire
    at   = 22;
    seen = '0;
    for (int i = 0; i < 8; i++) seen = {seen[55:0], env.tx[p].frame.octets[at+i]};
    case (outcome)
      KEEP: expected = correction;
      CORRECT: expected = correction + 64'(residence) + added;
      default: expected = POSITIVE_MAX;
    endcase
    for (int i = 0; i < 3; i++)
      env.host.read(port_register(p, REG_PORT_CNT_CORRECTED + 4 * i), count_after[i]);
    if (tx_latency != env.tx[p].latency_units)
      env.host.write(port_register(p, REG_PORT_TX_LATENCY), env.tx[p].latency_units);
    cases++;
    outcomes[outcome]++;
    progress($sformatf(
             "port %0d, %s: correctionField %h, expected %h, counters +%0d +%0d +%0d",
             p,
             what,
             seen,
             expected,
             count_after[0] - count_before[0],
             count_after[1] - count_before[1],
             count_after[2] - count_before[2]
             ));
    if (env.tx[p].frame.accept_cycle != release_cycle + DELAY_CYCLES)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d: the MAC took the first beat in cycle %0d, not %0d",
                           p,
                           env.tx[p].frame.accept_cycle,
                           release_cycle + DELAY_CYCLES
                           ));
    if (seen != expected)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "port %0d, %s: correctionField %h left, expected %h", p, what, seen, expected));
    if (count_after[0] - count_before[0] != 32'(outcome == CORRECT) ||
        count_after[1] - count_before[1] != 32'(outcome == KEEP) ||
        count_after[2] - count_before[2] != 32'(outcome == SATURATE))
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "port %0d, %s: CNT_CORRECTED +%0d, CNT_UNCHANGED +%0d, CNT_SATURATED +%0d, expected the frame as %s",
                           p,
                           what,
                           count_after[0] - count_before[0],
                           count_after[1] - count_before[1],
                           count_after[2] - count_before[2],
                           outcome.name()
                           ));
  endtask

  task body();
    bit [47:0] limit;
    setup();
    foreach (env.tx[p]) env.tx[p].always_ready = 1'b1;

    progress("MAX_RESIDENCE at its largest value");
    env.host.write(REG_MAX_RESIDENCE, 32'h7FFF_FFFF);
    limit = 48'h7FFF_FFFF_0000;
    run_case("residence at the limit", MSG_SYNC, 64'h0, limit, CORRECT);
    run_case("residence one over the limit", MSG_SYNC, 64'h0, limit + 48'h1, SATURATE);
    run_case("residence 2^47 - 1", MSG_DELAY_REQ, 64'h0, 48'h7FFF_FFFF_FFFF, SATURATE);
    run_case("residence 2^47, negative", MSG_PDELAY_REQ, 64'h0, 48'h8000_0000_0000, SATURATE);
    run_case("residence -1", MSG_PDELAY_RESP, 64'h0, 48'hFFFF_FFFF_FFFF, SATURATE);
    run_case("limit with the sum at the positive end", MSG_SYNC, POSITIVE_MAX - 64'(limit), limit,
             CORRECT);
    run_case("limit with the sum one past the positive end", MSG_SYNC,
             POSITIVE_MAX - 64'(limit) + 64'h1, limit, SATURATE);

    progress("MAX_RESIDENCE of 0");
    env.host.write(REG_MAX_RESIDENCE, 32'h0);
    run_case("residence 0", MSG_SYNC, 64'h1234, 48'h0, CORRECT);
    run_case("residence 1", MSG_SYNC, 64'h1234, 48'h1, SATURATE);
    run_case("residence 0 at the positive end", MSG_DELAY_REQ, POSITIVE_MAX, 48'h0, CORRECT);
    run_case("residence -1", MSG_SYNC, 64'h0, 48'hFFFF_FFFF_FFFF, SATURATE);
    env.host.write(REG_MAX_RESIDENCE, 32'd10_000_000);

    progress("correctionField at both ends with a residence of 5 us");
    run_case("sum at the positive end", MSG_SYNC, POSITIVE_MAX - 64'(SMALL_RESIDENCE),
             SMALL_RESIDENCE, CORRECT);
    run_case("sum one past the positive end", MSG_PDELAY_RESP,
             POSITIVE_MAX - 64'(SMALL_RESIDENCE) + 64'h1, SMALL_RESIDENCE, SATURATE);
    run_case("positive end", MSG_DELAY_REQ, POSITIVE_MAX, SMALL_RESIDENCE, SATURATE);
    run_case("most negative", MSG_SYNC, 64'h8000_0000_0000_0000, SMALL_RESIDENCE, CORRECT);
    run_case("sum of 0", MSG_PDELAY_REQ, -64'(SMALL_RESIDENCE), SMALL_RESIDENCE, CORRECT);
    run_case("sum of -1", MSG_SYNC, -64'(SMALL_RESIDENCE) - 64'h1, SMALL_RESIDENCE, CORRECT);
    run_case("-1", MSG_SYNC, 64'hFFFF_FFFF_FFFF_FFFF, SMALL_RESIDENCE, CORRECT);
    run_case("largest TX_LATENCY", MSG_SYNC, 64'h10, SMALL_RESIDENCE, CORRECT, 64'h0, HOST_PORT,
             1'b1, 64'hFFFF_FFFF);
    run_case("two-step host Sync at the positive end", MSG_SYNC, POSITIVE_MAX, SMALL_RESIDENCE,
             KEEP, 64'h0, HOST_PORT, 1'b0);

    // LINK_DELAY of the ingress port, never of the egress port, and as an unsigned number
    progress("P2P with LINK_DELAY at 0xFFFF_FFFF and 0x8000_0000");
    env.write_ctrl(1'b1, 1'b1, 1'b1);
    for (int q = 0; q < NUM_PORTS; q++)
      env.write_link_delay(q, q == 6 ? 32'hFFFF_FFFF : q == 7 ? 32'h8000_0000 : 32'h0000_1234);
    run_case("Sync from port 6 at the positive end", MSG_SYNC,
             POSITIVE_MAX - 64'(SMALL_RESIDENCE) - 64'hFFFF_FFFF, SMALL_RESIDENCE, CORRECT,
             64'hFFFF_FFFF, 6);
    run_case("Sync from port 6 one past the positive end", MSG_SYNC,
             POSITIVE_MAX - 64'(SMALL_RESIDENCE) - 64'hFFFF_FFFF + 64'h1, SMALL_RESIDENCE, SATURATE,
             64'h0, 6);
    run_case("Sync from port 6", MSG_SYNC, 64'h0, SMALL_RESIDENCE, CORRECT, 64'hFFFF_FFFF, 6);
    run_case("Sync from port 7", MSG_SYNC, 64'h5, SMALL_RESIDENCE, CORRECT, 64'h8000_0000, 7);
    run_case("Delay_Req from port 6", MSG_DELAY_REQ, POSITIVE_MAX, SMALL_RESIDENCE, KEEP, 64'h0, 6);
    run_case("Pdelay_Req from port 7", MSG_PDELAY_REQ, 64'h0, SMALL_RESIDENCE, KEEP, 64'h0, 7);
    run_case("Pdelay_Resp from port 6", MSG_PDELAY_RESP, 64'h0, SMALL_RESIDENCE, KEEP, 64'h0, 6);
    run_case("two-step Delay_Req from port 6 with the host flags", MSG_DELAY_REQ, 64'h0,
             SMALL_RESIDENCE, KEEP, 64'h0, 6, 1'b1);
    run_case("one-step host Sync", MSG_SYNC, 64'h0, SMALL_RESIDENCE, CORRECT, 64'h0, HOST_PORT);
    run_case("one-step host Pdelay_Resp", MSG_PDELAY_RESP, 64'h0, SMALL_RESIDENCE, CORRECT, 64'h0,
             HOST_PORT);
    run_case("one-step host Delay_Req", MSG_DELAY_REQ, 64'h0, SMALL_RESIDENCE, CORRECT, 64'h0,
             HOST_PORT);
    run_case("Sync from unused ingress port 12", MSG_SYNC, 64'h0, SMALL_RESIDENCE, KEEP, 64'h0, 12);

    wrap_up();
    measure($sformatf(
            "tc_correction_limits_cases=%0d corrected=%0d saturated=%0d unchanged=%0d",
            cases,
            outcomes[CORRECT],
            outcomes[SATURATE],
            outcomes[KEEP]
            ));
  endtask
endclass
