// CTRL writes in the cycle before, of and after the beat that starts a verdict

class hsr_corner_config_edge extends dmp_hsr_corner_test;
  typedef enum int {
    END_ENABLE_OFF,
    END_ENABLE_ON,
    HEAD_ENABLE_OFF,
    HEAD_ENABLE_ON,
    HEAD_CUT_THROUGH_OFF,
    HEAD_MODE_PRP,
    END_MODE_PRP,
    PRP_END_ENABLE_ON
  } change_e;

  int next_node;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
    next_node = 700;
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

  // CTRL value from its fields
  function bit [31:0] ctrl(bit enable, bit prp, bit cut_through);
    return {29'h0, cut_through, prp, enable};
  endfunction

  task run_change(change_e change, int offset);
    bit [47:0] source = node(next_node++);
    bit [15:0] seq = 16'($urandom);
    bit start_prp = change == PRP_END_ENABLE_ON;
    bit start_enable = change inside {END_ENABLE_OFF, HEAD_ENABLE_OFF};
    bit head_change = change inside {HEAD_ENABLE_OFF, HEAD_ENABLE_ON, HEAD_CUT_THROUGH_OFF,
                                     HEAD_MODE_PRP};
    bit [31:0] after;
    dmp_hsr_tap_job job;
    longint beat;
    bit early = offset < 0;
    string what = $sformatf("%s write %0d cycles from the beat", change.name(), offset);

    // Starting configuration
    env.write_ctrl(1'b0, start_prp, 1'b1);
    if (start_enable) env.write_ctrl(1'b1, start_prp, 1'b1);
    case (change)
      END_ENABLE_OFF, HEAD_ENABLE_OFF: after = ctrl(1'b0, 1'b0, 1'b1);
      END_ENABLE_ON, HEAD_ENABLE_ON: after = ctrl(1'b1, 1'b0, 1'b1);
      HEAD_CUT_THROUGH_OFF: after = ctrl(1'b0, 1'b0, 1'b0);
      HEAD_MODE_PRP, END_MODE_PRP: after = ctrl(1'b0, 1'b1, 1'b1);
      default: after = ctrl(1'b1, 1'b1, 1'b1);
    endcase

    // One frame on A, and the write next to its SeqNr beat or its tap_tlast beat
    job = env.send_at(PORT_A, start_prp ? prp(source, seq, LAN_ID_A) : hsr(source, seq),
                      env.cycle() + 20);
    beat = head_change ? env.cycle() + 20 + job.seq_beat() : env.cycle() + 20 + job.beats() - 1;
    write_at(beat + offset, REG_CTRL, after);
    env.wait_verdicts();
    if ((head_change ? job.seq_cycle : job.tlast_cycle) != beat)
      error($sformatf(
            "%s: beat in cycle %0d, meant for %0d",
            what,
            head_change ? job.seq_cycle : job.tlast_cycle,
            beat
            ));

    // A write takes effect for beats after its access cycle
    case (change)
      END_ENABLE_OFF: begin
        expect_head(what, PORT_A, job, 1'b1, REASON_ACCEPT);
        expect_end(what, PORT_A, job, early ? 3'b000 : 3'b100,
                   early ? REASON_DISABLED : REASON_ACCEPT);
      end
      END_ENABLE_ON: begin
        expect_head(what, PORT_A, job, 1'b0, REASON_DISABLED);
        expect_end(what, PORT_A, job, early ? 3'b110 : 3'b000,
                   early ? REASON_ACCEPT : REASON_DISABLED);
      end
      HEAD_ENABLE_OFF: begin
        expect_head(what, PORT_A, job, !early, early ? REASON_DISABLED : REASON_ACCEPT);
        expect_end(what, PORT_A, job, 3'b000, REASON_DISABLED);
      end
      HEAD_ENABLE_ON: begin
        expect_head(what, PORT_A, job, early, early ? REASON_ACCEPT : REASON_DISABLED);
        expect_end(what, PORT_A, job, early ? 3'b100 : 3'b110, REASON_ACCEPT);
      end
      HEAD_CUT_THROUGH_OFF, HEAD_MODE_PRP: begin
        if (early) expect_no_head(what, PORT_A, job);
        else expect_head(what, PORT_A, job, 1'b0, REASON_DISABLED);
        expect_end(what, PORT_A, job, 3'b000, REASON_DISABLED);
      end
      END_MODE_PRP: begin
        expect_head(what, PORT_A, job, 1'b0, REASON_DISABLED);
        expect_end(what, PORT_A, job, 3'b000, REASON_DISABLED);
      end
      default: begin
        expect_end(what, PORT_A, job, early ? 3'b100 : 3'b000,
                   early ? REASON_ACCEPT : REASON_DISABLED);
      end
    endcase
    env.disable_engine();
  endtask

  task body();
    env.configure(1'b0);
    for (int c = 0; c <= int'(PRP_END_ENABLE_ON); c++) begin
      change_e change = change_e'(c);
      for (int offset = -1; offset <= 1; offset++) run_change(change, offset);
      progress($sformatf(
               "%s checked with the write one cycle before, in and after the beat", change.name()));
    end
    env.read_counters();
    env.enable_engine();
    env.check_table(32);
  endtask
endclass
