// Reset values, access types and pslverr of every register

class tc_top_registers extends dmp_tc_top_test;
  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Reset values as the register table gives them
  function bit [31:0] reset_value(bit [11:0] address);
    case (address)
      REG_ID: return 32'h5443_0100;
      REG_CTRL: return 32'h4;
      REG_MAX_RESIDENCE: return 32'd10_000_000;
      REG_TOD_STEP_MIN: return 32'd10;
      REG_TOD_STEP_MAX: return 32'd15;
      REG_RX_CAPTURE_MASK: return 32'hC;
      REG_CAPTURE_THRESHOLD: return 32'd1;
      default: return 32'h0;
    endcase
  endfunction

  // Bits that a read-write register keeps
  function bit [31:0] writable_bits(bit [11:0] address);
    if (address >= REG_PORT_BASE) return 32'hFFFF_FFFF;
    case (address)
      REG_CTRL: return 32'h7;
      REG_DOMAIN: return 32'h1FF;
      REG_MAX_RESIDENCE: return 32'h7FFF_FFFF;
      REG_TOD_STEP_MIN, REG_TOD_STEP_MAX: return 32'hFFFF_FFFF;
      REG_RX_CAPTURE_MASK: return 32'hF;
      REG_INT_MASK: return 32'h3F;
      REG_CAPTURE_THRESHOLD: return 32'h7FF;
      default: return 32'h0;
    endcase
  endfunction

  task body();
    bit [31:0] data;
    bit [31:0] pattern;
    bit error;
    int checked = 0;
    int errors_before;
    longint first_cycle;
    bit [11:0] outside[] = '{12'h401, 12'h402, 12'h403, 12'h106, 12'h800, 12'hFFC};

    env.reset(8, first_cycle);
    env.wait_ready();

    // Reset values and read errors over the whole map
    progress("reset values");
    for (int address = 0; address < 12'h400; address += 4) begin
      dmp_tc_access_e access = register_access(12'(address));
      host_read(12'(address), data, access == ACCESS_NONE);
      if (access != ACCESS_NONE && access != ACCESS_WO && data != reset_value(12'(address)))
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "register 0x%03h resets to 0x%08h, the table has 0x%08h",
                             address,
                             data,
                             reset_value(
                                 12'(address)
                             )
                             ));
      checked++;
    end
    foreach (outside[i]) begin
      host_read(outside[i], data, 1'b1);
      env.host.write(outside[i], 32'hFFFF_FFFF, 1'b1);
      checked++;
    end

    // Read-write registers keep their bits; others reject writes or ignore them
    progress("access types");
    for (int address = 0; address < 12'h300; address += 4) begin
      dmp_tc_access_e access = register_access(12'(address));
      if (access == ACCESS_NONE || address == REG_COMMAND || address == REG_INT_STATUS) continue;
      pattern = $urandom;
      env.host.write(12'(address), pattern, access == ACCESS_RO);
      host_read(12'(address), data, 1'b0);
      if (access == ACCESS_RW && data != (pattern & writable_bits(12'(address))))
        dmp_tc_report::error(
            env.cycle(), $sformatf(
            "register 0x%03h reads 0x%08h after writing 0x%08h", address, data, pattern));
      if (access == ACCESS_RO && address != REG_TOD_EPOCH && address != REG_TOD_STEP_COUNT &&
          data != reset_value(
              12'(address)
          ))
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "read-only register 0x%03h changed to 0x%08h", address, data));

      // A write with a partial strobe changes nothing
      if (access == ACCESS_RW) begin
        env.host.access(1'b1, 12'(address), ~pattern, 4'($urandom_range(0, 14)), data, error);
        if (!error)
          dmp_tc_report::error(env.cycle(), $sformatf(
                               "partial strobe write to 0x%03h accepted", address));
        host_read(12'(address), data, 1'b0);
        if (data != (pattern & writable_bits(12'(address))))
          dmp_tc_report::error(env.cycle(), $sformatf("partial strobe write changed 0x%03h", address
                               ));
      end
      checked++;
    end

    // Write-only command reads 0, status clears by writing one
    host_read(REG_COMMAND, data, 1'b0);
    if (data != 0) dmp_tc_report::error(env.cycle(), "COMMAND does not read 0");
    env.host.write(REG_TOD_STEP_MIN, 32'd10);
    env.host.write(REG_TOD_STEP_MAX, 32'd15);
    env.host.write(REG_INT_MASK, 32'h3F);
    env.tod.step_at(env.cycle() + 5, 1000);
    env.wait_cycles(20);
    host_read(REG_INT_STATUS, data, 1'b0);
    if (!data[INT_TOD_STEP])
      dmp_tc_report::error(env.cycle(), "INT_STATUS.TOD_STEP not set by a step");
    host_read(REG_TOD_STEP_COUNT, data, 1'b0);
    host_read(REG_TOD_EPOCH, data, 1'b0);
    env.host.write(REG_INT_STATUS, 32'h3F);
    env.wait_cycles(3);
    host_read(REG_INT_STATUS, data, 1'b0);
    if (data[INT_TOD_STEP]) dmp_tc_report::error(env.cycle(), "INT_STATUS.TOD_STEP not cleared");
    env.host.write(REG_COMMAND, 32'h1);
    env.wait_cycles(3);
    host_read(REG_TOD_STEP_COUNT, data, 1'b0);
    if (data != 0) dmp_tc_report::error(env.cycle(), "CLEAR_COUNTERS left TOD_STEP_COUNT");

    // A pop of an empty queue and a threshold of 0 do nothing
    env.host.write(REG_COMMAND, 32'h2);
    env.host.write(REG_CAPTURE_THRESHOLD, 32'h0);
    host_read(REG_CAPTURE_LEVEL, data, 1'b0);
    host_read(REG_INT_STATUS, data, 1'b0);
    env.wait_cycles(10);
    measure($sformatf("tc_registers_checked=%0d reads=%0d", checked, env.model.reads_checked));
  endtask

  task host_read(bit [11:0] address, output bit [31:0] data, input bit expect_error);
    env.host.read(address, data, expect_error);
  endtask
endclass
