// MAC errors and bad tags on frames whose head token forwarded them

class hsr_corner_mac_error extends dmp_hsr_corner_test;
  localparam int LATER = 3200;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  function dmp_hsr_model_octets_t corrupt_seq(bit [15:0] seq, bit [15:0] flip,
                                              bit [47:0] source = node(7));
    return hsr(source, seq ^ flip, 64, 4'h1);
  endfunction

  task wait_done();
    env.wait_verdicts();
  endtask

  task body();
    dmp_hsr_tap_job bad;
    dmp_hsr_tap_job copy_a;
    dmp_hsr_tap_job copy_b;
    dmp_hsr_tap_job again;
    dmp_hsr_frame wrong_size;
    bit [31:0] errors_a;
    bit [31:0] errors_b;

    env.configure(1'b0, 1'b1);

    // Correct SeqNr with a MAC error, then the real frame of that key
    bad = env.send_at(PORT_A, hsr(node(7), 16'h1235, 64, 4'h1), env.cycle() + 10, 1'b1);
    wait_done();
    expect_head("errored 1235 on A", PORT_A, bad, 1'b1, REASON_ACCEPT);
    expect_end("errored 1235 on A", PORT_A, bad, 3'b000, REASON_MAC_ERROR);
    env.wait_cycles(LATER);
    copy_a = env.send_at(PORT_A, hsr(node(7), 16'h1235, 64, 4'h1), env.cycle() + 10);
    copy_b = env.send_at(PORT_B, hsr(node(7), 16'h1235, 64, 4'h0), env.cycle() + 400);
    wait_done();
    expect_head("real 1235 on A", PORT_A, copy_a, 1'b1, REASON_ACCEPT);
    expect_end("real 1235 on A", PORT_A, copy_a, 3'b100, REASON_ACCEPT);
    expect_head("real 1235 on B", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("real 1235 on B", PORT_B, copy_b, 3'b000, REASON_DUPLICATE);
    progress("MAC error with a correct SeqNr taken back");

    // SeqNr 2234 arrives on A as 2235 with a MAC error, B brings 2234, then the real 2235
    bad = env.send_at(PORT_A, corrupt_seq(16'h2234, 16'h0001), env.cycle() + 10, 1'b1);
    copy_b = env.send_at(PORT_B, hsr(node(7), 16'h2234, 64, 4'h0), env.cycle() + 200);
    wait_done();
    expect_head("2234 corrupted to 2235 on A", PORT_A, bad, 1'b1, REASON_ACCEPT);
    expect_end("2234 corrupted to 2235 on A", PORT_A, bad, 3'b000, REASON_MAC_ERROR);
    expect_head("2234 on B", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("2234 on B", PORT_B, copy_b, 3'b100, REASON_ACCEPT);
    env.wait_cycles(LATER);
    copy_a = env.send_at(PORT_A, hsr(node(7), 16'h2235, 64, 4'h1), env.cycle() + 10);
    copy_b = env.send_at(PORT_B, hsr(node(7), 16'h2235, 64, 4'h0), env.cycle() + 300);
    wait_done();
    expect_head("real 2235 on A", PORT_A, copy_a, 1'b1, REASON_ACCEPT);
    expect_end("real 2235 on A", PORT_A, copy_a, 3'b100, REASON_ACCEPT);
    expect_head("real 2235 on B", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("real 2235 on B", PORT_B, copy_b, 3'b000, REASON_DUPLICATE);
    progress("MAC error with a corrupted SeqNr taken back");

    // Each SeqNr bit flipped, from a source of its own so that no two keys meet
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      bit [47:0] source = node(20 + bit_index);
      bit [15:0] seq = 16'h3000;
      bit [15:0] flip = 16'(1) << bit_index;
      bad = env.send_at(PORT_B, corrupt_seq(seq, flip, source), env.cycle() + 10, 1'b1);
      copy_a = env.send_at(PORT_A, hsr(source, seq, 64, 4'h1), env.cycle() + 150);
      wait_done();
      copy_a = env.send_at(PORT_A, hsr(source, seq ^ flip, 64, 4'h1), env.cycle() + 10);
      copy_b = env.send_at(PORT_B, hsr(source, seq ^ flip, 64, 4'h0), env.cycle() + 100);
      wait_done();
      expect_head($sformatf("real %04h on A", seq ^ flip), PORT_A, copy_a, 1'b1, REASON_ACCEPT);
      expect_end($sformatf("real %04h on A", seq ^ flip), PORT_A, copy_a, 3'b100, REASON_ACCEPT);
      expect_head($sformatf("real %04h on B", seq ^ flip), PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    end
    progress("SeqNr errors in each of the 16 bits taken back");

    // The head token hit an entry of the B copy, so only its own flags go back
    copy_b = env.send_at(PORT_B, hsr(node(7), 16'h4100, 64, 4'h0), env.cycle() + 10);
    bad = env.send_at(PORT_A, hsr(node(7), 16'h4100, 64, 4'h1), env.cycle() + 200, 1'b1);
    wait_done();
    again = env.send_at(PORT_A, hsr(node(7), 16'h4100, 64, 4'h1), env.cycle() + 10);
    wait_done();
    expect_head("4100 on B", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_head("errored 4100 on A", PORT_A, bad, 1'b1, REASON_ACCEPT);
    expect_end("errored 4100 on A", PORT_A, bad, 3'b000, REASON_MAC_ERROR);
    expect_head("good 4100 on A", PORT_A, again, 1'b1, REASON_ACCEPT);
    expect_end("good 4100 on A", PORT_A, again, 3'b000, REASON_DUPLICATE);
    progress("take-back of a head token that hit");

    // The B head token hits the entry that the errored A head token inserted
    bad = env.send_at(PORT_A, hsr(node(7), 16'h4200, 64, 4'h1), env.cycle() + 10, 1'b1);
    copy_b = env.send_at(PORT_B, hsr(node(7), 16'h4200, 64, 4'h0), env.cycle() + 14);
    wait_done();
    expect_head("errored 4200 on A", PORT_A, bad, 1'b1, REASON_ACCEPT);
    expect_head("4200 on B", PORT_B, copy_b, 1'b1, REASON_ACCEPT);
    expect_end("4200 on B", PORT_B, copy_b, 3'b100, REASON_ACCEPT);
    progress("take-back with the other copy in flight");

    // Bad LSDU size in place of the MAC error
    wrong_size = frame(ENCAP_HSR, node(7), 16'h4300, 64);
    wrong_size.lsdu_error = 3;
    bad = env.send_at(PORT_A, wrong_size.octets(), env.cycle() + 10);
    wait_done();
    copy_a = env.send_at(PORT_A, hsr(node(7), 16'h4300, 64, 4'h1), env.cycle() + LATER);
    wait_done();
    expect_head("bad size 4300 on A", PORT_A, bad, 1'b1, REASON_ACCEPT);
    expect_end("bad size 4300 on A", PORT_A, bad, 3'b000, REASON_BAD_TAG);
    expect_head("real 4300 on A", PORT_A, copy_a, 1'b1, REASON_ACCEPT);
    expect_end("real 4300 on A", PORT_A, copy_a, 3'b100, REASON_ACCEPT);
    progress("bad tag taken back");

    // Without cut-through an errored frame is never forwarded
    env.configure(1'b0, 1'b0);
    bad = env.send_at(PORT_A, corrupt_seq(16'h5000, 16'h0100), env.cycle() + 10, 1'b1);
    copy_a = env.send_at(PORT_A, hsr(node(7), 16'h5100, 64, 4'h1), env.cycle() + LATER);
    wait_done();
    expect_no_head("errored 5000 on A", PORT_A, bad);
    expect_end("errored 5000 on A", PORT_A, bad, 3'b000, REASON_MAC_ERROR);
    expect_end("real 5100 on A", PORT_A, copy_a, 3'b110, REASON_ACCEPT);
    progress("no forward of errored frames without cut-through");

    read_counter(CNT_ERRORS_A, errors_a);
    read_counter(CNT_ERRORS_B, errors_b);
    progress($sformatf("CntErrorsA %0d, CntErrorsB %0d", errors_a, errors_b));
    env.check_table(32);
  endtask
endclass
