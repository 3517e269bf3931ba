// Duplicate table unit tests

function automatic void check_ram_clear(string when);
  for (int bucket = 0; bucket < BUCKETS; bucket++) begin
    if (u_dut.u_table_ram.memory_array[bucket] != '0) begin
      fail($sformatf("bucket %0d not cleared %s", bucket, when));
      break;
    end
  end
endfunction

// Check one result against the values that a row of the verdict tables gives
function automatic void expect_result(string label, int id, bit forward, dmp_hsr_dest_t dest,
                                      dmp_hsr_edit_e edit, dmp_hsr_reason_e reason);
  dmp_hsr_result_t result;
  result = result_of(id);
  if (result.forward != forward || result.dest != dest || result.edit != edit
      || result.reason != reason) begin
    fail($sformatf(
         "%s: %s, expected forward %0d dest %03b edit %0d reason %0d",
         label,
         result_text(
             result
         ),
         forward,
         dest,
         edit,
         reason
         ));
  end
endfunction

function automatic dmp_hsr_dest_t dest_of(bit to_a, bit to_b, bit to_i);
  dmp_hsr_dest_t dest;
  dest.to_a = to_a;
  dest.to_b = to_b;
  dest.to_i = to_i;
  return dest;
endfunction

function automatic dmp_hsr_dest_t toward(int side);
  return dest_of(side == 0, side == 1, 0);
endfunction

// Queue a frame and wait for its verdicts
task automatic run_frame(frame_t frame, output int head_id, output int end_id);
  send_frame(frame, head_id, end_id);
  wait_idle();
endtask

// HSR rows for frames from one ring port, with cut-through on or off
task automatic hsr_rows(int side, bit cut_through);
  int                     other;
  key_t                   key;
  key_t                   own_key;
  frame_t                 frame;
  int                     head_id;
  int                     end_id;
  bit              [15:0] seq_before;
  dmp_hsr_bucket_t        data;

  other = 1 - side;
  $display("cycle %0d: HSR rows from port %0d, cut-through %0d", cycle, side, cut_through);
  key = random_key();

  // First copy
  frame = default_frame(side, key);
  frame.cut_through = cut_through;
  frame.with_head = cut_through;
  run_frame(frame, head_id, end_id);
  if (cut_through) begin
    expect_result("first copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("first copy end", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  end else begin
    expect_result("first copy end", end_id, 0, dest_of(other == 0, other == 1, 1), EDIT_STRIP,
                  REASON_ACCEPT);
  end

  // Copy from the other port, forwarded the other way and not delivered
  frame = default_frame(other, key);
  frame.cut_through = cut_through;
  frame.with_head = cut_through;
  run_frame(frame, head_id, end_id);
  if (cut_through) begin
    expect_result("second copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("second copy end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  end else begin
    expect_result("second copy end", end_id, 0, toward(side), EDIT_NONE, REASON_DUPLICATE);
  end
  check(result_of(end_id).events.duplicate, "second copy counts a duplicate");

  // Copy again on the first port, already sent on
  frame = default_frame(side, key);
  frame.cut_through = cut_through;
  frame.with_head = cut_through;
  run_frame(frame, head_id, end_id);
  if (cut_through) expect_result("looping copy head", head_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  expect_result("looping copy end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  check(result_of(end_id).events.multi, "looping copy counts multi");

  // Own frame sent from I and back from the ring
  seq_before = table_regs_seq_counter;
  own_key = random_key();
  frame = default_frame(2, own_key);
  frame.lsdu_size = 12'd60;
  run_frame(frame, head_id, end_id);
  expect_result("own frame from I", end_id, 0, dest_of(1, 1, 0), EDIT_ADD, REASON_ACCEPT);
  check(result_of(end_id).seq == seq_before && result_of(end_id).lsdu_size == 12'd60,
        "frame from I takes the counter and its LSDU size");
  check(table_regs_seq_counter == seq_before + 16'd1, "sequence counter steps");
  own_key.seq = seq_before;
  frame = default_frame(side, own_key);
  frame.cut_through = cut_through;
  frame.with_head = cut_through;
  run_frame(frame, head_id, end_id);
  if (cut_through) expect_result("own copy head", head_id, 0, '0, EDIT_NONE, REASON_OWN);
  expect_result("own copy end", end_id, 0, '0, EDIT_NONE, REASON_OWN);
  check(result_of(end_id).events.own_rx, "own copy counts");
  read_bucket(bucket_of(own_key), data);
  check(flags_of_key(data, own_key) == (side == 0 ? 6'b101111 : 6'b011111),
        "own entry flags after the ring copy");

  // Untagged frames
  frame = default_frame(side, random_key());
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  frame.da_class = DA_LINK_LOCAL;
  frame.cut_through = cut_through;
  run_frame(frame, head_id, end_id);
  expect_result("untagged link-local", end_id, 0, dest_of(0, 0, 1), EDIT_NONE, REASON_LINK_LOCAL);
  frame.da_class = DA_UNICAST;
  run_frame(frame, head_id, end_id);
  expect_result("untagged", end_id, 0, '0, EDIT_NONE, REASON_UNTAGGED);
  set_config(regs_units_config.forget_time, 1);
  run_frame(frame, head_id, end_id);
  expect_result("untagged delivered", end_id, 0, dest_of(0, 0, 1), EDIT_NONE, REASON_UNTAGGED);
  set_config(regs_units_config.forget_time, 0);

  // Bad tag and MAC error
  key = random_key();
  frame = default_frame(side, key);
  frame.cut_through = cut_through;
  frame.with_head = cut_through;
  frame.tag_good = 0;
  run_frame(frame, head_id, end_id);
  if (cut_through) expect_result("bad tag head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("bad tag end", end_id, 0, '0, EDIT_NONE, REASON_BAD_TAG);
  check(result_of(end_id).events.error, "bad tag counts an error");
  read_bucket(bucket_of(key), data);
  check(ways_holding(data, key) == 0, "bad tag leaves no entry");
  frame.tag_good = 1;
  frame.mac_error = 1;
  frame.seq = frame.seq + 16'd1;
  run_frame(frame, head_id, end_id);
  expect_result("MAC error end", end_id, 0, '0, EDIT_NONE, REASON_MAC_ERROR);
  check(result_of(end_id).events.error, "MAC error counts an error");

  // Head tokens without cut-through give no head verdict
  if (!cut_through) begin
    frame = default_frame(side, random_key());
    frame.cut_through = 0;
    frame.with_head = 1;
    run_frame(frame, head_id, end_id);
    check(!result_of(head_id).valid, "no head verdict without cut-through");
    expect_result("end with head sent", end_id, 0, dest_of(other == 0, other == 1, 1), EDIT_STRIP,
                  REASON_ACCEPT);
  end
endtask

// Frames from I in one mode
task automatic interlink_rows(dmp_hsr_mode_e mode);
  frame_t                 frame;
  int                     head_id;
  int                     end_id;
  bit              [15:0] seq_before;
  key_t                   key;
  dmp_hsr_bucket_t        data;

  $display("cycle %0d: frames from I, mode %0d", cycle, mode);
  seq_before = table_regs_seq_counter;
  key = random_key();
  frame = default_frame(2, key);
  frame.mode = mode;
  frame.da_class = DA_LINK_LOCAL;
  run_frame(frame, head_id, end_id);
  expect_result("link-local from I", end_id, 0, dest_of(1, 1, 0), EDIT_NONE, REASON_LINK_LOCAL);
  frame.da_class  = DA_MULTICAST;
  frame.mac_error = 1;
  run_frame(frame, head_id, end_id);
  expect_result("MAC error from I", end_id, 0, '0, EDIT_NONE, REASON_MAC_ERROR);
  frame.mac_error  = 0;
  frame.hsr_tagged = 1;
  run_frame(frame, head_id, end_id);
  if (mode == MODE_HSR) begin
    expect_result("tagged from I", end_id, 0, '0, EDIT_NONE, REASON_TAGGED_IN);
    check(table_regs_seq_counter == seq_before, "no SeqNr taken");
  end else begin
    expect_result("tagged from I in PRP", end_id, 0, dest_of(1, 1, 0), EDIT_ADD, REASON_ACCEPT);
    check(table_regs_seq_counter == seq_before + 16'd1, "PRP frame from I takes a SeqNr");
    key.seq = seq_before;
    read_bucket(bucket_of(key), data);
    check(ways_holding(data, key) == 0, "PRP frame from I inserts nothing");
  end
endtask

task automatic test_hsr_rows();
  for (int side = 0; side < 2; side++) begin
    hsr_rows(side, 1);
    hsr_rows(side, 0);
  end
  interlink_rows(MODE_HSR);
endtask

task automatic prp_rows(int side);
  int     other;
  key_t   key;
  frame_t frame;
  int     head_id;
  int     end_id;

  other = 1 - side;
  $display("cycle %0d: PRP rows from port %0d", cycle, side);
  key = random_key();
  frame = default_frame(side, key);
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  run_frame(frame, head_id, end_id);
  expect_result("first copy", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  check(result_of(end_id).events.rx && !result_of(end_id).events.wrong_lan, "first copy counts");

  frame = default_frame(other, key);
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  run_frame(frame, head_id, end_id);
  expect_result("second copy", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  check(result_of(end_id).events.duplicate && !result_of(end_id).events.multi,
        "second copy counts a duplicate");
  run_frame(frame, head_id, end_id);
  expect_result("third copy", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  check(result_of(end_id).events.multi && !result_of(end_id).events.duplicate,
        "third copy counts multi");

  // Wrong LanId, handled as valid
  frame = default_frame(side, random_key());
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  frame.lan_id = side == 0 ? 4'hB : 4'hA;
  run_frame(frame, head_id, end_id);
  expect_result("wrong LAN", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  check(result_of(end_id).events.wrong_lan, "wrong LAN counts");

  // No trailer, link-local, MAC error
  frame.lan_id = side == 0 ? 4'hA : 4'hB;
  frame.trailer_good = 0;
  run_frame(frame, head_id, end_id);
  expect_result("no trailer", end_id, 0, dest_of(0, 0, 1), EDIT_NONE, REASON_NO_TRAILER);
  check(result_of(end_id).seq == 0 && !result_of(end_id).events.rx, "no trailer has no SeqNr");
  frame.da_class = DA_LINK_LOCAL;
  run_frame(frame, head_id, end_id);
  expect_result("link-local", end_id, 0, dest_of(0, 0, 1), EDIT_NONE, REASON_LINK_LOCAL);
  frame.da_class = DA_MULTICAST;
  frame.trailer_good = 1;
  frame.mac_error = 1;
  run_frame(frame, head_id, end_id);
  expect_result("MAC error", end_id, 0, '0, EDIT_NONE, REASON_MAC_ERROR);
  check(result_of(end_id).events.error, "MAC error counts");
endtask

task automatic test_prp_rows();
  prp_rows(0);
  prp_rows(1);
  interlink_rows(MODE_PRP);
endtask

// Both copies of a frame in adjacent slots of one period
task automatic test_adjacent();
  key_t            key;
  frame_t          frame;
  int              head_id   [2];
  int              end_id    [2];
  longint          start;
  int              delivered;
  dmp_hsr_bucket_t data;

  for (int trial = 0; trial < 24; trial++) begin
    dmp_hsr_mode_e mode;
    bit            cut_through;
    mode = trial % 3 == 2 ? MODE_PRP : MODE_HSR;
    cut_through = trial % 3 == 0;
    key = random_key();
    start = slot_cycle(0, cycle + 2) + 12 * (trial % 2);
    for (int side = 0; side < 2; side++) begin
      frame = default_frame(side, key);
      frame.mode = mode;
      frame.cut_through = cut_through;
      frame.with_head = mode == MODE_HSR && cut_through;
      frame.hsr_tagged = mode == MODE_HSR;
      frame.head_at = start - cycle;
      frame.end_at = start + 4 - cycle;
      send_frame(frame, head_id[side], end_id[side]);
    end
    wait_idle();
    delivered = 0;
    for (int side = 0; side < 2; side++) begin
      delivered += result_of(end_id[side]).dest.to_i;
      if (mode == MODE_HSR) begin
        dmp_hsr_dest_t dest;
        dest = result_of(end_id[side]).dest;
        check(cut_through ? result_of(head_id[side]).forward : dest[1-side], $sformatf(
              "copy from port %0d not forwarded", side));
      end
    end
    check(delivered == 1, $sformatf("trial %0d: %0d copies delivered", trial, delivered));
    check(result_of(end_id[0]).dest.to_i, "the copy decided first is delivered");
    read_bucket(bucket_of(key), data);
    check(ways_holding(data, key) == 1, "one entry for the key");
  end
  $display("cycle %0d: %0d adjacent pairs checked", cycle, 24);
endtask

// A token that reads the bucket 2, 4, 6 and 12 cycles after a write-back
task automatic test_distance();
  int unsigned     bucket;
  key_t            keys     [8];
  frame_t          frame;
  int              head_id;
  int              end_id;
  int              ids      [4];
  longint          start;
  dmp_hsr_bucket_t data;
  int              distances[4] = '{2, 4, 6, 12};

  foreach (distances[index]) begin
    $display("cycle %0d: distance %0d", cycle, distances[index]);

    // Two keys of one bucket, each inserting
    bucket  = $urandom_range(BUCKETS - 1);
    keys[0] = key_in_bucket({16'h0300, $urandom}, bucket, 6'($urandom));
    keys[1] = key_in_bucket({16'h0301, $urandom}, bucket, 6'($urandom));
    start   = slot_cycle(0, cycle + 2);

    // An end-only frame on A goes ahead of the A frame in the end queue
    if (distances[index] == 4) begin
      frame = default_frame(0, keys[1]);
      frame.with_head = 0;
      frame.cut_through = 0;
      frame.end_at = start + 4 - cycle;
      send_frame(frame, ids[2], ids[3]);
    end
    frame = default_frame(0, keys[0]);
    frame.head_at = start - cycle;
    frame.end_at = start + 60 - cycle;
    send_frame(frame, ids[0], ids[1]);
    case (distances[index])
      2: begin
        frame = default_frame(1, keys[1]);
        frame.head_at = start - cycle;
        frame.end_at = start + 60 - cycle;
      end
      4: begin
        frame.with_head = 0;
      end
      6: begin
        frame = default_frame(1, keys[1]);
        frame.with_head = 0;
        frame.cut_through = 0;
        frame.end_at = start + 6 - cycle;
      end
      default: begin
        frame = default_frame(0, keys[1]);
        frame.head_at = start + 12 - cycle;
        frame.end_at = start + 72 - cycle;
      end
    endcase
    if (distances[index] != 4) send_frame(frame, ids[2], ids[3]);
    wait_idle();
    read_bucket(bucket, data);
    check(ways_holding(data, keys[0]) == 1 && ways_holding(data, keys[1]) == 1, $sformatf(
          "distance %0d: an insert was lost", distances[index]));

    // One key, where the later token depends on the earlier write
    keys[2] = key_in_bucket({16'h0302, $urandom}, bucket, 6'($urandom));
    start   = slot_cycle(0, cycle + 2);
    case (distances[index])
      2: begin
        frame = default_frame(0, keys[2]);
        frame.mode = MODE_PRP;
        frame.hsr_tagged = 0;
        frame.with_head = 0;
        frame.end_at = start + 4 - cycle;
        send_frame(frame, head_id, ids[0]);
        frame.side   = 1;
        frame.lan_id = 4'hB;
        send_frame(frame, head_id, ids[1]);
        wait_idle();
        expect_result("PRP copy 2 cycles behind", ids[1], 0, '0, EDIT_NONE, REASON_DUPLICATE);
      end
      4: begin
        frame = default_frame(0, keys[2]);
        frame.with_head = 0;
        frame.cut_through = 0;
        frame.end_at = start + 4 - cycle;
        send_frame(frame, head_id, ids[2]);
        frame = default_frame(0, keys[2]);
        frame.head_at = start - cycle;
        frame.end_at = start + 60 - cycle;
        send_frame(frame, ids[0], ids[1]);
        wait_idle();
        expect_result("end 4 cycles behind its sent_b", ids[2], 0, dest_of(0, 0, 1), EDIT_STRIP,
                      REASON_ACCEPT);
        check(result_of(ids[2]).events.multi, "seen on A by the earlier frame");
      end
      6: begin
        frame = default_frame(0, keys[2]);
        frame.head_at = start - cycle;
        frame.end_at = start + 60 - cycle;
        send_frame(frame, ids[0], ids[1]);
        frame = default_frame(1, keys[2]);
        frame.with_head = 0;
        frame.cut_through = 0;
        frame.end_at = start + 6 - cycle;
        send_frame(frame, head_id, ids[2]);
        wait_idle();
        expect_result("B end 6 cycles behind", ids[2], 0, dest_of(1, 0, 1), EDIT_STRIP,
                      REASON_ACCEPT);
        expect_result("A end afterwards", ids[1], 0, '0, EDIT_NONE, REASON_DUPLICATE);
      end
      default: begin
        frame = default_frame(0, keys[2]);
        frame.mode = MODE_PRP;
        frame.hsr_tagged = 0;
        frame.with_head = 0;
        frame.end_at = start + 4 - cycle;
        send_frame(frame, head_id, ids[0]);
        frame.end_at = start + 16 - cycle;
        send_frame(frame, head_id, ids[1]);
        wait_idle();
        expect_result("PRP copy 12 cycles behind", ids[1], 0, '0, EDIT_NONE, REASON_DUPLICATE);
        check(result_of(ids[1]).events.multi, "same LAN counts multi");
      end
    endcase
    read_bucket(bucket, data);
    check(ways_holding(data, keys[2]) == 1, "one entry for the key");
  end
endtask

// Fill one bucket with live entries and insert more
task automatic fill_bucket(int unsigned bucket, dmp_hsr_mode_e mode, bit both_sides, int count,
                           longint spacing, int base, output int end_ids[$], ref key_t keys[$]);
  frame_t frame;
  int     head_id;
  int     end_id;
  for (int index = 0; index < count; index++) begin
    key_t key;
    key = key_in_bucket({16'h0400, 16'(base + index), 16'h5a5a}, bucket, 6'(index));
    keys.push_back(key);
    for (int side = 0; side < (both_sides ? 2 : 1); side++) begin
      frame = default_frame(side, key);
      frame.mode = mode;
      frame.hsr_tagged = mode == MODE_HSR;
      frame.trailer_good = mode == MODE_PRP;
      frame.with_head = 0;
      frame.cut_through = 0;
      run_frame(frame, head_id, end_id);
      if (side == 0) end_ids.push_back(end_id);
    end
    if (spacing > 0) wait_cycles(int'(spacing));
  end
endtask

task automatic test_full_bucket();
  int unsigned     bucket;
  key_t            keys   [$];
  int              end_ids[$];
  dmp_hsr_bucket_t data;

  // PRP entries seen on A only, stamps a unit apart
  $display("cycle %0d: bucket of live PRP entries", cycle);
  bucket = $urandom_range(BUCKETS - 1);
  fill_bucket(bucket, MODE_PRP, 0, 7, UNIT, 0, end_ids, keys);
  for (int index = 0; index < 5; index++) begin
    check(!result_of(end_ids[index]).events.live_evict, "no eviction while ways are free");
  end
  check(result_of(end_ids[5]).events.live_evict && result_of(end_ids[5]).events.unique_a,
        "sixth key evicts a live entry");
  check(result_of(end_ids[6]).events.live_evict, "seventh key evicts a live entry");
  read_bucket(bucket, data);
  check(ways_holding(data, keys[0]) == 0 && ways_holding(data, keys[1]) == 0,
        "the two oldest entries left");
  check(
      data[0].tag == {keys[5].sa, keys[5].seq[15:10]}
        && data[1].tag == {keys[6].sa, keys[6].seq[15:10]},
      "new keys took the oldest ways");

  // HSR entries seen on both ports leave without a live eviction
  $display("cycle %0d: bucket of HSR entries seen on both ports", cycle);
  bucket = (bucket + 1) % BUCKETS;
  keys.delete();
  end_ids.delete();
  fill_bucket(bucket, MODE_HSR, 1, 6, 0, 100, end_ids, keys);
  check(!result_of(end_ids[5]).events.live_evict && !result_of(end_ids[5]).events.unique_a,
        "entry seen on both ports is not a live eviction");
  read_bucket(bucket, data);
  check(ways_holding(data, keys[0]) == 0, "same stamp: the lowest way is replaced");

  // End token whose entry was evicted after its head token
  $display("cycle %0d: end token after its entry left the table", cycle);
  bucket = (bucket + 1) % BUCKETS;
  begin
    key_t   key;
    frame_t frame;
    int     head_id;
    int     end_id;
    int     other_head;
    int     other_end;
    key = key_in_bucket(48'h0400_0000_7777, bucket, 6'd40);
    frame = default_frame(0, key);
    frame.head_at = 1;
    frame.end_at = 400;
    send_frame(frame, head_id, end_id);
    for (int index = 0; index < 5; index++) begin
      frame = default_frame(1, key_in_bucket({16'h0410, 16'(index), 16'h1234}, bucket, 6'(index)));
      frame.with_head = 0;
      frame.cut_through = 0;
      frame.end_at = 20 + 40 * index;
      send_frame(frame, other_head, other_end);
    end
    wait_idle();
    check(result_of(other_end).events.live_evict, "the head token's entry was evicted");
    expect_result("end after eviction", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
    read_bucket(bucket, data);
    check(flags_of_key(data, key) == 6'b100010, "end token inserts seen_a and delivered");
    frame = default_frame(0, key);
    run_frame(frame, head_id, end_id);
    expect_result("copy after the new entry", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("copy after the new entry", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  end

  // HSR entries seen on A only
  $display("cycle %0d: bucket of HSR entries waiting for a copy", cycle);
  bucket = (bucket + 1) % BUCKETS;
  keys.delete();
  end_ids.delete();
  fill_bucket(bucket, MODE_HSR, 0, 6, 0, 200, end_ids, keys);
  check(result_of(end_ids[5]).events.live_evict, "HSR entry waiting for B is a live eviction");
endtask

// An entry that expires between two copies
task automatic test_expire();
  key_t            key;
  frame_t          frame;
  int              head_id;
  int              end_id;
  dmp_hsr_bucket_t data;

  set_config(2, 0);
  for (int trial = 0; trial < 2; trial++) begin
    dmp_hsr_mode_e mode;
    mode = trial == 0 ? MODE_PRP : MODE_HSR;
    $display("cycle %0d: copy after expiry, mode %0d", cycle, mode);
    key = random_key();
    frame = default_frame(0, key);
    frame.mode = mode;
    frame.hsr_tagged = mode == MODE_HSR;
    frame.with_head = mode == MODE_HSR;
    run_frame(frame, head_id, end_id);
    frame.side   = 1;
    frame.lan_id = 4'hB;
    run_frame(frame, head_id, end_id);
    check(result_of(end_id).reason == REASON_DUPLICATE, "copy within the forget time");
    wait_cycles(int'(2 * UNIT) + 100);
    run_frame(frame, head_id, end_id);
    expect_result("copy after expiry", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
    if (mode == MODE_HSR) check(result_of(head_id).forward, "forwarded again after expiry");
    read_bucket(bucket_of(key), data);
    check(ways_holding(data, key) == 1, "new entry in the way of the expired one");
  end

  // End token of a frame whose entry was swept after its head token
  $display("cycle %0d: end token after the sweeper freed its entry", cycle);
  key = random_key();
  frame = default_frame(0, key);
  frame.head_at = 1;
  frame.end_at = 2 * BUCKETS * 12 + int'(3 * UNIT);
  send_frame(frame, head_id, end_id);
  wait_idle();
  expect_result("head before the sweep", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("end after the sweep", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  read_bucket(bucket_of(key), data);
  check(flags_of_key(data, key) == 6'b100010, "end token inserts seen_a and delivered");

  // Count a second copy on B as multi although its entry expired between its two tokens
  $display("cycle %0d: second copy on B whose entry expires after its head token", cycle);
  set_config(1, 0);
  key = random_key();
  while ((cycle - ready_cycle) % longint'(UNIT) > 100) wait_cycles(1);
  frame = default_frame(1, key);
  run_frame(frame, head_id, end_id);
  frame.end_at = int'(UNIT) + 200;
  send_frame(frame, head_id, end_id);
  wait_idle();
  expect_result("second copy on B, head", head_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  expect_result("second copy on B, end", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  check(result_of(end_id).events.multi, "B copy seen on B before counts multi");
  set_config(FORGET_TIME_RESET, 0);
endtask

// The sweeper frees expired entries and counts those seen on one LAN
task automatic test_sweep();
  int unsigned     bucket;
  int unsigned     full_bucket;
  key_t            keys        [$];
  int              end_ids     [$];
  int              first_id;
  int              unique_a;
  int              unique_b;
  int              visit_a;
  int              visit_b;
  dmp_hsr_bucket_t data;
  frame_t          frame;
  int              head_id;
  int              end_id;

  set_config(1, 0);
  bucket   = $urandom_range(BUCKETS - 1);
  first_id = next_id;
  fill_bucket(bucket, MODE_PRP, 0, 3, 0, 300, end_ids, keys);
  fill_bucket(bucket, MODE_PRP, 1, 1, 0, 310, end_ids, keys);
  frame = default_frame(1, key_in_bucket(48'h0500_0000_0001, bucket, 6'd9));
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  run_frame(frame, head_id, end_id);
  frame = default_frame(0, key_in_bucket(48'h0500_0000_0002, (bucket + 7) % BUCKETS, 6'd3));
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  run_frame(frame, head_id, end_id);

  // Fill a second bucket with five entries seen on one LAN only, three on A and two on B
  full_bucket = (bucket + BUCKETS / 2) % BUCKETS;
  fill_bucket(full_bucket, MODE_PRP, 0, 3, 0, 320, end_ids, keys);
  for (int index = 0; index < 2; index++) begin
    frame =
        default_frame(1, key_in_bucket(48'h0500_0000_0010 + 48'(index), full_bucket, 6'(index)));
    frame.mode = MODE_PRP;
    frame.hsr_tagged = 0;
    frame.with_head = 0;
    run_frame(frame, head_id, end_id);
  end
  $display("cycle %0d: entries in place, waiting for the sweeper", cycle);
  wait_cycles(4 * BUCKETS * 12 + int'(2 * UNIT));
  wait_idle();

  // Sum the sweep counts, and find the largest count of one visit
  unique_a = 0;
  unique_b = 0;
  visit_a  = 0;
  visit_b  = 0;
  foreach (dut_results[id]) begin
    if (id >= first_id && dut_results[id].kind == KIND_MAINT) begin
      unique_a += dut_results[id].events.unique_a;
      unique_b += dut_results[id].events.unique_b;
      if (dut_results[id].events.unique_a + dut_results[id].events.unique_b > visit_a + visit_b)
      begin
        visit_a = dut_results[id].events.unique_a;
        visit_b = dut_results[id].events.unique_b;
      end
    end
  end
  $display("cycle %0d: sweeper counted unique A %0d, unique B %0d, at most A %0d and B %0d a visit",
           cycle, unique_a, unique_b, visit_a, visit_b);
  check(unique_a == 7 && unique_b == 3, "sweeper counts every entry seen on one LAN");
  check(visit_a == 3 && visit_b == 2, "one visit counts all five entries of a bucket");
  read_bucket(bucket, data);
  check(data == '0, "swept bucket is empty");
  read_bucket(full_bucket, data);
  check(data == '0, "full bucket is empty after one visit");
  set_config(FORGET_TIME_RESET, 0);
endtask

// A MAC error takes back what its head token set
task automatic test_takeback();
  bit              [47:0] source;
  key_t                   real_key;
  key_t                   wrong_key;
  frame_t                 frame;
  int                     head_id;
  int                     end_id;
  dmp_hsr_bucket_t        data;

  for (int trial = 0; trial < 2; trial++) begin
    bit bad_tag;
    bad_tag = trial == 1;
    source  = {16'h0600, $urandom};

    // Corrupted SeqNr: the head forwards another key
    $display("cycle %0d: take-back with a corrupted SeqNr, bad tag %0d", cycle, bad_tag);
    real_key = '{sa: source, seq: 16'h1234};
    wrong_key = '{sa: source, seq: 16'h1235};
    frame = default_frame(0, wrong_key);
    frame.mac_error = !bad_tag;
    frame.tag_good = !bad_tag;
    run_frame(frame, head_id, end_id);
    expect_result("corrupted copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    check(result_of(end_id).reason == (bad_tag ? REASON_BAD_TAG : REASON_MAC_ERROR),
          "corrupted copy discarded");
    read_bucket(bucket_of(wrong_key), data);
    check(ways_holding(data, wrong_key) == 0, "corrupted key freed");
    frame = default_frame(1, real_key);
    run_frame(frame, head_id, end_id);
    expect_result("good copy on B", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
    frame = default_frame(0, wrong_key);
    run_frame(frame, head_id, end_id);
    expect_result("real frame of the corrupted key", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("real frame delivered", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);

    // Correct SeqNr: the other copy is still forwarded and delivered
    $display("cycle %0d: take-back with a correct SeqNr", cycle);
    real_key = '{sa: source, seq: 16'h2000};
    frame = default_frame(0, real_key);
    frame.mac_error = !bad_tag;
    frame.tag_good = !bad_tag;
    run_frame(frame, head_id, end_id);
    frame = default_frame(1, real_key);
    run_frame(frame, head_id, end_id);
    expect_result("other copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("other copy delivered", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);

    // Head hit: only the flags that the head set go
    $display("cycle %0d: take-back after a hit", cycle);
    real_key = '{sa: source, seq: 16'h3000};
    frame = default_frame(1, real_key);
    run_frame(frame, head_id, end_id);
    frame = default_frame(0, real_key);
    frame.mac_error = !bad_tag;
    frame.tag_good = !bad_tag;
    run_frame(frame, head_id, end_id);
    expect_result("errored copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    read_bucket(bucket_of(real_key), data);
    check(flags_of_key(data, real_key) == 6'b011010, "flags of the good copy remain");

    // The other copy hits the entry that the errored head inserted, and keeps its flags
    $display("cycle %0d: take-back after the other copy hit the inserted entry", cycle);
    real_key = '{sa: source, seq: 16'h4000};
    frame = default_frame(0, real_key);
    frame.head_at = 1;
    frame.end_at = 80;
    frame.mac_error = !bad_tag;
    frame.tag_good = !bad_tag;
    send_frame(frame, head_id, end_id);
    frame = default_frame(1, real_key);
    frame.head_at = 20;
    frame.end_at = 40;
    send_frame(frame, head_id, end_id);
    wait_idle();
    expect_result("other copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("other copy delivered", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
    read_bucket(bucket_of(real_key), data);
    check(flags_of_key(data, real_key) == 6'b011010, "flags of the other copy remain");
    frame = default_frame(1, real_key);
    run_frame(frame, head_id, end_id);
    expect_result("looping copy head", head_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
    expect_result("looping copy end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);

    // Without cut-through an errored frame is never forwarded
    frame = default_frame(0, random_key());
    frame.cut_through = 0;
    frame.with_head = 0;
    frame.mac_error = !bad_tag;
    frame.tag_good = !bad_tag;
    run_frame(frame, head_id, end_id);
    check(result_of(end_id).dest == '0, "errored frame not forwarded");
  end
endtask

// End token taken before the head token of a short frame
task automatic test_runt();
  key_t            key;
  frame_t          frame;
  int              head_id;
  int              end_id;
  longint          start;
  dmp_hsr_bucket_t data;

  for (int trial = 0; trial < 4; trial++) begin
    int side;
    side = trial % 2;
    key  = random_key();
    $display("cycle %0d: runt on port %0d, MAC error %0d", cycle, side, trial / 2);
    start = slot_cycle(side, cycle + 2);
    frame = default_frame(side, key);
    frame.head_at = start + 1 - cycle;
    frame.end_at = start + 2 - cycle;
    frame.mac_error = trial >= 2;
    run_frame(frame, head_id, end_id);
    expect_result("runt head", head_id, 0, '0, EDIT_NONE, REASON_FRAME_ENDED);
    if (trial < 2) begin
      expect_result("runt end", end_id, 0, dest_of(side == 1, side == 0, 1), EDIT_STRIP,
                    REASON_ACCEPT);
      frame = default_frame(1 - side, key);
      run_frame(frame, head_id, end_id);
      expect_result("other copy head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
      expect_result("other copy end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
    end else begin
      expect_result("runt end", end_id, 0, '0, EDIT_NONE, REASON_MAC_ERROR);
      read_bucket(bucket_of(key), data);
      check(ways_holding(data, key) == 0, "errored runt leaves no entry");
    end
  end
endtask

// Sequence counter writes and roll-over
task automatic test_seq_rollover();
  frame_t                 frame;
  int                     head_id;
  int                     end_id;
  bit              [15:0] expected;
  key_t                   key;
  dmp_hsr_bucket_t        data;

  seq_write_value = 16'hFFFE;
  seq_write_at = cycle + 2;
  wait_cycles(30);
  check(table_regs_seq_counter == 16'hFFFE, "written value taken in the maintenance slot");
  expected = 16'hFFFE;
  for (int index = 0; index < 6; index++) begin
    key = random_key();
    frame = default_frame(2, key);
    frame.mode = index < 4 ? MODE_HSR : MODE_PRP;
    run_frame(frame, head_id, end_id);
    check(result_of(end_id).seq == expected, $sformatf(
          "frame %0d took %04h, expected %04h", index, result_of(end_id).seq, expected));
    if (index < 4) begin
      key.seq = expected;
      read_bucket(bucket_of(key), data);
      check(flags_of_key(data, key) == 6'b001111, "own entry inserted");
    end
    expected++;
  end
  check(table_regs_seq_counter == 16'h0004, "counter after roll-over");
  $display("cycle %0d: counter rolled over to %04h", cycle, table_regs_seq_counter);
endtask

// Host reads, including one two cycles behind an insert
task automatic test_host_read();
  key_t                   key;
  frame_t                 frame;
  int                     head_id;
  int                     end_id;
  int                     read_id;
  longint                 start;
  dmp_hsr_bucket_t        data;
  bit              [15:0] seq;

  for (int trial = 0; trial < 8; trial++) begin
    seq = table_regs_seq_counter;
    key = random_key();
    start = slot_cycle(4, cycle + 2);
    frame = default_frame(2, key);
    frame.end_at = start - cycle;
    send_frame(frame, head_id, end_id);
    key.seq = seq;
    read_id = host_read_at(bucket_of(key), start + 1);
    wait_idle();
    check(flags_of_key(read_results[read_id], key) == 6'b001111,
          "host read two cycles behind the insert");
  end
  for (int trial = 0; trial < 64; trial++) void'(host_read($urandom_range(BUCKETS - 1)));
  wait_idle();
  $display("cycle %0d: host reads checked %0d", cycle, reads_checked);
endtask

// Flush with frames in flight
task automatic test_flush();
  key_t            keys        [$];
  frame_t          frame;
  int              head_id;
  int              end_id;
  int              flush_ids   [$];
  int              busy_cycles;
  dmp_hsr_bucket_t data;
  longint          start;

  for (int index = 0; index < 20; index++) begin
    keys.push_back(random_key());
    frame = default_frame(index % 2, keys[index]);
    run_frame(frame, head_id, end_id);
  end

  // Frames decided during the flush are handled as disabled
  $display("cycle %0d: flush", cycle);
  start = cycle + 5;
  flush_at = start;
  for (int index = 0; index < 6; index++) begin
    frame = default_frame(index % 2, random_key());
    frame.head_at = 6 + 180 * index;
    frame.end_at = 6 + 180 * index + 30;
    send_frame(frame, head_id, end_id);
    flush_ids.push_back(end_id);
  end
  void'(host_read(bucket_of(keys[0])));
  busy_count = 0;
  wait_cycles(8);
  while (table_regs_flush_busy) wait_cycles(1);
  wait_idle();
  busy_cycles = int'(busy_count);
  check(busy_cycles == 1026, $sformatf("flush busy for %0d cycles", busy_cycles));
  foreach (flush_ids[index]) begin
    check(result_of(flush_ids[index]).reason == REASON_DISABLED, "frame during flush disabled");
  end
  check_ram_clear("by the flush");
  frame = default_frame(1, keys[0]);
  run_frame(frame, head_id, end_id);
  expect_result("copy after flush", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
endtask

// Random traffic
task automatic random_traffic(int unsigned cycles, int unsigned load_percent, bit flushes);
  key_t                 pool        [           $];
  int unsigned          buckets     [POOL_BUCKETS];
  bit            [47:0] sources     [     SOURCES];
  longint               port_free   [           3];
  longint               phase_end;
  dmp_hsr_mode_e        mode;
  bit                   cut_through;
  bit                   enable;
  frame_t               frame;
  int                   head_id;
  int                   end_id;
  int                   length;

  foreach (sources[index]) sources[index] = {16'h0700 + 16'(index), $urandom};
  foreach (buckets[index]) buckets[index] = $urandom_range(BUCKETS - 1);
  for (int index = 0; index < POOL_KEYS; index++) begin
    pool.push_back(key_in_bucket(sources[index%SOURCES], buckets[index%POOL_BUCKETS], 6'($urandom)
                   ));
  end
  port_free = '{default: cycle};
  phase_end = cycle;
  mode = MODE_HSR;
  cut_through = 1;
  enable = 1;

  for (int unsigned step = 0; step < cycles; step++) begin
    wait_cycles(1);

    // New configuration phase
    if (cycle >= phase_end) begin
      mode = $urandom_range(99) < 60 ? MODE_HSR : MODE_PRP;
      cut_through = $urandom_range(99) < 70;
      enable = $urandom_range(99) < 90;
      phase_end = cycle + $urandom_range(20000, 2000);
      if (!enable && flushes && !table_regs_flush_busy && flush_at < cycle) begin
        flush_at = cycle + $urandom_range(200, 20);
      end
    end

    // Ring ports
    for (int side = 0; side < 2; side++) begin
      if (cycle >= port_free[side] && $urandom_range(99) < load_percent / (side == 0 ? 1 : 4)) begin
        key_t key;
        if ($urandom_range(99) < 15 && own_keys.size() != 0) begin
          key = own_keys[$urandom_range(own_keys.size()-1)];
        end else if ($urandom_range(99) < 90) begin
          key = pool[$urandom_range(pool.size()-1)];
        end else begin
          key = random_key();
        end
        frame = default_frame(side, key);
        frame.mode = mode;
        frame.cut_through = cut_through;
        frame.enable = enable;
        frame.mac_error = $urandom_range(99) < 5;
        if (frame.mac_error && $urandom_range(1)) frame.seq ^= 16'(1) << $urandom_range(15);
        frame.da_class = dmp_hsr_da_class_e'($urandom_range(3));
        if (mode == MODE_HSR) begin
          frame.hsr_tagged = $urandom_range(99) < 92;
          frame.tag_good = $urandom_range(99) < 95;
          frame.trailer_good = $urandom_range(99) < 10;
          frame.with_head = frame.hsr_tagged && (cut_through || $urandom_range(99) < 20);
        end else begin
          frame.hsr_tagged = $urandom_range(99) < 5;
          frame.trailer_good = $urandom_range(99) < 90;
          frame.with_head = 0;
          if ($urandom_range(99) < 5) frame.lan_id = side == 0 ? 4'hB : 4'hA;
        end
        length = $urandom_range(99) < 20 ? $urandom_range(11, 2) : $urandom_range(60, 12);
        frame.head_at = 1 + $urandom_range(3);
        frame.end_at = frame.head_at + length;
        send_frame(frame, head_id, end_id);
        port_free[side] = cycle + frame.end_at + 20 + $urandom_range(30);

        // Copy on B at about the same time, for tokens in adjacent slots
        if (side == 0 && cycle >= port_free[1] && $urandom_range(99) < 50) begin
          frame.side = 1;
          frame.lan_id = 4'hB;
          frame.mac_error = $urandom_range(99) < 3;
          frame.head_at += $urandom_range(2);
          frame.end_at += $urandom_range(2);
          send_frame(frame, head_id, end_id);
          port_free[1] = cycle + frame.end_at + 20 + $urandom_range(30);
        end
      end
    end

    // Interlink
    if (cycle >= port_free[2] && $urandom_range(99) < load_percent) begin
      frame = default_frame(2, '{sa: sources[$urandom_range(SOURCES-1)], seq: 16'($urandom)});
      frame.mode = mode;
      frame.cut_through = cut_through;
      frame.enable = enable;
      frame.mac_error = $urandom_range(99) < 3;
      frame.hsr_tagged = $urandom_range(99) < 5;
      frame.da_class = $urandom_range(99) < 5 ? DA_LINK_LOCAL : DA_MULTICAST;
      frame.lsdu_size = 12'($urandom_range(1500, 46));
      frame.end_at = 1 + $urandom_range(3);
      send_frame(frame, head_id, end_id);
      port_free[2] = cycle + frame.end_at + 12 + $urandom_range(40);
    end

    // Host reads and counter writes
    if ($urandom_range(999) < 5) begin
      void'(host_read(
          $urandom_range(
              99
          ) < 80 ? buckets[$urandom_range(
              POOL_BUCKETS-1
          )] : $urandom_range(
              BUCKETS - 1)
      ));
    end
    if ($urandom_range(9999) < 2 && seq_write_at < cycle) begin
      seq_write_value = $urandom_range(99) < 50 ? 16'($urandom) : 16'hFFF0;
      seq_write_at = cycle + 1;
    end
  end
endtask

task automatic test_random();
  int unsigned forget_time;
  int unsigned choice;
  choice = $urandom_range(2);
  forget_time = choice == 0 ? 1 : choice == 1 ? 3 : FORGET_TIME_RESET;
  set_config(forget_time, $urandom_range(1));
  $display("cycle %0d: random traffic, forget time %0d", cycle, forget_time);
  for (int block = 0; block < 10; block++) begin
    random_traffic(20000, 40, 1);
    $display("cycle %0d: block %0d, %0d tokens, %0d errors", cycle, block, tokens_issued, errors);
  end
endtask

// Reset with tokens in flight
task automatic test_reset();
  set_config(2, 0);
  for (int trial = 0; trial < 3; trial++) begin
    random_traffic(3000 + $urandom_range(2000), 60, 0);
    $display("cycle %0d: reset in mid-traffic, %0d tokens in flight", cycle, issued.size());
    do_reset(1 + $urandom_range(5));
    check_ram_clear("after reset");
    check(table_regs_seq_counter == 0, "counter reset");
  end
  random_traffic(10000, 60, 0);
endtask

// Initialization pass
task automatic test_init();
  frame_t          frame;
  int              head_id;
  int              end_id;
  dmp_hsr_bucket_t data;

  check_ram_clear("by the initialization pass");
  read_bucket(0, data);
  check(data == '0, "bucket 0 empty");
  read_bucket(BUCKETS - 1, data);
  check(data == '0, "last bucket empty");

  for (int trial = 0; trial < 2; trial++) begin
    random_traffic(2000, 50, 0);
    wait_cycles(1);
    rst_n = 1'b0;
    clear_bench();
    wait_cycles(1 + 2 * trial);
    rst_n = 1'b1;
    release_cycle = cycle + 1;

    // A frame waiting at ready takes the first slot
    frame = default_frame(0, random_key());
    frame.head_at = 1;
    frame.end_at = 2;
    send_frame(frame, head_id, end_id);
    while (!ready_seen) wait_cycles(1);
    check_ram_clear("after reset");
    wait_idle();
    check(dut_results.exists(head_id) && dut_results[head_id].forward,
          "head token in the first slot");
    $display("cycle %0d: ready %0d cycles after reset", cycle, ready_cycle - release_cycle);
  end
endtask


// Frame whose tokens issue at given cycles, counted from an A-head slot
function automatic frame_t frame_at(int side, key_t key, longint head_cycle, longint end_cycle);
  frame_t frame;
  frame = default_frame(side, key);
  frame.head_at = head_cycle - cycle;
  frame.end_at = end_cycle - cycle;
  return frame;
endfunction

// Cases that the Murphi models of the table found
task automatic test_model_cases();
  key_t                   key;
  frame_t                 frame;
  longint                 start;
  int                     ids     [8];
  int                     head_id;
  int                     end_id;
  dmp_hsr_bucket_t        data;
  dmp_hsr_bucket_t        earlier;
  bit              [15:0] seq;
  bit              [47:0] own_sa;

  // Forwarding off: a runt end between the head and end tokens of a B frame
  $display("cycle %0d: case forwarding off", cycle);
  key   = random_key();
  start = slot_cycle(0, cycle + 4);
  send_frame(frame_at(1, key, start + 2, start + 6), ids[0], ids[1]);
  frame = frame_at(0, key, start + 1, start + 4);
  frame.mac_error = 1;
  send_frame(frame, ids[2], ids[3]);
  wait_idle();
  expect_result("B head", ids[0], 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("B end", ids[1], 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  expect_result("A runt end", ids[3], 0, '0, EDIT_NONE, REASON_MAC_ERROR);
  expect_result("A runt head", ids[2], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);
  run_frame(default_frame(1, key), head_id, end_id);
  expect_result("second B copy head", head_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  expect_result("second B copy end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  read_bucket(bucket_of(key), data);
  check(flags_of_key(data, key) == 6'b011010, "entry holds seen_b, sent_a and delivered");

  // Take-back off: a B frame with a MAC error, then the good frame from B
  $display("cycle %0d: case take-back off", cycle);
  key = random_key();
  start = slot_cycle(0, cycle + 4);
  frame = frame_at(1, key, start + 2, start + 6);
  frame.mac_error = 1;
  send_frame(frame, ids[0], ids[1]);
  send_frame(frame_at(1, key, start + 14, start + 18), ids[2], ids[3]);
  wait_idle();
  expect_result("errored head", ids[0], 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("good head", ids[2], 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("good end", ids[3], 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);

  // Corrupted SeqNr on A while the good copy arrives on B
  $display("cycle %0d: case good copy on B during the errored A frame", cycle);
  key = random_key();
  start = slot_cycle(0, cycle + 4);
  frame = frame_at(0, key, start, start + 100);
  frame.mac_error = 1;
  send_frame(frame, ids[0], ids[1]);
  send_frame(frame_at(1, key, start + 14, start + 18), ids[2], ids[3]);
  wait_idle();
  expect_result("B copy head", ids[2], 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("B copy end", ids[3], 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  run_frame(default_frame(0, key), head_id, end_id);
  expect_result("good A frame head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("good A frame end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);

  // Free by way: runts on A around an errored B frame
  $display("cycle %0d: case free by way", cycle);
  key = random_key();
  start = slot_cycle(0, cycle + 4);
  frame = frame_at(1, key, start + 2, start + 6);
  frame.mac_error = 1;
  send_frame(frame, ids[0], ids[1]);
  send_frame(frame_at(0, key, start + 1, start + 4), ids[2], ids[3]);
  send_frame(frame_at(0, key, start + 13, start + 16), ids[4], ids[5]);
  wait_idle();
  expect_result("first runt end", ids[3], 0, dest_of(0, 1, 1), EDIT_STRIP, REASON_ACCEPT);
  expect_result("second runt end", ids[5], 0, '0, EDIT_NONE, REASON_DUPLICATE);
  expect_result("first runt head", ids[2], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);
  expect_result("second runt head", ids[4], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);
  read_bucket(bucket_of(key), data);
  check(flags_of_key(data, key) == 6'b100110, "entry holds seen_a, sent_b and delivered");

  // Errored B frame with the next own SeqNr, then the frame from I
  $display("cycle %0d: case errored frame with the next own SeqNr", cycle);
  own_sa = {16'h0800, $urandom};
  seq = table_regs_seq_counter;
  key = '{sa: own_sa, seq: seq};
  start = slot_cycle(0, cycle + 4);
  frame = frame_at(1, key, start + 2, start + 40);
  frame.mac_error = 1;
  send_frame(frame, ids[0], ids[1]);
  send_frame(frame_at(2, '{sa: own_sa, seq: 16'($urandom)}, start + 8, start + 8), ids[2],
             ids[3]);
  wait_idle();
  expect_result("errored head", ids[0], 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("frame from I", ids[3], 0, dest_of(1, 1, 0), EDIT_ADD, REASON_ACCEPT);
  check(result_of(ids[3]).seq == seq, "frame from I takes the SeqNr");
  read_bucket(bucket_of(key), data);
  check(flags_of_key(data, key) == 6'b000111, "entry holds sent_b, delivered and own");
  run_frame(default_frame(0, key), head_id, end_id);
  expect_result("own copy head", head_id, 0, '0, EDIT_NONE, REASON_OWN);
  expect_result("own copy end", end_id, 0, '0, EDIT_NONE, REASON_OWN);

  // Take-back after the entry moved to another way
  $display("cycle %0d: case take-back after eviction", cycle);
  key = random_key();
  start = slot_cycle(0, cycle + 4);
  frame = frame_at(0, key, start, start + 600);
  frame.mac_error = 1;
  send_frame(frame, ids[0], ids[1]);
  for (int index = 0; index < 5; index++) begin
    frame = frame_at(
        1,
        key_in_bucket(
            {16'h0810, 16'(index), 16'($urandom)}, bucket_of(key), 6'(index)
        ),
        0,
        start + 30 + 36 * index
    );
    frame.with_head = 0;
    frame.cut_through = 0;
    send_frame(frame, head_id, end_id);
  end
  send_frame(frame_at(1, key, start + 230, start + 260), ids[2], ids[3]);
  ids[4] = host_read_at(bucket_of(key), start + 300);
  wait_idle();
  expect_result("B copy end", ids[3], 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  expect_result("errored A end", ids[1], 0, '0, EDIT_NONE, REASON_MAC_ERROR);
  earlier = read_results[ids[4]];
  read_bucket(bucket_of(key), data);
  check(data == earlier, "take-back changed the bucket after its entry moved");

  // Runts on A and B whose end tokens come before their head tokens
  $display("cycle %0d: case runts on both ports", cycle);
  key   = random_key();
  start = slot_cycle(0, cycle + 4);
  send_frame(frame_at(0, key, start + 1, start + 4), ids[0], ids[1]);
  send_frame(frame_at(1, key, start + 3, start + 6), ids[2], ids[3]);
  wait_idle();
  expect_result("A runt end", ids[1], 0, dest_of(0, 1, 1), EDIT_STRIP, REASON_ACCEPT);
  expect_result("B runt end", ids[3], 0, dest_of(1, 0, 0), EDIT_NONE, REASON_DUPLICATE);
  expect_result("A runt head", ids[0], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);
  expect_result("B runt head", ids[2], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);

  // A runt from A between the head and end tokens of a good B frame
  $display("cycle %0d: case runt inside a B frame", cycle);
  key   = random_key();
  start = slot_cycle(0, cycle + 4);
  send_frame(frame_at(1, key, start + 2, start + 6), ids[0], ids[1]);
  send_frame(frame_at(0, key, start + 1, start + 4), ids[2], ids[3]);
  wait_idle();
  expect_result("B head", ids[0], 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("A runt end", ids[3], 0, dest_of(0, 1, 1), EDIT_STRIP, REASON_ACCEPT);
  expect_result("B end", ids[1], 0, '0, EDIT_NONE, REASON_DUPLICATE);
  expect_result("A runt head", ids[2], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);

  // Late head tokens after an errored runt and a good runt
  $display("cycle %0d: case late head tokens", cycle);
  key = random_key();
  start = slot_cycle(0, cycle + 4);
  frame = frame_at(0, key, start + 1, start + 4);
  frame.mac_error = 1;
  send_frame(frame, ids[0], ids[1]);
  send_frame(frame_at(0, key, start + 13, start + 16), ids[2], ids[3]);
  wait_idle();
  expect_result("errored runt end", ids[1], 0, '0, EDIT_NONE, REASON_MAC_ERROR);
  expect_result("good runt end", ids[3], 0, dest_of(0, 1, 1), EDIT_STRIP, REASON_ACCEPT);
  expect_result("good runt head", ids[2], 0, '0, EDIT_NONE, REASON_FRAME_ENDED);

  // PRP multi and errors
  $display("cycle %0d: case PRP multi and errors", cycle);
  key = random_key();
  for (int index = 0; index < 3; index++) begin
    frame = default_frame(index < 2 ? 0 : 1, key);
    frame.mode = MODE_PRP;
    frame.hsr_tagged = 0;
    frame.with_head = 0;
    run_frame(frame, head_id, ids[index]);
  end
  expect_result("first A copy", ids[0], 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  check(result_of(ids[1]).events.multi && result_of(ids[1]).reason == REASON_DUPLICATE,
        "second A copy counts multi");
  check(result_of(ids[2]).events.duplicate && result_of(ids[2]).reason == REASON_DUPLICATE,
        "B copy counts duplicate");
  key = random_key();
  frame = default_frame(0, key);
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  frame.mac_error = 1;
  run_frame(frame, head_id, end_id);
  frame = default_frame(1, key);
  frame.mode = MODE_PRP;
  frame.hsr_tagged = 0;
  frame.with_head = 0;
  run_frame(frame, head_id, end_id);
  expect_result("B copy after the errored A copy", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP,
                REASON_ACCEPT);
endtask

// Number of sweeps from the next cycle up to a maintenance slot
function automatic int unsigned sweeps_until(longint at_cycle);
  int unsigned count;
  count = 0;
  for (longint slot = cycle + 1; slot <= at_cycle; slot++) if (slot_kind(slot) == 5) count++;
  return count;
endfunction

// Frame that a slot kind carries, issued at its slot of the period
function automatic frame_t slot_frame(int kind, key_t key, longint start);
  frame_t frame;
  if (kind < 2) begin
    frame = frame_at(kind, key, start + 2 * kind, start + 100 + 2 * kind);
  end else if (kind < 4) begin
    frame = frame_at(kind - 2, key, 0, start + 2 * kind);
    frame.with_head = 0;
    frame.cut_through = 0;
  end else begin
    frame = frame_at(2, key, 0, start + 8);
  end
  return frame;
endfunction

// Two tokens of one bucket in each pair of adjacent slots
task automatic test_slot_pairs();
  key_t                   keys    [2];
  key_t                   own_key;
  longint                 start;
  int unsigned            bucket;
  int                     head_id;
  int                     end_id;
  int                     read_id;
  dmp_hsr_bucket_t        data;
  bit              [47:0] own_sa;

  own_sa = {16'h0900, $urandom};
  for (int pair = 0; pair < 5; pair++) begin
    for (int same = 0; same < 2; same++) begin
      $display("cycle %0d: slots %0d and %0d, same key %0d", cycle, pair, pair + 1, same);
      start = slot_cycle(0, cycle + 30);

      // The sweep visits a bucket that the counter write makes the own key's
      if (pair == 4 && same) begin
        bucket = (u_dut.u_control.sweep_address_q + sweeps_until(start + 10) - 1) % BUCKETS;
        own_key = key_in_bucket(own_sa, bucket, 6'($urandom));
        seq_write_value = own_key.seq;
        seq_write_at = cycle + 1;
      end else begin
        own_key = '{sa: own_sa, seq: table_regs_seq_counter};
        bucket  = bucket_of(own_key);
        if (pair < 3) bucket = $urandom_range(BUCKETS - 1);
      end
      keys[0] = pair >= 3 ? own_key : key_in_bucket({16'h0901, $urandom}, bucket, 6'($urandom));
      keys[1] = same ? keys[0] : key_in_bucket({16'h0902, $urandom}, bucket, 6'($urandom));
      if (pair == 3) keys = '{keys[1], own_key};

      send_frame(slot_frame(pair, keys[0], start), head_id, end_id);
      if (pair < 4) send_frame(slot_frame(pair + 1, keys[1], start), head_id, end_id);
      else if (!same) read_id = host_read_at(bucket, start + 10);
      wait_idle();

      if (pair == 4 && !same) begin
        check(flags_of_key(read_results[read_id], own_key) == 6'b001111,
              "host read two cycles behind the own insert");
      end
      read_bucket(bucket, data);
      if (same || pair == 4) begin
        check(ways_holding(data, keys[0]) == 1, "one entry for the key");
      end else begin
        check(ways_holding(data, keys[0]) == 1 && ways_holding(data, keys[1]) == 1,
              "both inserts kept");
      end
    end
  end

  // A sweep that frees an entry, then an A-head token of the next period
  $display("cycle %0d: sweep, then the A-head slot", cycle);
  set_config(1, 0);
  start   = slot_cycle(0, cycle + 2 * UNIT);
  bucket  = (u_dut.u_control.sweep_address_q + sweeps_until(start + 10) - 1) % BUCKETS;
  keys[0] = key_in_bucket({16'h0903, $urandom}, bucket, 6'($urandom));
  keys[1] = key_in_bucket({16'h0904, $urandom}, bucket, 6'($urandom));
  run_frame(slot_frame(2, keys[0], cycle + 1), head_id, end_id);
  send_frame(slot_frame(0, keys[1], start + 12), head_id, end_id);
  wait_idle();
  check(result_of(head_id).forward, "new key forwarded");
  read_bucket(bucket, data);
  check(ways_holding(data, keys[0]) == 0 && data[0].tag == {keys[1].sa, keys[1].seq[15:10]},
        "the A-head token saw the sweep");
  set_config(FORGET_TIME_RESET, 0);
endtask

// Forget time of the stamp wrap test, in units
localparam int unsigned WRAP_FORGET = 32;

// Fill one bucket with entries from 5 units before to 8 units after a wrap of the stamp
task automatic stamp_wrap_bucket(longint boundary, dmp_hsr_mode_e mode);
  int unsigned     bucket;
  key_t            keys        [$];
  int              end_ids     [6];
  int              copy_ids    [3];
  longint          decide_after[6];
  int              head_id;
  frame_t          frame;
  dmp_hsr_bucket_t data;

  // Place each insert by the cycle after which its A-end token is decided
  decide_after = '{
      boundary - 5 * UNIT,
      boundary - 2 * UNIT,
      boundary - 12,
      boundary,
      boundary + 2 * UNIT,
      boundary + 8 * UNIT
  };
  bucket = $urandom_range(BUCKETS - 1);
  while (cycle < boundary - 6 * longint'(UNIT) - 40) wait_cycles(1);
  $display("cycle %0d: entries around the wrap at cycle %0d in bucket %0d, mode %0d", cycle,
           boundary, bucket, mode);
  for (int index = 0; index < 6; index++) begin
    keys.push_back(key_in_bucket({16'h0800, 16'(index), 16'h3c3c}, bucket, 6'(index)));
    frame = default_frame(0, keys[index]);
    frame.mode = mode;
    frame.hsr_tagged = mode == MODE_HSR;
    frame.with_head = 0;
    frame.cut_through = 0;
    frame.end_at = slot_cycle(2, decide_after[index] - DECIDE_DELAY) - cycle;
    send_frame(frame, head_id, end_ids[index]);
  end
  wait_idle();

  // The sixth insert evicts the oldest stamp, the one from before the wrap
  check(result_of(end_ids[5]).events.live_evict, "insert after the wrap evicts a live entry");
  read_bucket(bucket, data);
  check(ways_holding(data, keys[0]) == 0, "oldest entry from before the wrap evicted");
  for (int index = 1; index < 6; index++) begin
    check(ways_holding(data, keys[index]) == 1, $sformatf("entry %0d kept across the wrap", index));
  end

  // Copies on B of the entries just before and just after the wrap are duplicates
  for (int index = 0; index < 2; index++) begin
    frame = default_frame(1, keys[index+2]);
    frame.mode = mode;
    frame.hsr_tagged = mode == MODE_HSR;
    frame.with_head = 0;
    frame.cut_through = 0;
    run_frame(frame, head_id, copy_ids[index]);
    check(result_of(copy_ids[index]).reason == REASON_DUPLICATE, $sformatf(
          "copy of entry %0d within the forget time is a duplicate", index + 2));
  end

  // A copy after the entry from before the wrap expired is a first copy
  frame = default_frame(1, keys[1]);
  frame.mode = mode;
  frame.hsr_tagged = mode == MODE_HSR;
  frame.with_head = 0;
  frame.cut_through = 0;
  frame.end_at = boundary + longint'(WRAP_FORGET + 2) * UNIT - cycle;
  send_frame(frame, head_id, copy_ids[2]);
  wait_idle();
  expect_result("copy after its entry expired across the wrap", copy_ids[2], 0,
                mode == MODE_HSR ? dest_of(1, 0, 1) : dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  read_bucket(bucket, data);
endtask

// Two wraps of the 16-bit stamp at a small stamp unit
task automatic test_stamp_wrap();
  longint wrap_cycles;
  wrap_cycles = longint'(UNIT) << AGE_W;
  if (UNIT > 64) begin
    fail($sformatf("stamp unit of %0d cycles, run this test on bench hsr_table_wrap", UNIT));
    return;
  end
  $display("cycle %0d: stamp unit %0d cycles, one wrap %0d cycles", cycle, UNIT, wrap_cycles);
  set_config(WRAP_FORGET, 0);
  for (int wrap = 1; wrap <= 2; wrap++) begin
    longint boundary;
    boundary = ready_cycle + longint'(wrap) * wrap_cycles;

    // Random traffic and host reads up to just before the wrap
    while (cycle < boundary - 30000) wait_cycles(1);
    random_traffic(28000, 40, 0);
    wait_idle();

    stamp_wrap_bucket(boundary, wrap == 1 ? MODE_PRP : MODE_HSR);

    // Random traffic after the wrap, on entries with small stamps
    random_traffic(20000, 40, 0);
    wait_idle();
    $display("cycle %0d: wrap %0d passed, stamp now %04h", cycle, wrap, u_dut.u_control.stamp_now);
  end
  set_config(FORGET_TIME_RESET, 0);
endtask

// Wait until the sweeper has just passed a bucket, so that it leaves the bucket alone for
// almost a whole round
task automatic wait_sweep_past(int unsigned bucket);
  int unsigned distance;
  forever begin
    distance = (u_dut.u_control.sweep_address_q + BUCKETS - bucket) % BUCKETS;
    if (distance >= 2 && distance <= 50) break;
    wait_cycles(1);
  end
endtask

// Sum the unique counts of some results
function automatic int unsigned unique_sum(int ids[$]);
  int unsigned sum;
  sum = 0;
  foreach (ids[index]) begin
    sum += result_of(ids[index]).events.unique_a + result_of(ids[index]).events.unique_b;
  end
  return sum;
endfunction

// Insert keys again while their entries are expired, then raise FORGET_TIME
task automatic test_forget_raise();
  key_t                   key;
  key_t                   own_key;
  frame_t                 frame;
  longint                 start;
  int                     head_id;
  int                     end_id;
  int                     ids     [$];
  int unsigned            bucket;
  bit              [47:0] own_sa;
  dmp_hsr_bucket_t        data;

  // Send one key twice on A while every entry is expired at once
  $display("cycle %0d: one key twice on A with forget time 0, then a raise", cycle);
  set_config(0, 0);
  key = '{sa: 48'h0a00_0000_4242, seq: 16'h1234};
  bucket = bucket_of(key);
  wait_sweep_past(bucket);
  for (int index = 0; index < 2; index++) begin
    run_frame(default_frame(0, key), head_id, end_id);
    expect_result("expired copy on A, head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
    expect_result("expired copy on A, end", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
    ids.push_back(head_id);
    ids.push_back(end_id);
    wait_cycles(200);
  end
  check(unique_sum(ids) == 3, $sformatf(
        "three reused entries seen on A count unique, counted %0d", unique_sum(ids)));
  read_bucket(bucket, data);
  check(ways_holding(data, key) == 1, $sformatf(
        "one entry of the key, found %0d", ways_holding(data, key)));
  check(flags_of_key(data, key) == 6'b100010, "entry of the last end token");
  set_config(1000, 0);
  run_frame(default_frame(1, key), head_id, end_id);
  expect_result("copy on B after the raise, head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("copy on B after the raise, end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);
  read_bucket(bucket, data);
  check(ways_holding(data, key) == 1, "still one entry after the raise");

  // Place copies on A and B in four adjacent slots, each decision taking the write-back
  $display("cycle %0d: copies in adjacent slots with forget time 0, then a raise", cycle);
  set_config(0, 0);
  bucket = (u_dut.u_control.sweep_address_q + BUCKETS - 2) % BUCKETS;
  key = key_in_bucket(48'h0a00_0000_5353, bucket, 6'd17);
  start = slot_cycle(0, cycle + 30);
  send_frame(frame_at(0, key, start, start + 4), head_id, end_id);
  send_frame(frame_at(1, key, start, start + 4), head_id, end_id);
  wait_idle();
  read_bucket(bucket, data);
  check(ways_holding(data, key) == 1, $sformatf(
        "one entry after four forwarded inserts, found %0d", ways_holding(data, key)));
  check(flags_of_key(data, key) == 6'b010010, "entry of the B-end token");
  set_config(1000, 0);
  run_frame(default_frame(0, key), head_id, end_id);
  expect_result("copy on A after the raise, end", end_id, 0, '0, EDIT_NONE, REASON_DUPLICATE);

  // Insert an own key twice from I, writing the counter before each frame
  $display("cycle %0d: own key inserted twice with forget time 0, then a raise", cycle);
  set_config(0, 0);
  own_sa  = 48'h0a00_0000_6464;
  bucket  = (u_dut.u_control.sweep_address_q + BUCKETS - 2) % BUCKETS;
  own_key = key_in_bucket(own_sa, bucket, 6'd33);
  for (int index = 0; index < 2; index++) begin
    seq_write_value = own_key.seq;
    seq_write_at = cycle + 1;
    wait_cycles(30);
    frame = default_frame(2, '{sa: own_sa, seq: 16'h0000});
    run_frame(frame, head_id, end_id);
    check(result_of(end_id).seq == own_key.seq, "frame from I took the written SeqNr");
  end
  read_bucket(bucket, data);
  check(ways_holding(data, own_key) == 1, $sformatf(
        "one own entry, found %0d", ways_holding(data, own_key)));
  check(flags_of_key(data, own_key) == 6'b001111, "own entry flags");
  set_config(1000, 0);
  run_frame(default_frame(0, own_key), head_id, end_id);
  expect_result("own copy after the raise, head", head_id, 0, '0, EDIT_NONE, REASON_OWN);
  expect_result("own copy after the raise, end", end_id, 0, '0, EDIT_NONE, REASON_OWN);

  // Take back a head token that reused the expired entry of its key
  $display("cycle %0d: take-back after reuse of an expired entry, then a raise", cycle);
  set_config(2, 0);
  key = '{sa: 48'h0a00_0000_7575, seq: 16'h2345};
  bucket = bucket_of(key);
  wait_sweep_past(bucket);
  run_frame(default_frame(0, key), head_id, end_id);
  expect_result("first copy on A", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP, REASON_ACCEPT);
  wait_cycles(int'(2 * UNIT) + 50);
  frame = default_frame(0, key);
  frame.mac_error = 1;
  run_frame(frame, head_id, end_id);
  expect_result("errored copy after expiry, head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
  check(result_of(head_id).events.unique_a == 1, "reused entry seen on A counts unique");
  read_bucket(bucket, data);
  check(ways_holding(data, key) == 0, $sformatf(
        "take-back leaves no entry of the key, found %0d", ways_holding(data, key)));
  set_config(1000, 0);
  run_frame(default_frame(1, key), head_id, end_id);
  expect_result("copy on B after the raise, head", head_id, 1, '0, EDIT_NONE, REASON_ACCEPT);
  expect_result("copy on B after the raise, end", end_id, 0, dest_of(0, 0, 1), EDIT_STRIP,
                REASON_ACCEPT);
  set_config(FORGET_TIME_RESET, 0);
endtask

task automatic run_test(string name);
  case (name)
    "table_init": test_init();
    "table_hsr_rows": test_hsr_rows();
    "table_prp_rows": test_prp_rows();
    "table_adjacent": test_adjacent();
    "table_distance": test_distance();
    "table_full_bucket": test_full_bucket();
    "table_expire": test_expire();
    "table_sweep": test_sweep();
    "table_takeback": test_takeback();
    "table_runt": test_runt();
    "table_seq_rollover": test_seq_rollover();
    "table_host_read": test_host_read();
    "table_flush": test_flush();
    "table_reset": test_reset();
    "table_random": test_random();
    "table_model_cases": test_model_cases();
    "table_slot_pairs": test_slot_pairs();
    "table_stamp_wrap": test_stamp_wrap();
    "table_forget_raise": test_forget_raise();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
