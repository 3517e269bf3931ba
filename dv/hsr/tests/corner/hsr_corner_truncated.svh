// Frames cut inside the HSR tag or the PRP trailer

class hsr_corner_truncated extends dmp_hsr_corner_test;
  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  function dmp_hsr_frame cut(dmp_hsr_encap_e encap, bit [47:0] source, bit [15:0] seq, int length,
                             bit vlan, int keep);
    dmp_hsr_frame result = frame(encap, source, seq, length);
    result.vlan_tagged = vlan;
    result.vid = 12'd5;
    result.truncate_to = keep;
    return result;
  endfunction

  task body();
    dmp_hsr_frame part;
    dmp_hsr_tap_job job;
    dmp_hsr_tap_job good;
    bit [31:0] errors;
    int expected_errors;
    bit [15:0] seq = 16'h0600;

    // HSR: ends inside the tag, so no head verdict and a bad tag
    env.configure(1'b0, 1'b1);
    for (int vlan = 0; vlan < 2; vlan++) begin
      int v = vlan * 4;
      for (int keep = 14 + v; keep <= 17 + v; keep++) begin
        part = cut(ENCAP_HSR, node(70), seq, 64, vlan, keep);
        job  = env.send(PORT_A, part.octets(), env.cycle() + 2);
        env.wait_verdicts();
        expect_no_head($sformatf("HSR cut to %0d octets", keep), PORT_A, job);
        expect_end($sformatf("HSR cut to %0d octets", keep), PORT_A, job, 3'b000, REASON_BAD_TAG);
        expected_errors++;
        seq++;
      end

      // SeqNr complete, size wrong: forwarded at the head, taken back at the end
      for (int keep = 18 + v; keep <= 21 + v; keep++) begin
        part = cut(ENCAP_HSR, node(70), seq, 64, vlan, keep);
        job  = env.send(PORT_A, part.octets(), env.cycle() + 2);
        env.wait_verdicts();
        good = env.send(PORT_B, hsr(node(70), seq, 64, 4'h0), env.cycle() + 2);
        env.wait_verdicts();
        if (end_token_first(PORT_A, job))
          expect_head($sformatf("HSR cut to %0d octets", keep), PORT_A, job, 1'b0,
                      REASON_FRAME_ENDED);
        else
          expect_head($sformatf("HSR cut to %0d octets", keep), PORT_A, job, 1'b1, REASON_ACCEPT);
        expect_end($sformatf("HSR cut to %0d octets", keep), PORT_A, job, 3'b000, REASON_BAD_TAG);
        expect_end($sformatf("good copy after a cut to %0d octets", keep), PORT_B, good, 3'b100,
                   REASON_ACCEPT);
        expected_errors++;
        seq++;
      end
    end

    // Cut with a MAC error as well, which wins over the bad tag
    part = cut(ENCAP_HSR, node(70), seq, 64, 1'b0, 16);
    job  = env.send(PORT_B, part.octets(), env.cycle() + 2, 1'b1);
    env.wait_verdicts();
    expect_end("HSR cut with a MAC error", PORT_B, job, 3'b000, REASON_MAC_ERROR);
    seq++;

    // Ends inside the tag EtherType, which the model reads as untagged
    part = cut(ENCAP_HSR, node(70), seq, 64, 1'b0, 13);
    void'(env.send(PORT_A, part.octets(), env.cycle() + 2));
    env.wait_verdicts();
    expect_counter(CNT_ERRORS_A, expected_errors);
    progress($sformatf("HSR frames cut inside the tag, %0d bad tags", expected_errors));

    // PRP: a cut anywhere in the trailer leaves no trailer and no lookup
    env.configure(1'b1, 1'b1);
    for (int vlan = 0; vlan < 2; vlan++) begin
      for (int lost = 1; lost <= 6; lost++) begin
        part = cut(ENCAP_PRP, node(71), seq, 70, vlan, 70 - lost);
        job  = env.send(PORT_A, part.octets(), env.cycle() + 2);
        env.wait_verdicts();
        good = env.send(PORT_B, prp(node(71), seq, LAN_ID_B, 70), env.cycle() + 2);
        env.wait_verdicts();
        expect_end($sformatf("PRP cut by %0d octets", lost), PORT_A, job, 3'b100,
                   REASON_NO_TRAILER);
        expect_end($sformatf("good copy after a cut by %0d octets", lost), PORT_B, good, 3'b100,
                   REASON_ACCEPT);
        seq++;
      end
    end
    progress("PRP frames cut inside the trailer");

    // PRP with the FCS on the tap, cut inside the trailer and inside the FCS
    fcs = 1'b1;
    env.configure(1'b1, 1'b1, 1'b1);
    for (int lost = 1; lost <= 8; lost += 3) begin
      part = cut(ENCAP_PRP, node(72), seq, 74, 1'b0, 74 - lost);
      job  = env.send(PORT_A, part.octets(), env.cycle() + 2);
      env.wait_verdicts();
      expect_end($sformatf("PRP with FCS cut by %0d octets", lost), PORT_A, job, 3'b100,
                 REASON_NO_TRAILER);
      seq++;
    end
    part = cut(ENCAP_PRP, node(72), seq, 74, 1'b0, -1);
    job  = env.send(PORT_A, part.octets(), env.cycle() + 2);
    env.wait_verdicts();
    expect_end("PRP with FCS whole", PORT_A, job, 3'b100, REASON_ACCEPT);
    fcs = 1'b0;
    progress("PRP frames with FCS cut inside the trailer");
    env.check_table(16);
  endtask
endclass
