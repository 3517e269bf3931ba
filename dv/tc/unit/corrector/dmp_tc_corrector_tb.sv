// Corrector unit testbench

module dmp_tc_corrector_tb;
  timeunit 1ps; timeprecision 1ps;

  import dmp_tc_pkg::*;
  import dmp_tc_model_pkg::*;
  import dmp_tc_corrector_tb_pkg::*;

  localparam int unsigned PORT = 5;
  localparam int unsigned HALF_PERIOD = 6250;
  localparam int unsigned ERROR_PRINT_LIMIT = 20;
  localparam longint NEVER = -1;
  localparam logic [OFFSET_W-1:0] OFFSET_LIMIT = OFFSET_W'(PERIOD_UNITS - 1);

  typedef struct {
    longint         cycle;
    dmp_tc_record_t record;
  } record_expect_t;

  typedef struct {
    longint deadline;
    int     counts[5];
  } count_expect_t;

  // Design under test
  logic                                clk;
  logic                                rst_n;
  logic                [    TOD_W-1:0] tod_ns;
  logic                [  EPOCH_W-1:0] step_units_epoch_q;
  dmp_tc_config_t                      regs_units_config;
  dmp_tc_port_config_t [NUM_PORTS-1:0] regs_units_port_config;
  logic                                in_tvalid;
  logic                [   DATA_W-1:0] in_tdata;
  logic                [   KEEP_W-1:0] in_tkeep;
  logic                                in_tlast;
  logic                                in_tuser;
  dmp_tc_sideband_t                    in_sideband;
  logic                                in_tready;
  logic                                out_tvalid;
  logic                [   DATA_W-1:0] out_tdata;
  logic                [   KEEP_W-1:0] out_tkeep;
  logic                                out_tlast;
  logic                                out_tuser;
  logic                                out_tready;
  logic                [ OFFSET_W-1:0] out_offset;
  logic                                corrector_queue_valid;
  dmp_tc_record_t                      corrector_queue_record;
  dmp_tc_port_events_t                 corrector_regs_events;

  dmp_tc_corrector #(
      .PORT(PORT)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tod_ns                (tod_ns),
      .step_units_epoch_q    (step_units_epoch_q),
      .regs_units_config     (regs_units_config),
      .regs_units_port_config(regs_units_port_config),
      .in_tvalid             (in_tvalid),
      .in_tdata              (in_tdata),
      .in_tkeep              (in_tkeep),
      .in_tlast              (in_tlast),
      .in_tuser              (in_tuser),
      .in_sideband           (in_sideband),
      .in_tready             (in_tready),
      .out_tvalid            (out_tvalid),
      .out_tdata             (out_tdata),
      .out_tkeep             (out_tkeep),
      .out_tlast             (out_tlast),
      .out_tuser             (out_tuser),
      .out_tready            (out_tready),
      .out_offset            (out_offset),
      .corrector_queue_valid (corrector_queue_valid),
      .corrector_queue_record(corrector_queue_record),
      .corrector_regs_events (corrector_regs_events)
  );

  // Test state
  string                           test_name;
  int unsigned                     errors;
  longint                          cycle;
  int                              next_id;

  // Input driver
  dmp_tc_unit_frame                send_q             [$];
  dmp_tc_unit_frame                driving;
  int                              drive_beat;
  int                              gap_left;
  dmp_tc_unit_frame                flight_q           [$];
  int                              frames_sent;
  int                              fragment_drops;

  // Output monitor
  bit                              expect_abort;
  byte unsigned                    out_octets         [$];
  bit                              out_user_seen;
  int                              out_beat_index;
  longint                          out_first_cycle;
  logic             [   TOD_W-1:0] out_tod;
  logic             [ EPOCH_W-1:0] out_epoch;
  logic             [OFFSET_W-1:0] out_offset_value;
  logic             [OFFSET_W-1:0] offset_at          [longint];
  int                              held_cycles;
  bit                              offer_open;

  // Latency log, one entry per beat after the start bit
  longint                          accepted_cycles    [$];
  longint                          offered_cycles     [$];
  longint                          busy_idle_cycles;
  longint                          ready_cycle;
  bit                              rst_seen_high;

  // MAC behaviour
  int                              mac_ready_percent;
  int                              stall_first_cycles;
  int                              stall_cf_cycles;
  int                              tod_step_ns;

  // Records and counter events
  record_expect_t                  records_expected   [$];
  int                              records_checked;
  int                              events_seen        [5];
  int                              events_expected    [5];
  count_expect_t                   count_checks       [$];

  // Figures
  int                              frames_checked;
  int                              result_count       [3];
  int                              saturate_count     [5];
  int                              damaged_count;
  int                              fcs_good_out;
  int                              fcs_bad_out;
  int                              bad_in;
  longint                          latency_min;
  longint                          latency_max;
  int                              latency_beats;

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  // Stamp time a number of ns before the current time of day
  function automatic logic [STAMP_TIME_W-1:0] time_before(longint unsigned ns);
    logic [WIRE_TIME_W-1:0] now;
    now = {tod_ns[47:0], 16'h0};
    return STAMP_TIME_W'(now - (ns << 16) - 64'($urandom_range(65535)));
  endfunction

  // Sideband of a frame from a switch port
  function automatic dmp_tc_sideband_t switch_sideband(int ingress_port, longint unsigned age_ns);
    dmp_tc_sideband_t sideband;
    sideband              = '0;
    sideband.start        = 1'b1;
    sideband.ingress_port = SOURCE_PORT_W'(ingress_port);
    sideband.stamp_valid  = 1'b1;
    sideband.epoch        = step_units_epoch_q;
    sideband.ingress_time = time_before(age_ns);
    sideband.one_step     = 1'($urandom);
    sideband.capture      = 1'($urandom);
    sideband.host_tag     = 8'($urandom);
    return sideband;
  endfunction

  function automatic dmp_tc_sideband_t host_sideband(bit one_step, bit capture,
                                                     longint unsigned age_ns);
    dmp_tc_sideband_t sideband;
    sideband          = switch_sideband(HOST_PORT, age_ns);
    sideband.one_step = one_step;
    sideband.capture  = capture;
    return sideband;
  endfunction

  // PTP message of the model's frame builder
  function automatic dmp_tc_frame ptp_message(bit [3:0] message_type, bit vlan, bit hsr);
    dmp_tc_frame message;
    message                 = new();
    message.message_type    = message_type;
    message.vlan            = vlan;
    message.hsr             = hsr;
    message.hsr_sequence    = 16'($urandom);
    message.domain          = regs_units_config.domain;
    message.sequence_id     = 16'($urandom);
    message.correction      = {16'h0, 32'($urandom), 16'($urandom)};
    message.timestamp       = {$urandom, $urandom, 16'($urandom)};
    message.fcs             = regs_units_config.fcs_present;
    message.requesting_port = {$urandom, $urandom, 16'($urandom)};
    return message;
  endfunction

  function automatic dmp_tc_unit_frame unit_frame(dmp_tc_octets_t octets,
                                                  dmp_tc_sideband_t sideband, string label);
    dmp_tc_unit_frame frame;
    frame          = new();
    frame.id       = next_id++;
    frame.octets   = octets;
    frame.sideband = sideband;
    frame.label    = label;
    frame.find_correction();
    return frame;
  endfunction

  function automatic void send(dmp_tc_unit_frame frame);
    send_q.push_back(frame);
    frames_sent++;
  endfunction

  // Queue a message from a switch port with a residence of about age_ns
  function automatic dmp_tc_unit_frame send_message(dmp_tc_frame message, int ingress_port,
                                                    longint unsigned age_ns, string label);
    dmp_tc_unit_frame frame;
    frame = unit_frame(message.octets(), switch_sideband(ingress_port, age_ns), label);
    send(frame);
    return frame;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every frame has left and its counts and records are due
  task automatic wait_idle(int limit = 100000);
    int waited;
    waited = 0;
    while ((send_q.size() != 0 || driving != null || flight_q.size() != 0
            || records_expected.size() != 0 || count_checks.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    if (waited >= limit) begin
      fail($sformatf(
           "not idle after %0d cycles: %0d to send, %0d in flight, %0d records",
           limit,
           send_q.size(),
           flight_q.size(),
           records_expected.size()
           ));
    end
  endtask

  // Every counter event matches the frames seen
  function automatic void check_counts(string when);
    for (int kind = 0; kind < 5; kind++) begin
      if (events_seen[kind] != events_expected[kind]) begin
        fail($sformatf(
             "%s: %0d events of kind %0d, expected %0d",
             when,
             events_seen[kind],
             kind,
             events_expected[kind]
             ));
      end
    end
  endfunction

  function automatic void set_defaults();
    regs_units_config                 = '0;
    regs_units_config.enable          = 1'b1;
    regs_units_config.mode            = MODE_E2E;
    regs_units_config.fcs_present     = 1'b1;
    regs_units_config.max_residence   = MAX_RESIDENCE_RESET;
    regs_units_config.rx_capture_mask = RX_CAPTURE_MASK_RESET;
    for (int port = 0; port < NUM_PORTS; port++) begin
      regs_units_port_config[port].rx_latency = 32'h0000_3000 + 32'(port);
      regs_units_port_config[port].tx_latency = 32'h0012_3400 + 32'(port) * 32'h0001_1111;
      regs_units_port_config[port].link_delay = 32'h0050_0000 + 32'(port) * 32'h0002_0203;
    end
    mac_ready_percent  = 100;
    stall_first_cycles = 0;
    stall_cf_cycles    = 0;
  endfunction

  // Compare one frame that left with the model's
  function automatic void finish_frame(longint last_cycle);
    dmp_tc_unit_frame                     frame;
    dmp_tc_correction_t                   result;
    logic               [WIRE_TIME_W-1:0] t_out;
    dmp_tc_record_t                       record;
    count_expect_t                        counts;
    bit                                   user_in;
    int                                   mismatches;

    if (flight_q.size() == 0) begin
      fail($sformatf("frame of %0d octets left with no frame accepted", out_octets.size()));
      return;
    end
    frame = flight_q.pop_front();
    user_in = frame.user_beat >= 0;
    t_out = egress_wire_time(out_tod, frame.tx_latency, out_offset_value);
    result = correct_frame(frame.octets, user_in, frame.sideband, frame.settings, frame.link_delay,
                           t_out, out_epoch);

    // Compare the octets and tuser
    mismatches = 0;
    if (out_octets.size() != result.octets.size()) begin
      fail($sformatf(
           "frame %0d (%s) left with %0d octets, expected %0d",
           frame.id,
           frame.label,
           out_octets.size(),
           result.octets.size()
           ));
    end else begin
      foreach (result.octets[index]) begin
        if (out_octets[index] != result.octets[index]) begin
          if (mismatches == 0) begin
            fail($sformatf(
                 "frame %0d (%s) octet %0d is %02h, expected %02h (result %s, C %h to %h, R %h)",
                 frame.id,
                 frame.label,
                 index,
                 out_octets[index],
                 result.octets[index],
                 result.result.name(),
                 result.correction_in,
                 result.correction_out,
                 result.residence
                 ));
          end
          mismatches++;
        end
      end
    end
    if (out_user_seen != result.tuser) begin
      fail($sformatf(
           "frame %0d (%s) left with tuser %0d, expected %0d",
           frame.id,
           frame.label,
           out_user_seen,
           result.tuser
           ));
    end

    // Count figures
    frames_checked++;
    result_count[result.result]++;
    saturate_count[result.reason]++;
    if (result.damaged) damaged_count++;
    if (frame.settings.enable && frame.settings.fcs_present) begin
      if (fcs_good(out_octets)) fcs_good_out++;
      else fcs_bad_out++;
      if (result.fcs_bad || user_in) bad_in++;
    end

    // Expect the counter events by the cycle after the tlast left
    events_expected[0] += result.result == RESULT_CORRECTED;
    events_expected[1] += result.result == RESULT_UNCHANGED;
    events_expected[2] += result.result == RESULT_SATURATED;
    events_expected[4] += result.tuser;
    counts.deadline = last_cycle + 1;
    counts.counts   = events_expected;
    count_checks.push_back(counts);

    // Expect a transmit record
    if (frame.settings.enable && frame.sideband.ingress_port == HOST_PORT
        && frame.sideband.capture && result.walk.ptp) begin
      record.direction    = DIRECTION_TX;
      record.port         = PORT_W'(PORT);
      record.message_type = result.walk.message_type;
      record.domain       = result.walk.domain;
      record.sequence_id  = result.walk.sequence_id;
      record.host_tag     = frame.sideband.host_tag;
      record.wire_time    = t_out;
      records_expected.push_back('{cycle: last_cycle + 1, record: record});
    end
  endfunction

  // Forget everything in flight when reset is asserted
  function automatic void clear_in_flight();
    flight_q.delete();
    out_octets.delete();
    offset_at.delete();
    records_expected.delete();
    count_checks.delete();
    accepted_cycles.delete();
    offered_cycles.delete();
    events_seen     = '{default: 0};
    events_expected = '{default: 0};
    out_beat_index  = 0;
    out_user_seen   = 1'b0;
    held_cycles     = 0;
    offer_open      = 1'b0;
    expect_abort    = 1'b1;
    fragment_drops  = 0;
    if (driving != null && drive_beat > 0) driving.fragment = 1'b1;
  endfunction

  // Beat of the frame being driven
  function automatic void drive_beat_of(dmp_tc_unit_frame frame, int index);
    logic             [DATA_W-1:0] data;
    bit                            last;
    dmp_tc_sideband_t              sideband;
    last = index == frame.beats() - 1;
    data = DATA_W'($urandom);
    data[7:0] = frame.octets[2*index];
    if (2 * index + 1 < frame.octets.size()) data[15:8] = frame.octets[2*index+1];
    sideband = dmp_tc_sideband_t'($bits(dmp_tc_sideband_t)'({$urandom, $urandom, $urandom}));
    sideband.start = 1'b0;
    if (index == 0 && !frame.fragment) sideband = frame.sideband;
    in_tvalid   <= 1'b1;
    in_tdata    <= data;
    in_tkeep    <= last && frame.octets.size() % 2 == 1 ? 2'b01 : 2'b11;
    in_tlast    <= last;
    in_tuser    <= index == frame.user_beat;
    in_sideband <= sideband;
    if (index == frame.apply_at_beat && !frame.fragment) begin
      regs_units_config <= frame.settings_to_apply;
      regs_units_port_config[PORT].tx_latency <= frame.tx_latency_to_apply;
      if (frame.sideband.ingress_port < NUM_PORTS) begin
        regs_units_port_config[frame.sideband.ingress_port[PORT_W-1:0]].link_delay <=
            frame.link_delay_to_apply;
      end
    end
  endfunction

  function automatic void drive_idle();
    in_tvalid   <= 1'b0;
    in_tdata    <= DATA_W'($urandom);
    in_tkeep    <= 2'($urandom);
    in_tlast    <= 1'($urandom);
    in_tuser    <= 1'($urandom);
    in_sideband <= dmp_tc_sideband_t'($bits(dmp_tc_sideband_t)'({$urandom, $urandom, $urandom}));
  endfunction

  function automatic bit is_cf_beat(int index);
    if (flight_q.size() == 0) return 1'b0;
    return index >= flight_q[0].cf_first_beat && index <= flight_q[0].cf_last_beat;
  endfunction

  // Per-cycle drive and checks
  always @(posedge clk) begin
    bit               accepted;
    bit               taken;
    dmp_tc_unit_frame frame;
    bit               stall;
    longint           latency;

    accepted = rst_n && in_tvalid && in_tready;
    taken    = rst_n && out_tvalid && out_tready;
    if (rst_n && !rst_seen_high) ready_cycle = cycle;
    rst_seen_high = rst_n;

    if (rst_n) begin

      // Take an input beat
      if (accepted) begin
        if (driving == null) begin
          fail("beat accepted with none offered");
        end else begin
          if (drive_beat == 0 && !driving.fragment) begin
            driving.first_accepted = cycle;
            driving.settings = regs_units_config;
            driving.tx_latency = regs_units_port_config[PORT].tx_latency;
            driving.link_delay     = driving.sideband.ingress_port < NUM_PORTS ?
                regs_units_port_config[driving.sideband.ingress_port[PORT_W-1:0]].link_delay : '0;
            flight_q.push_back(driving);
          end
          if (driving.fragment) begin
            if (drive_beat == driving.beats() - 1) fragment_drops++;
          end else begin
            accepted_cycles.push_back(cycle);
          end
          drive_beat++;
          if (drive_beat == driving.beats()) driving = null;
        end
      end

      // Record when each output beat is first offered
      if (out_tvalid && !expect_abort && !offer_open) begin
        offered_cycles.push_back(cycle);
        offer_open = 1'b1;
        if (offered_cycles.size() <= accepted_cycles.size()) begin
          latency = cycle - accepted_cycles[offered_cycles.size()-1];
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          latency_beats++;
        end
      end
      if (taken) offer_open = 1'b0;
      if (!out_tvalid && accepted_cycles.size() > offered_cycles.size()
          && offered_cycles.size() != 0) begin
        busy_idle_cycles++;
      end

      // Take an output beat
      if (taken) begin
        if (expect_abort) begin
          check(out_tkeep == 2'b00 && out_tlast && out_tuser, $sformatf(
                "first beat after reset is not a null abort beat: tkeep %b tlast %0d",
                out_tkeep,
                out_tlast
                ));
          expect_abort = 1'b0;
        end else begin
          if (out_beat_index == 0) begin
            out_first_cycle                  = cycle;
            out_tod                          = tod_ns;
            out_epoch                        = step_units_epoch_q;
            out_offset_value                 = OFFSET_W'($urandom_range(int'(OFFSET_LIMIT)));
            offset_at[cycle+TX_OFFSET_DELAY] = out_offset_value;
          end
          out_octets.push_back(out_tdata[7:0]);
          if (out_tkeep[1]) out_octets.push_back(out_tdata[15:8]);
          if (out_tuser) out_user_seen = 1'b1;
          out_beat_index++;
          if (out_tlast) begin
            finish_frame(cycle);
            out_octets.delete();
            out_user_seen  = 1'b0;
            out_beat_index = 0;
          end
        end
      end

      // Check the transmit records
      if (corrector_queue_valid) begin
        if (records_expected.size() == 0) begin
          fail($sformatf("unexpected transmit record %h", corrector_queue_record));
        end else begin
          check(records_expected[0].cycle == cycle, $sformatf(
                "transmit record in cycle %0d, expected %0d", cycle, records_expected[0].cycle));
          check(
              corrector_queue_record == records_expected[0].record, $sformatf(
              "transmit record %h, expected %h", corrector_queue_record, records_expected[0].record
              ));
          void'(records_expected.pop_front());
          records_checked++;
        end
      end
      while (records_expected.size() != 0 && records_expected[0].cycle < cycle) begin
        fail($sformatf("missing transmit record %h", records_expected[0].record));
        void'(records_expected.pop_front());
      end

      // Count the frame events and check them when due
      events_seen[0] += corrector_regs_events.corrected;
      events_seen[1] += corrector_regs_events.unchanged;
      events_seen[2] += corrector_regs_events.saturated;
      events_seen[3] += corrector_regs_events.reset_drop;
      events_seen[4] += corrector_regs_events.damaged;
      check($countones(
            {corrector_regs_events.corrected, corrector_regs_events.unchanged,
                        corrector_regs_events.saturated}
            ) <= 1, "two outcome events in one cycle");
      while (count_checks.size() != 0 && count_checks[0].deadline <= cycle) begin
        for (int kind = 0; kind < 5; kind++) begin
          if (kind != 3 && events_seen[kind] < count_checks[0].counts[kind]) begin
            fail($sformatf(
                 "%0d events of kind %0d by cycle %0d, expected %0d",
                 events_seen[kind],
                 kind,
                 cycle,
                 count_checks[0].counts[kind]
                 ));
          end
        end
        void'(count_checks.pop_front());
      end
    end

    // Drive the next input beat, in reset too
    if (!(in_tvalid && !accepted)) begin
      if (driving == null && send_q.size() != 0) begin
        driving    = send_q.pop_front();
        drive_beat = 0;
        gap_left   = driving.gap_before;
      end
      if (driving == null || gap_left > 0) begin
        drive_idle();
        if (gap_left > 0) gap_left--;
      end else begin
        drive_beat_of(driving, drive_beat);
        if (driving.gap_percent > 0 && $urandom_range(99) < driving.gap_percent) begin
          gap_left = $urandom_range(driving.gap_longest, 1);
        end
      end
    end

    // Stall the MAC as the test asks
    if (rst_n) begin
      if (out_tvalid && !out_tready) held_cycles++;
      else if (taken || !out_tvalid) held_cycles = 0;
      stall = (out_beat_index == 0 && !expect_abort && held_cycles < stall_first_cycles)
          || (is_cf_beat(out_beat_index) && held_cycles < stall_cf_cycles);
      out_tready <= !stall && $urandom_range(99) < mac_ready_percent;
    end

    // Present each transmit offset and junk in between
    if (offset_at.exists(cycle + 1)) begin
      out_offset <= offset_at[cycle+1];
      offset_at.delete(cycle + 1);
    end else begin
      out_offset <= OFFSET_W'($urandom);
    end

    // Advance the time of day by 12.5 ns on average
    tod_ns <= tod_ns + TOD_W'(tod_step_ns != 0 ? tod_step_ns : (cycle % 2 == 0 ? 12 : 13));
    tod_step_ns = 0;
    cycle++;
  end

  // Assert reset in mid-cycle and release it after the clock edge
  task automatic do_reset(int hold);
    @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    clear_in_flight();
    repeat (hold) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic void report_figures();
    $display("frames checked %0d: corrected %0d, unchanged %0d, saturated %0d, damaged %0d",
             frames_checked, result_count[RESULT_CORRECTED], result_count[RESULT_UNCHANGED],
             result_count[RESULT_SATURATED], damaged_count);
    $display("saturated for invalid stamp %0d, epoch %0d, residence %0d, overflow %0d",
             saturate_count[SATURATE_STAMP_INVALID], saturate_count[SATURATE_EPOCH],
             saturate_count[SATURATE_RESIDENCE], saturate_count[SATURATE_OVERFLOW]);
    $display("transmit records checked %0d, reset drops seen %0d", records_checked, events_seen[3]);
  endfunction

  `include "dmp_tc_corrector_tests.svh"

  initial begin
    errors             = 0;
    cycle              = 0;
    next_id            = 0;
    frames_sent        = 0;
    fragment_drops     = 0;
    frames_checked     = 0;
    result_count       = '{default: 0};
    saturate_count     = '{default: 0};
    damaged_count      = 0;
    fcs_good_out       = 0;
    fcs_bad_out        = 0;
    bad_in             = 0;
    latency_min        = 64'h7FFF_FFFF_FFFF_FFFF;
    latency_max        = 0;
    latency_beats      = 0;
    busy_idle_cycles   = 0;
    records_checked    = 0;
    tod_step_ns        = 0;
    driving            = null;
    ready_cycle        = NEVER;
    rst_seen_high      = 1'b0;
    rst_n              = 1'b0;
    tod_ns             = 64'h0000_1234_5678_9000;
    step_units_epoch_q = '0;
    out_tready         = 1'b0;
    out_offset         = '0;
    set_defaults();
    drive_idle();
    clear_in_flight();

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tc_corrector_random";
    $display("test %s", test_name);
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    $display("cycle %0d: out of reset", cycle);
    run_test(test_name);
    wait_idle();
    check_counts("end of test");
    check(fragment_drops == events_seen[3], $sformatf(
          "%0d reset drop events, %0d fragments discarded", events_seen[3], fragment_drops));

    report_figures();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
