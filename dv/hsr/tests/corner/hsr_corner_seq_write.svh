// SEQ_COUNTER writes taken in the next maintenance slot, with or without a host read there

class hsr_corner_seq_write extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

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

  function void expect_seq(string what, dmp_hsr_tap_job job, bit [15:0] seq);
    corner_end_seen_t seen;
    hand_checks++;
    if (!end_of(PORT_I, job, seen)) hand_fail({what, ": no end verdict"});
    else if (seen.edit != EDIT_ADD || seen.seq != seq)
      hand_fail($sformatf(
                "%s: edit %0d seq %04h, expected edit 2 seq %04h", what, seen.edit, seen.seq, seq));
  endfunction

  // Write the counter relative to maintenance slot m, enable, and send frames from I whose
  // end tokens come 2 cycles before the next maintenance slot and after it
  task run_case(string what, bit host_read, int write_offset, bit [15:0] value,
                int second_write_offset = 1000, bit [15:0] second_value = 16'h0);
    longint slot;
    bit [15:0] previous;
    bit [15:0] taken;
    dmp_hsr_tap_job first;
    dmp_hsr_tap_job second;
    int enable_offset = write_offset + 2;
    if (second_write_offset != 1000 && second_write_offset + 2 > enable_offset)
      enable_offset = second_write_offset + 2;

    env.disable_engine();
    env.wait_cycles(40);
    read_seq_counter(previous);
    slot   = env.slot_of(KIND_MAINT, env.cycle() + 40);

    // End token of I in slot m + 10, then one in a later period
    first  = env.send_tlast_at(PORT_I, interlink(node(500)), slot + 10 - SLOT_LEAD);
    second = env.send_tlast_at(PORT_I, interlink(node(501)), slot + 40);
    if (host_read) write_at(slot - 8, REG_TABLE_CMD, 32'h0001_0000 | 32'(value[9:0]));
    write_at(slot + write_offset, REG_SEQ_COUNTER, 32'(value));
    if (second_write_offset != 1000)
      write_at(slot + second_write_offset, REG_SEQ_COUNTER, 32'(second_value));
    write_at(slot + enable_offset, REG_CTRL, 32'h5);
    env.wait_verdicts();

    // A write before slot m is taken there, a later one in slot m + 12
    taken = second_write_offset != 1000 ? second_value : value;
    if (write_offset < 0) begin
      expect_seq({what, ", first frame"}, first, taken);
      expect_seq({what, ", second frame"}, second, taken + 16'h1);
    end else begin
      expect_seq({what, ", first frame"}, first, previous);
      expect_seq({what, ", second frame"}, second, taken);
    end
    progress($sformatf("%s checked", what));
  endtask

  task body();
    env.configure(1'b0);
    run_case("write with a host read in the slot", 1'b1, -6, 16'h1357);
    run_case("write one cycle before the slot", 1'b0, -1, 16'h2468);
    run_case("write one cycle before the slot with a host read", 1'b1, -1, 16'h3579);
    run_case("two writes before one slot", 1'b0, -6, 16'h0AAA, -3, 16'h0BBB);
    run_case("write one cycle after the slot", 1'b0, 1, 16'h4680);
    run_case("write one cycle after a slot with a host read", 1'b1, 1, 16'hFFFF);
    env.read_counters();
  endtask
endclass
