// Own SeqNrs of frames from I that take no new one

class hsr_corner_interlink_seq extends dmp_hsr_corner_test;
  localparam bit [47:0] LINK_LOCAL_DA = 48'h0180_C200_000E;

  int next_node;

  function new(dmp_hsr_env env, string name);
    super.new(env, name);
    next_node = 940;
  endfunction

  // End verdict SeqNr worked by hand
  function void expect_seq(string what, int port, dmp_hsr_tap_job job, bit [15:0] seq);
    corner_end_seen_t seen;
    hand_checks++;
    if (!end_of(port, job, seen)) hand_fail($sformatf("%s: no end verdict", what));
    else if (seen.seq != seq)
      hand_fail($sformatf("%s: end verdict SeqNr 0x%04h, expected 0x%04h", what, seen.seq, seq));
  endfunction

  // Frames from I that take no new SeqNr
  function dmp_hsr_model_octets_t trailer_frame(bit [47:0] source, bit [15:0] seq, bit link_local);
    dmp_hsr_frame result = frame(ENCAP_PRP, source, seq);
    result.lan_id = LAN_ID_A;
    if (link_local) result.destination = LINK_LOCAL_DA;
    return result.octets();
  endfunction

  function dmp_hsr_model_octets_t tag_frame(bit [47:0] source, bit [15:0] seq, bit link_local);
    dmp_hsr_frame result = frame(ENCAP_HSR, source, seq);
    if (link_local) result.destination = LINK_LOCAL_DA;
    return result.octets();
  endfunction

  task send_interlink(string what, dmp_hsr_model_octets_t octets, bit mac_error, bit [2:0] dest,
                      dmp_hsr_reason_e reason, bit [15:0] seq);
    dmp_hsr_tap_job job = env.send(PORT_I, octets, env.cycle() + 4, mac_error);
    env.wait_verdicts();
    expect_end_edit(what, PORT_I, job, dest, EDIT_NONE, reason);
    expect_seq(what, PORT_I, job, seq);
  endtask

  task interlink_seq(bit prp);
    string mode = prp ? "PRP" : "HSR";
    bit [15:0] seq = prp ? 16'hA5C3 : 16'h5A3C;

    env.configure(prp);

    // Own field of the mode: trailer in PRP, tag in HSR
    if (prp) begin
      send_interlink({mode, " link-local frame from I with a good trailer"}, trailer_frame(
                     node(next_node++), seq, 1'b1), 1'b0, 3'b011, REASON_LINK_LOCAL, seq);
      send_interlink({mode, " frame from I with a good trailer and a MAC error"}, trailer_frame(
                     node(next_node++), seq + 1, 1'b0), 1'b1, 3'b000, REASON_MAC_ERROR, seq + 1);
    end else begin
      send_interlink({mode, " link-local frame from I with a complete tag"}, tag_frame(
                     node(next_node++), seq, 1'b1), 1'b0, 3'b000, REASON_TAGGED_IN, seq);
      send_interlink({mode, " frame from I with a complete tag and a MAC error"}, tag_frame(
                     node(next_node++), seq + 1, 1'b0), 1'b1, 3'b000, REASON_MAC_ERROR, seq + 1);
    end

    // The other mode's field gives no SeqNr
    if (prp)
      send_interlink({mode, " link-local frame from I with an HSR tag"}, tag_frame(
                     node(next_node++), seq + 2, 1'b1), 1'b0, 3'b011, REASON_LINK_LOCAL, 16'h0);
    else
      send_interlink({mode, " link-local frame from I with a PRP trailer"}, trailer_frame(
                     node(next_node++), seq + 2, 1'b1), 1'b0, 3'b011, REASON_LINK_LOCAL, 16'h0);

    // Disabled, the own SeqNr still shows
    env.disable_engine();
    if (prp)
      send_interlink({mode, " disabled frame from I with a good trailer"}, trailer_frame(
                     node(next_node++), seq + 3, 1'b0), 1'b0, 3'b000, REASON_DISABLED, seq + 3);
    else
      send_interlink({mode, " disabled frame from I with a complete tag"}, tag_frame(
                     node(next_node++), seq + 3, 1'b0), 1'b0, 3'b000, REASON_DISABLED, seq + 3);
    progress($sformatf("%s: own SeqNrs of frames from I checked", mode));
  endtask

  task body();
    interlink_seq(1'b0);
    interlink_seq(1'b1);
    env.read_counters();
    env.enable_engine();
    env.check_table(16);
  endtask
endclass
