// IRQ_STATUS clearing writes at every cycle around an event of the same bit

class hsr_corner_irq_clear extends dmp_hsr_corner_test;
  typedef enum int {
    OVERRUN,
    READ_DONE,
    LIVE_EVICT,
    FLUSH_DONE
  } source_e;

  bit irq_high[longint];
  int bucket;
  int evict_node;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
    bucket = 321;
    evict_node = 900;
  endfunction

  task watch_irq();
    forever begin
      @(negedge env.vif.clk);
      #1;
      if (env.vif.irq === 1'b1) irq_high[env.vif.cycle] = 1'b1;
    end
  endtask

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

  function int bit_of(source_e source);
    case (source)
      OVERRUN: return IRQ_OVERRUN;
      READ_DONE: return IRQ_READ_DONE;
      LIVE_EVICT: return IRQ_LIVE_EVICT;
      default: return IRQ_FLUSH_DONE;
    endcase
  endfunction

  // Make one event near a known cycle, clear its bit with the access phase offset cycles
  // from there, and report whether the bit is still set and whether irq was seen high
  task race(source_e source, int offset, output bit still_set, output bit seen);
    int b = bit_of(source);
    bit [31:0] status;
    longint anchor;
    longint clear_cycle;
    dmp_hsr_tap_job job;

    env.host.write(REG_IRQ_STATUS, 32'(1 << b));
    env.wait_cycles(EVENT_MARGIN + 10);
    case (source)
      OVERRUN: begin
        // The second frame ends 10 cycles after the first, so its end descriptor is lost
        anchor = env.cycle() + 20;
        void'(env.send_at(PORT_I, interlink(node(30), 20), anchor - 19));
        job = env.send_at(PORT_I, interlink(node(31), 20), anchor - 9);
        job.break_tap_rule = 1'b1;
      end
      READ_DONE: begin
        anchor = env.slot_of(KIND_MAINT, env.cycle() + 30);
        write_at(anchor - 10, REG_TABLE_CMD, 32'h0001_0000 | 32'(bucket));
      end
      LIVE_EVICT: begin
        // The head token of a new key evicts, with its slot as the anchor
        bit [47:0] source_address = node(evict_node);
        anchor = env.slot_of(KIND_A_HEAD, env.cycle() + 40);
        void'(env.send_seq_at(
            PORT_A,
            hsr(
                source_address,
                dmp_hsr_seq_in_bucket(
                    source_address, 6'(evict_node % 64), 10'(bucket))
            ),
            anchor - SLOT_LEAD
        ));
        evict_node++;
      end
      default: begin
        anchor = env.cycle() + 20;
        write_at(anchor, REG_TABLE_CMD, 32'h0002_0000);
        anchor += FLUSH_CYCLES + 2;
      end
    endcase
    clear_cycle = anchor + offset;
    write_at(clear_cycle, REG_IRQ_STATUS, 32'(1 << b));
    env.wait_cycles(EVENT_MARGIN + 20);
    env.host.read(REG_IRQ_STATUS, status);
    still_set = status[b];
    seen = 1'b0;
    for (longint c = anchor - 12; c <= clear_cycle + 3; c++) if (irq_high.exists(c)) seen = 1'b1;
    irq_high.delete();
  endtask

  task sweep(source_e source, int first, int last);
    bit still_set;
    bit seen;
    bit cleared_once = 1'b0;
    int kept = 0;
    string pattern = "";
    env.host.write(REG_IRQ_ENABLE, 32'(1 << bit_of(source)));
    for (int offset = first; offset <= last; offset++) begin
      race(source, offset, still_set, seen);
      pattern = {pattern, still_set ? "1" : (seen ? "0" : "x")};
      hand_checks++;

      // Every event is seen, either as a set bit after the write or as irq before it
      if (!still_set && !seen)
        hand_fail(
            $sformatf(
            "%s cleared with the write %0d cycles from the anchor: lost", source.name(), offset));
      if (still_set && cleared_once)
        hand_fail($sformatf(
                  "%s still set after a write %0d cycles from the anchor, later than one that cleared it",
                  source.name(),
                  offset
                  ));
      if (!still_set) cleared_once = 1'b1;
      else kept++;
    end
    hand_checks++;
    if (!cleared_once || kept == 0)
      hand_fail($sformatf("%s: the writes did not cross the event (%s)", source.name(), pattern));
    progress($sformatf(
             "%s cleared at offsets %0d to %0d: %s (1 kept, 0 cleared after irq)",
             source.name(),
             first,
             last,
             pattern
             ));
  endtask

  task body();
    fork
      watch_irq();
    join_none
    env.configure(1'b0);

    // Five live entries in one bucket, so that every further key evicts one
    for (int w = 0; w < NUM_WAYS; w++) begin
      bit [47:0] source_address = node(evict_node);
      void'(env.send(
          PORT_A,
          hsr(
              source_address,
              dmp_hsr_seq_in_bucket(
                  source_address, 6'(evict_node % 64), 10'(bucket))
          ),
          env.cycle() + 2
      ));
      evict_node++;
      env.wait_cycles(40);
    end
    env.wait_verdicts();

    sweep(OVERRUN, -4, 20);
    sweep(READ_DONE, -8, 20);
    sweep(LIVE_EVICT, -4, 20);
    env.disable_engine();
    env.wait_cycles(40);
    sweep(FLUSH_DONE, -8, 12);
    env.host.write(REG_IRQ_ENABLE, 32'h0);
    env.read_counters();
  endtask
endclass
