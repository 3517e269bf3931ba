// Corrector port checker

module dmp_tc_corrector_port_checker
  import dmp_tc_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input dmp_tc_config_t                regs_units_config,
    input logic                          in_tvalid,
    input logic             [DATA_W-1:0] in_tdata,
    input logic             [KEEP_W-1:0] in_tkeep,
    input logic                          in_tlast,
    input logic                          in_tuser,
    input dmp_tc_sideband_t              in_sideband,
    input logic                          in_tready,
    input logic                          out_tvalid,
    input logic             [DATA_W-1:0] out_tdata,
    input logic             [KEEP_W-1:0] out_tkeep,
    input logic                          out_tlast,
    input logic                          out_tuser,
    input logic                          out_tready,
    input logic                          corrector_queue_valid,
    input dmp_tc_record_t                corrector_queue_record
);

  localparam longint NEVER = -1;
  localparam longint DELAY = longint'(DELAY_CYCLES);
  localparam longint OFFSET_DELAY = longint'(TX_OFFSET_DELAY);
  localparam int unsigned OCTETS = DATA_W / 8;
  localparam logic [KEEP_W-1:0] KEEP_FULL = 2'b11;
  localparam logic [KEEP_W-1:0] KEEP_ODD = 2'b01;
  localparam logic [KEEP_W-1:0] KEEP_NULL = 2'b00;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    int                frame;
    int                index;
    longint            accepted;
    longint            offered;
  } beat_t;

  // Frame facts kept from the input side
  typedef struct {
    bit     enable;
    bit     fcs_present;
    int     header;
    bit     ptp;
    int     length;
    bit     user_any;
    bit     fcs_good;
    longint cf_accepted;
    longint first_taken;
  } frame_t;

  // Model state
  beat_t         line_q            [$];
  frame_t        frames_q          [int];
  longint        cycle_q;
  bit            abort_pending_q;
  bit            first_cycle_q;
  bit            synced_q;
  int            frame_in_q;
  int            index_in_q;
  logic   [15:0] type_first_q;
  logic   [15:0] type_second_q;
  logic   [31:0] crc_in_q;
  logic   [31:0] crc_out_q;
  logic   [ 7:0] tail_in_q         [4];
  logic   [ 7:0] tail_out_q        [4];
  int            length_out_q;
  longint        last_taken_q;
  longint        ready_since_q;
  bit            in_frame_q;
  bit            in_known_q;

  // Violations seen at the last edge, asserted at the next one
  bit            abort_missing_q;
  bit            abort_malformed_q;
  bit            null_unexpected_q;
  bit            beat_invented_q;
  bit            beat_mismatch_q;
  bit            octet_changed_q;
  bit            fcs_hold_broken_q;
  bit            early_q;
  bit            not_on_time_q;
  bit            late_q;
  bit            late_ready_q;
  bit            room_q;
  bit            user_q;
  bit            fcs_out_q;
  string         detail_q;

  // Compute the Ethernet CRC-32 register over one octet
  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [7:0] octet);
    logic [31:0] value;
    value = crc ^ {24'h0, octet};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
    end
    return value;
  endfunction

  // Tell whether an octet lies in a window the corrector may write. Before the tlast is known,
  // the octets of a beat are clear of the FCS once the beat two places on has come in.
  function automatic bit in_window(int frame, int index, int octet, output bit unknown);
    frame_t facts;
    unknown = 1'b0;
    facts   = frames_q[frame];
    if (!facts.enable) return 1'b0;
    if (facts.ptp && facts.header >= 0 && octet >= facts.header + 8 && octet <= facts.header + 15)
      return 1'b1;
    if (facts.fcs_present) begin
      if (facts.length < 0) begin
        if (accepted_at(frame, index + 2) != NEVER) return 1'b0;
        unknown = 1'b1;
        return 1'b1;
      end
      return octet >= facts.length - int'(FCS_OCTETS);
    end
    return 1'b0;
  endfunction

  // Find the cycle in which a beat of a frame was accepted
  function automatic longint accepted_at(int frame, int index);
    foreach (line_q[position]) begin
      if (line_q[position].frame == frame && line_q[position].index == index) begin
        return line_q[position].accepted;
      end
    end
    return NEVER;
  endfunction

  // Cycle in which the beat that settles the frame's length came in, and whether the frame
  // turned out too short to be corrected
  function automatic longint settled_at(beat_t beat, output bit too_short);
    frame_t facts;
    int     settle;
    facts = frames_q[beat.frame];
    settle = (facts.header + 14) / OCTETS + (facts.fcs_present ? 2 : 0);
    too_short = facts.length >= 0
        && facts.length < facts.header + 16 + (facts.fcs_present ? int'(FCS_OCTETS) : 0);
    if (too_short) settle = (facts.length - 1) / OCTETS;
    return accepted_at(beat.frame, settle);
  endfunction

  // Cycle in which the beat that the FCS rule waits for came in
  function automatic longint fcs_waited_at(beat_t beat);
    frame_t facts;
    int     target;
    facts  = frames_q[beat.frame];
    target = beat.index + 2;
    if (facts.length >= 0 && target > (facts.length - 1) / OCTETS) begin
      target = (facts.length - 1) / OCTETS;
    end
    return accepted_at(beat.frame, target);
  endfunction

  // Cycle from which the beats a held beat waits for have all been accepted
  function automatic longint waits_until(beat_t beat);
    frame_t facts;
    longint limit;
    longint waited;
    bit     too_short;
    facts = frames_q[beat.frame];
    limit = beat.accepted;
    if (facts.fcs_present && !beat.last) begin
      waited = fcs_waited_at(beat);
      if (waited == NEVER) return NEVER;
      limit = later(limit, waited);
    end
    if (carries_cf(beat)) begin
      waited = settled_at(beat, too_short);
      if (waited == NEVER) return NEVER;
      limit = later(limit, waited);
      if (!too_short) begin
        waited = accepted_at(beat.frame, (facts.header + 14) / OCTETS);
        if (waited == NEVER) return NEVER;
        limit = later(limit, waited);
      end
    end
    return limit;
  endfunction

  function automatic bit carries_cf(beat_t beat);
    frame_t facts;
    facts = frames_q[beat.frame];
    if (!facts.enable || !facts.ptp || facts.header < 0) return 1'b0;
    return beat.index * OCTETS + 1 >= facts.header + 8 && beat.index * OCTETS <= facts.header + 15;
  endfunction

  // Cycle by which nothing may hold a beat at the head of the line
  function automatic longint exact_until(beat_t beat);
    frame_t facts;
    longint limit;
    longint waited;
    longint settled;
    bit     too_short;
    facts = frames_q[beat.frame];
    limit = last_taken_q + 1;
    if (facts.fcs_present && !beat.last) begin
      waited = fcs_waited_at(beat);
      if (waited == NEVER) return NEVER;
      limit = later(limit, waited + 3);
    end
    if (carries_cf(beat)) begin
      settled = settled_at(beat, too_short);
      if (settled == NEVER) return NEVER;
      limit = later(limit, settled + 2);
      if (!too_short) begin
        waited = accepted_at(beat.frame, (facts.header + 14) / OCTETS);
        if (waited == NEVER || facts.first_taken == NEVER) return NEVER;
        limit = later(limit, waited + 4);
        limit = later(limit, facts.first_taken + OFFSET_DELAY + 8);
      end
    end
    return limit;
  endfunction

  function automatic string hold_text(beat_t beat);
    frame_t facts;
    facts = frames_q[beat.frame];
    return $sformatf(
        "last beat taken in %0d, header at %0d, last correctionField beat in %0d, first beat taken in %0d, length %0d",
        last_taken_q,
        facts.header,
        facts.cf_accepted,
        facts.first_taken,
        facts.length
    );
  endfunction

  function automatic longint later(longint first, longint second);
    return first > second ? first : second;
  endfunction

  always @(posedge clk) begin
    beat_t         head;
    beat_t         beat;
    frame_t        facts;
    bit            unknown;
    bit            window;
    bit            expect_user;
    longint        waited;
    longint        bound;
    longint        exact;
    logic   [ 7:0] octet;
    logic   [31:0] crc_expect;

    abort_missing_q   <= 1'b0;
    abort_malformed_q <= 1'b0;
    null_unexpected_q <= 1'b0;
    beat_invented_q   <= 1'b0;
    beat_mismatch_q   <= 1'b0;
    octet_changed_q   <= 1'b0;
    fcs_hold_broken_q <= 1'b0;
    early_q           <= 1'b0;
    not_on_time_q     <= 1'b0;
    late_q            <= 1'b0;
    late_ready_q      <= 1'b0;
    room_q            <= 1'b0;
    user_q            <= 1'b0;
    fcs_out_q         <= 1'b0;

    if (!rst_n) begin
      line_q.delete();
      frames_q.delete();
      cycle_q         = 0;
      abort_pending_q = 1'b1;
      first_cycle_q   = 1'b1;
      synced_q        = 1'b0;
      frame_in_q      = 0;
      index_in_q      = 0;
      last_taken_q    = NEVER;
      ready_since_q   = NEVER;
      length_out_q    = 0;
      crc_out_q       = 32'hFFFF_FFFF;
      in_frame_q <= 1'b0;
      in_known_q <= 1'b0;
    end else begin
      // Check the null abort beat of the first cycle
      if (first_cycle_q && !out_tvalid) begin
        abort_missing_q <= 1'b1;
      end
      first_cycle_q = 1'b0;

      // Check the room rule on the beats held
      if (!abort_pending_q && in_tready != (line_q.size() < DELAY_LINE_BEATS)) begin
        room_q <= 1'b1;
        detail_q <= $sformatf(
            "cycle %0d: in_tready %0d with %0d beats held", cycle_q, in_tready, line_q.size()
        );
      end

      // Track the run of cycles in which the MAC is ready
      if (!out_tready) ready_since_q = NEVER;
      else if (ready_since_q == NEVER) ready_since_q = cycle_q;

      // Check the timing of the beat at the head of the line
      if (!abort_pending_q && line_q.size() != 0) begin
        head   = line_q[0];
        waited = waits_until(head);
        exact  = exact_until(head);
        if (out_tvalid && head.offered == NEVER && cycle_q < head.accepted + DELAY) begin
          early_q <= 1'b1;
          detail_q <= $sformatf(
              "cycle %0d: beat %0d of frame %0d accepted in %0d offered early",
              cycle_q,
              head.index,
              head.frame,
              head.accepted
          );
        end
        if (!out_tvalid && head.offered == NEVER && cycle_q == head.accepted + DELAY
            && exact != NEVER && exact <= cycle_q) begin
          not_on_time_q <= 1'b1;
          detail_q <= $sformatf(
              "cycle %0d: beat %0d of frame %0d accepted in %0d not offered (free from %0d, %s)",
              cycle_q,
              head.index,
              head.frame,
              head.accepted,
              exact,
              hold_text(
                  head
              )
          );
        end
        if (head.offered == NEVER && waited != NEVER) begin
          bound = later(waited, last_taken_q + 1) + DELAY + 1;
          if (cycle_q > bound || (!out_tvalid && cycle_q == bound)) begin
            late_q <= 1'b1;
            detail_q <= $sformatf(
                "cycle %0d: beat %0d of frame %0d not offered by cycle %0d",
                cycle_q,
                head.index,
                head.frame,
                bound
            );
          end
          if (ready_since_q != NEVER && out_tready) begin
            bound = later(waited, ready_since_q) + DELAY + 1;
            if (cycle_q > bound || (!out_tvalid && cycle_q == bound)) begin
              late_ready_q <= 1'b1;
              detail_q <= $sformatf(
                  "cycle %0d: beat %0d of frame %0d not offered by cycle %0d with the MAC ready",
                  cycle_q,
                  head.index,
                  head.frame,
                  bound
              );
            end
          end
        end
        if (out_tvalid && head.offered == NEVER) line_q[0].offered = cycle_q;
      end

      // Check each output beat against the beat it stands for
      if (out_tvalid) begin
        if (abort_pending_q) begin
          if (out_tkeep != KEEP_NULL || !out_tlast || !out_tuser) abort_malformed_q <= 1'b1;
          if (out_tready) begin
            abort_pending_q = 1'b0;
            last_taken_q    = cycle_q;
          end
        end else if (out_tkeep == KEEP_NULL) begin
          null_unexpected_q <= 1'b1;
        end else if (line_q.size() == 0) begin
          beat_invented_q <= 1'b1;
          detail_q        <= $sformatf("cycle %0d: output beat with no input beat", cycle_q);
        end else begin
          head  = line_q[0];
          facts = frames_q[head.frame];
          if (out_tkeep != head.keep || out_tlast != head.last) begin
            beat_mismatch_q <= 1'b1;
            detail_q <= $sformatf(
                "cycle %0d: beat %0d of frame %0d has tkeep %b tlast %0d, expected %b %0d",
                cycle_q,
                head.index,
                head.frame,
                out_tkeep,
                out_tlast,
                head.keep,
                head.last
            );
          end
          for (int lane = 0; lane < OCTETS; lane++) begin
            if (!head.keep[lane]) continue;
            window = in_window(head.frame, head.index, head.index * OCTETS + lane, unknown);
            if (unknown) begin
              fcs_hold_broken_q <= 1'b1;
              detail_q <= $sformatf(
                  "cycle %0d: beat %0d of frame %0d left before its FCS was known",
                  cycle_q,
                  head.index,
                  head.frame
              );
            end
            if (!window && out_tdata[lane*8+:8] != head.data[lane*8+:8]) begin
              octet_changed_q <= 1'b1;
              detail_q <= $sformatf(
                  "cycle %0d: octet %0d of frame %0d changed from %02h to %02h",
                  cycle_q,
                  head.index * OCTETS + lane,
                  head.frame,
                  head.data[lane*8+:8],
                  out_tdata[lane*8+:8]
              );
            end
          end

          // Check tuser against the frame's damage
          if (out_tlast && out_tkeep == head.keep) begin
            expect_user = facts.user_any || (facts.enable && facts.fcs_present && !facts.fcs_good);
            if (out_tuser != expect_user) begin
              user_q <= 1'b1;
              detail_q <= $sformatf(
                  "cycle %0d: frame %0d tlast with tuser %0d, expected %0d",
                  cycle_q,
                  head.frame,
                  out_tuser,
                  expect_user
              );
            end
          end else if (out_tuser) begin
            user_q   <= 1'b1;
            detail_q <= $sformatf("cycle %0d: tuser on a beat that is not the last", cycle_q);
          end

          if (out_tready) begin
            void'(line_q.pop_front());
            last_taken_q = cycle_q;
            if (head.index == 0) frames_q[head.frame].first_taken = cycle_q;

            // Check the written FCS
            for (int lane = 0; lane < OCTETS; lane++) begin
              if (!out_tkeep[lane]) continue;
              octet = out_tdata[lane*8+:8];
              if (length_out_q + lane >= 4) crc_out_q = crc_step(crc_out_q, tail_out_q[0]);
              tail_out_q[0] = tail_out_q[1];
              tail_out_q[1] = tail_out_q[2];
              tail_out_q[2] = tail_out_q[3];
              tail_out_q[3] = octet;
            end
            length_out_q = length_out_q + (out_tkeep == KEEP_FULL ? 2 : 1);
            if (out_tlast) begin
              crc_expect = ~crc_out_q;
              if (facts.user_any || !facts.fcs_good) crc_expect = ~crc_expect;
              if (facts.enable && facts.fcs_present && length_out_q > 4
                  && {tail_out_q[3], tail_out_q[2], tail_out_q[1], tail_out_q[0]} != crc_expect)
              begin
                fcs_out_q <= 1'b1;
                detail_q <= $sformatf(
                    "cycle %0d: frame %0d left with FCS %02h%02h%02h%02h",
                    cycle_q,
                    head.frame,
                    tail_out_q[0],
                    tail_out_q[1],
                    tail_out_q[2],
                    tail_out_q[3]
                );
              end
              length_out_q = 0;
              crc_out_q    = 32'hFFFF_FFFF;
              frames_q.delete(head.frame);
            end
          end
        end
      end

      // Take each input beat, discarding those before the first start bit
      if (in_tvalid && in_tready && (synced_q || in_sideband.start)) begin
        if (in_sideband.start) begin
          index_in_q = 0;
          if (synced_q) frame_in_q = frame_in_q + 1;
          facts.enable         = regs_units_config.enable;
          facts.fcs_present    = regs_units_config.fcs_present;
          facts.header         = -1;
          facts.ptp            = 1'b0;
          facts.length         = -1;
          facts.user_any       = 1'b0;
          facts.fcs_good       = 1'b0;
          facts.cf_accepted    = NEVER;
          facts.first_taken    = NEVER;
          frames_q[frame_in_q] = facts;
          crc_in_q             = 32'hFFFF_FFFF;
        end
        synced_q      = 1'b1;
        beat.data     = in_tdata;
        beat.keep     = in_tkeep;
        beat.last     = in_tlast;
        beat.frame    = frame_in_q;
        beat.index    = index_in_q;
        beat.accepted = cycle_q;
        beat.offered  = NEVER;
        line_q.push_back(beat);

        // Walk the tags to find the header
        facts = frames_q[frame_in_q];
        if (index_in_q == 6) type_first_q = {in_tdata[7:0], in_tdata[15:8]};
        if (index_in_q == 6 && type_first_q != TPID_VLAN && type_first_q != ETHERTYPE_HSR) begin
          facts.header = 14;
          facts.ptp    = type_first_q == ETHERTYPE_PTP;
        end
        if (index_in_q == 8 && type_first_q == TPID_VLAN) begin
          type_second_q = {in_tdata[7:0], in_tdata[15:8]};
          if (type_second_q != ETHERTYPE_HSR) begin
            facts.header = 18;
            facts.ptp    = type_second_q == ETHERTYPE_PTP;
          end
        end
        if (index_in_q == 9 && type_first_q == ETHERTYPE_HSR) begin
          facts.header = 20;
          facts.ptp    = {in_tdata[7:0], in_tdata[15:8]} == ETHERTYPE_PTP;
        end
        if (index_in_q == 11 && type_first_q == TPID_VLAN && type_second_q == ETHERTYPE_HSR) begin
          facts.header = 24;
          facts.ptp    = {in_tdata[7:0], in_tdata[15:8]} == ETHERTYPE_PTP;
        end
        if (facts.header >= 0 && index_in_q == (facts.header + 15) / 2) begin
          facts.cf_accepted = cycle_q;
        end

        // Check the incoming FCS
        facts.user_any = facts.user_any || in_tuser;
        for (int lane = 0; lane < OCTETS; lane++) begin
          if (!in_tkeep[lane]) continue;
          octet = in_tdata[lane*8+:8];
          if (index_in_q * OCTETS + lane >= 4) crc_in_q = crc_step(crc_in_q, tail_in_q[0]);
          tail_in_q[0] = tail_in_q[1];
          tail_in_q[1] = tail_in_q[2];
          tail_in_q[2] = tail_in_q[3];
          tail_in_q[3] = octet;
        end
        if (in_tlast) begin
          facts.length = index_in_q * OCTETS + (in_tkeep == KEEP_FULL ? 2 : 1);
          facts.fcs_good = facts.length > 4
              && {tail_in_q[3], tail_in_q[2], tail_in_q[1], tail_in_q[0]} == ~crc_in_q;
        end
        frames_q[frame_in_q] = facts;
        index_in_q = index_in_q + 1;
      end

      // Follow the framing of the input for the start bit rule
      if (in_tvalid && in_tready) begin
        in_frame_q <= !in_tlast;
        in_known_q <= in_known_q || in_tlast || in_sideband.start;
      end
      cycle_q = cycle_q + 1;
    end
  end

  // Hold the reset checks until the first reset edge, because flops start random in simulation
  bit reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end


  // Input stream rules
  in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_tvalid && !in_tready |=> in_tvalid)
  else $error("tx_in tvalid dropped before tready");

  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_tvalid && !in_tready |=> $stable(
      {in_tdata, in_tkeep, in_tlast, in_tuser, in_sideband}
  ))
  else $error("tx_in beat changed while stalled");

  in_keep_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tvalid |-> in_tkeep == KEEP_FULL || (in_tkeep == KEEP_ODD && in_tlast))
  else $error("tx_in tkeep %b on a beat with tlast %0d", in_tkeep, in_tlast);

  in_start_marks_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tvalid && in_known_q |-> in_sideband.start == !in_frame_q)
  else $error("tx_in start bit %0d inside a frame %0d", in_sideband.start, in_frame_q);

  // Output stream rules
  in_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !in_tready)
  else $error("tx_in tready high in reset");

  out_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !out_tvalid)
  else $error("tx_out tvalid high in reset");

  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready |=> out_tvalid)
  else $error("tx_out tvalid dropped before tready");

  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready |=> $stable(
      {out_tdata, out_tkeep, out_tlast, out_tuser}
  ))
  else $error("tx_out beat changed while stalled");

  out_keep_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid |-> out_tkeep == KEEP_FULL || (out_tkeep == KEEP_ODD && out_tlast)
      || (out_tkeep == KEEP_NULL && out_tlast && out_tuser))
  else $error("tx_out tkeep %b tlast %0d tuser %0d", out_tkeep, out_tlast, out_tuser);

  // Reset abort beat
  abort_offered :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_missing_q)
  else $error("no null abort beat in the first cycle after reset");

  abort_null :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_malformed_q)
  else $error("the first beat after reset is not a null abort beat");

  null_only_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !null_unexpected_q)
  else $error("null beat after the abort beat was taken");

  // Beats in order with their octets outside the windows
  no_beat_invented :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_invented_q)
  else $error("%s", detail_q);

  beat_framing_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_mismatch_q)
  else $error("%s", detail_q);

  octets_outside_windows_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !octet_changed_q)
  else $error("%s", detail_q);

  fcs_known_before_leaving :
  assert property (@(posedge clk) disable iff (!rst_n) !fcs_hold_broken_q)
  else $error("%s", detail_q);

  // Latency and holding
  never_early :
  assert property (@(posedge clk) disable iff (!rst_n) !early_q)
  else $error("%s", detail_q);

  on_time_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) !not_on_time_q)
  else $error("%s", detail_q);

  offered_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !late_q)
  else $error("%s", detail_q);

  offered_within_bound_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !late_ready_q)
  else $error("%s", detail_q);

  ready_while_room :
  assert property (@(posedge clk) disable iff (!rst_n) !room_q)
  else $error("%s", detail_q);

  // Damage and FCS
  user_marks_damage :
  assert property (@(posedge clk) disable iff (!rst_n) !user_q)
  else $error("%s", detail_q);

  fcs_written :
  assert property (@(posedge clk) disable iff (!rst_n) !fcs_out_q)
  else $error("%s", detail_q);

  // Transmit records
  record_after_tlast :
  assert property (@(posedge clk) disable iff (!rst_n) corrector_queue_valid |-> $past(
      out_tvalid && out_tready && out_tlast && out_tkeep != KEEP_NULL
  ))
  else $error("transmit record not in the cycle after a tlast left");

  record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      corrector_queue_valid |-> corrector_queue_record.direction == DIRECTION_TX
      && corrector_queue_record.port == PORT_W'(PORT))
  else
    $error(
        "transmit record with direction %0d port %0d",
        corrector_queue_record.direction,
        corrector_queue_record.port
    );

endmodule

bind dmp_tc_corrector dmp_tc_corrector_port_checker #(
    .PORT(PORT)
) u_port_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_units_config     (regs_units_config),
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
    .corrector_queue_valid (corrector_queue_valid),
    .corrector_queue_record(corrector_queue_record)
);
