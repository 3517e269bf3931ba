// PRP duplicate discard and trailers

class hsr_top_prp_basic extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task copies(bit [47:0] source, bit [15:0] seq, int skew, int length = 64);
    longint start = env.cycle() + 2;
    void'(env.send(PORT_A, prp(source, seq, LAN_ID_A, length), skew >= 0 ? start : start - skew));
    void'(env.send(PORT_B, prp(source, seq, LAN_ID_B, length), skew >= 0 ? start + skew : start));
  endtask

  task body();
    dmp_hsr_frame broken;
    dmp_hsr_model_octets_t octets;

    env.reset(8);
    env.wait_ready();

    for (int pass = 0; pass < 2; pass++) begin
      bit [15:0] base = 16'(pass * 16'h1000);
      fcs = pass == 1;
      env.configure(1'b1, 1'b1, fcs);

      // First copy delivered, the other discarded, either order
      copies(node(1), base + 16'h0010, 50);
      copies(node(1), base + 16'h0011, -50);
      copies(node(2), base + 16'h0012, 0, 150);
      env.wait_verdicts();
      progress($sformatf("PRP pairs decided, FCS %0d", fcs));

      // A copy seen twice on one LAN, and a single copy
      octets = prp(node(3), base + 16'h0020, LAN_ID_A, 80);
      void'(env.send(PORT_A, octets));
      void'(env.send(PORT_A, octets, env.cycle() + 100));
      void'(env.send(PORT_B, prp(node(3), base + 16'h0020, LAN_ID_B, 80), env.cycle() + 200));
      void'(env.send(PORT_A, octets, env.cycle() + 300));
      void'(env.send(PORT_B, prp(node(3), base + 16'h0021, LAN_ID_B, 80)));
      env.wait_verdicts();

      // Wrong LAN
      void'(env.send(PORT_A, prp(node(4), base + 16'h0030, LAN_ID_B)));
      void'(env.send(PORT_B, prp(node(4), base + 16'h0030, LAN_ID_A), env.cycle() + 40));
      void'(env.send(PORT_B, prp(node(4), base + 16'h0031, 4'h3), env.cycle() + 80));
      env.wait_verdicts();
      progress("multi, single and wrong-LAN copies");

      // No good trailer: none at all, a bad suffix, a bad size, too short, link-local
      void'(env.send(PORT_A, plain(node(5), 70)));
      broken = frame(ENCAP_PRP, node(5), base + 16'h0040, 70);
      broken.suffix = 16'h88FA;
      void'(env.send(PORT_B, broken.octets()));
      broken = frame(ENCAP_PRP, node(5), base + 16'h0041, 70);
      broken.lsdu_error = 1;
      void'(env.send(PORT_A, broken.octets()));
      broken = frame(ENCAP_PRP, node(5), base + 16'h0042, 20);
      void'(env.send(PORT_B, broken.octets()));
      void'(env.send(PORT_A, plain(node(5), 70, 48'h0180_C200_0001)));
      env.wait_verdicts();

      // VLAN-tagged copies, and MAC errors
      broken = frame(ENCAP_PRP, node(6), base + 16'h0050, 90);
      broken.vlan_tagged = 1'b1;
      broken.lan_id = LAN_ID_A;
      void'(env.send(PORT_A, broken.octets()));
      broken.lan_id = LAN_ID_B;
      void'(env.send(PORT_B, broken.octets(), env.cycle() + 60));
      void'(env.send(PORT_A, prp(node(6), base + 16'h0051, LAN_ID_A), 0, 1'b1));
      void'(env.send(PORT_B, prp(node(6), base + 16'h0051, LAN_ID_B), env.cycle() + 60));
      env.wait_verdicts();
      progress("frames without a good trailer and MAC errors");

      // Frames from I get trailers, link-local ones do not
      void'(env.send(PORT_I, interlink(node(9), 64)));
      void'(env.send(PORT_I, interlink(node(9), 121)));
      void'(env.send(PORT_I, interlink(node(9), 64, 48'h0180_C200_000E)));
      void'(env.send(PORT_I, interlink(node(9), 64), 0, 1'b1));
      broken = frame(ENCAP_NONE, node(9), 16'h0, 90);
      broken.vlan_tagged = 1'b1;
      void'(env.send(PORT_I, broken.octets()));
      env.wait_verdicts();
      progress("frames from I");

      env.read_counters();
      env.check_table();
    end
  endtask
endclass
