// APB4 host

class dmp_hsr_host;
  virtual dmp_hsr_tb_if vif;
  bit bus_locked;
  longint last_access;
  int accesses;
  int errors_seen;

  function new(virtual dmp_hsr_tb_if vif);
    this.vif = vif;
  endfunction

  // Align to a falling edge, where every driver acts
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
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer: setup in the current cycle, access from the next until pready
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit error);
    int waited = 0;
    lock();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = strb;
    vif.pprot = 3'($urandom);
    @(negedge vif.clk);
    vif.penable = 1'b1;
    #1;
    while (vif.pready !== 1'b1) begin
      waited++;
      if (waited > 5000) begin
        dmp_hsr_report::error(vif.cycle, $sformatf("APB access to 0x%03h never completed", addr));
        break;
      end
      @(negedge vif.clk);
      #1;
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    last_access = vif.cycle;
    accesses++;
    if (error) errors_seen++;
    @(negedge vif.clk);
    idle_bus();
    bus_locked = 1'b0;
  endtask

  // Write, checking pslverr when the caller gives an expectation (0 or 1)
  task write(bit [11:0] addr, bit [31:0] data, int expect_error = 0, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit error;
    access (1'b1, addr, data, strb, unused, error);
    if (expect_error >= 0 && error != expect_error[0])
      dmp_hsr_report::error(
          last_access, $sformatf(
          "write of 0x%08h to 0x%03h: pslverr %0d, expected %0d", data, addr, error, expect_error));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input int expect_error = 0);
    bit error;
    access (1'b0, addr, 32'h0, 4'h0, data, error);
    if (expect_error >= 0 && error != expect_error[0])
      dmp_hsr_report::error(last_access, $sformatf(
                            "read of 0x%03h: pslverr %0d, expected %0d", addr, error, expect_error
                            ));
  endtask

  // Read and return the whole bucket; the monitor compares every word with the model
  task read_bucket(int bucket, output bit [31:0] words[4*NUM_WAYS]);
    bit [31:0] status;
    int polls = 0;
    write(REG_TABLE_CMD, 32'h0001_0000 | 32'(bucket));
    do begin
      read(REG_STATUS, status);
      polls++;
    end while (status[2] && polls < 40);
    if (status[2])
      dmp_hsr_report::error(last_access, $sformatf("read of bucket %0d still busy", bucket));
    for (int i = 0; i < 4 * NUM_WAYS; i++) read(REG_TABLE_DATA + 12'(4 * i), words[i]);
  endtask

  task flush_table();
    bit [31:0] status;
    int polls = 0;
    write(REG_TABLE_CMD, 32'h0002_0000);
    do begin
      repeat (64) @(negedge vif.clk);
      read(REG_STATUS, status);
      polls++;
    end while (status[1] && polls < 40);
    if (status[1]) dmp_hsr_report::error(last_access, "flush still busy");
  endtask
endclass
