// Counterexamples and decisions of the Murphi models

class hsr_corner_model_cases extends dmp_hsr_corner_test;
  localparam int UNIT = STAMP_UNIT_CYCLES;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // First cycle at or after earliest that lies at an offset into an age unit
  function longint unit_offset(longint earliest, int offset);
    longint unit_start = env.model.ready_cycle
        + ((earliest - env.model.ready_cycle) / UNIT + 1) * UNIT;
    return unit_start + offset;
  endfunction

  function bit [15:0] seq_of(bit [47:0] source, int upper, int bucket);
    return dmp_hsr_seq_in_bucket(source, 6'(upper), BUCKET_W'(bucket));
  endfunction

  task next_own_seq(output bit [15:0] seq);
    bit [31:0] data;
    env.wait_verdicts();
    env.host.read(REG_SEQ_COUNTER, data);
    seq = data[15:0];
  endtask

  // The entry leaves by eviction between the head and end tokens of its frame
  task entry_evicted_in_flight();
    bit [47:0] source = node(160);
    int bucket = 333;
    bit [15:0] seq = seq_of(source, 1, bucket);
    longint start = unit_offset(env.cycle(), 100);
    dmp_hsr_tap_job long_frame;
    dmp_hsr_tap_job copy_b;
    long_frame = env.send_at(PORT_A, hsr(source, seq, 1000, 4'h1), start);
    for (int i = 0; i < 5; i++)
      void'(env.send(
          PORT_B, hsr(node(161 + i), seq_of(node(161 + i), 2, bucket), 64, 4'h0), start + 20
      ));
    env.wait_verdicts();
    expect_head("evicted in flight, A head", PORT_A, long_frame, 1'b1, REASON_ACCEPT);
    expect_end("evicted in flight, A end", PORT_A, long_frame, 3'b100, REASON_ACCEPT);
    copy_b = env.send(PORT_B, hsr(source, seq, 64, 4'h0), env.cycle() + 2);
    env.wait_verdicts();
    expect_head("evicted in flight, B copy", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("evicted in flight, B copy", PORT_B, copy_b, 3'b000, REASON_DUPLICATE);
    env.read_bucket(bucket);
    progress("entry evicted between the head and end tokens: the end token inserts again");
  endtask

  // The entry expires and is swept between the head and end tokens of its frame
  task entry_swept_in_flight();
    bit [47:0] source = node(166);
    longint boundary = unit_offset(env.cycle() + 2000, 0);
    longint next_maint = env.slot_of(KIND_MAINT, env.cycle() + 1);
    int bucket = int'((longint'(env.model.sweep_bucket) + (boundary + 400 - next_maint) /
                       SLOT_PERIOD) % NUM_BUCKETS);
    bit [15:0] seq = seq_of(source, 3, bucket);
    dmp_hsr_tap_job long_frame;
    env.write_ctrl(1'b0);
    env.host.write(REG_FORGET_TIME, 32'd1);
    env.write_ctrl(1'b1);
    long_frame = env.send_at(PORT_A, hsr(source, seq, 2000, 4'h1), boundary - 300);
    env.wait_verdicts();
    expect_head("swept in flight, A head", PORT_A, long_frame, 1'b1, REASON_ACCEPT);
    expect_end("swept in flight, A end", PORT_A, long_frame, 3'b100, REASON_ACCEPT);
    env.read_bucket(bucket);
    env.write_ctrl(1'b0);
    env.host.write(REG_FORGET_TIME, 32'(FORGET_TIME_RESET));
    env.write_ctrl(1'b1);
    progress($sformatf("entry swept between the head and end tokens, bucket %0d", bucket));
  endtask

  // A take-back leaves the flags that the other copy set
  task take_back_keeps_other_copy();
    bit [47:0] source = node(167);
    bit [15:0] seq = 16'h2200;
    longint start = env.cycle() + 10;
    dmp_hsr_tap_job bad_a;
    dmp_hsr_tap_job copy_b;
    dmp_hsr_tap_job loop_b;
    dmp_hsr_tap_job good_a;
    bad_a  = env.send_at(PORT_A, hsr(source, seq, 64, 4'h1), start, 1'b1);
    copy_b = env.send_at(PORT_B, hsr(source, seq, 64, 4'h0), start + 4);
    env.wait_verdicts();
    loop_b = env.send(PORT_B, hsr(source, seq, 64, 4'h0), env.cycle() + 2);
    env.wait_verdicts();
    good_a = env.send(PORT_A, hsr(source, seq, 64, 4'h1), env.cycle() + 2);
    env.wait_verdicts();
    expect_head("errored A copy", PORT_A, bad_a, 1'b1, REASON_ACCEPT);
    expect_end("errored A copy", PORT_A, bad_a, 3'b000, REASON_MAC_ERROR);
    expect_head("B copy", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("B copy", PORT_B, copy_b, 3'b100, REASON_ACCEPT);
    expect_head("B copy looping", PORT_B, loop_b, 1'b0, REASON_DUPLICATE);
    expect_end("B copy looping", PORT_B, loop_b, 3'b000, REASON_DUPLICATE);
    expect_head("good A copy", PORT_A, good_a, 1'b1, REASON_ACCEPT);
    expect_end("good A copy", PORT_A, good_a, 3'b000, REASON_DUPLICATE);
    env.read_bucket(int'(dmp_hsr_bucket(source, seq)));
    progress("take-back of an inserting head token keeps the flags of the other copy");
  endtask

  // The key moves to another way before the take-back, and an own entry takes its old way
  task take_back_by_key();
    bit [47:0] source = node(170);
    int bucket = 555;
    bit [15:0] seq = seq_of(source, 4, bucket);
    bit [15:0] own_seq;
    bit [47:0] own_source;
    longint boundary;
    dmp_hsr_tap_job long_frame;
    dmp_hsr_tap_job host_frame;
    dmp_hsr_tap_job copy_b;
    next_own_seq(own_seq);
    for (int i = 0; i < 4096; i++) begin
      own_source = node(1000 + i);
      if (dmp_hsr_bucket(own_source, own_seq) == BUCKET_W'(bucket)) break;
    end
    hand_checks++;
    if (dmp_hsr_bucket(own_source, own_seq) != BUCKET_W'(bucket))
      hand_fail("no own source found for the bucket");

    // Old stamp: the key in way 0 and four others, new stamp: the own entry and the B copy
    boundary   = unit_offset(env.cycle() + 400, 0);
    long_frame = env.send_at(PORT_A, hsr(source, seq, 1200, 4'h1), boundary - 308, 1'b1);
    for (int i = 0; i < 4; i++)
      void'(env.send(
          PORT_B, hsr(node(171 + i), seq_of(node(171 + i), 5, bucket), 64, 4'h0), boundary - 290
      ));
    host_frame = env.send_at(PORT_I, interlink(own_source, 64), boundary + 20);
    copy_b = env.send_at(PORT_B, hsr(source, seq, 64, 4'h0), boundary + 120);
    env.wait_verdicts();
    expect_head("moved key, errored A frame", PORT_A, long_frame, 1'b1, REASON_ACCEPT);
    expect_end("moved key, errored A frame", PORT_A, long_frame, 3'b000, REASON_MAC_ERROR);
    expect_end("moved key, own frame", PORT_I, host_frame, 3'b011, REASON_ACCEPT);
    expect_head("moved key, B copy", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("moved key, B copy", PORT_B, copy_b, 3'b100, REASON_ACCEPT);
    env.read_bucket(bucket);
    progress($sformatf(
             "take-back finds its key in a new way, own entry %04h in the old one", own_seq));
  endtask

  // A frame from I finds its key made by an errored ring frame with a corrupted SeqNr
  task own_key_present();
    bit [47:0] own_source = node(180);
    bit [15:0] own_seq;
    dmp_hsr_tap_job bad;
    dmp_hsr_tap_job host_frame;
    dmp_hsr_tap_job back_a;
    dmp_hsr_tap_job back_b;
    corner_end_seen_t seen;
    longint start;
    next_own_seq(own_seq);
    start = env.cycle() + 10;
    bad = env.send_at(PORT_A, hsr(own_source, own_seq, 600, 4'h1), start, 1'b1);
    host_frame = env.send_at(PORT_I, interlink(own_source, 64), start + 40);
    env.wait_verdicts();
    expect_head("corrupted into the own SeqNr", PORT_A, bad, 1'b1, REASON_ACCEPT);
    expect_end("corrupted into the own SeqNr", PORT_A, bad, 3'b000, REASON_MAC_ERROR);
    hand_checks++;
    if (!end_of(PORT_I, host_frame, seen) || seen.seq != own_seq || seen.dest != 3'b011)
      hand_fail(
          $sformatf(
          "own frame: seq %04h dest %03b, expected seq %04h dest 011", seen.seq, seen.dest, own_seq
          ));
    env.read_bucket(int'(dmp_hsr_bucket(own_source, own_seq)));
    back_a = env.send(PORT_A, hsr(own_source, own_seq, 70, 4'h1), env.cycle() + 2);
    back_b = env.send(PORT_B, hsr(own_source, own_seq, 70, 4'h0), env.cycle() + 40);
    env.wait_verdicts();
    expect_head("own copy back on A", PORT_A, back_a, 1'b0, REASON_OWN);
    expect_end("own copy back on A", PORT_A, back_a, 3'b000, REASON_OWN);
    expect_head("own copy back on B", PORT_B, back_b, 1'b0, REASON_OWN);
    expect_end("own copy back on B", PORT_B, back_b, 3'b000, REASON_OWN);

    // A good ring frame of the next own key before the frame from I
    next_own_seq(own_seq);
    back_a = env.send(PORT_A, hsr(own_source, own_seq, 64, 4'h1), env.cycle() + 2);
    env.wait_verdicts();
    host_frame = env.send(PORT_I, interlink(own_source, 64), env.cycle() + 2);
    env.wait_verdicts();
    back_b = env.send(PORT_B, hsr(own_source, own_seq, 70, 4'h0), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("own key present, B copy", PORT_B, back_b, 3'b000, REASON_OWN);
    progress("frames from I that find their key in the table");
  endtask

  // The head token of a runt after its end token
  task runt_head_after_end();
    dmp_hsr_tap_job job;
    int phase;
    for (phase = 0; phase < SLOT_PERIOD; phase++) begin
      longint seq_beat = beat_for_slot(KIND_A_HEAD, env.cycle() + 40) + phase;
      if (slot_for(KIND_A_END, seq_beat + 1) < slot_for(KIND_A_HEAD, seq_beat)) break;
    end
    job = env.send_seq_at(
        PORT_A,
        hsr(
            node(185), 16'h0F00, 20, 4'h1
        ),
        beat_for_slot(
            KIND_A_HEAD, env.cycle() + 40) + phase
    );
    env.wait_verdicts();
    expect_head("runt head after its end", PORT_A, job, 1'b0, REASON_FRAME_ENDED);
    expect_end("runt head after its end", PORT_A, job, 3'b110, REASON_ACCEPT);
    progress($sformatf("runt with its head token after its end token, phase %0d", phase));
  endtask

  // PRP: multi on the own LAN whether or not the other LAN came, duplicate on the other
  task prp_multi_and_duplicate();
    bit [47:0] source = node(190);
    bit [31:0] multi_a;
    bit [31:0] multi_b;
    bit [31:0] duplicate_b;
    dmp_hsr_tap_job jobs[4];
    read_counter(CNT_MULTI_A, multi_a);
    read_counter(CNT_MULTI_B, multi_b);
    read_counter(CNT_DUPLICATE_B, duplicate_b);
    jobs[0] = env.send(PORT_A, prp(source, 16'h0300, LAN_ID_A), env.cycle() + 2);
    jobs[1] = env.send(PORT_A, prp(source, 16'h0300, LAN_ID_A), env.cycle() + 100);
    env.wait_verdicts();
    expect_counter(CNT_MULTI_A, multi_a + 1);
    jobs[2] = env.send(PORT_B, prp(source, 16'h0300, LAN_ID_B), env.cycle() + 2);
    env.wait_verdicts();
    expect_counter(CNT_DUPLICATE_B, duplicate_b + 1);
    jobs[3] = env.send(PORT_B, prp(source, 16'h0300, LAN_ID_B), env.cycle() + 2);
    env.wait_verdicts();
    expect_counter(CNT_MULTI_B, multi_b + 1);
    expect_end("PRP first copy", PORT_A, jobs[0], 3'b100, REASON_ACCEPT);
    expect_end("PRP second copy on A", PORT_A, jobs[1], 3'b000, REASON_DUPLICATE);
    expect_end("PRP copy on B", PORT_B, jobs[2], 3'b000, REASON_DUPLICATE);
    expect_end("PRP second copy on B", PORT_B, jobs[3], 3'b000, REASON_DUPLICATE);
    progress("PRP multi and duplicate counts");
  endtask

  task body();
    env.configure(1'b0, 1'b1);
    entry_evicted_in_flight();
    entry_swept_in_flight();
    take_back_keeps_other_copy();
    take_back_by_key();
    own_key_present();
    runt_head_after_end();
    env.require_cover('{"take-back in another way"});
    env.require_cover('{"good end token misses its head token's entry"});
    env.read_counters();
    env.configure(1'b1, 1'b1);
    prp_multi_and_duplicate();
    env.read_counters();
    env.check_table(16);
  endtask
endclass
