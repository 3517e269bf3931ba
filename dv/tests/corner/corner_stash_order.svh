// Stash writes against frames in the neighboring slots

class corner_stash_order extends dmp_corner_test;
  localparam bit [31:0] LONG_TAL = 32'd60000;

  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  // STASH_WRITE at host slot h, a frame at S0 h - 1 (port 7) and one at h + 1 (port 0)
  task stash_race(int index, key_t key, bit valid, int sub, dmp_ied_frame earlier,
                  int earlier_reason, dmp_ied_frame later, int later_reason, string text);
    longint h;
    stall_reader();
    settle();
    h = env.model.next_slot(vif.cycle + 150, HOST_SLOT);
    plan_s0(earlier, h - 1, earlier_reason, {text, ", frame one slot before"});
    plan_s0(later, h + 1, later_reason, {text, ", frame one slot after"});
    env.host.claim();
    env.host.write(REG_CMD_LOCATION, {9'h0, 3'(index), 20'h0});
    env.host.stage_key(key);
    env.host.write(REG_CMD_ENTRY, {valid, 21'h0, 10'(sub)});
    command_at(OP_STASH_WRITE, 1'b0, h + S0_TO_S5);
    wait_command_done();
    env.host.shadow_stash[index] = '{valid, 1'b1, key, 10'(sub)};
    env.host.release_command();
    check_plans();
    env.host.lookup(key);
    reader_enabled = 1'b1;
  endtask

  task body();
    int sub = 700;
    dmp_ied_frame stream = make_stream(7);
    key_t key = key_of(stream);
    bit [31:0] sq_num = 1;
    int indices[2] = '{3, 7};
    reader_enabled = 1'b1;

    // Config only: the key is in no way and no stash entry
    config_write(sub, 32'd1, 1'b0, 1'b1, 1'b1);
    env.used_subs[sub] = 1'b1;
    expect_verdict(2, counters(stream, 32'd1, sq_num, LONG_TAL).serialize(), REASON_UNMATCHED,
                   "key not written yet");
    foreach (indices[i]) begin
      string text = $sformatf("stash entry %0d made valid", indices[i]);
      stash_race(indices[i], key, 1'b1, sub, counters(stream, 32'd1, sq_num + 1, LONG_TAL),
                 REASON_UNMATCHED, counters(stream, 32'd1, sq_num + 1, LONG_TAL),
                 i == 0 ? REASON_INITIAL : REASON_RETRANSMISSION, text);
      sq_num += 1;
      text = $sformatf("stash entry %0d made invalid", indices[i]);
      stash_race(indices[i], key, 1'b0, sub, counters(stream, 32'd1, sq_num + 1, LONG_TAL),
                 REASON_RETRANSMISSION, counters(stream, 32'd1, sq_num + 2, LONG_TAL),
                 REASON_UNMATCHED, text);
      sq_num += 1;
      note($sformatf("stash entry %0d checked", indices[i]));
    end
    quiesce();
  endtask
endclass
