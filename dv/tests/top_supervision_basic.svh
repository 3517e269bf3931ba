// Supervision: lapse, alarm, clear and the races around a sweeper visit

class top_supervision_basic extends dmp_top_test;
  bit [31:0] sq[int];

  function new(dmp_env env);
    super.new(env);
  endfunction

  function octets_t frame_of(int sub, bit [31:0] tal);
    sq[sub] = sq.exists(sub) ? sq[sub] + 1 : 0;
    return goose(subscription_key(sub), 32'd1, sq[sub], 32'(sub), tal);
  endfunction

  // A frame with its tlast in the given cycle on any idle port
  task frame_at(int sub, bit [31:0] tal, longint tlast);
    int port = sub % NUM_PORTS;
    void'(env.send_tlast_at(port, frame_of(sub, tal), tlast));
  endtask

  // A frame reaching S5 in the given cycle, or 0 when the host owns that slot
  function bit frame_at_s5(int sub, bit [31:0] tal, longint target);
    int port;
    longint tlast;
    if (!tlast_for_s5(target, port, tlast)) return 1'b0;
    void'(env.send_tlast_at(port, frame_of(sub, tal), tlast));
    return 1'b1;
  endfunction

  // A sweeper visit of sub at least after cycles ahead whose cycle minus offset is a port slot
  function longint usable_visit(int sub, longint after, int offset);
    longint visit = next_visit(sub, after);
    while (slot_of(visit - offset - S0_TO_S5) == HOST_SLOT) visit += NUM_SUBS;
    return visit;
  endfunction

  task body();
    longint visit;
    int alarms_before;

    env.reset(10);
    env.wait_ready();
    env.reader.enabled = 1'b1;
    for (int sub = 1; sub <= 10; sub++) begin
      env.add_subscription(subscription_key(sub), sub, 32'(sub), 1'b0, sub != 7);
    end
    $display("[%0d] subscriptions 1 to 10 programmed", env.vif.cycle);

    // A lapse raised by the sweeper, then cleared by a frame
    frame_at(1, 0, env.vif.cycle + 60);
    visit = next_visit(1, env.vif.cycle + 200);
    env.wait_until(visit + 10);
    env.check_state(1);
    frame_at(1, 0, env.vif.cycle + 60);
    env.wait_verdicts();
    $display("[%0d] sweeper ALARM and frame CLEAR", env.vif.cycle);

    // A late refresh between two sweeper visits
    visit = next_visit(2, env.vif.cycle + 100);
    frame_at(2, 0, visit + 5);
    frame_at(2, 0, visit + 100);
    env.wait_verdicts();
    env.check_state(2);
    $display("[%0d] late refresh", env.vif.cycle);

    // A refresh at S5 in the cycle of the sweeper ALARM
    visit = usable_visit(3, env.vif.cycle + 600, 0);
    frame_at(3, 0, visit - 500);
    if (!frame_at_s5(3, 0, visit))
      dmp_report::error(env.vif.cycle, "no slot for the same-cycle case");
    env.wait_until(visit + 30);
    env.check_state(3);
    $display("[%0d] refresh in the cycle of the sweeper ALARM", env.vif.cycle);

    // Refreshes one to four cycles before the visit
    for (int offset = 1; offset <= 4; offset++) begin
      int sub = 3 + offset;
      if (sub == 7) sub = 9;
      alarms_before = env.model.records.size();
      visit = usable_visit(sub, env.vif.cycle + 600, offset);
      frame_at(sub, 0, visit - 500);
      void'(frame_at_s5(sub, 0, visit - offset));
      env.wait_until(visit + 30);
      env.check_state(sub);
      $display("[%0d] refresh %0d cycles before the sweeper decision", env.vif.cycle, offset);
    end

    // Supervision disabled: the flag is set without a record
    frame_at(7, 0, env.vif.cycle + 60);
    visit = next_visit(7, env.vif.cycle + 200);
    env.wait_until(visit + 10);
    env.check_state(7);
    frame_at(7, 0, env.vif.cycle + 60);
    env.wait_verdicts();
    $display("[%0d] lapse with supervision disabled", env.vif.cycle);

    // A state reset of an alarmed subscription writes no CLEAR
    frame_at(8, 0, env.vif.cycle + 60);
    visit = next_visit(8, env.vif.cycle + 200);
    env.wait_until(visit + 10);
    env.host.state_reset(8);
    env.check_state(8);
    frame_at(8, 32'd60000, env.vif.cycle + 60);
    env.wait_verdicts();
    $display("[%0d] state reset of an alarmed subscription", env.vif.cycle);

    // The largest TAL, then a one-millisecond TAL at the nominal rate
    frame_at(10, 32'hFFFF_FFFF, env.vif.cycle + 60);
    frame_at(9, 32'd1, env.vif.cycle + 70);
    env.wait_verdicts();
    env.check_state(10);
    env.wait_cycles(80_000 + 1_200);
    env.check_state(9);
    frame_at(9, 32'd1, env.vif.cycle + 60);
    env.wait_verdicts();
    $display("[%0d] one-millisecond lapse", env.vif.cycle);

    // Every record must have been read and checked
    env.reader.drain(env.model);
    if (env.scoreboard.alarms_checked < 8 || env.scoreboard.clears_checked < 5)
      dmp_report::error(env.vif.cycle, $sformatf(
                        "only %0d ALARM and %0d CLEAR records checked",
                        env.scoreboard.alarms_checked,
                        env.scoreboard.clears_checked
                        ));
  endtask
endclass
