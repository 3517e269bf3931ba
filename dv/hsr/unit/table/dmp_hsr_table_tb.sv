// Duplicate table unit testbench

module dmp_hsr_table_tb
  import dmp_hsr_pkg::*;
  import dmp_hsr_table_reference_pkg::*;
#(
    parameter int unsigned STAMP_UNIT = STAMP_UNIT_CYCLES
);

  localparam int unsigned BUCKETS = NUM_BUCKETS;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam int unsigned DECIDE_DELAY = 2;
  localparam int unsigned RESULT_DELAY = 3;
  localparam longint unsigned UNIT = STAMP_UNIT;
  localparam int unsigned POOL_BUCKETS = 4;
  localparam int unsigned POOL_KEYS = 48;
  localparam int unsigned SOURCES = 5;

  typedef struct {
    dmp_hsr_token_t token;
    longint         ready_cycle;
    int             id;
    bit             has_head;
    int             frame;
  } item_t;

  typedef struct {
    int              id;
    dmp_hsr_result_t result;
    bit              host_read;
    dmp_hsr_bucket_t host_data;
  } expect_t;

  // Frame as a test describes it
  typedef struct {
    int                side;
    bit [47:0]         sa;
    bit [15:0]         seq;
    bit                hsr_tagged;
    bit                tag_good;
    bit                trailer_good;
    bit                mac_error;
    dmp_hsr_da_class_e da_class;
    bit [3:0]          lan_id;
    bit [11:0]         lsdu_size;
    bit                with_head;
    longint            head_at;
    longint            end_at;
    bit                enable;
    dmp_hsr_mode_e     mode;
    bit                cut_through;
  } frame_t;

  typedef struct {
    bit [47:0] sa;
    bit [15:0] seq;
  } key_t;

  typedef struct {
    int     bucket;
    longint ready_cycle;
  } read_request_t;

  // Design under test
  logic                   clk;
  logic                   rst_n;
  dmp_hsr_config_t        regs_units_config;
  dmp_hsr_token_t         sched_table_token_s0;
  logic                   regs_table_flush_start;
  logic                   table_regs_flush_busy;
  logic                   regs_table_seq_write_valid;
  logic            [15:0] regs_table_seq_write_value;
  logic            [15:0] table_regs_seq_counter;
  logic                   table_regs_read_valid;
  dmp_hsr_bucket_t        table_regs_read_data;
  logic                   table_units_ready;
  dmp_hsr_result_t        table_verdict_result_s3;

  dmp_hsr_dup_table #(
      .BUCKETS   (BUCKETS),
      .STAMP_UNIT(STAMP_UNIT)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_units_config         (regs_units_config),
      .sched_table_token_s0      (sched_table_token_s0),
      .regs_table_flush_start    (regs_table_flush_start),
      .table_regs_flush_busy     (table_regs_flush_busy),
      .regs_table_seq_write_valid(regs_table_seq_write_valid),
      .regs_table_seq_write_value(regs_table_seq_write_value),
      .table_regs_seq_counter    (table_regs_seq_counter),
      .table_regs_read_valid     (table_regs_read_valid),
      .table_regs_read_data      (table_regs_read_data),
      .table_units_ready         (table_units_ready),
      .table_verdict_result_s3   (table_verdict_result_s3)
  );

  // Test state
  dmp_hsr_table_reference        reference;
  string                         test_name;
  int unsigned                   errors;
  longint                        cycle;
  longint                        ready_cycle;
  bit                            ready_seen;
  longint                        release_cycle;
  int                            next_id;
  item_t                         queues           [ 5]      [$];
  read_request_t                 host_reads       [ $];
  item_t                         issued           [longint];
  expect_t                       expects          [longint];
  dmp_hsr_result_t               dut_results      [int];
  dmp_hsr_result_t               model_results    [int];
  dmp_hsr_bucket_t               read_results     [int];
  int                            read_ids         [ $];
  bit                            parity           [ 3];
  int                            frame_count;
  longint                        flush_at;
  longint                        seq_write_at;
  bit                     [15:0] seq_write_value;
  key_t                          own_keys         [ $];
  bit                            maint_read_last;

  // Statistics
  int unsigned                   tokens_issued;
  int unsigned                   reason_count     [16];
  int unsigned                   event_unique_a;
  int unsigned                   event_unique_b;
  int unsigned                   event_live_evict;
  int unsigned                   event_multi;
  int unsigned                   event_duplicate;
  int unsigned                   takeback_count;
  int unsigned                   runt_count;
  int unsigned                   forward_hits;
  int unsigned                   reads_checked;
  int unsigned                   busy_count;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  function automatic string result_text(dmp_hsr_result_t result);
    return $sformatf(
        "valid %0d kind %0d forward %0d dest %03b edit %0d reason %0d seq %04h lsdu %0d events %09b",
        result.valid,
        result.kind,
        result.forward,
        result.dest,
        result.edit,
        result.reason,
        result.seq,
        result.lsdu_size,
        result.events
    );
  endfunction

  // Slot of a cycle, -1 on odd cycles and before ready
  function automatic int slot_kind(longint at_cycle);
    longint phase;
    if (!ready_seen || at_cycle < ready_cycle) return -1;
    phase = (at_cycle - ready_cycle) % 12;
    if (phase % 2 != 0) return -1;
    return int'(phase / 2);
  endfunction

  // First cycle at or after a given one that holds a slot of this kind
  function automatic longint slot_cycle(int kind, longint from_cycle);
    longint at_cycle;
    at_cycle = from_cycle;
    while (slot_kind(at_cycle) != kind) at_cycle++;
    return at_cycle;
  endfunction

  // Key of a source that falls into a given bucket
  function automatic key_t key_in_bucket(bit [47:0] sa, int unsigned bucket, bit [5:0] high);
    key_t key;
    key.sa  = sa;
    key.seq = {high, ref_crc10({sa, high}) ^ 10'(bucket)};
    return key;
  endfunction

  function automatic frame_t default_frame(int side, key_t key);
    frame_t frame;
    frame.side         = side;
    frame.sa           = key.sa;
    frame.seq          = key.seq;
    frame.hsr_tagged   = side != 2;
    frame.tag_good     = 1;
    frame.trailer_good = side != 2;
    frame.mac_error    = 0;
    frame.da_class     = DA_MULTICAST;
    frame.lan_id       = side == 1 ? 4'hB : 4'hA;
    frame.lsdu_size    = 12'd52;
    frame.with_head    = side != 2;
    frame.head_at      = 1;
    frame.end_at       = 24;
    frame.enable       = 1;
    frame.mode         = MODE_HSR;
    frame.cut_through  = 1;
    return frame;
  endfunction

  function automatic dmp_hsr_token_t random_token();
    dmp_hsr_token_t token;
    token = $bits(dmp_hsr_token_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    token.valid = 1'b0;
    return token;
  endfunction

  // Queue the head and end tokens of a frame, returning their ids
  function automatic void send_frame(frame_t frame, output int head_id, output int end_id);
    item_t head_item;
    item_t end_item;
    dmp_hsr_end_desc_t desc;

    desc                          = random_token().desc;
    desc.sa                       = frame.sa;
    desc.seq                      = frame.seq;
    desc.bucket                   = ref_bucket(frame.sa, frame.seq);
    desc.sa_hash                  = ref_crc10({frame.sa, 6'b0});
    desc.lan_id                   = frame.lan_id;
    desc.lsdu_size                = frame.lsdu_size;
    desc.da_class                 = frame.da_class;
    desc.hsr_tagged               = frame.hsr_tagged;
    desc.tag_good                 = frame.tag_good;
    desc.trailer_good             = frame.trailer_good;
    desc.mac_error                = frame.mac_error;
    desc.head_sent                = frame.with_head;
    desc.frame_config.enable      = frame.enable;
    desc.frame_config.mode        = frame.mode;
    desc.frame_config.cut_through = frame.cut_through;
    desc.frame_parity             = parity[frame.side];
    parity[frame.side]            = !parity[frame.side];
    frame_count++;

    head_id = -1;
    if (frame.with_head && frame.side != 2) begin
      head_item.token             = random_token();
      head_item.token.valid       = 1'b1;
      head_item.token.kind        = frame.side == 0 ? KIND_A_HEAD : KIND_B_HEAD;
      head_item.token.slot_wait   = 4'($urandom_range(11));
      head_item.token.head_done   = 1'b0;
      head_item.token.frame_ended = 1'b0;
      head_item.token.host_read   = 1'b0;
      head_item.token.desc        = desc;
      head_item.ready_cycle       = cycle + (frame.head_at < 1 ? 1 : frame.head_at);
      head_item.id                = next_id++;
      head_item.has_head          = 1;
      head_item.frame             = frame_count;
      queues[frame.side].push_back(head_item);
      head_id = head_item.id;
    end

    end_item.token = random_token();
    end_item.token.valid = 1'b1;
    end_item.token.kind = frame.side == 0 ? KIND_A_END : frame.side == 1 ? KIND_B_END : KIND_I_END;
    end_item.token.slot_wait = 4'($urandom_range(11));
    end_item.token.host_read = 1'b0;
    end_item.token.frame_ended = 1'b0;
    end_item.token.desc = desc;
    end_item.ready_cycle = cycle + (frame.end_at < 1 ? 1 : frame.end_at);
    end_item.id = next_id++;
    end_item.has_head = head_id >= 0;
    end_item.frame = frame_count;
    queues[frame.side==2?4 : frame.side+2].push_back(end_item);
    end_id = end_item.id;
  endfunction

  function automatic int host_read_at(int unsigned bucket, longint at_cycle);
    host_reads.push_back('{bucket: int'(bucket), ready_cycle: at_cycle});
    read_ids.push_back(next_id);
    return next_id++;
  endfunction

  function automatic int host_read(int unsigned bucket);
    return host_read_at(bucket, cycle + 1);
  endfunction

  // Issue the token of a slot as the scheduler would
  function automatic dmp_hsr_token_t next_token(int kind, output int id);
    dmp_hsr_token_t token;
    item_t          item;
    token = random_token();
    id = -1;
    if (kind == 5) begin
      token.valid = 1'b1;
      token.kind = KIND_MAINT;
      token.slot_wait = '0;
      token.head_done = 1'b0;
      token.frame_ended = 1'b0;
      token.host_read = host_reads.size() != 0 && host_reads[0].ready_cycle <= cycle
          && !maint_read_last;
      maint_read_last = token.host_read;
      if (token.host_read) begin
        token.host_bucket = 10'(host_reads.pop_front().bucket);
        id = read_ids.pop_front();
      end else begin
        id = next_id++;
      end
      return token;
    end
    if (queues[kind].size() == 0 || queues[kind][0].ready_cycle > cycle) return token;
    item = queues[kind].pop_front();
    token = item.token;
    id = item.id;

    // End tokens that overtake their head token
    if (kind >= 2 && kind <= 3) begin
      token.head_done = item.has_head;
      foreach (queues[kind-2][index]) begin
        if (queues[kind-2][index].frame == item.frame) begin
          queues[kind-2][index].token.frame_ended = 1'b1;
          token.head_done = 1'b0;
          runt_count++;
        end
      end
    end else if (kind == 4) begin
      token.head_done = 1'b0;
    end
    return token;
  endfunction

  // Per-cycle checks, reference decisions and token drive
  always @(negedge clk) begin
    expect_t         expected;
    item_t           item;
    bit              host_read_now;
    dmp_hsr_bucket_t host_data;
    int              kind;
    int              id;

    cycle++;
    if (table_regs_flush_busy) busy_count++;
    regs_table_flush_start     <= 1'b0;
    regs_table_seq_write_valid <= 1'b0;
    sched_table_token_s0       <= random_token();

    if (!rst_n) begin
      check(!table_verdict_result_s3.valid && !table_regs_read_valid,
            "result or read data during reset");
    end else begin
      if (table_units_ready && !ready_seen) begin
        ready_seen = 1;
        ready_cycle = cycle;
        reference.ready_cycle = cycle;
        check(cycle - release_cycle == longint'(BUCKETS), $sformatf(
              "ready after %0d cycles", cycle - release_cycle));
      end

      // Compare the outputs of this cycle
      if (expects.exists(cycle)) begin
        expected = expects[cycle];
        expects.delete(cycle);
        check(table_verdict_result_s3.valid == expected.result.valid, $sformatf(
              "result valid %0d, expected %0d", table_verdict_result_s3.valid, expected.result.valid
              ));
        if (expected.result.valid && table_verdict_result_s3 != expected.result) begin
          fail($sformatf(
               "result of token %0d\n  seen     %s\n  expected %s",
               expected.id,
               result_text(
                   table_verdict_result_s3
               ),
               result_text(
                   expected.result
               )
               ));
        end
        dut_results[expected.id] = table_verdict_result_s3;
        check(table_regs_read_valid == expected.host_read, "host read valid");
        if (expected.host_read) begin
          reads_checked++;
          read_results[expected.id] = table_regs_read_data;
          if (table_regs_read_data != expected.host_data) begin
            fail($sformatf(
                 "host read of token %0d\n  seen     %h\n  expected %h",
                 expected.id,
                 table_regs_read_data,
                 expected.host_data
                 ));
          end
        end
      end else begin
        check(!table_verdict_result_s3.valid, "result without a token");
        check(!table_regs_read_valid, "host read data without a read");
      end

      // Decide the token read two cycles ago
      if (issued.exists(cycle - DECIDE_DELAY)) begin
        item = issued[cycle-DECIDE_DELAY];
        issued.delete(cycle - DECIDE_DELAY);
        expected.id = item.id;
        expected.result = reference.decide(item.token, cycle, host_read_now, host_data);
        expected.host_read = host_read_now;
        expected.host_data = host_data;
        model_results[item.id] = expected.result;
        expects[cycle+1] = expected;
        if (expected.result.valid) reason_count[expected.result.reason]++;
        event_unique_a += expected.result.events.unique_a;
        event_unique_b += expected.result.events.unique_b;
        event_live_evict += expected.result.events.live_evict;
        event_multi += expected.result.events.multi;
        event_duplicate += expected.result.events.duplicate;
        if (item.token.kind == KIND_I_END && expected.result.edit == EDIT_ADD
            && item.token.desc.frame_config.mode == MODE_HSR) begin
          own_keys.push_back('{sa: item.token.desc.sa, seq: expected.result.seq});
          if (own_keys.size() > 16) void'(own_keys.pop_front());
        end
        if (item.token.kind inside {KIND_A_END, KIND_B_END} && item.token.head_done
            && item.token.desc.frame_config.enable
            && (item.token.desc.mac_error || !item.token.desc.tag_good)) begin
          takeback_count++;
        end
      end

      // Pulses the test asked for in this cycle
      if (flush_at == cycle) begin
        regs_table_flush_start <= 1'b1;
        reference.flush(cycle);
      end
      if (seq_write_at == cycle) begin
        regs_table_seq_write_valid <= 1'b1;
        regs_table_seq_write_value <= seq_write_value;
        reference.seq_write(seq_write_value);
      end

      // Drive the token of this slot
      kind = slot_kind(cycle);
      if (kind >= 0) begin
        item.token = next_token(kind, id);
        if (item.token.valid) begin
          item.id = id;
          issued[cycle] = item;
          sched_table_token_s0 <= item.token;
          tokens_issued++;
        end
      end
    end
  end

  // Count forwarding from the write-back register
  always @(posedge clk) begin
    if (rst_n && u_dut.valid_s2 && u_dut.forward_s2) forward_hits++;
  end

  // Test helpers
  // Tests step half a cycle away from the driver
  task automatic wait_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic bit queues_empty();
    foreach (queues[kind]) if (queues[kind].size() != 0) return 0;
    return host_reads.size() == 0;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((!queues_empty() || issued.size() != 0 || expects.size() != 0) && guard < 100000) begin
      wait_cycles(1);
      guard++;
    end
    check(guard < 100000, "tokens never drained");
    wait_cycles(2);
  endtask

  function automatic void clear_bench();
    foreach (queues[kind]) queues[kind].delete();
    host_reads.delete();
    read_ids.delete();
    issued.delete();
    expects.delete();
    own_keys.delete();
    reference.reset();
    reference.forget_time = regs_units_config.forget_time;
    reference.untagged_deliver = regs_units_config.untagged_deliver;
    ready_seen = 0;
    maint_read_last = 0;
    flush_at = -1;
    seq_write_at = -1;
    parity = '{default: 0};
  endfunction

  task automatic do_reset(int hold);
    wait_cycles(1);
    rst_n = 1'b0;
    clear_bench();
    wait_cycles(hold);
    rst_n = 1'b1;
    release_cycle = cycle + 1;
    while (!ready_seen) wait_cycles(1);
  endtask

  task automatic set_config(int unsigned forget_time, bit untagged_deliver);
    wait_idle();
    regs_units_config.forget_time = FORGET_W'(forget_time);
    regs_units_config.untagged_deliver = untagged_deliver;
    reference.forget_time = FORGET_W'(forget_time);
    reference.untagged_deliver = untagged_deliver;
    wait_cycles(2);
  endtask

  function automatic dmp_hsr_result_t result_of(int id);
    if (!dut_results.exists(id)) begin
      fail($sformatf("no result for token %0d", id));
      return '0;
    end
    return dut_results[id];
  endfunction

  // Ways of a host read that hold a key
  function automatic int ways_holding(dmp_hsr_bucket_t bucket, key_t key);
    int count;
    count = 0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bucket[way].flags != '0 && bucket[way].tag == {key.sa, key.seq[15:10]}) count++;
    end
    return count;
  endfunction

  function automatic dmp_hsr_flags_t flags_of_key(dmp_hsr_bucket_t bucket, key_t key);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bucket[way].flags != '0 && bucket[way].tag == {key.sa, key.seq[15:10]}) begin
        return bucket[way].flags;
      end
    end
    return '0;
  endfunction

  function automatic key_t random_key();
    key_t key;
    key.sa  = {16'h0200, $urandom};
    key.seq = 16'($urandom);
    return key;
  endfunction

  function automatic int unsigned bucket_of(key_t key);
    return int'(ref_bucket(key.sa, key.seq)) % BUCKETS;
  endfunction

  task automatic read_bucket(int unsigned bucket, output dmp_hsr_bucket_t data);
    int id;
    id = host_read(bucket);
    wait_idle();
    data = read_results.exists(id) ? read_results[id] : '0;
    check(read_results.exists(id), "host read never answered");
  endtask

  `include "dmp_hsr_table_tests.svh"

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    frame_count = 0;
    flush_at = -1;
    seq_write_at = -1;
    rst_n = 1'b0;
    regs_units_config = '0;
    regs_units_config.cut_through = 1'b1;
    regs_units_config.forget_time = FORGET_TIME_RESET;
    regs_table_flush_start = 1'b0;
    regs_table_seq_write_valid = 1'b0;
    regs_table_seq_write_value = '0;
    sched_table_token_s0 = '0;
    reference = new(BUCKETS, STAMP_UNIT);

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "table_random";
    $display("test %s", test_name);
    do_reset(4);
    $display("cycle %0d: ready", cycle);
    run_test(test_name);
    wait_idle();

    $display(
        "tokens %0d, forwarded decisions %0d, host reads checked %0d, runts %0d, take-backs %0d",
        tokens_issued, forward_hits, reads_checked, runt_count, takeback_count);
    $display("events: unique A %0d, unique B %0d, live evict %0d, multi %0d, duplicate %0d",
             event_unique_a, event_unique_b, event_live_evict, event_multi, event_duplicate);
    $display("reasons: %p", reason_count);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
