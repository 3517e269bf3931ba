// OPTIONS writes around the end slot of an untagged frame

class hsr_corner_options_timing extends dmp_hsr_corner_test;
  int next_node;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
    next_node = 900;
  endfunction

  // Write with its access phase in exactly this cycle
  task write_at(longint access_cycle, bit [11:0] addr, bit [31:0] data);
    env.wait_until(access_cycle - 1);
    env.host.write(addr, data);
    if (env.host.last_access != access_cycle)
      error($sformatf(
            "write of 0x%03h meant for cycle %0d came in cycle %0d",
            addr,
            access_cycle,
            env.host.last_access
            ));
  endtask

  function bit [31:0] options(bit untagged_deliver);
    return {27'h0, untagged_deliver, 4'h0};
  endfunction

  // End verdict SeqNr worked by hand
  function void expect_seq(string what, int port, dmp_hsr_tap_job job, bit [15:0] seq);
    corner_end_seen_t seen;
    hand_checks++;
    if (!end_of(port, job, seen)) hand_fail($sformatf("%s: no end verdict", what));
    else if (seen.seq != seq)
      hand_fail($sformatf("%s: end verdict SeqNr 0x%04h, expected 0x%04h", what, seen.seq, seq));
  endfunction

  // Untagged frame on a ring port, with an OPTIONS write offset cycles from its end slot
  task untagged_write(int port, int offset, bit old_value);
    dmp_hsr_kind_e kind = port == PORT_A ? KIND_A_END : KIND_B_END;
    bit new_value = !old_value;
    bit taken = offset <= 1 ? new_value : old_value;
    string what = $sformatf(
        "untagged frame on %s, UNTAGGED_DELIVER %0d to %0d at slot %s%0d",
        port == PORT_A ? "A" : "B",
        old_value,
        new_value,
        offset < 0 ? "- " : "+ ",
        offset < 0 ? -offset : offset
    );
    dmp_hsr_tap_job job;
    longint tlast;
    longint slot;

    env.host.write(REG_OPTIONS, options(old_value));
    tlast = env.cycle() + 60;
    job   = env.send_tlast_at(port, plain(node(next_node++)), tlast);
    slot  = slot_for(kind, tlast);
    write_at(slot + offset, REG_OPTIONS, options(new_value));
    env.wait_verdicts();
    if (job.tlast_cycle != tlast)
      error($sformatf("%s: tap_tlast in cycle %0d, meant for %0d", what, job.tlast_cycle, tlast));

    // The option as it stands two cycles after the slot
    expect_end_edit(what, port, job, {taken, 2'b00}, EDIT_NONE, REASON_UNTAGGED);
    expect_seq(what, port, job, 16'h0);
  endtask

  task options_timing();
    env.configure(1'b0);
    for (int port = PORT_A; port <= PORT_B; port++) begin
      for (int offset = -1; offset <= 2; offset++) begin
        untagged_write(port, offset, 1'b0);
        untagged_write(port, offset, 1'b1);
      end
      progress(
          $sformatf(
          "UNTAGGED_DELIVER written from slot - 1 to slot + 2 on %s", port == PORT_A ? "A" : "B"));
    end
    env.host.write(REG_OPTIONS, options(1'b0));
  endtask

  task body();
    options_timing();
    env.read_counters();
    env.check_table(16);
  endtask
endclass
