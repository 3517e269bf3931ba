// HSR ring node

class dmp_hsr_ring_node;
  string name;
  bit [47:0] source;
  bit [47:0] destination;
  bit [2:0] net_id;
  bit [15:0] next_seq;
  bit vlan_tagged;
  int payload_min;
  int payload_max;
  dmp_hsr_ied_traffic traffic;

  // Arrival of the B copy after the A copy, in cycles, either sign
  int skew_min;
  int skew_max;

  // Faults in percent of frames
  int lose_percent;
  int duplicate_percent;
  int reorder_percent;
  int corrupt_percent;
  int seq_error_percent;
  int loop_percent;
  int loop_delay;

  // Previous frame kept back for a swap
  dmp_hsr_copy held[$];
  longint held_cycle;

  // Statistics
  int frames;
  int copies_sent;
  int lost;
  int duplicated;
  int reordered;
  int corrupted;
  int seq_errors;
  int looped;

  function new(string name, bit [47:0] source);
    this.name = name;
    this.source = source;
    destination = 48'h010C_CD01_0001;
    payload_min = 40;
    payload_max = 40;
    skew_min = 0;
    skew_max = 0;
    loop_delay = 4000;
  endfunction

  // Frame of the next SeqNr, LanId left for the caller
  function dmp_hsr_frame build();
    dmp_hsr_frame frame = new();
    frame.encap = ENCAP_HSR;
    frame.source = source;
    frame.destination = destination;
    frame.vlan_tagged = vlan_tagged;
    frame.vid = 12'(source[11:0]);
    frame.seq = next_seq;
    if (traffic != null) begin
      dmp_hsr_goose::fill(frame, 16'(source[15:0]), traffic.st_num, traffic.sq_num,
                          traffic.tal_ms(), $sformatf("%s/LLN0$GO$gcb", name));
    end else begin
      frame.fill($urandom_range(payload_min, payload_max), 8'(next_seq));
    end
    next_seq++;
    return frame;
  endfunction

  // Flip one SeqNr bit of a copy and mark it with a MAC error
  function void seq_error(dmp_hsr_copy copy);
    copy.frame = copy.frame.clone();
    copy.frame.seq ^= 16'(1) << $urandom_range(0, 15);
    copy.frame.mac_error = 1'b1;
    seq_errors++;
  endfunction

  // Copies of one frame sent at cycle, appended to copies
  function void emit(longint cycle, ref dmp_hsr_copy copies[$]);
    dmp_hsr_frame frame = build();
    dmp_hsr_frame frame_b;
    dmp_hsr_copy copy_a;
    dmp_hsr_copy copy_b;
    dmp_hsr_copy pair[$];
    int skew = $urandom_range(skew_max - skew_min, 0) + skew_min;
    int lost_port;
    frames++;

    // Copy on A went counterclockwise from LanId B, copy on B from LanId A
    frame.path = {net_id, 1'b1};
    frame_b = frame.clone();
    frame_b.path = {net_id, 1'b0};
    copy_a = new(name, PORT_A, skew >= 0 ? COPY_FIRST : COPY_SECOND, frame, cycle);
    copy_b = new(name, PORT_B, skew >= 0 ? COPY_SECOND : COPY_FIRST, frame_b, cycle + skew);
    if (skew < 0) begin
      copy_a.cycle = cycle - skew;
      copy_b.cycle = cycle;
    end
    pair = '{copy_a, copy_b};

    // Lose one copy
    if ($urandom_range(0, 99) < lose_percent) begin
      lost_port = $urandom_range(0, 1);
      pair.delete(lost_port);
      pair[0].kind = COPY_SINGLE;
      lost++;
    end

    // Corrupt one copy, with or without a SeqNr bit error
    if ($urandom_range(0, 99) < corrupt_percent) begin
      dmp_hsr_copy victim = pair[$urandom_range(0, pair.size()-1)];
      victim.frame = victim.frame.clone();
      victim.frame.mac_error = 1'b1;
      corrupted++;
    end else if ($urandom_range(0, 99) < seq_error_percent) begin
      seq_error(pair[$urandom_range(0, pair.size()-1)]);
    end

    // Send one copy twice on its port
    if ($urandom_range(0, 99) < duplicate_percent) begin
      dmp_hsr_copy original = pair[$urandom_range(0, pair.size()-1)];
      dmp_hsr_copy extra = new(
          name, original.port, COPY_EXTRA, original.frame, original.cycle + $urandom_range(60, 400)
      );
      extra.key_seq = original.key_seq;
      pair.push_back(extra);
      duplicated++;
    end

    // Bring one copy back once more around the ring
    if ($urandom_range(0, 99) < loop_percent) begin
      dmp_hsr_copy original = pair[$urandom_range(0, pair.size()-1)];
      dmp_hsr_copy again = new(
          name, original.port, COPY_LOOP, original.frame, original.cycle + loop_delay
      );
      again.key_seq = original.key_seq;
      pair.push_back(again);
      looped++;
    end

    // Swap this frame with the one before it
    copies_sent += pair.size();
    if (held.size() != 0) begin
      longint delta = cycle - held_cycle;
      foreach (held[i]) held[i].cycle += delta;
      foreach (pair[i]) pair[i].cycle -= delta;
      foreach (held[i]) copies.push_back(held[i]);
      held.delete();
      reordered++;
    end else if ($urandom_range(0, 99) < reorder_percent) begin
      held = pair;
      held_cycle = cycle;
      return;
    end
    foreach (pair[i]) copies.push_back(pair[i]);
  endfunction

  // Copies still held back for a swap
  function void flush(ref dmp_hsr_copy copies[$]);
    foreach (held[i]) copies.push_back(held[i]);
    held.delete();
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d frames, %0d copies, %0d lost, %0d duplicated, %0d reordered, %0d corrupted, %0d SeqNr errors, %0d looped",
        name,
        frames,
        copies_sent,
        lost,
        duplicated,
        reordered,
        corrupted,
        seq_errors,
        looped
    );
  endfunction
endclass
