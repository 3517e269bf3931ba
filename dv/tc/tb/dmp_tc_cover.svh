// Transparent-clock cover points of the model's frames and records

class dmp_tc_cover;

  // Sources of a transmit frame
  localparam int SOURCE_PORT = 0;
  localparam int SOURCE_HOST_ONE_STEP = 1;
  localparam int SOURCE_HOST_TWO_STEP = 2;
  localparam int SOURCE_UNUSED = 3;

  // Tags in front of the EtherType
  localparam int TAGS_NONE = 0;
  localparam int TAGS_VLAN = 1;
  localparam int TAGS_HSR = 2;
  localparam int TAGS_BOTH = 3;

  // Testbench events
  localparam int EVENT_ABORT_MID_FRAME = 0;
  localparam int EVENT_ABORT_IDLE = 1;
  localparam int EVENT_FRAGMENT_DROPPED = 2;
  localparam int EVENT_STAMP_INVALID = 3;
  localparam int EVENT_RECORD_DROPPED = 4;
  localparam int EVENT_TOD_STEP_FORWARD = 5;
  localparam int EVENT_TOD_STEP_BACKWARD = 6;
  localparam int EVENT_FIRST_CYCLE_ACCESS = 7;
  localparam int EVENT_FIRST_CYCLE_TAP_BEAT = 8;
  localparam int EVENT_FIRST_CYCLE_TX_BEAT = 9;
  localparam int EVENT_CONFIG_BETWEEN_FRAMES = 10;
  localparam int EVENT_QUEUE_FULL = 11;

  covergroup tc_frame_cg with function sample (
      int result, int message_type, int source, bit p2p, bit enable
  );
    option.per_instance = 1;
    result_cp: coverpoint result {
      bins unchanged = {RESULT_UNCHANGED};
      bins corrected = {RESULT_CORRECTED};
      bins saturated = {RESULT_SATURATED};
    }
    type_cp: coverpoint message_type {
      bins sync = {0};
      bins delay_req = {1};
      bins pdelay_req = {2};
      bins pdelay_resp = {3};
      bins general = {[8 : 15]};
      bins other = {-1};
    }
    event_type_cp: coverpoint message_type {
      bins sync = {0}; bins delay_req = {1}; bins pdelay_req = {2}; bins pdelay_resp = {3};
    }
    source_cp: coverpoint source {
      bins port = {SOURCE_PORT};
      bins host_one_step = {SOURCE_HOST_ONE_STEP};
      bins host_two_step = {SOURCE_HOST_TWO_STEP};
      bins unused = {SOURCE_UNUSED};
    }
    mode_cp: coverpoint p2p;
    enable_cp: coverpoint enable;
    result_by_type: cross result_cp, event_type_cp;
    type_by_mode: cross type_cp, mode_cp;
  endgroup

  covergroup tc_saturate_cg with function sample (int reason);
    option.per_instance = 1;
    reason_cp: coverpoint reason {
      bins stamp_invalid = {SATURATE_STAMP_INVALID};
      bins epoch = {SATURATE_EPOCH};
      bins residence = {SATURATE_RESIDENCE};
      bins overflow = {SATURATE_OVERFLOW};
    }
  endgroup

  covergroup tc_walk_cg with function sample (
      int tags, bit corrected, bit odd_length, bit damaged, bit fcs_present
  );
    option.per_instance = 1;
    tags_cp: coverpoint tags {
      bins none = {TAGS_NONE};
      bins vlan = {TAGS_VLAN};
      bins hsr = {TAGS_HSR};
      bins both = {TAGS_BOTH};
    }
    corrected_cp: coverpoint corrected;
    odd_cp: coverpoint odd_length;
    damaged_cp: coverpoint damaged;
    fcs_cp: coverpoint fcs_present;
    tags_by_corrected: cross tags_cp, corrected_cp;
    odd_by_corrected: cross odd_cp, corrected_cp;
    damaged_by_fcs: cross damaged_cp, fcs_cp;
  endgroup

  covergroup tc_record_cg with function sample (int kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins receive_event[] = {[0 : 3]};
      bins transmit_event[] = {[16 : 19]};
      bins transmit_general = {[24 : 31]};
    }
  endgroup

  covergroup tc_event_cg with function sample (int kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins abort_mid_frame = {EVENT_ABORT_MID_FRAME};
      bins abort_idle = {EVENT_ABORT_IDLE};
      bins fragment_dropped = {EVENT_FRAGMENT_DROPPED};
      bins stamp_invalid = {EVENT_STAMP_INVALID};
      bins record_dropped = {EVENT_RECORD_DROPPED};
      bins step_forward = {EVENT_TOD_STEP_FORWARD};
      bins step_backward = {EVENT_TOD_STEP_BACKWARD};
      bins first_cycle_access = {EVENT_FIRST_CYCLE_ACCESS};
      bins first_cycle_tap_beat = {EVENT_FIRST_CYCLE_TAP_BEAT};
      bins first_cycle_tx_beat = {EVENT_FIRST_CYCLE_TX_BEAT};
      bins config_between_frames = {EVENT_CONFIG_BETWEEN_FRAMES};
      bins queue_full = {EVENT_QUEUE_FULL};
    }
  endgroup

  int seen[string];

  function new();
    tc_frame_cg = new();
    tc_saturate_cg = new();
    tc_walk_cg = new();
    tc_record_cg = new();
    tc_event_cg = new();
  endfunction

  function void note(string name);
    seen[name]++;
  endfunction

  function void sample_result(dmp_tc_frame_result result);
    dmp_tc_walk_t walk = result.expected.walk;
    int source = SOURCE_UNUSED;
    int message_type = walk.ptp ? int'(walk.message_type) : -1;
    if (result.sideband.ingress_port < NUM_PORTS) source = SOURCE_PORT;
    else if (result.sideband.ingress_port == HOST_PORT)
      source = result.sideband.one_step ? SOURCE_HOST_ONE_STEP : SOURCE_HOST_TWO_STEP;
    tc_frame_cg.sample(int'(result.expected.result), message_type, source, result.settings.mode,
                       result.settings.enable);
    if (result.expected.result == RESULT_SATURATED) begin
      tc_saturate_cg.sample(int'(result.expected.reason));
      note(result.expected.reason.name());
    end
    tc_walk_cg.sample({walk.hsr, walk.vlan}, result.expected.apply,
                      result.in_octets.size() % 2 == 1, result.expected.damaged,
                      result.settings.fcs_present);
    note(result.expected.result.name());
    if (result.expected.damaged) note("damaged");
    if (walk.vlan && walk.hsr && result.expected.apply) note("corrected with both tags");
    if (result.in_octets.size() % 2 == 1 && result.expected.apply) note("corrected odd length");
  endfunction

  function void sample_record(dmp_tc_record_t record);
    tc_record_cg.sample(16 * int'(record.direction) + int'(record.message_type));
  endfunction

  function void sample_event(int kind, string name);
    tc_event_cg.sample(kind);
    note(name);
  endfunction
endclass
