// Flush against ENABLE, with traffic running

class hsr_corner_flush_enable extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  task wait_flush_done();
    bit [31:0] status;
    int polls = 0;
    do begin
      env.wait_cycles(50);
      env.host.read(REG_STATUS, status);
      polls++;
    end while (status[1] && polls < 60);
    hand_checks++;
    if (status[1]) hand_fail("flush still busy after 3,000 cycles");
  endtask

  task body();
    bit [31:0] status;
    bit [31:0] ctrl;
    dmp_hsr_tap_job first;
    dmp_hsr_tap_job second;

    traffic_defaults();
    env.configure(1'b0, 1'b1);
    env.host.write(REG_IRQ_ENABLE, 32'h4);

    // Flush refused while enabled
    env.host.write(REG_TABLE_CMD, 32'h0002_0000, 1);

    // Disable, flush and set ENABLE at once, with traffic running
    fork
      traffic(400);
    join_none
    env.wait_cycles(3000);
    first = env.send(PORT_A, hsr(node(90), 16'h7000, 64, 4'h1), env.cycle() + 2);
    env.wait_cycles(200);
    env.write_ctrl(1'b0);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b0, 1);
    progress("ENABLE = 1 right after the flush command refused");

    // During the flush: ENABLE = 1 refused, ENABLE = 0 and mode changes taken, commands refused
    env.wait_cycles(100);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b0, 1);
    env.write_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 0);
    env.write_ctrl(1'b0, 1'b1, 1'b0, 1'b0, 0);
    env.write_ctrl(1'b0, 1'b0, 1'b1, 1'b0, 0);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000, 1);
    env.host.write(REG_TABLE_CMD, 32'h0001_0005, 1);
    env.host.read(REG_STATUS, status);
    hand_checks++;
    if (!status[1]) hand_fail("STATUS.FLUSH_BUSY low during the flush");
    env.host.read(REG_CTRL, ctrl);
    hand_checks++;
    if (ctrl[0]) hand_fail("ENABLE set by a write refused during the flush");
    env.wait_cycles(400);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b0, 1);
    progress("ENABLE writes during the flush");

    // Enable once the flush is done: the table is empty, so the late copy is new
    wait_flush_done();
    env.host.read(REG_IRQ_STATUS, status);
    hand_checks++;
    if (!status[IRQ_FLUSH_DONE]) hand_fail("IRQ_STATUS.FLUSH_DONE not set after the flush");
    env.write_ctrl(1'b1);
    second = env.send(PORT_B, hsr(node(90), 16'h7000, 64, 4'h0), env.cycle() + 2);
    env.host.write(REG_IRQ_STATUS, 32'h4);
    env.wait_cycles(3000);
    progress("enabled again after the flush");

    // Disable, change the mode, flush and enable in a row, twice, traffic still running
    for (int round = 0; round < 2; round++) begin
      bit prp = round == 0;
      env.write_ctrl(1'b0, !prp);
      env.write_ctrl(1'b0, prp);
      env.host.write(REG_TABLE_CMD, 32'h0002_0000);
      env.write_ctrl(1'b1, prp, 1'b1, 1'b0, 1);
      wait_flush_done();
      env.write_ctrl(1'b1, prp);
      env.wait_cycles(2000);
      progress($sformatf("disabled, switched to %s, flushed and enabled", prp ? "PRP" : "HSR"));
    end
    stop_traffic = 1'b1;
    while (traffic_running) env.wait_cycles(20);
    env.wait_verdicts();
    expect_end("copy after the flush", PORT_B, second, 3'b100, REASON_ACCEPT);

    // SeqNr beat while disabled, tlast after ENABLE = 1: the head verdict is DISABLED, so
    // the end token makes the forward decision and sends the frame to B as well as to I
    env.write_ctrl(1'b0);
    env.wait_cycles(30);
    first = env.send_at(PORT_A, hsr(node(91), 16'h7100, 400, 4'h1), env.cycle() + 10);
    env.wait_cycles(60);
    env.write_ctrl(1'b1);
    env.wait_verdicts();
    expect_head("frame enabled between its SeqNr and its tlast", PORT_A, first, 1'b0,
                REASON_DISABLED);
    expect_end("frame enabled between its SeqNr and its tlast", PORT_A, first, 3'b110,
               REASON_ACCEPT);
    env.require_cover('{"end token forwards after a disabled head token"});
    env.read_counters();
    env.check_table(16);
  endtask
endclass
