// Table commands against frames of the same key in every slot around them

class corner_host_table_order extends dmp_corner_test;
  localparam bit [31:0] LONG_TAL = 32'd60000;
  localparam bit [31:0] SQ_BASE = 32'h0100_0000;
  localparam int SUB_A = 930;
  localparam int SUB_B = 931;
  localparam int NO_SUB = -1;
  localparam int COMMAND_SPACING = 10 * SLOT_PERIOD;

  typedef struct {
    int port;
    longint s0;
    int sub;
    int reason;
    bit [31:0] sq_num;
  } window_frame_t;

  dmp_ied_frame stream;
  key_t key;
  bit [31:0] sq_num;
  bit state_valid[int];
  int sub_at[longint];
  window_frame_t window[$];
  longint switches[$];
  int lookups;
  int switch_subs[$];

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task sub_monitor();
    forever begin
      settle();
      for (int p = 0; p < NUM_PORTS; p++)
      if (vif.verdict_valid[p] === 1'b1 && vif.verdict_hit[p] === 1'b1)
        sub_at[vif.cycle*NUM_PORTS+p] = int'(vif.verdict_sub_id[p]);
    end
  endtask

  function int beats_of(bit [31:0] sq);
    ied_octets_t octets = counters(stream, 32'd1, sq, LONG_TAL).serialize();
    return (octets.size() + 1) / 2;
  endfunction

  // Subscription that a frame with this S0 must hit, from the commands planned around it
  function int sub_for(longint s0);
    int sub = switch_subs[0];
    for (int i = 0; i + 1 < switch_subs.size(); i++) if (s0 > switches[i]) sub = switch_subs[i+1];
    return sub;
  endfunction

  // Frames on every port from first to last, one per port as often as their length allows,
  // and always in the slots right before and after each command
  function void plan_window(longint first, longint last);
    int gap = beats_of(
        SQ_BASE + sq_num
    ) > TAP_RULE_CYCLES ? beats_of(
        SQ_BASE + sq_num
    ) : TAP_RULE_CYCLES;
    longint forced[NUM_PORTS][$];
    longint taken[NUM_PORTS][$];
    longint previous;
    longint next_forced;
    window_frame_t order[$];
    window_frame_t entry;
    int index;
    foreach (switches[i]) begin
      forced[slot_of(switches[i]-1)].push_back(switches[i] - 1);
      forced[slot_of(switches[i]+1)].push_back(switches[i] + 1);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      previous = port_last_tlast[p] + TLAST_TO_S0;
      if (previous < vif.cycle + 80) previous = vif.cycle + 80 - gap;
      index = 0;
      for (longint s0 = env.model.next_slot(first, p); s0 <= last; s0 += SLOT_PERIOD) begin
        while (index < forced[p].size() && forced[p][index] < s0) index++;
        next_forced = index < forced[p].size() ? forced[p][index] : last + 1000;
        if (s0 - previous < gap) continue;
        if (s0 != next_forced && next_forced - s0 < gap) continue;
        taken[p].push_back(s0);
        previous = s0;
      end
      foreach (forced[p][i]) begin
        bit found = 1'b0;
        foreach (taken[p][j]) if (taken[p][j] == forced[p][i]) found = 1'b1;
        if (!found) error($sformatf("port %0d cannot carry a frame at S0 %0d", p, forced[p][i]));
      end
    end

    // Counters follow S0 order, so that every hit of a known state is a retransmission
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (taken[p][i]) begin
        entry = '{default: 0};
        entry.port = p;
        entry.s0 = taken[p][i];
        order.push_back(entry);
      end
    end
    order.sort() with (item.s0);
    foreach (order[i]) begin
      sq_num++;
      order[i].sq_num = SQ_BASE + sq_num;
      order[i].sub = sub_for(order[i].s0);
      if (order[i].sub == NO_SUB) order[i].reason = REASON_UNMATCHED;
      else if (!state_valid.exists(order[i].sub)) begin
        order[i].reason = REASON_INITIAL;
        state_valid[order[i].sub] = 1'b1;
      end else order[i].reason = REASON_RETRANSMISSION;
      void'(send_at(
          order[i].port,
          counters(
              stream, 32'd1, order[i].sq_num, LONG_TAL
          ).serialize(),
          order[i].s0 - TLAST_TO_S0
      ));
      window.push_back(order[i]);
    end
  endfunction

  // Every frame of the window, in the model and at its port
  task check_window(string text);
    longint last_verdict = 0;
    longint index;
    int wrong = 0;
    foreach (window[i])
      if (window[i].s0 - TLAST_TO_S0 + VERDICT_LATENCY > last_verdict)
        last_verdict = window[i].s0 - TLAST_TO_S0 + VERDICT_LATENCY;
    env.wait_until(last_verdict + 2);
    foreach (window[i]) begin
      index = (window[i].s0 - TLAST_TO_S0 + VERDICT_LATENCY) * NUM_PORTS + window[i].port;
      if (!reason_at.exists(index)) begin
        error($sformatf(
              "%s: no verdict for the frame at S0 %0d port %0d", text, window[i].s0, window[i].port
              ));
        wrong++;
      end else if (reason_at[index] != window[i].reason ||
                   (window[i].sub != NO_SUB && (!sub_at.exists(
              index
          ) || sub_at[index] != window[i].sub))) begin
        error($sformatf(
              "%s: frame at S0 %0d port %0d got %s sub %0d, expected %s sub %0d",
              text,
              window[i].s0,
              window[i].port,
              reason_name(
                  reason_at[index]
              ),
              sub_at.exists(
                  index
              ) ? sub_at[index] : -1,
              reason_name(
                  window[i].reason
              ),
              window[i].sub
              ));
        wrong++;
      end
    end
    note($sformatf(
         "%s: %0d frames around %0d commands, %0d wrong, %0d lookups so far",
         text,
         window.size(),
         switches.size(),
         wrong,
         lookups
         ));
    window.delete();
  endtask

  // Table write whose S5 is the given cycle
  task write_at(location_t place, bit valid, int sub, longint s0);
    env.host.claim();
    env.host.write(
        REG_CMD_LOCATION, {
        9'h0, 3'(place.index), 3'h0, 1'(place.slot), 3'h0, 1'(place.way), 3'h0, 9'(place.bucket)});
    env.host.stage_key(key);
    env.host.write(REG_CMD_ENTRY, {valid, 21'h0, 10'(sub)});
    command_at(place.in_stash ? OP_STASH_WRITE : OP_ENTRY_WRITE, 1'b0, s0 + S0_TO_S5);
    wait_command_done();
    if (place.in_stash) env.host.shadow_stash[place.index] = '{valid, 1'b1, key, 10'(sub)};
    else env.host.shadow_way[place.way][place.bucket][place.slot] = '{valid, 1'b1, key, 10'(sub)};
    env.host.release_command();
    lookup_check();
  endtask

  // LOOKUP of the key with the location noise of the last write still staged
  task lookup_check();
    location_t place;
    bit hit;
    entry_t entry;
    bit [31:0] expected[6];
    bit [11:0] offsets[6] = '{
        REG_RESULT_KEY_DA_LO,
        REG_RESULT_KEY_DA_HI,
        REG_RESULT_KEY_VID_APPID,
        REG_RESULT_ENTRY,
        REG_RESULT_LOCATION,
        REG_RESULT_HASH
    };
    bit [31:0] data;
    hit = env.host.find_key(key, place);
    expected = '{default: 0};
    if (hit) begin
      entry = env.host.shadow_at(place);
      expected[0] = key[59:28];
      expected[1] = {16'h0, key[75:60]};
      expected[2] = {4'h0, key[27:0]};
      expected[3] = {1'b1, 21'h0, entry.sub_id};
      if (place.in_stash) expected[4] = {1'b1, 2'b00, 1'b1, 5'h0, 3'(place.index), 20'h0};
      else expected[4] = {1'b1, 14'h0, 1'(place.slot), 3'h0, 1'(place.way), 3'h0, 9'(place.bucket)};
    end
    expected[5] = {7'h0, hash1(key), 7'h0, hash0(key)};
    env.host.claim();
    env.host.run_command(OP_LOOKUP);
    foreach (offsets[i]) begin
      env.host.read(offsets[i], data);
      if (data != expected[i])
        error($sformatf(
              "LOOKUP: 0x%03h reads 0x%08h, expected 0x%08h", offsets[i], data, expected[i]));
    end
    env.host.release_command();
    lookups++;
  endtask

  // A sequence of table writes, each in its own host slot, with frames all around
  task run_sequence(int sub_before, location_t places[$], bit valids[$], int subs[$],
                    int results[$], string text);
    longint h;
    stall_reader();
    settle();
    h = env.model.next_slot(vif.cycle + 200, HOST_SLOT);
    switches.delete();
    switch_subs.delete();
    switch_subs.push_back(sub_before);
    foreach (places[i]) begin
      switches.push_back(h + COMMAND_SPACING * i);
      switch_subs.push_back(results[i]);
    end
    plan_window(h - 40, switches[switches.size()-1] + 40);
    foreach (places[i]) write_at(places[i], valids[i], subs[i], switches[i]);
    check_window(text);
    reader_enabled = 1'b1;
  endtask

  // STATE_READ between frames one slot before and one slot after it
  task state_between();
    longint h;
    longint tlast_before;
    bit [31:0] st;
    bit [31:0] sq;
    bit [31:0] flags;
    bit [31:0] deadline_low;
    bit [31:0] deadline_high;
    bit [45:0] deadline;
    bit [45:0] expected;
    window_frame_t previous_frame;
    stall_reader();
    settle();
    h = env.model.next_slot(vif.cycle + 200, HOST_SLOT);
    switches.delete();
    switch_subs.delete();
    switches.push_back(h);
    switch_subs.push_back(SUB_A);
    switch_subs.push_back(SUB_A);
    plan_window(h - 30, h + 30);
    foreach (window[i]) if (window[i].s0 < h) previous_frame = window[i];
    env.host.claim();
    env.host.write(REG_CMD_SUB_ID, SUB_A);
    command_at(OP_STATE_READ, 1'b0, h + S0_TO_S5);
    wait_command_done();
    env.host.release_command();
    env.host.read(REG_RESULT_STNUM, st);
    env.host.read(REG_RESULT_SQNUM, sq);
    env.host.read(REG_RESULT_STATE_FLAGS, flags);
    env.host.read(REG_RESULT_DEADLINE_LO, deadline_low);
    env.host.read(REG_RESULT_DEADLINE_HI, deadline_high);
    deadline = {deadline_high[13:0], deadline_low};
    tlast_before = previous_frame.s0 - TLAST_TO_S0;
    expected = deadline_of(env.model.tod_at(tlast_before), LONG_TAL);
    if (previous_frame.s0 != h - 1)
      error($sformatf("last frame before the STATE_READ at S0 %0d", previous_frame.s0));
    if (st != 1 || sq != previous_frame.sq_num || flags != 32'h3 || deadline != expected)
      error($sformatf(
            "STATE_READ at S0 %0d: st %0d sq 0x%08h flags %0d deadline 0x%012h, expected st 1 sq 0x%08h flags 011 deadline 0x%012h",
            h,
            st,
            sq,
            flags,
            deadline,
            previous_frame.sq_num,
            expected
            ));
    check_window("STATE_READ between frames");
    reader_enabled = 1'b1;
  endtask

  task body();
    location_t place;
    location_t way0;
    location_t way0_other;
    location_t way1;
    location_t way1_other;
    location_t stash_low;
    location_t stash_high;
    fork
      sub_monitor();
    join_none
    stream = make_stream(93);
    stream.gocb_ref = "T/LLN0$GO$g";
    stream.dat_set = "T/LLN0$d";
    stream.num_entries = 1;
    key = key_of(stream);
    config_write(SUB_A, 32'd1, 1'b0, 1'b1, 1'b1);
    config_write(SUB_B, 32'd1, 1'b0, 1'b1, 1'b1);
    env.used_subs[SUB_A] = 1'b1;
    env.used_subs[SUB_B] = 1'b1;
    way0 = env.host.way_place(0, hash0(key), 1);
    way0_other = env.host.way_place(0, hash0(key), 0);
    way1 = env.host.way_place(1, hash1(key), 1);
    way1_other = env.host.way_place(1, hash1(key), 0);
    stash_low = env.host.stash_place(1);
    stash_high = env.host.stash_place(3);
    note($sformatf(
         "key in bucket 0x%03h of way 0 and 0x%03h of way 1, %0d beats a frame",
         hash0(
             key
         ),
         hash1(
             key
         ),
         beats_of(
             SQ_BASE
         )
         ));

    // Add, change the subscription, delete and add again in one place
    run_sequence(NO_SUB, '{way1, way1, way1, way1}, '{1, 1, 0, 1}, '{SUB_A, SUB_B, SUB_B, SUB_A},
                 '{SUB_A, SUB_B, NO_SUB, SUB_A}, "add, rewrite, delete and add in way 1");

    // Priority while the key is valid in several places
    run_sequence(SUB_A, '{way0, way1, stash_high, way0, stash_low, way1_other, way1_other},
                 '{1, 0, 1, 0, 1, 1, 0}, '{SUB_B, SUB_A, SUB_A, SUB_B, SUB_B, SUB_A, SUB_A},
                 '{SUB_B, SUB_B, SUB_B, SUB_A, SUB_B, SUB_A, SUB_B},
                 "way 0 over way 1, ways over the stash, lowest stash index");

    // Move from the stash to way 0 slot 0, new place first
    run_sequence(SUB_B, '{way0_other, stash_low, stash_high, way0_other, way0_other},
                 '{1, 0, 0, 1, 0}, '{SUB_A, SUB_B, SUB_A, SUB_B, SUB_B},
                 '{SUB_A, SUB_A, SUB_A, SUB_B, NO_SUB}, "move from the stash, then delete");

    // Put the key back for the state read
    run_sequence(NO_SUB, '{way0_other}, '{1}, '{SUB_A}, '{SUB_A}, "add in way 0 slot 0");
    state_between();
    quiesce();
  endtask
endclass
