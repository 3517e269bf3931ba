// HSR/PRP cover points

class dmp_hsr_coverage;

  // Groups of the model's named events
  localparam int GROUP_SLOT = 0;
  localparam int GROUP_TABLE = 1;
  localparam int GROUP_TAKE_BACK = 2;
  localparam int GROUP_END_TOKEN = 3;
  localparam int GROUP_OVERRUN = 4;
  localparam int GROUP_HOST = 5;

  // Tokens of one key in adjacent slots
  localparam int SLOT_HEAD_A_HEAD_B = 0;
  localparam int SLOT_HEAD_B_END_A = 1;
  localparam int SLOT_END_A_END_B = 2;

  // Table outcomes
  localparam int TABLE_INSERT_FREE = 0;
  localparam int TABLE_INSERT_EXPIRED = 1;
  localparam int TABLE_INSERT_EVICT = 2;
  localparam int TABLE_LIVE_EVICT = 3;
  localparam int TABLE_SWEEP_FREE = 4;
  localparam int TABLE_SWEEP_SEVERAL = 5;
  localparam int TABLE_READ_DECIDED = 6;
  localparam int TABLE_FLUSH = 7;
  localparam int TABLE_SWEEP_FULL = 8;
  localparam int TABLE_READ_WAITS = 9;

  // Take-backs of a bad end token
  localparam int TAKE_BACK_FREE = 0;
  localparam int TAKE_BACK_FLAGS = 1;
  localparam int TAKE_BACK_OTHER_WAY = 2;
  localparam int TAKE_BACK_NO_ENTRY = 3;

  // End tokens against their head tokens
  localparam int END_BEFORE_HEAD = 0;
  localparam int END_FORWARD_NO_DELIVERY = 1;
  localparam int END_AFTER_DISABLED_HEAD = 2;
  localparam int END_AFTER_LOST_HEAD = 3;
  localparam int END_MISSES_HEAD_ENTRY = 4;

  // Tap-rule overruns
  localparam int OVERRUN_HEAD = 0;
  localparam int OVERRUN_END = 1;
  localparam int OVERRUN_BOTH = 2;

  // Host, reset and counter events
  localparam int HOST_FIRST_CYCLE = 0;
  localparam int HOST_SLVERR = 1;
  localparam int HOST_RESET_IN_FLIGHT = 2;
  localparam int HOST_SEQ_WRAP = 3;

  // Verdicts by kind and reason, -1 for the other kinds
  covergroup hsr_verdict_cg with function sample (
      int head_a, int head_b, int end_a, int end_b, int end_i
  );
    head_a_cp: coverpoint head_a {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins disabled = {REASON_DISABLED};
      bins frame_ended = {REASON_FRAME_ENDED};
    }
    head_b_cp: coverpoint head_b {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins disabled = {REASON_DISABLED};
      bins frame_ended = {REASON_FRAME_ENDED};
    }
    end_a_cp: coverpoint end_a {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins link_local = {REASON_LINK_LOCAL};
      bins untagged = {REASON_UNTAGGED};
      bins bad_tag = {REASON_BAD_TAG};
      bins mac_error = {REASON_MAC_ERROR};
      bins disabled = {REASON_DISABLED};
      bins no_trailer = {REASON_NO_TRAILER};
    }
    end_b_cp: coverpoint end_b {
      bins accept = {REASON_ACCEPT};
      bins duplicate = {REASON_DUPLICATE};
      bins own = {REASON_OWN};
      bins link_local = {REASON_LINK_LOCAL};
      bins untagged = {REASON_UNTAGGED};
      bins bad_tag = {REASON_BAD_TAG};
      bins mac_error = {REASON_MAC_ERROR};
      bins disabled = {REASON_DISABLED};
      bins no_trailer = {REASON_NO_TRAILER};
    }
    end_i_cp: coverpoint end_i {
      bins accept = {REASON_ACCEPT};
      bins link_local = {REASON_LINK_LOCAL};
      bins mac_error = {REASON_MAC_ERROR};
      bins disabled = {REASON_DISABLED};
      bins tagged_in = {REASON_TAGGED_IN};
    }
  endgroup

  covergroup hsr_slot_cg with function sample (int pair);
    adjacent_cp: coverpoint pair {
      bins head_a_head_b = {SLOT_HEAD_A_HEAD_B};
      bins head_b_end_a = {SLOT_HEAD_B_END_A};
      bins end_a_end_b = {SLOT_END_A_END_B};
    }
  endgroup

  covergroup hsr_table_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins insert_free = {TABLE_INSERT_FREE};
      bins insert_expired = {TABLE_INSERT_EXPIRED};
      bins insert_evict = {TABLE_INSERT_EVICT};
      bins live_evict = {TABLE_LIVE_EVICT};
      bins sweep_free = {TABLE_SWEEP_FREE};
      bins sweep_several = {TABLE_SWEEP_SEVERAL};
      bins read_decided = {TABLE_READ_DECIDED};
      bins flush = {TABLE_FLUSH};
      bins sweep_full = {TABLE_SWEEP_FULL};
      bins read_waits = {TABLE_READ_WAITS};
    }
  endgroup

  covergroup hsr_take_back_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins entry_free = {TAKE_BACK_FREE};
      bins flags_only = {TAKE_BACK_FLAGS};
      bins other_way = {TAKE_BACK_OTHER_WAY};
      bins no_entry = {TAKE_BACK_NO_ENTRY};
    }
  endgroup

  covergroup hsr_end_token_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins before_head = {END_BEFORE_HEAD};
      bins forward_no_delivery = {END_FORWARD_NO_DELIVERY};
      bins after_disabled_head = {END_AFTER_DISABLED_HEAD};
      bins after_lost_head = {END_AFTER_LOST_HEAD};
      bins misses_head_entry = {END_MISSES_HEAD_ENTRY};
    }
  endgroup

  covergroup hsr_overrun_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins head = {OVERRUN_HEAD}; bins end_kind = {OVERRUN_END}; bins both = {OVERRUN_BOTH};
    }
  endgroup

  covergroup hsr_host_cg with function sample (int outcome);
    outcome_cp: coverpoint outcome {
      bins first_cycle = {HOST_FIRST_CYCLE};
      bins slverr = {HOST_SLVERR};
      bins reset_in_flight = {HOST_RESET_IN_FLIGHT};
      bins seq_wrap = {HOST_SEQ_WRAP};
    }
  endgroup

  // Model event names, with their group and bin as GROUP * 64 + bin
  int point_of[string];
  int verdict_of[string];
  int sampled[string];

  function new();
    dmp_hsr_reason_e reason;
    hsr_verdict_cg = new();
    hsr_slot_cg = new();
    hsr_table_cg = new();
    hsr_take_back_cg = new();
    hsr_end_token_cg = new();
    hsr_overrun_cg = new();
    hsr_host_cg = new();

    // Name the verdicts as the model does
    reason = reason.first();
    forever begin
      verdict_of[{"head A ", reason.name()}] = 0 * 64 + int'(reason);
      verdict_of[{"head B ", reason.name()}] = 1 * 64 + int'(reason);
      verdict_of[{"end A ", reason.name()}]  = 2 * 64 + int'(reason);
      verdict_of[{"end B ", reason.name()}]  = 3 * 64 + int'(reason);
      verdict_of[{"end I ", reason.name()}]  = 4 * 64 + int'(reason);
      if (reason == reason.last()) break;
      reason = reason.next();
    end

    // Name the other events
    point("KIND_A_HEAD and KIND_B_HEAD of one key in adjacent slots", GROUP_SLOT,
          SLOT_HEAD_A_HEAD_B);
    point("KIND_B_HEAD and KIND_A_END of one key in adjacent slots", GROUP_SLOT, SLOT_HEAD_B_END_A);
    point("KIND_A_END and KIND_B_END of one key in adjacent slots", GROUP_SLOT, SLOT_END_A_END_B);
    point("insert into a free way", GROUP_TABLE, TABLE_INSERT_FREE);
    point("insert into an expired way", GROUP_TABLE, TABLE_INSERT_EXPIRED);
    point("insert by eviction", GROUP_TABLE, TABLE_INSERT_EVICT);
    point("live eviction", GROUP_TABLE, TABLE_LIVE_EVICT);
    point("sweep frees an entry", GROUP_TABLE, TABLE_SWEEP_FREE);
    point("sweep counts several one-LAN entries", GROUP_TABLE, TABLE_SWEEP_SEVERAL);
    point("host read of a bucket decided in the same period", GROUP_TABLE, TABLE_READ_DECIDED);
    point("flush", GROUP_TABLE, TABLE_FLUSH);
    point("sweep counts a full bucket of one-LAN entries", GROUP_TABLE, TABLE_SWEEP_FULL);
    point("host read waits for a sweep", GROUP_TABLE, TABLE_READ_WAITS);
    point("take-back leaves the entry free", GROUP_TAKE_BACK, TAKE_BACK_FREE);
    point("take-back clears flags", GROUP_TAKE_BACK, TAKE_BACK_FLAGS);
    point("take-back in another way", GROUP_TAKE_BACK, TAKE_BACK_OTHER_WAY);
    point("take-back finds no entry", GROUP_TAKE_BACK, TAKE_BACK_NO_ENTRY);
    point("end token before its head token", GROUP_END_TOKEN, END_BEFORE_HEAD);
    point("end token forwards without delivery", GROUP_END_TOKEN, END_FORWARD_NO_DELIVERY);
    point("end token forwards after a disabled head token", GROUP_END_TOKEN,
          END_AFTER_DISABLED_HEAD);
    point("end token forwards after a lost head", GROUP_END_TOKEN, END_AFTER_LOST_HEAD);
    point("good end token misses its head token's entry", GROUP_END_TOKEN, END_MISSES_HEAD_ENTRY);
    point("overrun head", GROUP_OVERRUN, OVERRUN_HEAD);
    point("overrun end", GROUP_OVERRUN, OVERRUN_END);
    point("both descriptors of one beat lost", GROUP_OVERRUN, OVERRUN_BOTH);
    point("APB access in the first cycle out of reset", GROUP_HOST, HOST_FIRST_CYCLE);
    point("pslverr", GROUP_HOST, HOST_SLVERR);
    point("reset with frames in flight", GROUP_HOST, HOST_RESET_IN_FLIGHT);
    point("sequence counter wraps", GROUP_HOST, HOST_SEQ_WRAP);
  endfunction

  function void point(string name, int group, int index);
    point_of[name] = group * 64 + index;
  endfunction

  // Sample every event that the model counted since the last call
  function void sample_model(dmp_hsr_model model, longint cycle);
    foreach (model.cover_hits[name]) begin
      int hits = model.cover_hits[name] - (sampled.exists(name) ? sampled[name] : 0);
      sampled[name] = model.cover_hits[name];
      if (verdict_of.exists(name)) begin
        repeat (hits) sample_verdict(verdict_of[name] / 64, verdict_of[name] % 64);
      end else if (point_of.exists(name)) begin
        repeat (hits) sample_point(point_of[name] / 64, point_of[name] % 64);
      end else if (hits != 0) begin
        $display("[%0d] cover %s has no cover point", cycle, name);
      end
    end
  endfunction

  function void sample_verdict(int kind, int reason);
    int code[5] = '{default: -1};
    code[kind] = reason;
    hsr_verdict_cg.sample(code[0], code[1], code[2], code[3], code[4]);
  endfunction

  function void sample_point(int group, int index);
    case (group)
      GROUP_SLOT: hsr_slot_cg.sample(index);
      GROUP_TABLE: hsr_table_cg.sample(index);
      GROUP_TAKE_BACK: hsr_take_back_cg.sample(index);
      GROUP_END_TOKEN: hsr_end_token_cg.sample(index);
      GROUP_OVERRUN: hsr_overrun_cg.sample(index);
      default: hsr_host_cg.sample(index);
    endcase
  endfunction
endclass
