// PTP time-of-day model

class dmp_ptp_model;
  longint unsigned tod_ns;
  int unsigned fraction_ps;
  int unsigned ps_per_cycle;
  longint step_cycles[$];
  longint step_deltas[$];

  function new(longint unsigned start_ns);
    tod_ns = start_ns;
    ps_per_cycle = 12500;
  endfunction

  // Step the time by delta_ns (either sign) in the given cycle
  function void add_step(longint cycle, longint delta_ns);
    step_cycles.push_back(cycle);
    step_deltas.push_back(delta_ns);
  endfunction

  // Value driven in the next cycle
  function longint unsigned tick(longint cycle);
    int unsigned total_ps = fraction_ps + ps_per_cycle;
    tod_ns += total_ps / 1000;
    fraction_ps = total_ps % 1000;
    for (int i = step_cycles.size() - 1; i >= 0; i--) begin
      if (step_cycles[i] == cycle) begin
        tod_ns += longint'(step_deltas[i]);
        step_cycles.delete(i);
        step_deltas.delete(i);
      end
    end
    return tod_ns;
  endfunction
endclass
