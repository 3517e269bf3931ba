// Sweeper visits next to a token of the same bucket

class hsr_corner_sweep_adjacent extends dmp_hsr_corner_test;
  localparam int SWEEP_CYCLES = NUM_BUCKETS * SLOT_PERIOD;

  // Token that meets the visit, and its slot relative to the maintenance slot
  typedef enum int {
    I_END_BEFORE,
    B_END_BEFORE,
    A_HEAD_AFTER,
    B_HEAD_AFTER,
    A_END_AFTER
  } meeting_e;

  int next_node;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
    next_node = 600;
  endfunction

  function int distance_of(meeting_e meeting);
    case (meeting)
      I_END_BEFORE: return -2;
      B_END_BEFORE: return -4;
      A_HEAD_AFTER: return 2;
      B_HEAD_AFTER: return 4;
      default: return 6;
    endcase
  endfunction

  // Wait for the sweeper to pass a bucket a few slots ahead and return its slot
  task sweeper_passes(output int bucket, output longint slot);
    bucket = (env.model.sweep_bucket + 3) % NUM_BUCKETS;
    while (env.model.sweep_bucket != (bucket + 1) % NUM_BUCKETS) env.wait_cycles(1);
    slot = env.slot_of(KIND_MAINT, env.cycle() - SLOT_PERIOD + 1);
  endtask

  task read_counter_now(dmp_hsr_counter_e counter, output bit [31:0] value);
    env.wait_cycles(EVENT_MARGIN + 4);
    read_counter(counter, value);
  endtask

  // Flags of one way as TABLE_DATA gives them
  function bit [5:0] flags_of(bit [31:0] words[4*NUM_WAYS], int way);
    return words[4*way+2][5:0];
  endfunction

  function bit [TAG_W-1:0] tag_of(bit [31:0] words[4*NUM_WAYS], int way);
    return {words[4*way+1][TAG_W-33:0], words[4*way]};
  endfunction

  task run_meeting(meeting_e meeting);
    int bucket;
    longint passed;
    longint visit;
    longint token_slot;
    bit [47:0] sources[NUM_WAYS];
    bit [15:0] seqs[NUM_WAYS];
    bit [47:0] source;
    bit [15:0] seq;
    bit [31:0] unique_before;
    bit [31:0] unique_after;
    bit [31:0] live_before;
    bit [31:0] live_after;
    bit [31:0] words[4*NUM_WAYS];
    bit [5:0] expected_flags;
    dmp_hsr_tap_job job;
    dmp_hsr_tap_job back;
    bit cut_through = !(meeting == B_END_BEFORE || meeting == A_END_AFTER);
    string what = meeting.name();

    // Set the mode, and for an end token of I the SeqNr that lands in the bucket
    env.disable_engine();
    env.wait_cycles(30);
    env.write_ctrl(1'b0, 1'b0, cut_through);
    sweeper_passes(bucket, passed);
    visit = passed + SWEEP_CYCLES;
    token_slot = visit + distance_of(meeting);
    source = node(next_node + 10);
    seq = dmp_hsr_seq_in_bucket(source, 6'(next_node % 64), 10'(bucket));
    if (meeting == I_END_BEFORE) env.host.write(REG_SEQ_COUNTER, 32'(seq));
    env.wait_cycles(30);
    env.write_ctrl(1'b1, 1'b0, cut_through);
    progress($sformatf(
             "%s: bucket %0d swept in slot %0d, next visit in slot %0d", what, bucket, passed, visit
             ));

    // Five entries seen on A only, which expire long before the next visit
    for (int w = 0; w < NUM_WAYS; w++) begin
      sources[w] = node(next_node + w);
      seqs[w] = dmp_hsr_seq_in_bucket(sources[w], 6'(w + 1), 10'(bucket));
      void'(env.send(PORT_A, hsr(sources[w], seqs[w]), env.cycle() + 2));
      env.wait_cycles(40);
    end
    env.wait_verdicts();
    next_node += 16;
    if (meeting == A_HEAD_AFTER) begin
      source = sources[0];
      seq = seqs[0];
    end
    read_counter_now(CNT_UNIQUE_A, unique_before);
    read_counter_now(CNT_LIVE_EVICT, live_before);

    // The token of the same bucket in the slot next to the visit
    case (meeting)
      I_END_BEFORE: job = env.send_tlast_at(PORT_I, interlink(source), token_slot - SLOT_LEAD);
      B_END_BEFORE: job = env.send_tlast_at(PORT_B, hsr(source, seq), token_slot - SLOT_LEAD);
      A_HEAD_AFTER: job = env.send_seq_at(PORT_A, hsr(source, seq), token_slot - SLOT_LEAD);
      B_HEAD_AFTER: job = env.send_seq_at(PORT_B, hsr(source, seq), token_slot - SLOT_LEAD);
      default: job = env.send_tlast_at(PORT_A, hsr(source, seq), token_slot - SLOT_LEAD);
    endcase
    env.wait_until(visit - 6);
    if (env.model.sweep_bucket != bucket)
      error($sformatf(
            "%s: the sweeper is at bucket %0d before slot %0d, bucket %0d expected",
            what,
            env.model.sweep_bucket,
            visit,
            bucket
            ));
    env.wait_verdicts();

    // One visit counts the four or five expired entries, the token's reuse of an expired
    // way the fifth, and no entry twice
    read_counter_now(CNT_UNIQUE_A, unique_after);
    read_counter_now(CNT_LIVE_EVICT, live_after);
    hand_checks++;
    if (unique_after - unique_before != NUM_WAYS)
      hand_fail(
          $sformatf(
          "%s: CntUniqueA rose by %0d, expected %0d", what, unique_after - unique_before, NUM_WAYS
          ));
    hand_checks++;
    if (live_after != live_before)
      hand_fail($sformatf(
                "%s: CNT_LIVE_EVICT rose by %0d, expected 0", what, live_after - live_before));

    // Verdicts of the token's frame
    case (meeting)
      I_END_BEFORE: begin
        corner_end_seen_t seen;
        hand_checks++;
        if (!end_of(PORT_I, job, seen)) hand_fail({what, ": no end verdict on I"});
        else if (seen.dest != 3'b011 || seen.edit != EDIT_ADD || seen.reason != REASON_ACCEPT ||
                 seen.seq != seq)
          hand_fail($sformatf(
                    "%s: end verdict on I dest %03b edit %0d %s seq %04h, expected dest 011 edit 2 ACCEPT seq %04h",
                    what,
                    seen.dest,
                    seen.edit,
                    seen.reason.name(),
                    seen.seq,
                    seq
                    ));
        expected_flags = 6'b001111;
      end
      B_END_BEFORE: begin
        expect_end(what, PORT_B, job, 3'b101, REASON_ACCEPT);
        expected_flags = 6'b011010;
      end
      A_HEAD_AFTER: begin
        expect_head(what, PORT_A, job, 1'b1, REASON_ACCEPT);
        expect_end(what, PORT_A, job, 3'b100, REASON_ACCEPT);
        expected_flags = 6'b100110;
      end
      B_HEAD_AFTER: begin
        expect_head(what, PORT_B, job, 1'b1, REASON_ACCEPT);
        expect_end(what, PORT_B, job, 3'b100, REASON_ACCEPT);
        expected_flags = 6'b011010;
      end
      default: begin
        expect_end(what, PORT_A, job, 3'b110, REASON_ACCEPT);
        expected_flags = 6'b100110;
      end
    endcase

    // The token's key in way 0 and the other four ways free
    env.host.read_bucket(bucket, words);
    hand_checks++;
    if (flags_of(words, 0) != expected_flags || tag_of(words, 0) != {source, seq[15:10]})
      hand_fail($sformatf(
                "%s: way 0 of bucket %0d holds tag %014h flags %06b, expected %014h %06b",
                what,
                bucket,
                tag_of(
                    words, 0
                ),
                flags_of(
                    words, 0
                ),
                {
                  source, seq[15:10]
                },
                expected_flags
                ));
    for (int w = 1; w < NUM_WAYS; w++) begin
      hand_checks++;
      if (flags_of(words, w) != 0)
        hand_fail($sformatf(
                  "%s: way %0d of bucket %0d has flags %06b, expected free",
                  what,
                  w,
                  bucket,
                  flags_of(
                      words, w
                  )
                  ));
    end

    // The own frame of I comes back on A and is removed
    if (meeting == I_END_BEFORE) begin
      back = env.send(PORT_A, hsr(source, seq, 70), env.cycle() + 2);
      env.wait_verdicts();
      expect_head({what, " own frame back on A"}, PORT_A, back, 1'b0, REASON_OWN);
      expect_end({what, " own frame back on A"}, PORT_A, back, 3'b000, REASON_OWN);
    end
    env.read_counters();
    progress($sformatf(
             "%s: token %0d cycles from the visit of bucket %0d checked",
             what,
             distance_of(
                 meeting
             ),
             bucket
             ));

    // Flush, so that no entry of this round is swept during the next one
    env.disable_engine();
    env.wait_cycles(30);
    env.host.flush_table();
  endtask

  task body();
    env.configure(1'b0);
    env.host.write(REG_FORGET_TIME, 32'd1);
    for (int m = 0; m <= int'(A_END_AFTER); m++) run_meeting(meeting_e'(m));
    env.require_cover('{"sweep counts a full bucket of one-LAN entries",
                      "insert into an expired way"});
  endtask
endclass
