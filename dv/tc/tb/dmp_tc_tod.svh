// Time-of-day source

class dmp_tc_tod;
  virtual dmp_tc_tb_if vif;

  // tod_ns at time 0; the low 48 bits wrap about 2 ms into a test
  longint unsigned base = 64'h0012_FFFF_FFE0_0000;

  // Rate in ns of tod_ns per ns of simulation time, exactly 1 unless drifting
  bit drifting;
  real rate = 1.0;
  longint drift_from;

  // Sum of the steps applied so far
  longint adjust;
  longint step_cycles[$];
  longint step_sizes[$];
  int steps_applied;

  function new(virtual dmp_tc_tb_if vif);
    this.vif = vif;
  endfunction

  static function real edge_ps(longint cycle);
    return 6250.0 + 12500.0 * real'(cycle);
  endfunction

  // Run at rate ns per ns from the given cycle on, with no jump
  function void drift(longint cycle, real new_rate);
    drift_from = cycle;
    rate = new_rate;
    drifting = 1'b1;
  endfunction

  // Step by size ns from the given cycle on
  function void step_at(longint cycle, longint size);
    step_cycles.push_back(cycle);
    step_sizes.push_back(size);
  endfunction

  function bit [63:0] value(longint cycle);
    longint unsigned elapsed;
    elapsed = (64'(cycle) * 64'd12500 + 64'd6250) / 64'd1000;
    if (drifting && cycle > drift_from)
      elapsed = (64'(drift_from) * 64'd12500 + 64'd6250) / 64'd1000 + longint'($floor(
          (edge_ps(cycle) - edge_ps(drift_from)) * rate / 1000.0
      ));
    return base + elapsed + 64'(adjust);
  endfunction

  // Simulation time in ps of a tod_ns value, where no step intervenes
  function real time_of(bit [63:0] tod);
    return real'(longint'(tod - base - 64'(adjust))) * 1000.0 / rate;
  endfunction

  function void drive(longint cycle);
    while (step_cycles.size() != 0 && step_cycles[0] <= cycle) begin
      adjust += step_sizes[0];
      $display("[%0d] tod_ns steps by %0d ns", cycle, step_sizes[0]);
      void'(step_cycles.pop_front());
      void'(step_sizes.pop_front());
      steps_applied++;
    end
    vif.tod_ns = value(cycle);
  endfunction
endclass
