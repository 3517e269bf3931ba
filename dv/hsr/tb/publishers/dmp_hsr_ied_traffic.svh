// IED send pattern, event bursts backing off to a heartbeat

class dmp_hsr_ied_traffic;
  // Cycles between frames: first retransmission, heartbeat, steady rate
  longint first_interval;
  longint heartbeat;
  longint steady_interval;
  bit steady;
  int event_percent;

  bit [31:0] st_num;
  bit [31:0] sq_num;
  longint interval;
  int events;

  function new(longint first_interval = 160, longint heartbeat = 20_000);
    this.first_interval = first_interval;
    this.heartbeat = heartbeat;
    steady_interval = heartbeat;
    st_num = 1;
    interval = first_interval;
  endfunction

  function bit [31:0] tal_ms();
    return 32'd2 * 32'(heartbeat / 80_000) + 32'd10;
  endfunction

  // Start a burst now
  function void event_now();
    st_num++;
    sq_num   = 0;
    interval = first_interval;
    events++;
  endfunction

  // Cycles until the next frame, after the frame just sent
  function longint next_gap();
    if (steady) return steady_interval;
    if ($urandom_range(0, 99) < event_percent) begin
      event_now();
      return first_interval;
    end
    sq_num++;
    interval = interval * 2 > heartbeat ? heartbeat : interval * 2;
    return interval;
  endfunction
endclass
