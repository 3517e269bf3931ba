// One subscription on two ports in adjacent slots

class top_adjacent_slots extends dmp_top_test;
  localparam int SUB = 77;

  key_t key;
  bit [31:0] st;
  bit [31:0] sq;
  int cases;

  function new(dmp_env env);
    super.new(env);
  endfunction

  // First cycle at or after the given one whose slot is the given port
  function longint slot_cycle(int port, longint after);
    return after + ((port - slot_of(after) + SLOT_PERIOD) % SLOT_PERIOD);
  endfunction

  // Two frames whose S0 are distance apart, the first on port first_port
  task pair(int first_port, int distance, bit reversed, bit [31:0] st_a, bit [31:0] sq_a,
            bit [31:0] st_b, bit [31:0] sq_b);
    longint s0;
    longint tlast_a;
    longint tlast_b;
    int second_port = first_port + distance;
    int new_events_before = env.model.reason_seen[REASON_NEW_EVENT];
    env.wait_taps_idle();
    s0 = slot_cycle(first_port, env.vif.cycle + 60);
    tlast_a = s0 - TLAST_TO_S0;

    // Reversed: the later slot gets the earlier tlast
    tlast_b = reversed ? tlast_a - 1 : tlast_a + distance;
    void'(env.send_tlast_at(first_port, goose(key, st_a, sq_a, 32'd3), tlast_a));
    void'(env.send_tlast_at(second_port, goose(key, st_b, sq_b, 32'd3), tlast_b));
    env.wait_verdicts();
    cases++;
    if (st_a == st_b && st_a == st + 1 && env.model.reason_seen[REASON_NEW_EVENT] - new_events_before != 1)
      dmp_report::error(env.vif.cycle, "two frames of one event both count as new");
  endtask

  // A frame arms a zero TAL, then two frames straddle its deadline k cycles later with
  // the later tlast in the earlier slot, reordered by up to eight cycles
  task late_pair(int first_port, int distance, int k);
    longint s0;
    longint tlast_arm;
    longint tlast_a;
    key_t   late_key = subscription_key(SUB + 1);
    env.wait_taps_idle();
    tlast_arm = env.vif.cycle + 60;
    void'(env.send_tlast_at(NUM_PORTS - 1, goose(late_key, st, ++sq, 32'd3, 32'd0), tlast_arm));
    s0 = slot_cycle(first_port, tlast_arm + k);
    tlast_a = s0 - TLAST_TO_S0;
    void'(env.send_tlast_at(first_port, goose(late_key, st, sq + 2, 32'd3, 32'd0), tlast_a));
    void'(env.send_tlast_at(
        first_port + distance, goose(late_key, st, sq + 1, 32'd3, 32'd0), tlast_a + distance - 8
    ));
    sq += 2;
    env.wait_verdicts();
    cases++;
  endtask

  task body();
    env.reset(10);
    env.wait_ready();
    env.reader.enabled = 1'b1;
    key = subscription_key(SUB);
    env.add_subscription(key, SUB, 32'd3);
    st = 32'd100;
    sq = 32'd0;
    void'(env.send(0, goose(key, st, sq, 32'd3)));
    env.wait_verdicts();

    for (int distance = 1; distance <= 4; distance++) begin
      for (int first_port = 0; first_port + distance < NUM_PORTS; first_port += 2) begin
        for (int reversed = 0; reversed < 2; reversed++) begin
          // Same new event on both ports
          pair(first_port, distance, reversed[0], st + 1, 0, st + 1, 0);
          st++;
          sq = 0;

          // Two consecutive events
          pair(first_port, distance, reversed[0], st + 1, 0, st + 2, 0);
          st += 2;

          // Two retransmissions
          pair(first_port, distance, reversed[0], st, sq + 1, st, sq + 2);
          sq += 2;

          // A retransmission and its duplicate
          pair(first_port, distance, reversed[0], st, sq + 1, st, sq + 1);
          sq += 1;
        end
      end
      env.check_state(SUB);
      $display("[%0d] slot distance %0d done, %0d pairs", env.vif.cycle, distance, cases);
    end

    // Deadline between the two timestamps of a reordered pair
    env.add_subscription(subscription_key(SUB + 1), SUB + 1, 32'd3);
    for (int distance = 1; distance <= 4; distance++) begin
      for (int k = 10; k <= 60; k += 2) late_pair(distance - 1, distance, k);
      env.check_state(SUB + 1);
      $display("[%0d] reordered pairs around the deadline at slot distance %0d", env.vif.cycle,
               distance);
    end
  endtask
endclass
