// Accesses with pslverr change nothing, and the corner cases of the access rules

class tc_top_register_errors extends dmp_tc_top_test;
  bit [11:0] watched[$];
  bit [31:0] snapshot[bit [11:0]];
  int error_accesses;
  int snapshots;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // Every register a read can show, globals and all port blocks
  function void list_watched();
    bit [11:0] globals[] = '{
        REG_ID,
        REG_CTRL,
        REG_DOMAIN,
        REG_MAX_RESIDENCE,
        REG_TOD_STEP_MIN,
        REG_TOD_STEP_MAX,
        REG_TOD_STEP_COUNT,
        REG_TOD_EPOCH,
        REG_RX_CAPTURE_MASK,
        REG_INT_STATUS,
        REG_INT_MASK,
        REG_CAPTURE_LEVEL,
        REG_CAPTURE_THRESHOLD,
        REG_CAPTURE_DROP_COUNT,
        REG_CAPTURE_WORD0,
        REG_CAPTURE_WORD1,
        REG_CAPTURE_WORD2,
        REG_CAPTURE_WORD3
    };
    watched.delete();
    foreach (globals[i]) watched.push_back(globals[i]);
    for (int p = 0; p < NUM_PORTS; p++)
    for (int offset = 0; offset <= REG_PORT_CNT_DAMAGED; offset += 4)
    if (register_access(port_register(p, offset)) != ACCESS_NONE)
      watched.push_back(port_register(p, offset));
  endfunction

  function bit [11:0] port_register(int p, int offset);
    return REG_PORT_BASE + REG_PORT_STRIDE * 12'(p) + 12'(offset);
  endfunction

  // Read every watched register; compare with the last snapshot when asked
  task take_snapshot(bit compare, string after);
    bit [31:0] data;
    snapshots++;
    foreach (watched[i]) begin
      env.host.read(watched[i], data);
      if (compare && snapshot[watched[i]] != data)
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "register 0x%03h changed from 0x%08h to 0x%08h after %s",
                             watched[i],
                             snapshot[watched[i]],
                             data,
                             after
                             ));
      snapshot[watched[i]] = data;
    end
  endtask

  // One access that must end with pslverr and change nothing
  task refused(bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe, string what);
    bit [31:0] read_data;
    bit error;
    env.host.access(write, address, data, strobe, read_data, error);
    error_accesses++;
    if (!error)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "%s at 0x%03h with pstrb %h completed without pslverr", what, address, strobe));
    if (write) take_snapshot(1'b1, $sformatf("%s at 0x%03h", what, address));
  endtask

  // Counters, records and every sticky status bit made nonzero
  task make_state();
    bit [1:0] epoch;
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.switcher.drop_errored = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmp_tc_frame  bad = message(MSG_SYNC, sequence_of(p, MSG_SYNC));
      dmp_tc_packet packet;
      bad.fcs_corrupt = 1'b1;
      grandmaster(p, 1'b0, only(other_port(p)));
      peer_request(p, '0);
      packet = env.send(p, bad.octets(), only(other_port(p)), "Sync with a bad FCS");
      void'(env.send(p, plain(80).octets(), only(other_port(p)), "plain"));
    end
    env.drain();
    env.read_epoch(epoch);
    for (int p = 0; p < NUM_PORTS; p++)
      void'(env.send_host(
          p,
          message(
              MSG_DELAY_REQ, 16'(p)
          ).octets(),
          1'b1,
          1'b1,
          48'h0,
          epoch,
          1'b0,
          -1.0,
          0,
          "host frame with an invalid stamp"
      ));
    env.drain();
    env.tod.step_at(env.cycle() + 2, 5_000);
    env.wait_cycles(10);

    // Fill the capture queue past its depth for CAPTURE_DROP
    for (int i = 0; i < CAPTURE_DEPTH / NUM_PORTS + 4; i++)
      for (int p = 0; p < NUM_PORTS; p++)
        void'(env.send(
            p,
            message(
                MSG_PDELAY_REQ, sequence_of(p, MSG_PDELAY_REQ)
            ).octets(),
            '0,
            "Pdelay_Req for the queue"
        ));
    env.drain();
  endtask

  // Read-write registers set away from their reset values; steps stay 12 and 13 ns apart
  task write_patterns();
    env.host.write(REG_DOMAIN, 32'h1A5);
    env.host.write(REG_MAX_RESIDENCE, 32'h1234_5678);
    env.host.write(REG_TOD_STEP_MIN, 32'd11);
    env.host.write(REG_TOD_STEP_MAX, 32'h0000_0F0E);
    env.host.write(REG_RX_CAPTURE_MASK, 32'h5);
    env.host.write(REG_INT_MASK, 32'h2A);
    env.host.write(REG_CAPTURE_THRESHOLD, 32'h3FF);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.host.write(port_register(p, REG_PORT_RX_LATENCY), 32'h0100_0000 | 32'(p));
      env.host.write(port_register(p, REG_PORT_TX_LATENCY), 32'h0200_0000 | 32'(p) << 4);
      env.host.write(port_register(p, REG_PORT_LINK_DELAY), 32'h8000_0000 | 32'(p) << 8);
    end
  endtask

  task body();
    bit [11:0] read_only[$];
    bit [11:0] writable[$];
    bit [31:0] data;
    bit [31:0] level_before;
    bit error;
    longint first_cycle;
    dmp_tc_tx_job fragment;

    // A fragment without a start bit in the first cycle after reset, for RESET_DROP
    env.reset(8, first_cycle);
    fragment = env.send_host(
        0,
        plain(
            40
        ).octets(),
        1'b0,
        1'b0,
        48'h0,
        2'd0,
        1'b1,
        -1.0,
        first_cycle,
        "fragment after reset"
    );
    fragment.sideband.start = 1'b0;
    env.wait_ready();
    env.configure();
    list_watched();

    progress("counters, records and status bits made nonzero");
    make_state();
    write_patterns();
    take_snapshot(1'b0, "");
    progress($sformatf(
             "snapshot of %0d registers, INT_STATUS 0x%02h, CAPTURE_LEVEL %0d",
             watched.size(),
             snapshot[REG_INT_STATUS],
             snapshot[REG_CAPTURE_LEVEL]
             ));
    if (snapshot[REG_INT_STATUS][5:1] != 5'h1F)
      dmp_tc_report::error(
          env.cycle(), $sformatf(
          "INT_STATUS 0x%02h, every sticky bit expected set", snapshot[REG_INT_STATUS]));

    foreach (watched[i]) begin
      dmp_tc_access_e access = register_access(watched[i]);
      if (access == ACCESS_RO) read_only.push_back(watched[i]);
      else writable.push_back(watched[i]);
    end
    writable.push_back(REG_COMMAND);

    progress($sformatf("writes to %0d read-only registers", read_only.size()));
    foreach (read_only[i]) begin
      refused(1'b1, read_only[i], 32'hFFFF_FFFF, 4'hF, "write to a read-only register");
      refused(1'b1, read_only[i], 32'h0, 4'hF, "write of 0 to a read-only register");
    end

    progress($sformatf("partial strobes on %0d writable registers", writable.size()));
    foreach (writable[i])
      for (int strobe = 0; strobe < 15; strobe += 1 + i % 3)
        refused(1'b1, writable[i], writable[i] == REG_COMMAND ? 32'h3 : ~snapshot[writable[i]],
                4'(strobe), "partial strobe write");

    progress("misaligned writes next to every writable register");
    foreach (writable[i])
      for (int low = 1; low < 4; low++)
        refused(1'b1, writable[i] | 12'(low),
                writable[i] == REG_COMMAND ? 32'h3 : ~snapshot[writable[i]], 4'hF,
                "misaligned write");

    // Offsets the table does not list, and the 12-bit space beyond the port blocks, where
    // an address decode that drops a bit would alias a register
    progress("writes to unlisted offsets and aliases");
    refused(1'b1, 12'h03C, 32'h3, 4'hF, "write to an unlisted offset");
    for (int address = 12'h050; address < 12'h100; address += 12'h04)
      if (address % 16 == 0 || address == 12'h078)
        refused(1'b1, 12'(address), 32'hFFFF_FFFF, 4'hF, "write to an unlisted offset");
    for (int p = 0; p < NUM_PORTS; p += 3) begin
      refused(1'b1, port_register(p, 12'h0C), 32'hFFFF_FFFF, 4'hF, "write to an unlisted offset");
      for (int offset = 12'h24; offset < 12'h40; offset += 4)
      refused(1'b1, port_register(p, offset), 32'hFFFF_FFFF, 4'hF, "write to an unlisted offset");
    end
    foreach (writable[i])
      for (int alias_bit = 8; alias_bit < 12; alias_bit++) begin
        bit [11:0] address = writable[i] ^ (12'h1 << alias_bit);
        if (register_access(address) == ACCESS_NONE)
          refused(1'b1, address, writable[i] == REG_COMMAND ? 32'h3 : ~snapshot[writable[i]], 4'hF,
                  "write to an alias");
      end
    for (int address = 12'h300; address < 32'h1000; address += 32'h0F4)
      refused(1'b1, 12'(address) & 12'hFFC, 32'hFFFF_FFFF, 4'hF, "write beyond the port blocks");

    progress("reads with pslverr, and reads with any strobe");
    refused(1'b0, 12'h03C, 32'h0, 4'h0, "read of an unlisted offset");
    refused(1'b0, REG_CAPTURE_WORD3 | 12'h2, 32'h0, 4'h0, "misaligned read");
    refused(1'b0, 12'hC4C, 32'h0, 4'h0, "read of an alias");
    foreach (watched[i]) begin
      env.host.access(1'b0, watched[i], 32'h0, 4'($urandom_range(1, 15)), data, error);
      if (error)
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "read of 0x%03h with a strobe gave pslverr", watched[i]));
      else if (data != snapshot[watched[i]])
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "read of 0x%03h with a strobe gave 0x%08h, not 0x%08h",
                             watched[i],
                             data,
                             snapshot[watched[i]]
                             ));
    end
    take_snapshot(1'b1, "reads");

    // COMMAND reads 0; a write of 1 to CAPTURE_LEVEL and the unused bits of INT_STATUS
    // changes nothing
    progress("COMMAND read, INT_STATUS bits without a sticky bit");
    env.host.read(REG_COMMAND, data);
    if (data != 0) dmp_tc_report::error(env.cycle(), $sformatf("COMMAND reads 0x%08h", data));
    env.host.write(REG_INT_STATUS, 32'hFFFF_FFC1);
    take_snapshot(1'b1, "a write of 1 to INT_STATUS bits 0 and 31:6");

    // Each sticky bit clears alone
    for (int i = 1; i < INT_W; i++) begin
      env.host.write(REG_INT_STATUS, 32'h1 << i);
      env.host.read(REG_INT_STATUS, data);
      snapshot[REG_INT_STATUS][i] = 1'b0;
      if (data != snapshot[REG_INT_STATUS])
        dmp_tc_report::error(env.cycle(), $sformatf(
                             "INT_STATUS 0x%02h after clearing bit %0d, expected 0x%02h",
                             data,
                             i,
                             snapshot[REG_INT_STATUS]
                             ));
    end

    // Both command bits in one write: counters cleared and one record popped
    progress("CLEAR_COUNTERS and CAPTURE_POP in one write");
    level_before = snapshot[REG_CAPTURE_LEVEL];
    env.host.write(REG_COMMAND, 32'h3);
    env.wait_cycles(2);
    env.host.read(REG_CAPTURE_LEVEL, data);
    if (data != level_before - 1)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "CAPTURE_LEVEL %0d after a pop from %0d", data, level_before));
    env.host.read(REG_TOD_STEP_COUNT, data);
    if (data != 0) dmp_tc_report::error(env.cycle(), "TOD_STEP_COUNT not cleared");
    env.host.read(REG_CAPTURE_DROP_COUNT, data);
    if (data != 0) dmp_tc_report::error(env.cycle(), "CAPTURE_DROP_COUNT not cleared");
    for (int p = 0; p < NUM_PORTS; p++)
      for (int offset = REG_PORT_CNT_CORRECTED; offset <= REG_PORT_CNT_DAMAGED; offset += 4) begin
        env.host.read(port_register(p, offset), data);
        if (data != 0)
          dmp_tc_report::error(
              env.cycle(), $sformatf(
              "counter 0x%03h reads %0d after CLEAR_COUNTERS", port_register(p, offset), data));
      end

    env.read_records();
    wrap_up();
    measure($sformatf(
            "tc_register_errors_refused=%0d snapshots=%0d reads=%0d",
            error_accesses,
            snapshots,
            env.model.reads_checked
            ));
  endtask
endclass
