// GOOSE publisher of one stream

// One frame handed to a tap
class dmp_ied_emission;
  string publisher;
  int port;
  ied_octets_t octets;
  bit mac_error;
  bit ber_clean;
  bit [31:0] st_num;
  bit [31:0] sq_num;
  corruption_e corruption;
  string note;
endclass

class dmp_ied_publisher;
  string name;
  int port;
  dmp_ied_frame stream;

  // Retransmission: first interval, doubling up to the heartbeat
  longint unsigned first_interval_ns;
  longint unsigned heartbeat_ns;
  int tal_factor;

  // Counters and schedule
  bit [31:0] st_num;
  bit [31:0] sq_num;
  longint unsigned event_ns;
  longint unsigned next_send_ns;
  longint unsigned interval_ns;
  bit running;

  // Random faults in percent, and a silent window
  int loss_percent;
  int duplicate_percent;
  int reorder_percent;
  int corrupt_percent;
  corruption_e corruption_kinds[$];
  longint unsigned silent_from_ns;
  longint unsigned silent_until_ns;

  // One-shot faults for directed tests
  int lose_next;
  bit duplicate_next;
  bit reorder_next;
  corruption_e corrupt_next;

  dmp_ied_emission held;

  // Statistics
  int frames_built;
  int frames_sent;
  int frames_lost;
  int frames_silenced;
  int duplicates;
  int reorders;
  int corruptions;
  int state_changes;
  int restarts;

  function new(string name, int port, dmp_ied_frame stream);
    this.name = name;
    this.port = port;
    this.stream = stream;
    first_interval_ns = 64'd2_000_000;
    heartbeat_ns = 64'd1_000_000_000;
    corrupt_next = CORRUPT_NONE;
    for (int kind = CORRUPT_TRUNCATE; kind < CORRUPT_COUNT; kind++)
      corruption_kinds.push_back(corruption_e'(kind));
  endfunction

  // Counters skip 0 when they wrap
  static function bit [31:0] next_count(bit [31:0] value);
    return (value == 32'hFFFF_FFFF) ? 32'd1 : value + 32'd1;
  endfunction

  // First transmission after power-up
  function void start(longint unsigned now, bit [31:0] first_st_num = 32'd1,
                      bit [31:0] first_sq_num = 32'd1);
    st_num = first_st_num;
    sq_num = first_sq_num;
    event_ns = now;
    next_send_ns = now;
    interval_ns = first_interval_ns;
    running = 1'b1;
  endfunction

  // State change: new stNum, burst at the first interval
  function void state_change(longint unsigned now);
    st_num = next_count(st_num);
    sq_num = 32'd0;
    event_ns = now;
    next_send_ns = now;
    interval_ns = first_interval_ns;
    state_changes++;
  endfunction

  // Restart: counters back to 1
  function void restart(longint unsigned now);
    start(now);
    restarts++;
  endfunction

  function void stop();
    running = 1'b0;
  endfunction

  function void go_silent(longint unsigned from_ns, longint unsigned until_ns);
    silent_from_ns  = from_ns;
    silent_until_ns = until_ns;
  endfunction

  function bit silent_at(longint unsigned now);
    return now >= silent_from_ns && now < silent_until_ns;
  endfunction

  // TAL of a frame whose successor follows after the given interval
  function bit [31:0] tal_for(longint unsigned interval);
    if (tal_factor == 0) return stream.tal;
    return 32'((interval * 64'(tal_factor) + 64'd999_999) / 64'd1_000_000);
  endfunction

  // Frame with the current counters
  function dmp_ied_frame build(longint unsigned now);
    dmp_ied_frame frame = stream.copy();
    frame.st_num = st_num;
    frame.sq_num = sq_num;
    frame.tal = tal_for(interval_ns);
    frame.time_ns = event_ns;
    frame.entry_seed = int'(st_num);
    frames_built++;
    return frame;
  endfunction

  function dmp_ied_emission wrap(dmp_ied_frame frame);
    dmp_ied_emission emission = new();
    emission.publisher = name;
    emission.port = port;
    emission.octets = frame.serialize();
    emission.mac_error = frame.mac_error;
    emission.ber_clean = frame.ber_clean();
    emission.st_num = frame.st_num;
    emission.sq_num = frame.sq_num;
    emission.corruption = frame.corruption;
    emission.note = frame.note;
    return emission;
  endfunction

  // Frames due by now, in wire order
  function void emit(longint unsigned now, ref dmp_ied_emission out[$]);
    dmp_ied_frame frame;
    dmp_ied_emission emission;
    corruption_e kind;
    while (running && next_send_ns <= now) begin
      frame = build(now);

      // Drop or damage the frame
      if (silent_at(next_send_ns)) begin
        frames_silenced++;
        frame = null;
      end else if (lose_next > 0 || (loss_percent > 0 && $urandom_range(
              0, 99
          ) < loss_percent)) begin
        if (lose_next > 0) lose_next--;
        frames_lost++;
        frame = null;
      end else if (corrupt_next != CORRUPT_NONE || (corrupt_percent > 0 && $urandom_range(
              0, 99
          ) < corrupt_percent)) begin
        kind = corrupt_next;
        if (kind == CORRUPT_NONE)
          kind = corruption_kinds[$urandom_range(0, corruption_kinds.size()-1)];
        corrupt_next = CORRUPT_NONE;
        frame.corrupt(kind);
        corruptions++;
      end

      // Hand it out, duplicated or held back behind the next one
      if (frame != null) begin
        emission = wrap(frame);
        if (reorder_next || (reorder_percent > 0 && $urandom_range(0, 99) < reorder_percent)) begin
          reorder_next = 1'b0;
          if (held != null) begin
            out.push_back(held);
            frames_sent++;
          end
          held = emission;
          reorders++;
        end else begin
          out.push_back(emission);
          frames_sent++;
          if (held != null) begin
            out.push_back(held);
            frames_sent++;
            held = null;
          end
          if (duplicate_next || (duplicate_percent > 0 && $urandom_range(
                  0, 99
              ) < duplicate_percent)) begin
            duplicate_next = 1'b0;
            out.push_back(wrap(frame));
            frames_sent++;
            duplicates++;
          end
        end
      end

      // Next retransmission, backing off to the heartbeat
      sq_num = next_count(sq_num);
      next_send_ns += interval_ns;
      interval_ns = (interval_ns * 2 > heartbeat_ns) ? heartbeat_ns : interval_ns * 2;
    end
  endfunction

  // Release a frame still held back
  function void flush(ref dmp_ied_emission out[$]);
    if (held == null) return;
    out.push_back(held);
    frames_sent++;
    held = null;
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d built, %0d sent, %0d lost, %0d silenced, %0d duplicated, %0d reordered, %0d corrupted, %0d events, %0d restarts",
        name,
        frames_built,
        frames_sent,
        frames_lost,
        frames_silenced,
        duplicates,
        reorders,
        corruptions,
        state_changes,
        restarts
    );
  endfunction
endclass
