// Register access rules

class hsr_top_registers extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task wait_status_clear(int bit_index);
    bit [31:0] status;
    int polls = 0;
    do begin
      env.wait_cycles(16);
      env.host.read(REG_STATUS, status);
      polls++;
    end while (status[bit_index] && polls < 100);
  endtask

  task body();
    bit [31:0] data;
    bit [11:0] unlisted[] = '{12'h028, 12'h03C, 12'h090, 12'h0FC, 12'h15C, 12'h200, 12'hFFC};
    bit [11:0] read_only[] = '{REG_ID, REG_STATUS, REG_TABLE_DATA, 12'h08C, REG_COUNTERS, 12'h158};
    bit [15:0] seq;
    dmp_hsr_model_octets_t octets;

    // Access in the first cycle after reset, and table commands before ready
    env.reset(6);
    env.host.read(REG_ID, data);
    progress($sformatf("first access after reset done, ID 0x%08h", data));
    env.host.write(REG_TABLE_CMD, 32'h0001_0005, 1);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000, 1);
    env.host.read(REG_STATUS, data);
    env.wait_ready();

    // Reset values
    for (bit [11:0] offset = 12'h000; offset <= REG_COUNT_CLEAR; offset += 4)
      env.host.read(offset, data);
    for (int c = 0; c < NUM_COUNTERS; c++) env.host.read(REG_COUNTERS + 12'(4 * c), data);
    progress("reset values read");

    // Offsets that answer with an error
    foreach (unlisted[i]) begin
      env.host.read(unlisted[i], data, 1);
      env.host.write(unlisted[i], 32'hFFFF_FFFF, 1);
    end
    for (int offset = 1; offset < 4; offset++) begin
      env.host.read(REG_CTRL + 12'(offset), data, 1);
      env.host.write(REG_OPTIONS + 12'(offset), 32'h1, 1);
    end
    foreach (read_only[i]) env.host.write(read_only[i], 32'h5A5A_5A5A, 1);
    env.host.write(REG_OPTIONS, 32'h17, 1, 4'h1);
    env.host.write(REG_OPTIONS, 32'h17, 1, 4'h7);
    env.host.read(REG_OPTIONS, data);
    env.host.read(REG_ID, data);
    progress("unlisted, misaligned, read-only and partial-strobe accesses refused");

    // Read-write fields
    env.host.write(REG_OPTIONS, 32'h0000_0017);
    env.host.read(REG_OPTIONS, data);
    env.host.write(REG_OPTIONS, 32'h0000_0005);
    env.host.read(REG_OPTIONS, data);
    env.host.write(REG_IRQ_ENABLE, 32'hF);
    env.host.read(REG_IRQ_ENABLE, data);
    env.host.write(REG_IRQ_ENABLE, 32'h0);

    // Write every reserved bit, read back zeros
    env.host.write(REG_OPTIONS, 32'hFFFF_FFEA);
    env.host.read(REG_OPTIONS, data);
    env.host.write(REG_IRQ_ENABLE, 32'hFFFF_FFF0);
    env.host.read(REG_IRQ_ENABLE, data);
    env.host.write(REG_CTRL, 32'hFFFF_FFF4);
    env.host.read(REG_CTRL, data);
    env.host.write(REG_SEQ_COUNTER, 32'hFFFF_0005);
    env.wait_cycles(16);
    env.host.read(REG_SEQ_COUNTER, data);
    env.host.write(REG_IRQ_STATUS, 32'hFFFF_FFF0);
    env.host.read(REG_IRQ_STATUS, data);
    env.host.read(REG_COUNT_CLEAR, data);
    env.host.write(REG_OPTIONS, 32'h0);
    env.host.write(REG_CTRL, 32'h4);
    progress("reserved bits ignored on a write and read as 0");

    // CTRL interlocks
    env.write_ctrl(1'b1);
    env.host.read(REG_CTRL, data);
    env.write_ctrl(1'b1, 1'b1, 1'b1, 1'b0, 1);
    env.write_ctrl(1'b1, 1'b0, 1'b0, 1'b0, 1);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b1, 1);
    env.write_ctrl(1'b0, 1'b1, 1'b1, 1'b0, 1);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b0);
    env.host.read(REG_CTRL, data);
    env.write_ctrl(1'b0, 1'b0, 1'b1, 1'b0);
    env.write_ctrl(1'b0, 1'b1, 1'b0, 1'b1);
    env.host.read(REG_CTRL, data);
    env.write_ctrl(1'b1, 1'b1, 1'b0, 1'b1);
    env.write_ctrl(1'b0, 1'b1, 1'b0, 1'b1);
    env.write_ctrl(1'b0, 1'b0, 1'b1, 1'b0);
    progress("CTRL interlocks checked");

    // FORGET_TIME limits
    env.host.write(REG_FORGET_TIME, 32'h0000_7FFF);
    env.host.read(REG_FORGET_TIME, data);
    env.host.write(REG_FORGET_TIME, 32'h0000_8000, 1);
    env.host.write(REG_FORGET_TIME, 32'h8000_0001, 1);
    env.host.read(REG_FORGET_TIME, data);
    env.host.write(REG_FORGET_TIME, 32'h0);
    env.host.read(REG_FORGET_TIME, data);
    env.host.write(REG_FORGET_TIME, 32'(FORGET_TIME_RESET));
    progress("FORGET_TIME limits checked");

    // SEQ_COUNTER: locked while enabled, rolls over from its largest value
    env.write_ctrl(1'b1);
    env.host.write(REG_SEQ_COUNTER, 32'h1234, 1);
    env.write_ctrl(1'b0);
    env.host.write(REG_SEQ_COUNTER, 32'h0000_FFFF);
    env.wait_cycles(16);
    env.host.read(REG_SEQ_COUNTER, data);
    env.write_ctrl(1'b1);
    for (int i = 0; i < 3; i++) void'(env.send(PORT_I, interlink(node(50), 70)));
    env.wait_verdicts();
    read_seq_counter(seq);
    progress($sformatf("SEQ_COUNTER rolled over to %04h", seq));

    // Table commands: exactly one of READ and FLUSH, READ and FLUSH while busy
    env.host.write(REG_TABLE_CMD, 32'h0000_0001, 1);
    env.host.write(REG_TABLE_CMD, 32'h0003_0001, 1);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000, 1);
    env.host.write(REG_TABLE_CMD, 32'hF0F1_FC03);
    env.host.write(REG_TABLE_CMD, 32'h0001_0004, -1);
    wait_status_clear(2);
    env.host.read(REG_TABLE_CMD, data);
    env.host.read(REG_IRQ_STATUS, data);
    env.host.write(REG_IRQ_ENABLE, 32'h8);
    env.wait_cycles(4);
    env.host.write(REG_IRQ_STATUS, 32'h8);
    env.host.read(REG_IRQ_STATUS, data);
    env.read_bucket(3);
    progress("table reads checked");

    // Flush with its interlocks, first refused while a read runs
    env.write_ctrl(1'b0);
    env.wait_cycles(30);
    env.wait_until(env.slot_of(KIND_MAINT, env.cycle() + 1) + 1);
    env.host.write(REG_TABLE_CMD, 32'h0001_0009);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000, 1);
    wait_status_clear(2);
    progress("flush refused while a read runs");
    env.host.write(REG_IRQ_ENABLE, 32'h4);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000);
    env.host.read(REG_STATUS, data);
    env.write_ctrl(1'b1, 1'b0, 1'b1, 1'b0, 1);
    env.host.write(REG_TABLE_CMD, 32'h0002_0000, 1);
    env.host.write(REG_TABLE_CMD, 32'h0001_0000, 1);
    env.host.read(REG_CTRL, data);
    wait_status_clear(1);
    env.wait_cycles(40);
    env.host.read(REG_IRQ_STATUS, data);
    env.host.write(REG_IRQ_STATUS, 32'hF);
    env.host.read(REG_IRQ_STATUS, data);
    env.write_ctrl(1'b1);
    for (int b = 0; b < 4; b++) env.read_bucket(int'(dmp_hsr_bucket(node(50), 16'(16'hFFFF + b))));
    progress("flush and its interlocks checked");

    // Counter clear
    env.read_counters();
    env.host.write(REG_COUNT_CLEAR, 32'h1);
    env.host.read(REG_COUNT_CLEAR, data);
    env.read_counters();
    env.host.write(REG_IRQ_ENABLE, 32'h0);
    progress("counters cleared");
  endtask
endclass
