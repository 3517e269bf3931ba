// Line rate on all three taps

class hsr_top_line_rate extends dmp_hsr_top_test;
  // One 64-octet frame with preamble and gap every 84 octet times, in 80 MHz cycles
  localparam int FRAME_SPACING = 54;
  localparam int FRAMES = 1500;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    longint start;
    bit [15:0] seq;

    env.reset(8);
    env.wait_ready();
    env.configure(1'b0, 1'b1);
    env.monitor.clear_latency();

    // Ring copies on A and B a random whole number of frames apart, and frames from I,
    // some of which come back around the ring
    start = env.cycle() + 20;
    for (int i = 0; i < FRAMES; i++) begin
      longint slot = start + longint'(i) * FRAME_SPACING;
      seq = 16'(i);
      void'(env.send_at(PORT_A, hsr(node(i % 7 + 1), seq), slot));
      void'(env.send_at(PORT_B, hsr(node(i % 7 + 1), seq), slot + $urandom_range(0, 11)));
      void'(env.send_at(PORT_I, interlink(node(100), 64), slot + 5));
      if (i % 500 == 499) progress($sformatf("%0d frames per tap queued", i + 1));
      while (slot > env.cycle() + 2000) env.wait_cycles(500);
    end
    env.wait_verdicts();
    progress($sformatf("%0d frames on each tap at %0d-cycle spacing", FRAMES, FRAME_SPACING));
    env.print_latency();
    env.require_cover('{"KIND_A_HEAD and KIND_B_HEAD of one key in adjacent slots",
                      "KIND_A_END and KIND_B_END of one key in adjacent slots"});
    env.read_counters();
    env.check_table(16);
  endtask
endclass
