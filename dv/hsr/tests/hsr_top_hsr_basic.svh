// HSR forwarding, delivery and duplicate discard

class hsr_top_hsr_basic extends dmp_hsr_top_test;
  function new(dmp_hsr_env env);
    super.new(env);
  endfunction

  task body();
    bit [15:0] seq;
    dmp_hsr_frame special;
    dmp_hsr_model_octets_t octets;

    env.reset(8);
    env.wait_ready();

    for (int pass = 0; pass < 2; pass++) begin
      bit cut_through = pass == 0;
      bit [15:0] base = 16'(pass * 16'h1000);
      env.configure(1'b0, cut_through);

      // Both copies, A first, B first, and in the same cycle
      pair(node(1), base + 16'h0100, 40);
      pair(node(1), base + 16'h0101, -40);
      pair(node(2), base + 16'h0102, 0);
      pair(node(2), base + 16'h0103, 300, 200);
      env.wait_verdicts();
      progress($sformatf("pairs decided, cut-through %0d", cut_through));

      // One copy only, and a copy seen twice on one port
      void'(env.send(PORT_A, hsr(node(3), base + 16'h0200)));
      env.wait_verdicts();
      octets = hsr(node(3), base + 16'h0201, 90);
      void'(env.send(PORT_B, octets));
      void'(env.send(PORT_B, octets, env.cycle() + 100));
      void'(env.send(PORT_A, octets, env.cycle() + 200));
      env.wait_verdicts();
      progress("single copies and a copy seen twice");

      // VLAN-special pair
      special = frame(ENCAP_HSR, node(4), base + 16'h0300, 80);
      special.vlan_tagged = 1'b1;
      special.vid = 12'd100;
      void'(env.send(PORT_A, special.octets()));
      void'(env.send(PORT_B, special.octets(), env.cycle() + 30));
      env.wait_verdicts();

      // Own frames from I come back on both ring ports
      read_seq_counter(seq);
      void'(env.send(PORT_I, interlink(node(9), 66)));
      void'(env.send(PORT_I, interlink(node(9), 100)));
      env.wait_verdicts();
      void'(env.send(PORT_A, hsr(node(9), seq, 72)));
      void'(env.send(PORT_B, hsr(node(9), seq, 72), env.cycle() + 20));
      void'(env.send(PORT_B, hsr(node(9), seq + 16'd1, 106), env.cycle() + 150));
      env.wait_verdicts();
      progress($sformatf("own frames %04h and %04h removed", seq, seq + 16'd1));

      // Link-local and other untagged frames, with both UNTAGGED_DELIVER values
      void'(env.send(PORT_A, plain(node(5), 64, 48'h0180_C200_000E)));
      void'(env.send(PORT_B, plain(node(5), 64, 48'h0180_C200_0003)));
      void'(env.send(PORT_I, plain(node(5), 64, 48'h0180_C200_0000)));
      void'(env.send(PORT_A, plain(node(5), 64, 48'h0180_C200_0010)));
      void'(env.send(PORT_B, plain(node(5), 64)));
      void'(env.send(PORT_A, plain(node(5), 64, 48'h0250_C200_0099)));
      env.wait_verdicts();
      env.configure(1'b0, cut_through, 1'b0, 1'b1);
      void'(env.send(PORT_A, plain(node(5), 64)));
      void'(env.send(PORT_B, plain(node(5), 64, 48'h0115_4E00_0100)));
      env.wait_verdicts();
      env.configure(1'b0, cut_through);
      progress("untagged frames");

      // Tagged frame from I
      void'(env.send(PORT_I, hsr(node(6), base + 16'h0400)));
      void'(env.send(PORT_I, hsr(node(6), base + 16'h0401), 0, 1'b1));
      env.wait_verdicts();

      // MAC errors and bad tags take back what their head token did
      void'(env.send(PORT_A, hsr(node(7), base + 16'h0500), 0, 1'b1));
      env.wait_verdicts();
      pair(node(7), base + 16'h0500, 30);
      env.wait_verdicts();
      special = frame(ENCAP_HSR, node(7), base + 16'h0501, 70);
      special.lsdu_error = 2;
      void'(env.send(PORT_B, special.octets()));
      env.wait_verdicts();
      pair(node(7), base + 16'h0501, -30);
      special.truncate_to = 17;
      void'(env.send(PORT_A, special.octets(), env.cycle() + 200));
      env.wait_verdicts();
      progress("MAC errors and bad tags");

      // A MAC error on the copy whose head token inserted the entry, after the other
      // copy was delivered; a late third copy on A follows
      if (cut_through) begin
        longint start = env.cycle() + 4;
        void'(env.send(PORT_B, hsr(node(8), 16'h0600, 200), start, 1'b1));
        void'(env.send(PORT_A, hsr(node(8), 16'h0600, 64), start + 10));
        env.wait_verdicts();
        env.read_bucket(int'(dmp_hsr_bucket(node(8), 16'h0600)));
        void'(env.send(PORT_A, hsr(node(8), 16'h0600, 64)));
        env.wait_verdicts();
        progress("take-back after the other copy was delivered");
      end

      env.read_counters();
      env.check_table();
    end
  endtask
endclass
