// Frame parser unit testbench


module parser_tb;
  import dmp_pkg::*;
  import parser_ref_pkg::*;
  import parser_gen_pkg::*;

  localparam int TAP_SPACING = 9;
  localparam int DESC_DELAY = 3;
  localparam longint MAX_EDGES = 20_000_000;

  logic                  clk;
  logic                  rst_n;
  logic                  init_parser_ready;
  logic      [TOD_W-1:0] tod_ns;
  logic                  tap_tvalid;
  logic      [     15:0] tap_tdata;
  logic      [      1:0] tap_tkeep;
  logic                  tap_tlast;
  logic                  tap_tuser;
  logic                  parser_sched_valid_p2;
  dmp_desc_t             parser_sched_desc_p2;
  logic                  parser_regs_overrun;

  dmp_frame_parser u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_parser_ready    (init_parser_ready),
      .tod_ns               (tod_ns),
      .tap_tvalid           (tap_tvalid),
      .tap_tdata            (tap_tdata),
      .tap_tkeep            (tap_tkeep),
      .tap_tlast            (tap_tlast),
      .tap_tuser            (tap_tuser),
      .parser_sched_valid_p2(parser_sched_valid_p2),
      .parser_sched_desc_p2 (parser_sched_desc_p2),
      .parser_regs_overrun  (parser_regs_overrun)
  );

  // Expected output events
  typedef struct {
    longint         due;
    bit             overrun;
    parser_expect_t desc;
  } expect_event_t;

  parser_ref       reference;
  parser_frame_gen generator;
  expect_event_t   expected           [           $];
  string           test_name;
  longint          edge_count;
  int              errors;
  int              frames_sent;

  // Monitor state
  bit              in_frame;
  bit              reset_seen;
  bit              frame_ready;
  bit              frame_mac_error;
  octet_q_t        frame_octets;
  bit              have_accepted;
  longint          last_accepted_edge;

  // Statistics
  int              reason_count       [          32];
  int              descriptors;
  int              overruns;
  int              ignored_frames;
  int              exact_spacing;
  int              resets;
  int              held_tlast_resets;
  int              defect_count       [DEFECT_COUNT];

  // Driver knobs
  int              gap_percent;
  bit              keep_tap_rule;
  int              target_spacing;
  longint          last_tlast_edge;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Advance the time of day by about 12.5 ns a cycle
  always @(negedge clk) begin
    tod_ns <= tod_ns + 64'(($urandom_range(0, 1) == 0) ? 12 : 13);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR edge %0d: %s", edge_count, message);
  endfunction

  function automatic parser_expect_t observed_desc();
    parser_expect_t observed;
    observed.timestamp = parser_sched_desc_p2.timestamp;
    observed.goose_ok = parser_sched_desc_p2.goose_ok;
    observed.reason = parser_sched_desc_p2.parse_reason;
    observed.dst_mac = parser_sched_desc_p2.key.dst_mac;
    observed.vid = parser_sched_desc_p2.key.vid;
    observed.appid = parser_sched_desc_p2.key.appid;
    observed.hash0 = parser_sched_desc_p2.hash0;
    observed.hash1 = parser_sched_desc_p2.hash1;
    observed.st_num = parser_sched_desc_p2.st_num;
    observed.sq_num = parser_sched_desc_p2.sq_num;
    observed.conf_rev = parser_sched_desc_p2.conf_rev;
    observed.simulation = parser_sched_desc_p2.simulation;
    observed.nds_com = parser_sched_desc_p2.nds_com;
    observed.tal_ns = parser_sched_desc_p2.tal_ns;
    return observed;
  endfunction

  function automatic string desc_text(parser_expect_t desc);
    return $sformatf(
        "ts=%h ok=%0d reason=%s da=%h vid=%h appid=%h h0=%h h1=%h st=%h sq=%h conf=%h sim=%0d nds=%0d tal_ns=%h",
        desc.timestamp,
        desc.goose_ok,
        reason_name(
            int'(desc.reason)
        ),
        desc.dst_mac,
        desc.vid,
        desc.appid,
        desc.hash0,
        desc.hash1,
        desc.st_num,
        desc.sq_num,
        desc.conf_rev,
        desc.simulation,
        desc.nds_com,
        desc.tal_ns
    );
  endfunction

  function automatic string octets_text(octet_q_t octets);
    string text = "";
    foreach (octets[k]) begin
      if (k >= 160) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" %h", octets[k])};
    end
    return text;
  endfunction

  // Catch reset pulses that fall between two clock edges
  always @(negedge rst_n) reset_seen = 1;

  // Check the outputs of this edge, then take in the beat
  always @(posedge clk) begin
    edge_count++;
    if (edge_count > MAX_EDGES) begin
      $display("TEST FAILED: %s watchdog expired after %0d cycles", test_name, edge_count);
      $finish;
    end

    if (!rst_n || reset_seen) begin
      reset_seen = 0;
      expected.delete();
      in_frame = 0;
      have_accepted = 0;
    end

    if (!rst_n) begin
      if (parser_sched_valid_p2 || parser_regs_overrun) fail("output pulse while in reset");
    end else begin
      bit want_desc;
      bit want_overrun;
      want_desc = 0;
      want_overrun = 0;
      while (expected.size() > 0 && expected[0].due < edge_count) begin
        fail($sformatf(
             "missing %s due at edge %0d",
             expected[0].overrun ? "overrun" : "descriptor",
             expected[0].due
             ));
        void'(expected.pop_front());
      end
      if (expected.size() > 0 && expected[0].due == edge_count) begin
        want_desc = !expected[0].overrun;
        want_overrun = expected[0].overrun;
      end
      if (parser_sched_valid_p2 !== want_desc) begin
        fail($sformatf("descriptor valid %b, expected %b", parser_sched_valid_p2, want_desc));
      end
      if (parser_regs_overrun !== want_overrun) begin
        fail($sformatf("overrun %b, expected %b", parser_regs_overrun, want_overrun));
      end
      if (want_desc && parser_sched_valid_p2) begin
        parser_expect_t observed;
        observed = observed_desc();
        if (observed !== expected[0].desc) begin
          fail($sformatf(
               "descriptor mismatch\n  got      %s\n  expected %s",
               desc_text(
                   observed
               ),
               desc_text(
                   expected[0].desc
               )
               ));
        end
      end
      if (want_desc || want_overrun) void'(expected.pop_front());

      if (tap_tvalid) begin
        if (!in_frame) begin
          in_frame = 1;
          frame_ready = init_parser_ready;
          frame_mac_error = 0;
          frame_octets.delete();
        end
        frame_octets.push_back(tap_tdata[7:0]);
        if (tap_tkeep[1]) frame_octets.push_back(tap_tdata[15:8]);
        if (tap_tuser) frame_mac_error = 1;
        if (!(tap_tkeep == 2'b11 || (tap_tlast && tap_tkeep == 2'b01))) frame_mac_error = 1;
        if (tap_tlast) begin
          in_frame = 0;
          if (!frame_ready) begin
            ignored_frames++;
          end else if (have_accepted && edge_count - last_accepted_edge < TAP_SPACING) begin
            expected.push_back('{due: edge_count + DESC_DELAY, overrun: 1, desc: '0});
            overruns++;
          end else begin
            parser_expect_t desc;
            desc = reference.parse(frame_octets, frame_mac_error, tod_ns);
            if (have_accepted && edge_count - last_accepted_edge == TAP_SPACING) exact_spacing++;
            expected.push_back('{due: edge_count + DESC_DELAY, overrun: 0, desc: desc});
            have_accepted = 1;
            last_accepted_edge = edge_count;
            descriptors++;
            reason_count[desc.reason]++;
            if (errors < 20 && $test$plusargs("trace")) begin
              $display("frame at edge %0d: %s\n  %s", edge_count, desc_text(desc), octets_text(
                       frame_octets));
            end
          end
        end
      end
    end
  end

  // Drive one idle cycle with noise on the ignored signals
  task automatic drive_idle();
    @(negedge clk);
    drive_noise();
  endtask

  task automatic drive_noise();
    tap_tvalid = 1'b0;
    tap_tdata  = 16'($urandom);
    tap_tkeep  = 2'($urandom);
    tap_tlast  = 1'($urandom);
    tap_tuser  = 1'($urandom);
  endtask

  task automatic drive_frame(parser_frame frame);
    int beats = frame.beats();
    for (int beat = 0; beat < beats; beat++) begin
      bit last = beat == beats - 1;
      while ($urandom_range(0, 99) < gap_percent) drive_idle();
      @(negedge clk);

      // Hold the tlast beat back to the wanted spacing
      while (last && edge_count + 1 - (keep_tap_rule ? last_tlast_edge : last_accepted_edge)
             < (keep_tap_rule ? TAP_SPACING : target_spacing)) begin
        drive_noise();
        @(negedge clk);
      end
      tap_tvalid = 1'b1;
      tap_tdata[7:0] = frame.octets[2*beat];
      tap_tdata[15:8] = (2 * beat + 1 < frame.octets.size()) ? frame.octets[2*beat+1] : 8'($urandom);
      tap_tkeep = (2 * beat + 1 < frame.octets.size()) ? 2'b11 : 2'b01;
      if (beat == frame.keep_beat) tap_tkeep = frame.keep_value;
      tap_tuser = beat == frame.tuser_beat;
      tap_tlast = last;
      if (last) last_tlast_edge = edge_count + 1;
    end
    frames_sent++;
    defect_count[frame.defect]++;
  endtask

  task automatic idle_cycles(int count);
    repeat (count) drive_idle();
  endtask

  // Let every expected event come out
  task automatic drain();
    idle_cycles(DESC_DELAY + 4);
    if (expected.size() != 0) fail($sformatf("%0d expected events never came", expected.size()));
  endtask

  task automatic apply_reset(int cycles);
    #2;
    rst_n = 1'b0;
    init_parser_ready = 1'b0;
    resets++;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Choose a frame for the mixed traffic
  function automatic parser_frame mixed_frame(int valid_percent);
    int pick = $urandom_range(0, 99);
    if (pick < valid_percent) return generator.valid_frame();
    pick = $urandom_range(0, 9);
    if (pick < 2) return generator.non_goose_frame();
    if (pick < 3) return generator.junk_frame(40);
    return generator.defect_frame(defect_e'($urandom_range(1, DEFECT_COUNT - 1)));
  endfunction

  task automatic report_progress(int done, int total);
    if (done % 500 == 0 || done == total) begin
      $display("%s: %0d of %0d frames, %0d descriptors, %0d errors", test_name, done, total,
               descriptors, errors);
    end
  endtask

  // Start traffic before ready so the first frames are ignored
  task automatic start_up();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    init_parser_ready = 1'b0;
    tap_tvalid = 1'b0;
    tap_tdata = '0;
    tap_tkeep = '0;
    tap_tlast = 1'b0;
    tap_tuser = 1'b0;
    tod_ns = {$urandom, $urandom};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        repeat ($urandom_range(20, 120)) @(negedge clk);
        init_parser_ready = 1'b1;
      end
      begin
        while (!init_parser_ready) drive_frame(mixed_frame(60));
      end
    join
  endtask

  task automatic test_random(int total);
    gap_percent = 0;
    for (int count = 1; count <= total; count++) begin
      if (count % 200 == 1) gap_percent = $urandom_range(0, 2) * 15;
      drive_frame(mixed_frame(75));
      idle_cycles($urandom_range(0, 3));
      report_progress(count, total);
    end
  endtask

  task automatic test_malformed(int total);
    gap_percent = 10;
    for (int count = 1; count <= total; count++) begin
      defect_e defect = defect_e'(1 + (count % (DEFECT_COUNT - 1)));
      drive_frame(generator.defect_frame(defect));
      idle_cycles($urandom_range(0, 2));
      report_progress(count, total);
    end
  endtask

  // Cut frames at every octet count up to their APDU end
  task automatic test_truncation(int templates);
    gap_percent = 5;
    for (int template_index = 0; template_index < templates; template_index++) begin
      parser_frame whole = generator.valid_frame();
      int apdu_end = generator.apdu_end(whole);
      for (int cut = 1; cut <= apdu_end; cut++) begin
        parser_frame frame = new();
        frame.octets = whole.octets[0:cut-1];
        drive_frame(frame);
      end
      $display("%s: template %0d of %0d, cut at 1 to %0d octets, %0d errors", test_name,
               template_index + 1, templates, apdu_end, errors);
    end
  endtask

  // Short frames at chosen tlast spacings around the tap rule
  task automatic test_tap_rule(int total);
    keep_tap_rule = 0;
    for (int count = 1; count <= total; count++) begin
      parser_frame frame;
      int pick = $urandom_range(0, 9);
      gap_percent = $urandom_range(0, 3) == 0 ? 20 : 0;
      target_spacing = $urandom_range(0, 1) == 0 ? TAP_SPACING : $urandom_range(1, 12);
      if (pick < 6) begin
        frame = generator.junk_frame(18);
      end else if (pick < 8) begin
        frame = generator.defect_frame(DEFECT_TRUNCATE);
        if (frame.octets.size() > 24) frame.octets = frame.octets[0:$urandom_range(0, 23)];
      end else begin
        frame = generator.valid_frame();
      end
      drive_frame(frame);
      report_progress(count, total);
    end
    keep_tap_rule = 1;
  endtask

  // Reset in mid-traffic, then traffic while ready is low
  task automatic test_reset(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int frames = $urandom_range(0, 6);
      int resets_before;
      parser_frame frame;
      gap_percent = $urandom_range(0, 1) * 10;
      repeat (frames) drive_frame(mixed_frame(70));
      frame = mixed_frame(70);
      resets_before = resets;
      fork
        begin
          drive_frame(frame);
          while (resets == resets_before || !init_parser_ready) drive_frame(mixed_frame(70));
        end
        begin
          // Every fourth reset falls with a tlast beat held in the input register
          if (round % 4 == 0) begin
            do @(posedge clk); while (!(tap_tvalid && tap_tlast));
            held_tlast_resets++;
          end else begin
            repeat ($urandom_range(0, frame.beats() + 4)) @(posedge clk);
          end
          apply_reset($urandom_range(1, 5));
          repeat ($urandom_range(0, 40)) @(negedge clk);
          init_parser_ready = 1'b1;
        end
      join
      if (round % 10 == 9) begin
        $display("%s: %0d of %0d resets, %0d ignored frames, %0d errors", test_name, round + 1,
                 rounds, ignored_frames, errors);
      end
    end
  endtask

  // Send a well-formed frame with chosen counters
  task automatic send_goose(logic [31:0] tal, logic [31:0] count);
    parser_frame frame;
    generator.draw_header();
    generator.draw_children();
    foreach (generator.children[k]) begin
      if (generator.children[k].tag == 8'h81) begin
        generator.children[k].content = parser_frame_gen::integer_content(tal, 5);
      end
      if (generator.children[k].tag inside {8'h85, 8'h86, 8'h88}) begin
        generator.children[k].content = parser_frame_gen::integer_content(count, 5);
      end
    end
    frame = new();
    frame.octets = generator.serialize(-1, -1, 8'h61, 16'h88B8, 16'h88B8);
    drive_frame(frame);
  endtask

  // Build a frame of an exact size by filling allData
  task automatic send_sized(int frame_octets, int padding);
    parser_frame frame;
    generator.draw_header();
    generator.vlan_tagged = 0;
    generator.vid = 0;
    generator.draw_children();
    foreach (generator.children[k]) generator.children[k].form = 0;
    generator.children[$].form = 2;
    generator.children[$].content.delete();
    generator.pdu_form = 2;
    frame = new();
    frame.octets = generator.serialize(-1, -1, 8'h61, 16'h88B8, 16'h88B8);
    generator.children[$].content =
        parser_frame_gen::random_octets(frame_octets - frame.octets.size());
    frame.octets = generator.serialize(-1, -1, 8'h61, 16'h88B8, 16'h88B8);
    repeat (padding) frame.octets.push_back(8'h00);
    $display("%s: sending a frame of %0d octets", test_name, frame.octets.size());
    drive_frame(frame);
  endtask

  task automatic test_directed();
    gap_percent = 0;

    // Check the reference hash against the examples of the specification
    if (key_crc(
            {48'h010C_CD01_0001, 12'd0, 16'h0001}, 9'h011
        ) !== 9'h161 || key_crc(
            {48'h010C_CD01_0001, 12'd0, 16'h0001}, 9'h02D
        ) !== 9'h002 || key_crc(
            {48'h010C_CD01_01FF, 12'd100, 16'h3FFF}, 9'h011
        ) !== 9'h1A5 || key_crc(
            {48'h010C_CD01_01FF, 12'd100, 16'h3FFF}, 9'h02D
        ) !== 9'h053) begin
      fail("reference hash disagrees with the examples");
    end

    // Send the hash examples through the parser
    for (int example = 0; example < 2; example++) begin
      parser_frame frame = new();
      generator.draw_children();
      generator.vlan_tagged = example == 1;
      generator.dst_mac = example == 0 ? 48'h010C_CD01_0001 : 48'h010C_CD01_01FF;
      generator.vid = example == 0 ? 12'd0 : 12'd100;
      generator.appid = example == 0 ? 16'h0001 : 16'h3FFF;
      frame.octets = generator.serialize(-1, -1, 8'h61, 16'h88B8, 16'h88B8);
      drive_frame(frame);
    end

    // TAL and counters at their limits
    send_goose(32'h0000_0000, 32'h0000_0000);
    send_goose(32'hFFFF_FFFF, 32'hFFFF_FFFF);
    send_goose(32'h0000_0001, 32'h8000_0000);
    send_goose(32'h7FFF_FFFF, 32'h0000_0001);

    // Header lengths around 8
    for (int length = 0; length <= 12; length++) begin
      parser_frame frame = new();
      generator.draw_header();
      generator.draw_children();
      frame.octets = generator.serialize(length, -1, 8'h61, 16'h88B8, 16'h88B8);
      drive_frame(frame);
    end

    // Short frames, each ending inside a header
    for (int size = 1; size <= 30; size++) begin
      parser_frame frame = generator.valid_frame();
      frame.octets = frame.octets[0:size-1];
      drive_frame(frame);
    end

    // goosePdu lengths off by a few octets, cut right after the length octets
    for (int form = 0; form < 3; form++) begin
      for (int delta = -1; delta <= 2; delta++) begin
        for (int extra = 0; extra < 4; extra++) begin
          parser_frame frame = new();
          octet_q_t whole;
          int pdu_start;
          int length_size;
          int body_size;
          if (delta == 0) continue;
          generator.draw_header();
          generator.draw_children();
          generator.pdu_form = form;
          whole = generator.serialize(-1, -1, 8'h61, 16'h88B8, 16'h88B8);
          pdu_start = generator.header_octets + 8;
          length_size = parser_frame_gen::length_octets(whole[pdu_start+1]);
          body_size = int'({whole[generator.header_octets+2], whole[generator.header_octets+3]})
              - 8 - 1 - length_size;
          whole = generator.serialize(-1, body_size + delta, 8'h61, 16'h88B8, 16'h88B8);
          frame.octets = whole[0:pdu_start+length_size+extra];
          drive_frame(frame);
        end
      end
    end

    // Frames at the length limit and one octet over
    send_sized(65535, 0);
    send_sized(65534, 0);
    send_sized(65535, 1);
    send_sized(65400, 100);
  endtask

  initial begin
    bit ok;
    reference = new();
    generator = new();
    edge_count = 0;
    errors = 0;
    keep_tap_rule = 1;
    target_spacing = TAP_SPACING;
    last_tlast_edge = -100;
    gap_percent = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "parser_random";
    $display("%s: starting", test_name);
    start_up();

    case (test_name)
      "parser_random": test_random(10000);
      "parser_malformed": test_malformed(10000);
      "parser_truncation": test_truncation(12);
      "parser_tap_rule": test_tap_rule(4000);
      "parser_reset": test_reset(120);
      "parser_directed": test_directed();
      "parser_all": begin
        test_directed();
        test_random(3000);
        test_malformed(3000);
        test_truncation(2);
        test_tap_rule(1000);
        test_reset(30);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();

    // Check that the test reached what it is for
    ok = 1;
    $display("%s: %0d frames sent, %0d descriptors, %0d overruns, %0d at exactly %0d cycles",
             test_name, frames_sent, descriptors, overruns, exact_spacing, TAP_SPACING);
    $display("%s: %0d frames ignored before ready, %0d resets, %0d with a tlast beat held",
             test_name, ignored_frames, resets, held_tlast_resets);
    foreach (reason_count[reason]) begin
      if (reason_count[reason] != 0) begin
        $display("%s:   %-18s %0d", test_name, reason_name(reason), reason_count[reason]);
      end
    end
    case (test_name)
      "parser_random": ok = reason_count[REASON_OK] > 5000;
      "parser_malformed": begin
        foreach (reason_count[reason]) begin
          if (reason == REASON_OK || reason >= REASON_NON_GOOSE && reason <= REASON_TRUNCATED) begin
            if (reason_count[reason] < 20) begin
              $display("%s: reason %s seen only %0d times", test_name, reason_name(reason),
                       reason_count[reason]);
              ok = 0;
            end
          end
        end
      end
      "parser_truncation": ok = reason_count[REASON_TRUNCATED] > 500;
      "parser_tap_rule": ok = overruns > 300 && exact_spacing > 300;
      "parser_reset": ok = resets > 100 && ignored_frames > 50 && held_tlast_resets >= 30;
      "parser_directed": ok = descriptors > 50;
      "parser_all": begin
        ok = overruns > 50 && resets > 25;
        foreach (reason_count[reason]) begin
          if (reason == REASON_OK || reason >= REASON_NON_GOOSE && reason <= REASON_TRUNCATED) begin
            if (reason_count[reason] < 20) ok = 0;
          end
        end
      end
      default: ok = 0;
    endcase
    if (!ok) fail("the test did not reach its coverage goal");

    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
