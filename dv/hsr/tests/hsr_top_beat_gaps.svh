// Frames with idle cycles between their beats

class hsr_top_beat_gaps extends dmp_hsr_top_test;
  localparam int PAIRS = 150;

  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  // Idle cycles before random beats, and always before the SeqNr beat and the last beat
  function void add_gaps(dmp_hsr_tap_job job, int percent);
    job.gap_percent = percent;
    job.gaps_before[job.seq_beat()] = $urandom_range(1, 5);
    job.gaps_before[job.beats()-1] = $urandom_range(1, 5);
    if ($urandom_range(0, 3) == 0) job.gaps_before[job.seq_beat()+1] = $urandom_range(1, 3);
  endfunction

  function dmp_hsr_frame copy_of(bit prp_mode, bit [47:0] source, bit [15:0] seq, int length,
                                 bit [3:0] lan, bit vlan);
    dmp_hsr_frame result = frame(prp_mode ? ENCAP_PRP : ENCAP_HSR, source, seq, length);
    result.vlan_tagged = vlan;
    result.vid = 12'd33;
    result.lan_id = lan;
    result.path = {3'd0, lan == LAN_ID_B};
    return result;
  endfunction

  task run_mode(bit prp_mode, bit cut_through, bit with_fcs);
    bit [15:0] seq = 16'($urandom);
    longint start = env.cycle() + 10;
    fcs = with_fcs;
    env.configure(prp_mode, cut_through, with_fcs);
    for (int i = 0; i < PAIRS; i++) begin
      bit [47:0] source = node($urandom_range(1, 6));
      int length = $urandom_range(0, 4) == 0 ? $urandom_range(20, 40) : $urandom_range(60, 130);
      bit vlan = $urandom_range(0, 3) == 0;
      int percent = $urandom_range(5, 40);
      int skew = $urandom_range(0, 120);
      dmp_hsr_frame copy_a = copy_of(prp_mode, source, seq, length, LAN_ID_A, vlan);
      dmp_hsr_frame copy_b = copy_of(prp_mode, source, seq, length, LAN_ID_B, vlan);
      dmp_hsr_tap_job job;
      copy_b.payload = copy_a.payload;
      seq++;

      // Both copies, now and then one with a MAC error or missing
      if ($urandom_range(0, 9) != 0) begin
        job = env.send(PORT_A, copy_a.octets(), start, $urandom_range(0, 14) == 0);
        add_gaps(job, percent);
      end
      if ($urandom_range(0, 9) != 0) begin
        job = env.send(PORT_B, copy_b.octets(), start + skew, $urandom_range(0, 14) == 0);
        add_gaps(job, percent);
      end

      // A frame from I, with gaps as well
      if ($urandom_range(0, 3) == 0) begin
        job = env.send(PORT_I, interlink(node(90), $urandom_range(40, 120)), start);
        add_gaps(job, percent);
      end
      start += $urandom_range(60, 200);
      while (start > env.cycle() + 600) env.wait_cycles(50);
    end
    env.wait_verdicts();
    env.read_counters();
    env.check_table(24);
    fcs = 1'b0;
    progress($sformatf(
             "%0d pairs with gaps in %s, cut-through %0d, FCS %0d",
             PAIRS,
             prp_mode ? "PRP" : "HSR",
             cut_through,
             with_fcs
             ));
  endtask

  task body();
    env.reset(8);
    env.wait_ready();
    run_mode(1'b0, 1'b1, 1'b0);
    run_mode(1'b0, 1'b0, 1'b1);
    run_mode(1'b0, 1'b1, 1'b1);
    run_mode(1'b1, 1'b1, 1'b0);
    run_mode(1'b1, 1'b1, 1'b1);
    if (env.monitor.heads_missing + env.monitor.ends_missing + env.monitor.verdicts_extra != 0)
      dmp_hsr_report::error(env.cycle(), "verdicts missing or extra with gaps between beats");
  endtask
endclass
