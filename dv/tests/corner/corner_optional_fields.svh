// Optional goosePdu fields

class corner_optional_fields extends dmp_corner_test;
  function new(dmp_env env, string name);
    super.new(env, name);
  endfunction

  task body();
    dmp_ied_frame live;
    dmp_ied_frame test_mode;
    dmp_ied_frame frame;
    int accepted;
    int simulated;
    int nds;
    bit [31:0] sq_num;

    live = make_stream(1);
    test_mode = make_stream(2, 1'b1);
    subscribe(live, 101, 32'd1, 1'b0);
    subscribe(test_mode, 102, 32'd1, 1'b1);
    reader_enabled = 1'b1;

    // Every presence and value of goID, simulation and ndsCom
    for (int go_id = 0; go_id < 2; go_id++) begin
      for (int simulation = 0; simulation < 3; simulation++) begin
        for (int ndscom = 0; ndscom < 3; ndscom++) begin
          frame = counters(live, 32'd1, sq_num++, 32'd5000);
          frame.has_go_id = go_id == 1;
          frame.has_simulation = simulation != 0;
          frame.simulation = simulation == 2;
          frame.has_ndscom = ndscom != 0;
          frame.ndscom = ndscom == 2;
          if (simulation == 2) simulated++;
          else if (ndscom == 2) nds++;
          else accepted++;
          expect_verdict(int'(sq_num % NUM_PORTS), frame.serialize(),
                         simulation == 2 ? REASON_SIMULATION :
                         ndscom == 2 ? REASON_NDSCOM :
                         accepted == 1 ? REASON_INITIAL : REASON_RETRANSMISSION,
                         $sformatf("goID %0d simulation %0d ndsCom %0d", go_id, simulation, ndscom
                         ));
        end
      end
    end
    note($sformatf("live stream: %0d accepted, %0d simulated, %0d ndsCom", accepted, simulated, nds
         ));

    // A simulation subscription wants the flag present and true
    for (int simulation = 0; simulation < 3; simulation++) begin
      frame = counters(test_mode, 32'd4, 32'(simulation), 32'd5000);
      frame.has_simulation = simulation != 0;
      frame.simulation = simulation == 2;
      frame.has_go_id = simulation == 1;
      expect_verdict(simulation, frame.serialize(),
                     simulation == 2 ? REASON_INITIAL : REASON_SIMULATION, $sformatf(
                     "simulation subscription, simulation %0d", simulation));
    end
    quiesce();

    // Count what the block said
    if (seen(101, REASON_INITIAL) != 1 || seen(101, REASON_RETRANSMISSION) != accepted - 1)
      error($sformatf(
            "live stream: %0d INITIAL and %0d RETRANSMISSION, expected 1 and %0d",
            seen(
                101, REASON_INITIAL
            ),
            seen(
                101, REASON_RETRANSMISSION
            ),
            accepted - 1
            ));
    if (seen(101, REASON_SIMULATION) != simulated || seen(101, REASON_NDSCOM) != nds)
      error($sformatf(
            "live stream: %0d SIMULATION and %0d NDSCOM, expected %0d and %0d",
            seen(
                101, REASON_SIMULATION
            ),
            seen(
                101, REASON_NDSCOM
            ),
            simulated,
            nds
            ));
    state_read(101);
    state_read(102);
  endtask
endclass
