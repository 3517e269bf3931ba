// HSR/PRP parser unit testbench

module hsr_parser_tb;
  import dmp_hsr_pkg::*;
  import hsr_parser_ref_pkg::*;
  import hsr_parser_gen_pkg::*;

  localparam int PORTS = NUM_TAPS;
  localparam longint MAX_CYCLES = 5_000_000;

  // Work for one tap driver
  typedef struct {
    hsr_parser_frame frame;
    int              gap;
    int              idle_percent;
    bit              start_with_ready;
  } plan_item_t;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           table_units_ready;
  dmp_hsr_config_t                                regs_units_config;
  logic               [PORTS-1:0]                 tap_tvalid;
  logic               [PORTS-1:0][TAP_DATA_W-1:0] tap_tdata;
  logic               [PORTS-1:0][TAP_KEEP_W-1:0] tap_tkeep;
  logic               [PORTS-1:0]                 tap_tlast;
  logic               [PORTS-1:0]                 tap_tuser;
  logic               [PORTS-1:0]                 parser_sched_head_valid_p2;
  dmp_hsr_head_desc_t [PORTS-1:0]                 parser_sched_head_p2;
  logic               [PORTS-1:0]                 parser_sched_end_valid_p2;
  dmp_hsr_end_desc_t  [PORTS-1:0]                 parser_sched_end_p2;
  logic               [PORTS-1:0]                 parser_units_overrun;

  for (genvar port = 0; port < PORTS; port++) begin : g_dut
    dmp_hsr_parser #(
        .PORT_ID(port)
    ) u_dut (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .table_units_ready         (table_units_ready),
        .regs_units_config         (regs_units_config),
        .tap_tvalid                (tap_tvalid[port]),
        .tap_tdata                 (tap_tdata[port]),
        .tap_tkeep                 (tap_tkeep[port]),
        .tap_tlast                 (tap_tlast[port]),
        .tap_tuser                 (tap_tuser[port]),
        .parser_sched_head_valid_p2(parser_sched_head_valid_p2[port]),
        .parser_sched_head_p2      (parser_sched_head_p2[port]),
        .parser_sched_end_valid_p2 (parser_sched_end_valid_p2[port]),
        .parser_sched_end_p2       (parser_sched_end_p2[port]),
        .parser_units_overrun      (parser_units_overrun[port])
    );
  end

  // Test state
  string           test_name;
  longint          cycle;
  int              errors;
  hsr_parser_ref   reference            [PORTS];
  plan_item_t      plan                 [PORTS] [$];
  int              overrun_backlog      [PORTS];

  // Driver state
  hsr_parser_frame driving              [PORTS];
  int              drive_index          [PORTS];
  int              drive_idle           [PORTS];
  int              drive_gap            [PORTS];
  bit              drive_ready_at_start [PORTS];
  bit              force_start          [PORTS];
  int              reset_left;
  bit              reset_restart;
  int              config_change_period;
  int              frames_sent;

  // What the DUT showed
  int              seen_heads;
  int              seen_ends;
  int              seen_overruns;
  int              seen_tag_good;
  int              seen_bad_tag;
  int              seen_trailer_good;
  int              seen_wrong_lan;
  int              seen_mac_error;
  int              seen_head_sent;
  int              seen_disabled;
  int              seen_da_class        [    4];
  int              seen_prp_seq;
  int              resets;
  int              starts_after_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic string head_text(dmp_hsr_head_desc_t desc);
    return $sformatf(
        "sa=%h seq=%h bucket=%h path=%h da=%0d cfg=%b parity=%0d",
        desc.sa,
        desc.seq,
        desc.bucket,
        desc.path,
        int'(desc.da_class),
        desc.frame_config,
        desc.frame_parity
    );
  endfunction

  function automatic string end_text(dmp_hsr_end_desc_t desc);
    return $sformatf(
        {
          "sa=%h seq=%h bucket=%h sa_hash=%h path=%h lan=%h lsdu=%0d da=%0d tag_seen=%0d ",
          "tag_good=%0d trailer_good=%0d mac_error=%0d head_sent=%0d cfg=%b parity=%0d"
        },
        desc.sa,
        desc.seq,
        desc.bucket,
        desc.sa_hash,
        desc.path,
        desc.lan_id,
        desc.lsdu_size,
        int'(desc.da_class),
        desc.hsr_tagged,
        desc.tag_good,
        desc.trailer_good,
        desc.mac_error,
        desc.head_sent,
        desc.frame_config,
        desc.frame_parity
    );
  endfunction

  // Tally what the DUT reported
  function automatic void count_end(int port, dmp_hsr_end_desc_t desc);
    seen_ends++;
    seen_tag_good += desc.tag_good;
    seen_bad_tag += desc.hsr_tagged && !desc.tag_good;
    seen_trailer_good += desc.trailer_good;
    seen_wrong_lan += desc.trailer_good && port != PORT_I
        && desc.lan_id != (port == PORT_A ? LAN_ID_A : LAN_ID_B);
    seen_mac_error += desc.mac_error;
    seen_head_sent += desc.head_sent;
    seen_disabled += !desc.frame_config.enable;
    seen_da_class[desc.da_class]++;
    seen_prp_seq += desc.frame_config.mode == MODE_PRP && desc.seq != '0;
  endfunction

  // Compare the outputs of one port against the reference for this cycle
  function automatic void check_port(int port);
    hsr_parser_ref model = reference[port];
    bit overrun_expected;

    if (model.heads.size() > 0 && model.heads[0].due < cycle) begin
      fail($sformatf(
           "port %0d: head descriptor due in cycle %0d missing: %s",
           port,
           model.heads[0].due,
           head_text(
               model.heads[0].desc
           )
           ));
      void'(model.heads.pop_front());
    end
    if (parser_sched_head_valid_p2[port]) begin
      seen_heads++;
      if (model.heads.size() == 0 || model.heads[0].due != cycle) begin
        fail($sformatf(
             "port %0d: unexpected head descriptor %s", port, head_text(parser_sched_head_p2[port])
             ));
      end else begin
        if (parser_sched_head_p2[port] != model.heads[0].desc) begin
          fail($sformatf(
               "port %0d: head descriptor\n    seen     %s\n    expected %s",
               port,
               head_text(
                   parser_sched_head_p2[port]
               ),
               head_text(
                   model.heads[0].desc
               )
               ));
        end
        void'(model.heads.pop_front());
      end
    end else if (model.heads.size() > 0 && model.heads[0].due == cycle) begin
      fail($sformatf("port %0d: head descriptor missing: %s", port, head_text(model.heads[0].desc)
           ));
      void'(model.heads.pop_front());
    end

    if (model.ends.size() > 0 && model.ends[0].due < cycle) begin
      fail($sformatf("port %0d: end descriptor due in cycle %0d missing", port, model.ends[0].due));
      void'(model.ends.pop_front());
    end
    if (parser_sched_end_valid_p2[port]) begin
      count_end(port, parser_sched_end_p2[port]);
      if (model.ends.size() == 0 || model.ends[0].due != cycle) begin
        fail($sformatf(
             "port %0d: unexpected end descriptor %s", port, end_text(parser_sched_end_p2[port])));
      end else begin
        if (parser_sched_end_p2[port] != model.ends[0].desc) begin
          fail($sformatf(
               "port %0d: end descriptor\n    seen     %s\n    expected %s",
               port,
               end_text(
                   parser_sched_end_p2[port]
               ),
               end_text(
                   model.ends[0].desc
               )
               ));
        end
        void'(model.ends.pop_front());
      end
    end else if (model.ends.size() > 0 && model.ends[0].due == cycle) begin
      fail($sformatf("port %0d: end descriptor missing: %s", port, end_text(model.ends[0].desc)));
      void'(model.ends.pop_front());
    end

    // Lost descriptors pulse one at a time, a second one in the next cycle
    while (model.overruns.size() > 0 && model.overruns[0] <= cycle) begin
      overrun_backlog[port]++;
      void'(model.overruns.pop_front());
    end
    overrun_expected = overrun_backlog[port] > 0;
    if (overrun_expected) overrun_backlog[port]--;
    if (parser_units_overrun[port]) seen_overruns++;
    if (parser_units_overrun[port] != overrun_expected) begin
      fail($sformatf(
           "port %0d: overrun %0d, expected %0d", port, parser_units_overrun[port], overrun_expected
           ));
    end
  endfunction

  // Sample the cycle: outputs first, then the beat into the reference
  always @(posedge clk) begin
    cycle++;
    for (int port = 0; port < PORTS; port++) begin
      if (!rst_n) begin
        reference[port].reset();
        overrun_backlog[port] = 0;
        if (parser_sched_head_valid_p2[port] || parser_sched_end_valid_p2[port]
            || parser_units_overrun[port]) begin
          fail($sformatf("port %0d: output active in reset", port));
        end
      end else begin
        check_port(port);
        reference[port].cycle_in(cycle, table_units_ready, regs_units_config, tap_tvalid[port],
                                 tap_tdata[port], tap_tkeep[port], tap_tlast[port],
                                 tap_tuser[port]);
      end
    end
    if (cycle > MAX_CYCLES) begin
      $display("TEST FAILED: %s ran past %0d cycles", test_name, MAX_CYCLES);
      $finish;
    end
  end

  // Drive an idle cycle with junk on the data lines
  task automatic drive_idle_beat(int port);
    tap_tvalid[port] = 1'b0;
    tap_tdata[port]  = 16'($urandom);
    tap_tkeep[port]  = 2'($urandom);
    tap_tlast[port]  = 1'($urandom);
    tap_tuser[port]  = 1'($urandom);
  endtask

  task automatic drive_frame_beat(int port);
    hsr_parser_frame frame = driving[port];
    int index = drive_index[port];
    bit last = index + 2 >= frame.octets.size();
    tap_tvalid[port] = 1'b1;
    tap_tlast[port]  = last;
    tap_tuser[port]  = last ? frame.mac_error : 1'($urandom);
    if (index + 1 < frame.octets.size()) begin
      tap_tdata[port] = {frame.octets[index+1], frame.octets[index]};
      tap_tkeep[port] = 2'b11;
    end else begin
      tap_tdata[port] = {8'($urandom), frame.octets[index]};
      tap_tkeep[port] = 2'b01;
    end
    drive_index[port] = index + 2;
    if (last) driving[port] = null;
  endtask

  // Reset, then the tap drivers, all changing at the falling edge
  always @(negedge clk) begin
    plan_item_t item;
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
    end else begin
      rst_n = 1'b1;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (!rst_n && reset_restart) begin
        driving[port] = null;
        drive_gap[port] = 0;
        force_start[port] = 1'b1;
        drive_idle_beat(port);
        continue;
      end
      if (driving[port] == null && drive_gap[port] == 0 && plan[port].size() > 0) begin
        item = plan[port].pop_front();
        driving[port] = item.frame;
        drive_index[port] = 0;
        drive_gap[port] = force_start[port] ? 0 : item.gap;
        starts_after_reset += force_start[port];
        drive_idle[port] = item.idle_percent;
        drive_ready_at_start[port] = item.start_with_ready;
        force_start[port] = 1'b0;
        frames_sent++;
      end
      if (drive_gap[port] > 0) begin
        drive_gap[port]--;
        drive_idle_beat(port);
      end else if (driving[port] == null) begin
        drive_idle_beat(port);
      end else if (drive_index[port] > 0 && $urandom_range(0, 99) < drive_idle[port]) begin
        drive_idle_beat(port);
      end else begin
        if (drive_index[port] == 0 && drive_ready_at_start[port]) table_units_ready = 1'b1;
        drive_frame_beat(port);
      end
    end
  end

  // Configuration changes at random cycles
  function automatic dmp_hsr_config_t random_config();
    dmp_hsr_config_t settings;
    settings = $bits(dmp_hsr_config_t)'($urandom);
    settings.enable = $urandom_range(0, 3) != 0;
    return settings;
  endfunction

  always @(negedge clk) begin
    if (config_change_period > 0 && $urandom_range(1, config_change_period) == 1) begin
      regs_units_config = random_config();
    end
  end

  // Plan helpers
  function automatic void add_frame(int port, hsr_parser_frame frame, int gap, int idle_percent = 0,
                                    bit start_with_ready = 0);
    plan[port].push_back('{frame, gap, idle_percent, start_with_ready});
  endfunction

  function automatic bit plans_empty();
    for (int port = 0; port < PORTS; port++) begin
      if (plan[port].size() > 0 || driving[port] != null || drive_gap[port] > 0) return 0;
    end
    return 1;
  endfunction

  task automatic wait_plans(string what);
    int total = 0;
    int last_report = 0;
    for (int port = 0; port < PORTS; port++) total += plan[port].size();
    while (!plans_empty()) begin
      @(posedge clk);
      if (frames_sent - last_report >= 2000) begin
        last_report = frames_sent;
        $display("%s: %s, %0d frames sent, %0d end descriptors, %0d errors", test_name, what,
                 frames_sent, seen_ends, errors);
      end
    end
    repeat (20) @(posedge clk);
  endtask

  function automatic void set_config(bit enable, dmp_hsr_mode_e mode, bit cut_through, bit fcs);
    regs_units_config = random_config();
    regs_units_config.enable = enable;
    regs_units_config.mode = mode;
    regs_units_config.cut_through = cut_through;
    regs_units_config.fcs_present = fcs;
  endfunction

  function automatic frame_spec_t plain_spec(int port, frame_kind_e kind, bit vlan, bit fcs);
    frame_spec_t spec;
    spec = '{
        kind: kind,
        da_kind: DA_KIND_MULTICAST,
        vlan: vlan,
        fcs: fcs,
        bad_lsdu: 0,
        wrong_lan: 0,
        bad_suffix: 0,
        mac_error: 0,
        payload: 46,
        cut: 0,
        port: port
    };
    return spec;
  endfunction

  // Directed frames, each feature once on every port
  task automatic test_directed();
    frame_spec_t spec;
    table_units_ready = 1'b1;
    for (int pass = 0; pass < 4; pass++) begin
      bit fcs = pass >= 2;
      set_config(pass != 3, pass == 0 ? MODE_HSR : MODE_PRP, 1'b1, fcs);
      if (pass == 1) set_config(1'b1, MODE_HSR, 1'b0, 1'b0);
      $display("%s: pass %0d, mode %0d, cut-through %0d, FCS %0d", test_name, pass,
               regs_units_config.mode, regs_units_config.cut_through, fcs);
      for (int port = 0; port < PORTS; port++) begin
        for (int kind = 0; kind < 3; kind++) begin
          for (int variant = 0; variant < 12; variant++) begin
            spec = plain_spec(port, frame_kind_e'(kind), variant[0], fcs);
            spec.da_kind = da_kind_e'(variant % 6);
            spec.bad_lsdu = variant == 2 || variant == 3;
            spec.wrong_lan = variant == 4;
            spec.bad_suffix = variant == 5;
            spec.mac_error = variant == 6;
            spec.payload = variant == 7 ? 0 : variant == 8 ? 1 : variant == 9 ? 47 : 46;
            spec.cut = variant == 10 ? 17 : variant == 11 ? 3 : 0;
            add_frame(port, build(spec), 14);
          end
        end
        spec = plain_spec(port, FRAME_RUNT, 1'b0, fcs);
        add_frame(port, build(spec), 14);
      end
      wait_plans("directed frames");
    end
  endtask

  // Random traffic on all ports with configuration changes
  task automatic test_random(int frames, int config_period);
    table_units_ready = 1'b1;
    set_config(1'b1, MODE_HSR, 1'b1, 1'b0);
    config_change_period = config_period;
    for (int index = 0; index < frames; index++) begin
      for (int port = 0; port < PORTS; port++) begin
        add_frame(port, build(random_spec(port, 1'($urandom_range(0, 1)))), $urandom_range(0, 3
                  ) == 0 ? 0 : $urandom_range(0, 30), $urandom_range(0, 3) == 0 ? 0 : 25);
      end
    end
    wait_plans("random traffic");
    config_change_period = 0;
  endtask

  // Every cut of each frame template
  task automatic test_truncation();
    frame_spec_t spec;
    table_units_ready = 1'b1;
    for (int template = 0; template < 7; template++) begin
      bit fcs = template == 4 || template == 5;
      frame_kind_e kind = template < 2 ? FRAME_HSR : template < 6 ? FRAME_PRP : FRAME_PLAIN;
      set_config(1'b1, kind == FRAME_HSR ? MODE_HSR : MODE_PRP, 1'b1, fcs);
      for (int cut = 1; cut <= 46; cut++) begin
        for (int port = 0; port < PORTS; port++) begin
          spec = plain_spec(port, kind, template == 1 || template == 3 || template == 5, fcs);
          spec.payload = $urandom_range(0, 3);
          spec.cut = cut;
          spec.da_kind = da_kind_e'(cut % 6);
          add_frame(port, build(spec), 13);
        end
      end
      wait_plans($sformatf("template %0d", template));
      $display("%s: template %0d cut at 1 to 46 octets, %0d errors", test_name, template, errors);
    end
  endtask

  // Descriptors closer than the tap rule allows
  task automatic test_tap_rule();
    frame_spec_t spec;
    table_units_ready = 1'b1;
    set_config(1'b1, MODE_HSR, 1'b1, 1'b0);

    // Back-to-back tagged frames ending on their SeqNr beat
    for (int index = 0; index < 40; index++) begin
      for (int port = 0; port < PORTS; port++) begin
        spec = plain_spec(port, FRAME_HSR, 1'b0, 1'b0);
        spec.payload = 0;
        spec.cut = 18;
        add_frame(port, build(spec), index % 5 == 4 ? 4 : 0);
      end
    end
    wait_plans("frames ending on the SeqNr");

    // Single-beat frames and spacing sweeps around 12 cycles
    for (int spacing = 1; spacing <= 14; spacing++) begin
      for (int index = 0; index < 6; index++) begin
        for (int port = 0; port < PORTS; port++) begin
          spec = plain_spec(port, FRAME_HSR, 1'b0, 1'b0);
          spec.payload = 0;
          spec.cut = $urandom_range(1, 2);
          add_frame(port, build(spec), spacing - 1);
        end
      end
      for (int index = 0; index < 6; index++) begin
        for (int port = 0; port < PORTS; port++) begin
          spec = plain_spec(port, FRAME_HSR, 1'b0, 1'b0);
          spec.payload = 0;
          spec.cut = 20;
          add_frame(port, build(spec), spacing > 10 ? spacing - 10 : 0);
        end
      end
    end
    wait_plans("spacing sweep");

    // Random short frames with short gaps
    for (int index = 0; index < 1500; index++) begin
      for (int port = 0; port < PORTS; port++) begin
        spec = random_spec(port, 1'b0);
        spec.payload = $urandom_range(0, 8);
        if ($urandom_range(0, 1) != 0) spec.cut = $urandom_range(1, 24);
        add_frame(port, build(spec), $urandom_range(0, 6), 10);
      end
    end
    wait_plans("short frames");
  endtask

  // Write the LSDU size into the tag or the trailer of a built frame
  function automatic void put_lsdu(hsr_parser_frame frame, frame_kind_e kind, bit vlan, bit fcs,
                                   logic [11:0] lsdu);
    int index = kind == FRAME_HSR ? 14 + (vlan ? 4 : 0)
        : frame.octets.size() - (fcs ? FCS_OCTETS : 0) - 4;
    frame.octets[index]   = {frame.octets[index][7:4], lsdu[11:8]};
    frame.octets[index+1] = lsdu[7:0];
  endfunction

  // Frames of 4,094 tap octets and more, around the 4,095-octet limit of N with and without
  // the FCS and around the 8,191-octet limit of the tap count. Each length comes as a tagged
  // or trailed frame whose LSDU size is N - 14 - V with N saturated, as one whose LSDU size
  // is the whole length modulo 4,096, and as a plain frame.
  task automatic test_long();
    int lengths[] = '{4094, 4095, 4096, 4098, 4099, 4100, 4101, 4120, 8190, 8191, 8192, 8195, 8196};
    frame_spec_t spec;
    hsr_parser_frame frame;
    table_units_ready = 1'b1;
    for (int pass = 0; pass < 4; pass++) begin
      bit fcs = pass % 2 == 0;
      dmp_hsr_mode_e mode = pass < 2 ? MODE_HSR : MODE_PRP;
      set_config(1'b1, mode, 1'b1, fcs);
      foreach (lengths[index]) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int variant = 0; variant < 3; variant++) begin
            bit vlan = (index + variant) % 3 == 2;
            int v = vlan ? 4 : 0;
            int frame_end = lengths[index] - (fcs ? FCS_OCTETS : 0);
            spec = plain_spec(
                port,
                variant == 2 ? FRAME_PLAIN : mode == MODE_HSR ? FRAME_HSR : FRAME_PRP,
                vlan,
                fcs
            );
            spec.da_kind = da_kind_e'((index + port) % 6);
            spec.payload = frame_end - v - (variant == 2 ? 14 : 20);
            frame = build(spec);
            if (frame.octets.size() != lengths[index]) begin
              fail($sformatf(
                   "long frame of %0d octets built with %0d", lengths[index], frame.octets.size()));
            end
            if (variant == 0) begin
              put_lsdu(frame, spec.kind, vlan, fcs,
                       12'((frame_end > 4095 ? 4095 : frame_end) - 14 - v));
            end
            add_frame(port, frame, 14);
          end
        end
      end
      wait_plans($sformatf("long frames, mode %0d, FCS %0d", mode, fcs));
      $display("%s: pass %0d, good tags %0d, good trailers %0d, %0d errors", test_name, pass,
               seen_tag_good, seen_trailer_good, errors);
    end
  endtask

  // Frames that start before ready, and ready rising at the first beat
  task automatic test_ready();
    frame_spec_t spec;
    set_config(1'b1, MODE_HSR, 1'b1, 1'b0);
    for (int round = 0; round < 60; round++) begin
      table_units_ready = 1'b0;
      for (int index = 0; index < 6; index++) begin
        for (int port = 0; port < PORTS; port++) begin
          spec = random_spec(port, 1'b0);
          spec.payload = $urandom_range(0, 60);
          add_frame(port, build(spec), $urandom_range(0, 20), 20,
                    round % 3 == 0 && index == 3 && port == round % PORTS);
        end
      end
      if (round % 3 != 0) begin
        repeat ($urandom_range(0, 150)) @(negedge clk);
        table_units_ready = 1'b1;
      end
      wait_plans("ready rounds");
      if (round % 10 == 9) begin
        $display("%s: round %0d, %0d frames ignored on port A, %0d errors", test_name, round + 1,
                 reference[PORT_A].ignored_frames, errors);
      end
    end
  endtask

  // Resets in mid-frame, with frames starting in the first cycle after reset
  task automatic test_reset();
    frame_spec_t spec;
    set_config(1'b1, MODE_HSR, 1'b1, 1'b0);
    config_change_period = 60;
    for (int round = 0; round < 80; round++) begin
      table_units_ready = 1'b1;
      for (int index = 0; index < 8; index++) begin
        for (int port = 0; port < PORTS; port++) begin
          spec = random_spec(port, regs_units_config.fcs_present);
          spec.payload = $urandom_range(0, 80);
          add_frame(port, build(spec), $urandom_range(0, 12), 20);
        end
      end
      repeat ($urandom_range(5, 200)) @(posedge clk);
      table_units_ready = round % 4 != 1;

      // Even rounds drop the frames in flight and start new ones at release
      reset_restart = round % 2 == 0;
      reset_left = $urandom_range(1, 4);
      resets++;
      wait (reset_left == 0);
      @(posedge clk);
      reset_restart = 1'b0;
      wait_plans("reset rounds");
      if (round % 10 == 9) begin
        $display("%s: %0d resets, %0d end descriptors, %0d errors", test_name, resets, seen_ends,
                 errors);
      end
    end
    config_change_period = 0;
  endtask

  // Require that the test reached what it is meant to cover
  function automatic void require(string what, int count, int minimum);
    if (count < minimum) begin
      fail($sformatf("%s seen %0d times, expected at least %0d", what, count, minimum));
    end
  endfunction

  initial begin
    rst_n = 1'b0;
    reset_left = 3;
    reset_restart = 1'b0;
    table_units_ready = 1'b0;
    config_change_period = 0;
    cycle = 0;
    set_config(1'b1, MODE_HSR, 1'b1, 1'b0);
    for (int port = 0; port < PORTS; port++) begin
      reference[port] = new(port);
      driving[port] = null;
      drive_gap[port] = 0;
      force_start[port] = 1'b0;
      drive_idle_beat(port);
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hsr_parser_random";
    $display("%s: starting", test_name);
    wait (reset_left == 0);
    @(posedge clk);

    case (test_name)
      "hsr_parser_directed": test_directed();
      "hsr_parser_random": test_random(3000, 80);
      "hsr_parser_config": test_random(1500, 1);
      "hsr_parser_truncation": test_truncation();
      "hsr_parser_tap_rule": test_tap_rule();
      "hsr_parser_ready": test_ready();
      "hsr_parser_reset": test_reset();
      "hsr_parser_long": test_long();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Every expectation must have been met
    for (int port = 0; port < PORTS; port++) begin
      if (reference[port].heads.size() > 0 || reference[port].ends.size() > 0
          || reference[port].overruns.size() > 0 || overrun_backlog[port] > 0) begin
        fail($sformatf("port %0d: expectations left over", port));
      end
    end

    $display("%s: %0d frames, %0d head and %0d end descriptors, %0d overruns, %0d resets",
             test_name, frames_sent, seen_heads, seen_ends, seen_overruns, resets);
    $display("%s: good tags %0d, bad tags %0d, good trailers %0d, wrong LAN %0d, MAC errors %0d",
             test_name, seen_tag_good, seen_bad_tag, seen_trailer_good, seen_wrong_lan,
             seen_mac_error);
    $display("%s: %0d frames started in the first cycle after reset", test_name,
             starts_after_reset);
    $display("%s: head sent %0d, disabled %0d, DA classes %0d %0d %0d %0d", test_name,
             seen_head_sent, seen_disabled, seen_da_class[0], seen_da_class[1], seen_da_class[2],
             seen_da_class[3]);

    case (test_name)
      "hsr_parser_directed": begin
        require("head descriptors", seen_heads, 20);
        require("good tags", seen_tag_good, 20);
        require("bad tags", seen_bad_tag, 10);
        require("good trailers", seen_trailer_good, 20);
        require("wrong LanId", seen_wrong_lan, 2);
        require("MAC errors", seen_mac_error, 6);
        require("link-local DAs", seen_da_class[DA_LINK_LOCAL], 6);
        require("supervision DAs", seen_da_class[DA_SUPERVISION], 6);
        require("disabled frames", seen_disabled, 20);
      end
      "hsr_parser_random", "hsr_parser_config": begin
        require("head descriptors", seen_heads, 200);
        require("good tags", seen_tag_good, 300);
        require("bad tags", seen_bad_tag, 50);
        require("good trailers", seen_trailer_good, 300);
        require("PRP SeqNrs", seen_prp_seq, 300);
        require("wrong LanId", seen_wrong_lan, 20);
        require("MAC errors", seen_mac_error, 100);
        require("overruns", seen_overruns, 10);
        require("head sent", seen_head_sent, 200);
        for (int class_index = 0; class_index < 4; class_index++) begin
          require($sformatf("DA class %0d", class_index), seen_da_class[class_index], 50);
        end
      end
      "hsr_parser_truncation": begin
        require("good tags", seen_tag_good, 20);
        require("bad tags", seen_bad_tag, 40);
        require("good trailers", seen_trailer_good, 20);
      end
      "hsr_parser_tap_rule": begin
        require("overruns", seen_overruns, 500);
        require("head descriptors", seen_heads, 100);
      end
      "hsr_parser_ready": begin
        require("ignored frames", reference[PORT_A].ignored_frames, 50);
        require("end descriptors", seen_ends, 500);
      end
      "hsr_parser_long": begin
        require("good tags", seen_tag_good, 2 * 13 * PORTS);
        require("good trailers", seen_trailer_good, 2 * 13 * PORTS);
        require("bad tags", seen_bad_tag, 13 * PORTS);
      end
      "hsr_parser_reset": begin
        require("resets", resets, 80);
        require("frames starting right after reset", starts_after_reset, 40);
        require("end descriptors", seen_ends, 1000);
      end
      default: ;
    endcase

    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
