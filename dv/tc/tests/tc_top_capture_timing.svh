// The cycles in which a receive record enters the queue, becomes readable and can be popped

class tc_top_capture_timing extends dmp_tc_top_test;
  localparam int READABLE_AFTER = 4;
  int trials;

  function new(dmp_tc_env env);
    super.new(env);
  endfunction

  // First cycle at or after the stamp in which the drain visits source p
  function longint entry_cycle(int p, longint stamp_cycle);
    longint k = stamp_cycle;
    while ((k - env.model.ready_cycle) % NUM_SOURCES != p) k++;
    return k;
  endfunction

  task expect_read(longint cycle, bit [11:0] address, bit [31:0] mask, bit [31:0] expected,
                   string what);
    bit [31:0] data;
    bit error;
    env.host.access_at(cycle, 1'b0, address, 32'h0, data, error);
    if ((data & mask) != expected)
      dmp_tc_report::error(env.cycle(), $sformatf(
                           "%s: 0x%03h reads 0x%08h in cycle %0d, expected 0x%08h under mask 0x%08h",
                           what,
                           address,
                           data,
                           cycle,
                           expected,
                           mask
                           ));
  endtask

  // Read every record once the last one is readable
  task empty_queue(longint entered);
    env.wait_until(entered + READABLE_AFTER + 2);
    env.read_records();
  endtask

  // One Pdelay_Req into tap p; the record offered with its stamp enters in cycle t', and the
  // host acts in cycle t' + shift
  task trial(int p, int kind, int shift);
    longint last;
    longint entered;
    bit [31:0] ignored;
    bit error;
    bit readable = shift >= READABLE_AFTER;
    env.wait_cycles(12);
    drive_tap(p, message(MSG_PDELAY_REQ, sequence_of(p, MSG_PDELAY_REQ)).octets());
    last = env.cycle();
    entered = entry_cycle(p, last + STAMP_LATENCY);
    trials++;
    case (kind)
      0: begin
        expect_read(entered + shift, REG_CAPTURE_WORD3, 32'h8000_0000, readable ? 32'h8000_0000 : 0,
                    $sformatf("port %0d, WORD3 at t' + %0d", p, shift));
        empty_queue(entered);
      end
      1: begin
        expect_read(entered + shift, REG_CAPTURE_LEVEL, 32'hFFFF_FFFF, 32'(readable), $sformatf(
                    "port %0d, CAPTURE_LEVEL at t' + %0d", p, shift));
        empty_queue(entered);
      end
      2: begin
        expect_read(entered + shift, REG_INT_STATUS, 32'h1, 32'(readable), $sformatf(
                    "port %0d, INT_STATUS.CAPTURE_LEVEL at t' + %0d", p, shift));
        empty_queue(entered);
      end
      default: begin
        // A pop whose access phase comes before the record is readable does nothing
        env.host.access_at(entered + shift, 1'b1, REG_COMMAND, 32'h1 << COMMAND_CAPTURE_POP,
                           ignored, error);
        expect_read(entered + shift + 2, REG_CAPTURE_LEVEL, 32'hFFFF_FFFF,
                    32'(shift + 2 >= READABLE_AFTER && !readable), $sformatf(
                    "port %0d, CAPTURE_LEVEL after a pop at t' + %0d", p, shift));
        empty_queue(entered);
      end
    endcase
  endtask

  task body();
    setup();
    env.host.write(REG_RX_CAPTURE_MASK, 32'hF);
    env.host.write(REG_INT_MASK, 32'h1);
    for (int kind = 0; kind < 4; kind++)
      for (int shift = 1; shift <= 6; shift++) trial((kind * 3 + shift) % NUM_PORTS, kind, shift);
    wrap_up();
    measure($sformatf("tc_capture_timing_trials=%0d records=%0d", trials, env.records.size()));
  endtask
endclass
