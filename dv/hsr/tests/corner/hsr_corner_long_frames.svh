// Frames at the 4,095-octet length limit

class hsr_corner_long_frames extends dmp_hsr_corner_test;
  int good_sizes;
  int bad_sizes;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
  endfunction

  // Length N as the engine counts it, the FCS left out and saturated at 4,095
  function int counted_length(int tap_octets);
    int length = tap_octets - (fcs ? FCS_OCTETS : 0);
    return length > MAX_LENGTH ? MAX_LENGTH : length;
  endfunction

  // Tagged or trailed frame of a tap length whose LSDU size field holds a chosen value
  function dmp_hsr_model_octets_t sized(bit prp, int port, bit [47:0] source, bit [15:0] seq,
                                        int tap_octets, int lsdu_size, bit [3:0] path,
                                        bit vlan = 1'b0);
    dmp_hsr_frame result = frame(prp ? ENCAP_PRP : ENCAP_HSR, source, seq, tap_octets);
    result.vlan_tagged = vlan;
    result.vid = 12'd9;
    result.path = path;
    result.lan_id = port == PORT_A ? LAN_ID_A : LAN_ID_B;
    result.lsdu_error = lsdu_size - result.lsdu_size();
    return result.octets();
  endfunction

  function dmp_hsr_model_octets_t untagged(int tap_octets, bit vlan);
    dmp_hsr_frame result = frame(ENCAP_NONE, node(141), 16'h0, tap_octets);
    result.vlan_tagged = vlan;
    result.vid = 12'd9;
    return result.octets();
  endfunction

  // Frame from I tagged or trailed with N + 6 - 14 - V, modulo 4,096
  function void check_interlink(string what, dmp_hsr_tap_job job, int tap_octets, bit vlan);
    int size = (counted_length(tap_octets) + PRP_TRAILER_OCTETS - 14 - (vlan ? 4 : 0)) % 4096;
    expect_end_edit(what, PORT_I, job, 3'b011, EDIT_ADD, REASON_ACCEPT, LSDU_W'(size));
  endfunction

  // One key on a first port and then on the other, with a frame from I beside the first
  task copies(bit prp, int first_port, bit [15:0] seq, int tap_octets, int lsdu_size, bit vlan);
    int second_port = first_port == PORT_A ? PORT_B : PORT_A;
    bit good = lsdu_size == counted_length(tap_octets) - 14 - (vlan ? 4 : 0);
    longint start = env.cycle() + 8;
    dmp_hsr_tap_job first;
    dmp_hsr_tap_job second;
    dmp_hsr_tap_job from_i;
    string what = $sformatf(
        "%s FCS %0d VLAN %0d, %0d octets, size %0d, first on %s",
        prp ? "PRP" : "HSR",
        fcs,
        vlan,
        tap_octets,
        lsdu_size,
        first_port == PORT_A ? "A" : "B"
    );

    first = env.send_at(
        first_port,
        sized(
            prp,
            first_port,
            node(
                140
            ),
            seq,
            tap_octets,
            lsdu_size,
            {
              3'd0, first_port == PORT_B
            },
            vlan
        ),
        start
    );
    from_i = env.send_at(PORT_I, untagged(tap_octets, vlan), start);
    second = env.send_at(
        second_port,
        sized(
            prp,
            second_port,
            node(
                140
            ),
            seq,
            tap_octets,
            lsdu_size,
            {
              3'd0, second_port == PORT_B
            },
            vlan
        ),
        start + (tap_octets + 1) / 2 + 40
    );
    env.wait_verdicts();
    if (good) good_sizes++;
    else bad_sizes++;

    check_interlink({what, ", from I"}, from_i, tap_octets, vlan);
    if (prp) begin
      if (good) begin
        expect_end_edit({what, ", first copy"}, first_port, first, 3'b100, EDIT_STRIP,
                        REASON_ACCEPT);
        expect_end_edit({what, ", second copy"}, second_port, second, 3'b000, EDIT_NONE,
                        REASON_DUPLICATE);
      end else begin
        expect_end_edit({what, ", first copy"}, first_port, first, 3'b100, EDIT_NONE,
                        REASON_NO_TRAILER);
        expect_end_edit({what, ", second copy"}, second_port, second, 3'b100, EDIT_NONE,
                        REASON_NO_TRAILER);
      end
      return;
    end

    // The tag is complete either way, so both heads forward
    expect_head({what, ", first copy"}, first_port, first, 1'b1, REASON_ACCEPT);
    expect_head({what, ", second copy"}, second_port, second, 1'b1, REASON_ACCEPT);
    if (good) begin
      expect_end_edit({what, ", first copy"}, first_port, first, 3'b100, EDIT_STRIP, REASON_ACCEPT);
      expect_end_edit({what, ", second copy"}, second_port, second, 3'b000, EDIT_NONE,
                      REASON_DUPLICATE);
    end else begin
      expect_end_edit({what, ", first copy"}, first_port, first, 3'b000, EDIT_NONE, REASON_BAD_TAG);
      expect_end_edit({what, ", second copy"}, second_port, second, 3'b000, EDIT_NONE,
                      REASON_BAD_TAG);
    end
  endtask

  // The reported frames: a good 4,096-octet frame on A with its FCS and a 4,100-octet frame
  // from I
  task reported_frames();
    bit [31:0] errors_before;
    bit [31:0] received_before;
    dmp_hsr_tap_job frame_a;
    dmp_hsr_tap_job frame_b;
    dmp_hsr_tap_job from_i;

    fcs = 1'b1;
    env.configure(1'b0, 1'b1, 1'b1);
    env.wait_verdicts();
    read_counter(CNT_ERRORS_A, errors_before);
    read_counter(CNT_RX_A, received_before);
    frame_a = env.send(PORT_A, sized(1'b0, PORT_A, node(142), 16'h0007, 4096, 4078, 4'h0),
                       env.cycle() + 4);
    from_i = env.send(PORT_I, untagged(4100, 1'b0), env.cycle() + 4);
    env.wait_verdicts();
    expect_head("HSR 4,096 octets with FCS on A", PORT_A, frame_a, 1'b1, REASON_ACCEPT);
    expect_end_edit("HSR 4,096 octets with FCS on A", PORT_A, frame_a, 3'b100, EDIT_STRIP,
                    REASON_ACCEPT);
    expect_end_edit("4,100 octets with FCS from I", PORT_I, from_i, 3'b011, EDIT_ADD, REASON_ACCEPT,
                    12'd4087);
    env.wait_cycles(EVENT_MARGIN);
    expect_counter(CNT_ERRORS_A, errors_before);
    expect_counter(CNT_RX_A, received_before + 1);
    progress("HSR: 4,096-octet frame on A accepted, 4,100-octet frame from I sized 4,087");

    env.configure(1'b1, 1'b1, 1'b1);
    frame_a = env.send(PORT_A, sized(1'b1, PORT_A, node(142), 16'h0008, 4096, 4078, 4'h0),
                       env.cycle() + 4);
    env.wait_verdicts();
    frame_b = env.send(PORT_B, sized(1'b1, PORT_B, node(142), 16'h0008, 4096, 4078, 4'h0),
                       env.cycle() + 4);
    env.wait_verdicts();
    expect_end_edit("PRP 4,096 octets with FCS on A", PORT_A, frame_a, 3'b100, EDIT_STRIP,
                    REASON_ACCEPT);
    expect_end_edit("PRP copy of 4,096 octets with FCS on B", PORT_B, frame_b, 3'b000, EDIT_NONE,
                    REASON_DUPLICATE);
    progress("PRP: 4,096-octet frame on A accepted, its copy on B a duplicate");
  endtask

  task body();
    int lengths[8] = '{4094, 4095, 4096, 4097, 4098, 4099, 4100, 4200};
    bit [15:0] seq = 16'h0100;

    reported_frames();

    // Lengths around the limit in each mode, with and without the FCS
    for (int mode = 0; mode < 4; mode++) begin
      bit prp = mode[1];
      fcs = mode[0];
      env.configure(prp, 1'b1, fcs);
      foreach (lengths[i]) begin
        for (int vlan = 0; vlan < 2; vlan++) begin
          int good_size = counted_length(lengths[i]) - 14 - 4 * vlan;
          int true_size = lengths[i] - (fcs ? FCS_OCTETS : 0) - 14 - 4 * vlan;
          int bad_size = true_size != good_size ? true_size % 4096 : good_size - 1;
          bit a_first = (i + vlan) % 2 == 0;
          copies(prp, a_first ? PORT_A : PORT_B, seq++, lengths[i], good_size, vlan[0]);
          copies(prp, a_first ? PORT_B : PORT_A, seq++, lengths[i], bad_size, vlan[0]);
        end
      end
      settle($sformatf(
             "%s FCS %0d: tap lengths 4,094 to 4,100 and 4,200, with and without VLAN tag",
             prp ? "PRP" : "HSR",
             fcs
             ));
    end
    progress($sformatf("%0d keys with a good size, %0d with a bad size", good_sizes, bad_sizes));
    env.check_table(16);
  endtask
endclass
