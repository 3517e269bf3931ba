// APB4 host

class dmp_tc_host;
  virtual dmp_tc_tb_if vif;
  bit bus_locked;
  int accesses;
  int errors_seen;

  function new(virtual dmp_tc_tb_if vif);
    this.vif = vif;
  endfunction

  task sync();
    if ($time % 12500 != 0) @(negedge vif.clk);
  endtask

  task lock();
    sync();
    while (bus_locked) @(negedge vif.clk);
    bus_locked = 1'b1;
  endtask

  function void idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'($urandom);
    vif.paddr = 12'($urandom);
    vif.pwdata = $urandom;
    vif.pstrb = 4'($urandom);
    vif.pprot = 3'($urandom);
  endfunction

  // Setup in this cycle, access from the next until pready
  task access (bit write, bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
               output bit [31:0] read_data, output bit error);
    int waited = 0;
    lock();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = address;
    vif.pwdata = write ? data : $urandom;
    vif.pstrb = strobe;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.sample.pready) break;
      waited++;
      if (waited > 5000) begin
        dmp_tc_report::error(vif.cycle, $sformatf("APB access to 0x%03h never completed", address));
        break;
      end
    end
    read_data = vif.sample.prdata;
    error = vif.sample.pslverr;
    errors_seen += error;
    accesses++;
    idle_bus();
    bus_locked = 1'b0;
  endtask

  // Access whose access phase falls in the given cycle
  task access_at(longint cycle, bit write, bit [11:0] address, bit [31:0] data,
                 output bit [31:0] read_data, output bit error);
    lock();
    bus_locked = 1'b0;
    while (vif.cycle < cycle - 1) @(negedge vif.clk);
    access (write, address, data, 4'hF, read_data, error);
  endtask

  task write(bit [11:0] address, bit [31:0] data, bit expect_error = 1'b0);
    bit [31:0] ignored;
    bit error;
    access (1'b1, address, data, 4'hF, ignored, error);
    if (error != expect_error)
      dmp_tc_report::error(vif.cycle, $sformatf("write to 0x%03h gave pslverr %0d", address, error
                           ));
  endtask

  task read(bit [11:0] address, output bit [31:0] data, input bit expect_error = 1'b0);
    bit error;
    access (1'b0, address, 32'h0, 4'h0, data, error);
    if (error != expect_error)
      dmp_tc_report::error(vif.cycle, $sformatf("read of 0x%03h gave pslverr %0d", address, error));
  endtask

  // Oldest capture record, popped; valid clear when the queue is empty
  task pop_record(output bit valid, output dmp_tc_record_t record);
    bit [31:0] word[4];
    read(REG_CAPTURE_WORD3, word[3]);
    valid  = word[3][31];
    record = '0;
    if (!valid) return;
    read(REG_CAPTURE_WORD0, word[0]);
    read(REG_CAPTURE_WORD1, word[1]);
    read(REG_CAPTURE_WORD2, word[2]);
    write(REG_COMMAND, 32'h1 << COMMAND_CAPTURE_POP);
    record.direction = dmp_tc_direction_e'(word[3][7]);
    record.port = word[3][6:4];
    record.message_type = word[3][3:0];
    record.host_tag = word[2][31:24];
    record.domain = word[2][23:16];
    record.sequence_id = word[2][15:0];
    record.wire_time = {word[1], word[0]};
  endtask
endclass
