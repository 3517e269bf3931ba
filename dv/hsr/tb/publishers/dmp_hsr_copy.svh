// One copy of a frame on one tap

typedef enum int {
  COPY_FIRST,
  COPY_SECOND,
  COPY_EXTRA,
  COPY_LOOP,
  COPY_OWN_RETURN,
  COPY_INTERLINK,
  COPY_SINGLE
} dmp_hsr_copy_kind_e;

class dmp_hsr_copy;
  string node;
  int port;
  dmp_hsr_copy_kind_e kind;
  dmp_hsr_frame frame;

  // Key of the frame as sent, before any bit error in the SeqNr
  bit [47:0] key_source;
  bit [15:0] key_seq;
  bit has_key;

  // Wanted start cycle, then the cycles that the tap plan gives
  longint cycle;
  longint start_cycle;
  longint tlast_cycle;
  int order;

  function new(string node, int port, dmp_hsr_copy_kind_e kind, dmp_hsr_frame frame, longint cycle);
    this.node = node;
    this.port = port;
    this.kind = kind;
    this.frame = frame;
    this.cycle = cycle;
    key_source = frame.source;
    key_seq = frame.seq;
    has_key = frame.encap != ENCAP_NONE;
    start_cycle = -1;
    tlast_cycle = -1;
  endfunction

  function int beats();
    return (frame.octets().size() + 1) / 2;
  endfunction

  function string describe();
    string port_name = port == PORT_A ? "A" : port == PORT_B ? "B" : "I";
    return $sformatf(
        "%s %s on %s at %0d: %s", node, kind.name(), port_name, start_cycle, frame.describe()
    );
  endfunction
endclass

// Copies placed on the taps in order, one frame at a time per tap
class dmp_hsr_tap_plan;
  int idle_cycles;
  longint port_free[NUM_TAPS];
  dmp_hsr_copy placed[$];
  int placed_count;
  int delayed_count;
  longint delay_total;

  function new(int idle_cycles = 24);
    this.idle_cycles = idle_cycles;
    foreach (port_free[p]) port_free[p] = 0;
  endfunction

  function void reset_ports(longint cycle);
    foreach (port_free[p]) if (port_free[p] < cycle) port_free[p] = cycle;
  endfunction

  // Start a copy at its wanted cycle or when its tap is free
  function longint place(dmp_hsr_copy copy);
    longint start = copy.cycle;
    if (start < port_free[copy.port]) begin
      delayed_count++;
      delay_total += port_free[copy.port] - start;
      start = port_free[copy.port];
    end
    copy.start_cycle = start;
    copy.tlast_cycle = start + copy.beats() - 1;
    copy.order = placed_count++;
    port_free[copy.port] = copy.tlast_cycle + 1 + idle_cycles;
    placed.push_back(copy);
    return start;
  endfunction

  // Place a batch by wanted cycle, then order it by start for the taps
  function void place_all(ref dmp_hsr_copy copies[$]);
    copies.sort(c) with (c.cycle);
    foreach (copies[i]) void'(place(copies[i]));
    copies.sort(c) with (c.start_cycle);
  endfunction
endclass
