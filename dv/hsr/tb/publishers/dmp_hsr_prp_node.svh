// PRP doubly attached node on LAN A and LAN B

class dmp_hsr_prp_node;
  string name;
  bit [47:0] source;
  bit [47:0] destination;
  bit [15:0] next_seq;
  bit vlan_tagged;
  int payload_min;
  int payload_max;
  // GOOSE payloads by default, because tshark finds a trailer only behind a payload of known length
  bit goose;
  dmp_hsr_ied_traffic traffic;

  // Arrival on LAN B after LAN A, in cycles, either sign
  int skew_min;
  int skew_max;

  // Faults: losses per LAN in percent, a silent LAN (PORT_A or PORT_B, -1 for none)
  int lose_a_percent;
  int lose_b_percent;
  int silent_lan;
  int wrong_lan_percent;
  int missing_trailer_percent;
  int corrupt_percent;
  int duplicate_percent;

  int frames;
  int copies_sent;
  int lost;
  int silenced;
  int wrong_lan;
  int missing_trailer;
  int corrupted;
  int duplicated;

  function new(string name, bit [47:0] source);
    this.name = name;
    this.source = source;
    destination = 48'h010C_CD01_0003;
    payload_min = 40;
    payload_max = 40;
    goose = 1'b1;
    silent_lan = -1;
  endfunction

  function dmp_hsr_frame build(int port);
    dmp_hsr_frame frame = new();
    frame.encap = ENCAP_PRP;
    frame.source = source;
    frame.destination = destination;
    frame.vlan_tagged = vlan_tagged;
    frame.vid = 12'(source[11:0]);
    frame.seq = next_seq;
    frame.lan_id = port == PORT_A ? LAN_ID_A : LAN_ID_B;
    if (traffic != null)
      dmp_hsr_goose::fill(frame, 16'(source[15:0]), traffic.st_num, traffic.sq_num,
                          traffic.tal_ms(), $sformatf("%s/LLN0$GO$gcb", name));
    else if (goose)
      dmp_hsr_goose::fill(frame, 16'(source[15:0]), 32'd1, 32'(frames), 32'd2000, $sformatf(
                          "%s/LLN0$GO$gcb", name));
    else frame.fill($urandom_range(payload_min, payload_max), 8'(next_seq));
    return frame;
  endfunction

  // Copies of one frame sent at cycle, appended to copies
  function void emit(longint cycle, ref dmp_hsr_copy copies[$]);
    int skew = $urandom_range(skew_max - skew_min, 0) + skew_min;
    dmp_hsr_copy pair[$];
    bit trailer_missing = $urandom_range(0, 99) < missing_trailer_percent;
    frames++;

    for (int port = PORT_A; port <= PORT_B; port++) begin
      dmp_hsr_frame frame;
      dmp_hsr_copy copy;
      longint when = cycle;
      if (port == PORT_B && skew > 0) when += skew;
      if (port == PORT_A && skew < 0) when -= skew;

      // Silent LAN and lost copies
      if (port == silent_lan) begin
        silenced++;
        continue;
      end
      if ($urandom_range(0, 99) < (port == PORT_A ? lose_a_percent : lose_b_percent)) begin
        lost++;
        continue;
      end

      // Trailer faults on this copy
      frame = build(port);
      if (trailer_missing) frame.encap = ENCAP_NONE;
      if ($urandom_range(0, 99) < wrong_lan_percent) begin
        frame.lan_id = port == PORT_A ? LAN_ID_B : LAN_ID_A;
        wrong_lan++;
      end
      if ($urandom_range(0, 99) < corrupt_percent) begin
        frame.mac_error = 1'b1;
        corrupted++;
      end
      copy = new(name, port, COPY_FIRST, frame, when);
      pair.push_back(copy);
      if ($urandom_range(0, 99) < duplicate_percent) begin
        dmp_hsr_copy extra = new(name, port, COPY_EXTRA, frame, when + $urandom_range(60, 400));
        pair.push_back(extra);
        duplicated++;
      end
    end
    if (trailer_missing) missing_trailer++;

    // Later of the two LAN copies is the second
    if (pair.size() >= 2 && pair[1].kind == COPY_FIRST && pair[0].port != pair[1].port) begin
      if (pair[1].cycle >= pair[0].cycle) pair[1].kind = COPY_SECOND;
      else pair[0].kind = COPY_SECOND;
    end else if (pair.size() == 1) pair[0].kind = COPY_SINGLE;
    next_seq++;
    copies_sent += pair.size();
    foreach (pair[i]) copies.push_back(pair[i]);
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d frames, %0d copies, %0d lost, %0d silenced, %0d wrong LanId, %0d no trailer, %0d corrupted, %0d duplicated",
        name,
        frames,
        copies_sent,
        lost,
        silenced,
        wrong_lan,
        missing_trailer,
        corrupted,
        duplicated
    );
  endfunction
endclass
