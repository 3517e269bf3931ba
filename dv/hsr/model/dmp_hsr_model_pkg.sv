// HSR/PRP engine reference model

package dmp_hsr_model_pkg;

  timeunit 1ps; timeprecision 1ps;

  import dmp_hsr_pkg::*;

  // Fixed timing of the block
  localparam int RESET_SYNC_CYCLES = 2;
  localparam int READY_AFTER_RESET = RESET_SYNC_CYCLES + INIT_CYCLES;
  localparam int SLOT_LEAD = 4;
  localparam int MAINT_OFFSET = 2 * int'(KIND_MAINT);
  localparam int FLUSH_CYCLES = 1024;

  // Signed copies of the package figures, for cycle arithmetic that can go negative
  localparam int TAP_SPACING = TAP_MIN_SPACING;
  localparam int PERIOD = SLOT_PERIOD;

  // Longest frame that the length counter holds
  localparam int MAX_LENGTH = (1 << FRAME_LEN_W) - 1;

  // Cycles around an internal event in which a register read is not predicted, because
  // the specification leaves the exact cycle of the update open
  localparam int EVENT_MARGIN = 30;

  typedef byte unsigned dmp_hsr_model_octets_t[$];

  // Errors of the model and of the testbench, printed a few of each kind
  class dmp_hsr_report;
    static int errors;
    static int kinds[string];
    static int groups[string];

    static function void error(longint cycle, string text);
      string kind = strip_digits(text);
      errors++;
      kinds[kind]++;
      groups[group_of(text)]++;
      if (kinds[kind] <= 4) $display("ERROR cycle %0d: %s", cycle, text);
      else if (kinds[kind] == 5)
        $display("ERROR cycle %0d: further errors like this not printed", cycle);
    endfunction

    // Text before the first colon, with whole decimal numbers replaced by N, to sum up
    // the errors of a run by what failed
    static function string group_of(string text);
      string result = "";
      string word = "";
      bit number = 1'b1;
      for (int i = 0; i <= text.len(); i++) begin
        byte character = i < text.len() ? text[i] : " ";
        if (character == ":") break;
        if (character == " " || character == ",") begin
          result = {result, (number && word.len() != 0) ? "N" : word, i < text.len() ? " " : ""};
          word   = "";
          number = 1'b1;
        end else begin
          word = {word, string'(character)};
          number &= character inside {["0" : "9"]};
        end
      end
      if (word.len() != 0) result = {result, number ? "N" : word};
      return result;
    endfunction

    static function string strip_digits(string text);
      string result = "";
      for (int i = 0; i < text.len() && i < 60; i++) begin
        if (!(text[i] inside {["0" : "9"]})) result = {result, text.substr(i, i)};
      end
      return result;
    endfunction
  endclass

  // Inputs and outputs of one cycle, sampled after the inputs settle
  typedef struct {
    bit rst_n;
    bit [NUM_TAPS-1:0] tap_tvalid;
    bit [NUM_TAPS-1:0][TAP_DATA_W-1:0] tap_tdata;
    bit [NUM_TAPS-1:0][TAP_KEEP_W-1:0] tap_tkeep;
    bit [NUM_TAPS-1:0] tap_tlast;
    bit [NUM_TAPS-1:0] tap_tuser;
    bit psel;
    bit penable;
    bit pwrite;
    bit [APB_ADDR_W-1:0] paddr;
    bit [APB_DATA_W-1:0] pwdata;
    bit [3:0] pstrb;
    bit [APB_DATA_W-1:0] prdata;
    bit pready;
    bit pslverr;
    bit ready;
    bit irq;
    bit [NUM_RING-1:0] head_valid;
    bit [NUM_RING-1:0] head_forward;
    bit [NUM_RING-1:0][3:0] head_reason;
    bit [NUM_TAPS-1:0] end_valid;
    bit [NUM_TAPS-1:0][2:0] end_dest;
    bit [NUM_TAPS-1:0][1:0] end_edit;
    bit [NUM_TAPS-1:0][3:0] end_reason;
    bit [NUM_TAPS-1:0][SEQ_W-1:0] end_seq;
    bit [NUM_TAPS-1:0][LSDU_W-1:0] end_lsdu_size;
  } dmp_hsr_sample_t;

  // Expected verdicts
  typedef struct {
    longint cycle;
    int frame_id;
    bit forward;
    dmp_hsr_reason_e reason;
  } dmp_hsr_head_expect_t;

  typedef struct {
    longint cycle;
    int frame_id;
    dmp_hsr_dest_t dest;
    dmp_hsr_edit_e edit;
    dmp_hsr_reason_e reason;
    bit [SEQ_W-1:0] seq;
    bit [LSDU_W-1:0] lsdu_size;
  } dmp_hsr_end_expect_t;

  // Register state
  typedef struct {
    bit enable;
    bit mode;
    bit cut_through;
    bit fcs_present;
    bit [NET_ID_W-1:0] net_id;
    bit untagged_deliver;
    bit [FORGET_W-1:0] forget_time;
    bit [NUM_IRQ-1:0] irq_enable;
  } dmp_hsr_model_regs_t;

  typedef struct {
    bit [TAG_W-1:0] tag;
    dmp_hsr_flags_t flags;
    bit [AGE_W-1:0] age;
  } dmp_hsr_model_entry_t;

  function automatic bit entry_free(dmp_hsr_model_entry_t entry);
    return entry.flags == '0;
  endfunction

  function automatic string reason_name(int reason);
    dmp_hsr_reason_e code = dmp_hsr_reason_e'(reason);
    return code.name();
  endfunction

  // One frame as the model saw it on a tap
  class dmp_hsr_model_frame;
    int id;
    int port;
    byte unsigned octets[$];
    longint first_cycle;
    longint head_cycle;
    longint tlast_cycle;
    bit counted;
    bit mac_error;
    bit fcs_present;

    // Descriptors and tokens
    bit head_seen;
    bit head_lost;
    bit end_lost;
    bit head_done;
    bit end_done;
    dmp_hsr_frame_config_t head_config;
    dmp_hsr_frame_config_t end_config;

    // Outcome of the head token, kept for the end token
    bit head_touched;
    bit head_inserted;
    int head_bucket;
    int head_way;
    bit [TAG_W-1:0] head_tag;
    dmp_hsr_flags_t head_set;
    bit head_seen_before;

    // Fields, valid once the frame ended
    int length;
    int vlan;
    bit [MAC_W-1:0] sa;
    bit [MAC_W-1:0] da;
    bit hsr_tagged;
    bit tag_complete;
    bit tag_good;
    bit [SEQ_W-1:0] tag_seq;
    bit trailer_good;
    bit [SEQ_W-1:0] trailer_seq;
    bit [LAN_ID_W-1:0] trailer_lan;

    function new(int id, int port, longint cycle);
      this.id = id;
      this.port = port;
      first_cycle = cycle;
      head_way = -1;
    endfunction

    function byte unsigned octet(int index);
      return index < octets.size() ? octets[index] : 8'h00;
    endfunction

    function int vlan_octets();
      return (octets.size() >= 14 && octet(12) == 8'h81 && octet(13) == 8'h00) ? 4 : 0;
    endfunction

    function bit tagged_on_tap();
      int v = vlan_octets();
      return octets.size() >= 14 + v && {octet(12 + v), octet(13 + v)} == ETHERTYPE_HSR;
    endfunction

    // A DA is classed only when all six of its octets arrived
    function bit link_local();
      return octets.size() >= 6 && da[47:4] == 44'h0180_C200_000;
    endfunction

    // Fields from the octets of the whole frame. The length saturates like the block's
    // counter, while the trailer is still taken from the true end of the frame.
    function void parse(bit fcs);
      int n;
      int end_octet;
      bit [15:0] word;
      fcs_present = fcs;
      vlan = vlan_octets();
      end_octet = octets.size() - (fcs ? FCS_OCTETS : 0);
      if (end_octet < 0) end_octet = 0;
      length = end_octet > MAX_LENGTH ? MAX_LENGTH : end_octet;
      n = length;
      for (int i = 0; i < 6; i++) begin
        da = {da[39:0], octet(i)};
        sa = {sa[39:0], octet(6 + i)};
      end

      // HSR tag
      hsr_tagged = tagged_on_tap();
      tag_complete = hsr_tagged && octets.size() >= 18 + vlan;
      tag_seq = {octet(16 + vlan), octet(17 + vlan)};
      word = {octet(14 + vlan), octet(15 + vlan)};
      tag_good = tag_complete && n >= 18 + vlan && int'(word[LSDU_W-1:0]) == n - 14 - vlan;

      // PRP trailer
      trailer_good = 1'b0;
      if (n >= 20 + vlan) begin
        word = {octet(end_octet - 4), octet(end_octet - 3)};
        trailer_seq = {octet(end_octet - 6), octet(end_octet - 5)};
        trailer_lan = word[15:12];
        trailer_good = {octet(end_octet - 2), octet(end_octet - 1)} == PRP_SUFFIX &&
            int'(word[LSDU_W-1:0]) == n - 14 - vlan;
      end
    endfunction

    function string port_name();
      return port == PORT_A ? "A" : port == PORT_B ? "B" : "I";
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d on %s (first beat %0d, tlast %0d, %0d octets%s%s)",
          id,
          port_name(),
          first_cycle,
          tlast_cycle,
          octets.size(),
          hsr_tagged ? $sformatf(
              ", HSR seq %04h", tag_seq
          ) : "",
          mac_error ? ", MAC error" : ""
      );
    endfunction
  endclass

  // A descriptor waiting for its slot
  typedef struct {
    longint slot;
    dmp_hsr_kind_e kind;
    dmp_hsr_model_frame frame;
  } dmp_hsr_token_t;

  class dmp_hsr_model;
    // Reset and slot timing
    bit in_reset;
    longint reset_release;
    longint ready_cycle;

    // Registers and internal state
    dmp_hsr_model_regs_t regs;
    bit [SEQ_W-1:0] seq_counter;
    bit seq_write_pending;
    bit [SEQ_W-1:0] seq_write_value;
    longint seq_write_cycle;
    longint seq_taken_cycle;
    longint last_i_token;
    bit [COUNT_W-1:0] counters[NUM_COUNTERS];
    longint counter_event[NUM_COUNTERS];
    longint count_clear_cycle;
    bit counter_open[NUM_COUNTERS];

    // Interrupt status bits and the uncertainty around their updates
    bit [NUM_IRQ-1:0] irq_status;
    bit [NUM_IRQ-1:0] irq_known;
    longint irq_event[NUM_IRQ];
    longint irq_clear[NUM_IRQ];
    longint irq_enable_write;

    // Duplicate table
    dmp_hsr_model_entry_t table_data[NUM_BUCKETS][NUM_WAYS];
    int sweep_bucket;
    longint sweep_visits;
    bit flush_active;
    longint flush_cycle;
    bit flush_written_now;
    bit [FORGET_W-1:0] forget_decided;
    bit untagged_decided;

    // Host table read and the maintenance slot that carries it
    bit read_pending;
    bit read_done_once;
    int read_bucket;
    longint read_cycle;
    longint read_slot;
    bit read_carried;
    dmp_hsr_model_entry_t read_data[NUM_WAYS];
    int last_read_bucket;
    longint last_read_slot;

    // Taps
    dmp_hsr_model_frame current[NUM_TAPS];
    longint last_head_beat[NUM_RING];
    longint last_end_beat[NUM_TAPS];
    dmp_hsr_token_t tokens[$];
    int next_frame_id;

    // Expected verdicts, oldest first
    dmp_hsr_head_expect_t head_expect[NUM_RING][$];
    dmp_hsr_end_expect_t end_expect[NUM_TAPS][$];

    // Figures
    int frames_counted;
    int frames_ignored;
    int overruns;
    int heads_predicted;
    int ends_predicted;
    int reason_count[16];
    int sweeps_freed;
    int inserts;
    int evictions;
    int take_backs;
    int cover_hits[string];
    longint bucket_decided[int];
    dmp_hsr_kind_e last_kind;
    longint last_decided;
    int last_bucket;
    bit [TAG_W-1:0] last_tag;
    bit trace;

    // Entries take the stamp of the cycle two after their token's slot, where the
    // decision is made
    int stamp_delay;

    // Cycles of one age stamp unit, as the engine under test is built
    longint stamp_unit;

    function new();
      trace = $test$plusargs("MODEL_TRACE");
      stamp_delay = 2;
      stamp_unit = STAMP_UNIT_CYCLES;
      in_reset = 1'b1;
      reset_state();
    endfunction

    // Everything that a reset returns to its reset value
    function void reset_state();
      regs = '{
          enable: 1'b0,
          mode: 1'b0,
          cut_through: 1'b1,
          fcs_present: 1'b0,
          net_id: '0,
          untagged_deliver: 1'b0,
          forget_time: FORGET_TIME_RESET,
          irq_enable: '0
      };
      seq_counter = '0;
      seq_write_pending = 1'b0;
      seq_taken_cycle = -1000;
      last_i_token = -1000;
      foreach (counters[c]) begin
        counters[c] = '0;
        counter_event[c] = -1000;
        counter_open[c] = 1'b0;
      end
      count_clear_cycle = -1000;
      irq_status = '0;
      irq_known = '1;
      foreach (irq_event[b]) begin
        irq_event[b] = -1000;
        irq_clear[b] = -1000;
      end
      irq_enable_write = -1000;
      foreach (table_data[b, w]) table_data[b][w] = '{default: '0};
      sweep_bucket = 0;
      sweep_visits = 0;
      flush_active = 1'b0;
      flush_cycle = -10000;
      read_pending = 1'b0;
      read_done_once = 1'b0;
      read_slot = -1000;
      read_carried = 1'b0;
      read_cycle = -1000;
      last_read_bucket = 0;
      last_read_slot = -1000;
      foreach (current[p]) current[p] = null;
      foreach (last_head_beat[p]) last_head_beat[p] = -1000;
      foreach (last_end_beat[p]) last_end_beat[p] = -1000;
      tokens.delete();
      foreach (head_expect[p]) head_expect[p].delete();
      foreach (end_expect[p]) end_expect[p].delete();
      ready_cycle = -1;
      bucket_decided.delete();
    endfunction

    // Slot arithmetic
    function bit slots_running(longint cycle);
      return ready_cycle >= 0 && cycle >= ready_cycle;
    endfunction

    function longint slot_of(dmp_hsr_kind_e kind, longint earliest);
      longint first = ready_cycle + 2 * int'(kind);
      if (earliest <= first) return first;
      return first + PERIOD * ((earliest - first + PERIOD - 1) / PERIOD);
    endfunction

    function bit is_maint_slot(longint cycle);
      return slots_running(cycle) && (cycle - ready_cycle) % PERIOD == MAINT_OFFSET;
    endfunction

    function bit [AGE_W-1:0] stamp_at(longint cycle);
      return AGE_W'((cycle + stamp_delay - ready_cycle) / stamp_unit);
    endfunction

    function bit ready_at(longint cycle);
      return !in_reset && ready_cycle >= 0 && cycle >= ready_cycle;
    endfunction

    function bit core_out_of_reset(longint cycle);
      return !in_reset && cycle >= reset_release + RESET_SYNC_CYCLES;
    endfunction

    // Counters and interrupt events
    function void count(dmp_hsr_counter_e counter, longint cycle);
      counters[counter]++;
      counter_event[counter] = cycle;
    endfunction

    function void irq_set(int bit_index, longint cycle);
      irq_status[bit_index] = 1'b1;
      irq_known[bit_index]  = 1'b1;
      irq_event[bit_index]  = cycle;
    endfunction

    // Table access
    function bit expired(dmp_hsr_model_entry_t entry, longint cycle);
      bit [AGE_W-1:0] age = stamp_at(cycle) - entry.age;
      return !entry_free(entry) && age >= AGE_W'(forget_decided);
    endfunction

    function int lookup(int bucket, bit [TAG_W-1:0] tag, longint cycle);
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (!entry_free(
                table_data[bucket][w]
            ) && table_data[bucket][w].tag == tag && !expired(
                table_data[bucket][w], cycle
            ))
          return w;
      end
      return -1;
    endfunction

    // Count an entry that leaves the table
    function void leave(dmp_hsr_model_entry_t entry, longint cycle, string how);
      if (entry.flags.seen_a && !entry.flags.seen_b) count(CNT_UNIQUE_A, cycle);
      if (entry.flags.seen_b && !entry.flags.seen_a) count(CNT_UNIQUE_B, cycle);
      if (trace)
        $display(
            "[%0d] model: %s tag %014h flags %06b age %04h now %04h",
            cycle,
            how,
            entry.tag,
            entry.flags,
            entry.age,
            stamp_at(
                cycle
            )
        );
    endfunction

    function int insert(int bucket, bit [TAG_W-1:0] tag, dmp_hsr_flags_t flags, bit prp,
                        longint cycle);
      int way = -1;
      int oldest_age = -1;
      dmp_hsr_model_entry_t victim;

      // The expired entry of the same key is replaced first, so a key never holds two ways
      for (int w = 0; w < NUM_WAYS && way < 0; w++)
      if (table_data[bucket][w].tag == tag && expired(table_data[bucket][w], cycle)) begin
        way = w;
        cover_hits["insert into the expired way of its own key"]++;
      end
      for (int w = 0; w < NUM_WAYS && way < 0; w++) if (entry_free(table_data[bucket][w])) way = w;
      for (int w = 0; w < NUM_WAYS && way < 0; w++)
      if (expired(table_data[bucket][w], cycle)) way = w;
      if (way >= 0) begin
        if (!entry_free(table_data[bucket][way])) leave(table_data[bucket][way], cycle, "reuse");
        cover_hits[entry_free(
            table_data[bucket][way]
        )?"insert into a free way" : "insert into an expired way"]++;
      end else begin
        cover_hits["insert by eviction"]++;
        for (int w = 0; w < NUM_WAYS; w++) begin
          int age = int'(AGE_W'(stamp_at(cycle) - table_data[bucket][w].age));
          if (age > oldest_age) begin
            oldest_age = age;
            way = w;
          end
        end
        victim = table_data[bucket][way];
        evictions++;
        leave(victim, cycle, "evict");
        if (prp ? (victim.flags.seen_a ^ victim.flags.seen_b) :
                  !(victim.flags.seen_a && victim.flags.seen_b)) begin
          count(CNT_LIVE_EVICT, cycle);
          cover_hits["live eviction"]++;
          irq_set(IRQ_LIVE_EVICT, cycle);
        end
      end
      table_data[bucket][way] = '{tag: tag, flags: flags, age: stamp_at(cycle)};
      inserts++;
      return way;
    endfunction

    // Reset pin, once per cycle before anything else
    function void reset_input(longint cycle, bit rst_n);
      if (!rst_n) begin
        if (!in_reset && trace) $display("[%0d] model: reset", cycle);
        if (!in_reset && !idle()) cover_hits["reset with frames in flight"]++;
        in_reset = 1'b1;
        reset_state();
      end else if (in_reset) begin
        in_reset = 1'b0;
        reset_release = cycle;
        ready_cycle = cycle + READY_AFTER_RESET;
      end
    endfunction

    // One cycle of inputs
    function void step(longint cycle, dmp_hsr_sample_t sample);
      reset_input(cycle, sample.rst_n);
      if (in_reset) return;
      take_sequence_write(cycle);

      // A token in the slot of an accepted FLUSH write is decided two cycles later, inside
      // the flush, so it is handled as disabled
      flush_written_now = sample.psel && sample.penable && sample.pready && sample.pwrite &&
          !sample.pslverr && sample.paddr == REG_TABLE_CMD && sample.pwdata[17] &&
          !sample.pwdata[16];

      // A FORGET_TIME or OPTIONS write whose access cycle is this one or the next is in force
      // in the decision cycle of this slot, two cycles later
      forget_decided = regs.forget_time;
      if (sample.psel && sample.pwrite && sample.paddr == REG_FORGET_TIME && sample.pstrb == 4'hF &&
          sample.pwdata[APB_DATA_W-1:FORGET_W] == '0)
        forget_decided = sample.pwdata[FORGET_W-1:0];
      untagged_decided = regs.untagged_deliver;
      if (sample.psel && sample.pwrite && sample.paddr == REG_OPTIONS && sample.pstrb == 4'hF)
        untagged_decided = sample.pwdata[4];
      decide_tokens(cycle);
      if (flush_active && cycle >= flush_cycle + FLUSH_CYCLES) begin
        flush_active = 1'b0;
        irq_set(IRQ_FLUSH_DONE, cycle);
      end
      if (core_out_of_reset(cycle)) begin
        for (int p = 0; p < NUM_TAPS; p++) begin
          if (sample.tap_tvalid[p])
            tap_beat(cycle, p, sample.tap_tdata[p], sample.tap_tkeep[p], sample.tap_tlast[p],
                     sample.tap_tuser[p]);
        end
      end
    endfunction

    function void take_sequence_write(longint cycle);
      if (seq_write_pending && is_maint_slot(cycle) && cycle > seq_write_cycle) begin
        seq_counter = seq_write_value;
        seq_write_pending = 1'b0;
        seq_taken_cycle = cycle;
      end
    endfunction

    // One tap beat
    function void tap_beat(longint cycle, int port, bit [15:0] data, bit [1:0] keep, bit last,
                           bit user);
      dmp_hsr_model_frame frame = current[port];
      dmp_hsr_frame_config_t config_now = '{
          enable: regs.enable,
          mode: dmp_hsr_mode_e'(regs.mode),
          cut_through: regs.cut_through
      };
      if (frame == null) begin
        frame = new(next_frame_id++, port, cycle);
        frame.counted = ready_at(cycle);
        current[port] = frame;
        if (frame.counted) frames_counted++;
        else frames_ignored++;
      end
      frame.octets.push_back(data[7:0]);
      if (!(last && keep == 2'b01)) frame.octets.push_back(data[15:8]);

      // Head descriptor on the beat that completes the SeqNr
      if (port != PORT_I && !frame.head_seen && frame.tagged_on_tap() &&
          frame.octets.size() >= 18 + frame.vlan_octets()) begin
        frame.head_seen   = 1'b1;
        frame.head_cycle  = cycle;
        frame.head_config = config_now;
        frame.parse(regs.fcs_present);
        if (frame.counted && config_now.mode == MODE_HSR && config_now.cut_through)
          head_descriptor(cycle, frame);
      end

      if (last) begin
        current[port] = null;
        frame.tlast_cycle = cycle;
        frame.mac_error = user;
        frame.end_config = config_now;
        frame.parse(regs.fcs_present);
        if (frame.counted) end_descriptor(cycle, frame);
        if (frame.head_lost && frame.end_lost && frame.head_cycle == cycle)
          cover_hits["both descriptors of one beat lost"]++;
      end
    endfunction

    // The tap rule is measured from the last descriptor of the same kind that kept its
    // slot, so a lost one does not push the next one out
    function void head_descriptor(longint cycle, dmp_hsr_model_frame frame);
      int port = frame.port;
      if (cycle - last_head_beat[port] < TAP_SPACING) begin
        frame.head_lost = 1'b1;
        lose(cycle, frame, "head");
        return;
      end
      last_head_beat[port] = cycle;
      add_token(slot_of(port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD, cycle + SLOT_LEAD),
                port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD, frame);
    endfunction

    function void end_descriptor(longint cycle, dmp_hsr_model_frame frame);
      int port = frame.port;
      dmp_hsr_kind_e kind = port == PORT_A ? KIND_A_END : port == PORT_B ? KIND_B_END : KIND_I_END;
      if (cycle - last_end_beat[port] < TAP_SPACING) begin
        frame.end_lost = 1'b1;
        lose(cycle, frame, "end");
        return;
      end
      last_end_beat[port] = cycle;
      add_token(slot_of(kind, cycle + SLOT_LEAD), kind, frame);
    endfunction

    function void lose(longint cycle, dmp_hsr_model_frame frame, string kind);
      overruns++;
      cover_hits[{"overrun ", kind}]++;
      count(dmp_hsr_counter_e'(int'(CNT_OVERRUN_A) + frame.port), cycle);
      irq_set(IRQ_OVERRUN, cycle);
      if (trace) $display("[%0d] model: %s descriptor lost, %s", cycle, kind, frame.describe());
    endfunction

    function void add_token(longint slot, dmp_hsr_kind_e kind, dmp_hsr_model_frame frame);
      dmp_hsr_token_t token = '{slot: slot, kind: kind, frame: frame};
      int index = tokens.size();
      while (index > 0 && tokens[index-1].slot > slot) index--;
      tokens.insert(index, token);
    endfunction

    // Tokens and the maintenance slot in slot order
    function void decide_tokens(longint cycle);
      while (tokens.size() != 0 && tokens[0].slot <= cycle) begin
        dmp_hsr_token_t token = tokens.pop_front();
        if (token.slot < cycle)
          dmp_hsr_report::error(cycle, $sformatf("model: token of slot %0d missed", token.slot));
        if (token.kind == KIND_A_HEAD || token.kind == KIND_B_HEAD) head_token(cycle, token.frame);
        else end_token(cycle, token.frame);
      end
      if (is_maint_slot(cycle)) maintenance(cycle);
    endfunction

    function bit token_flushing(longint cycle);
      return flushing(cycle) || flush_written_now;
    endfunction

    function bit flushing(longint cycle);
      return flush_active && cycle > flush_cycle && cycle <= flush_cycle + FLUSH_CYCLES;
    endfunction

    function void maintenance(longint cycle);
      // A host read takes the slot from the sweeper
      if (read_pending && cycle == read_slot) begin
        for (int w = 0; w < NUM_WAYS; w++) read_data[w] = table_data[read_bucket][w];
        if (bucket_decided.exists(read_bucket) && cycle - bucket_decided[read_bucket] < PERIOD)
          cover_hits["host read of a bucket decided in the same period"]++;
        read_carried   = 1'b1;
        read_pending   = 1'b0;
        read_done_once = 1'b1;
        last_read_slot = cycle;
        irq_set(IRQ_READ_DONE, cycle);
        return;
      end

      // Sweep one bucket, freeing and counting every expired entry
      if (!flushing(cycle)) begin
        int one_lan = 0;
        for (int w = 0; w < NUM_WAYS; w++) begin
          dmp_hsr_flags_t flags = table_data[sweep_bucket][w].flags;
          if (!expired(table_data[sweep_bucket][w], cycle)) continue;
          if (flags.seen_a != flags.seen_b) one_lan++;
          leave(table_data[sweep_bucket][w], cycle, $sformatf("sweep %0d", sweep_bucket));
          table_data[sweep_bucket][w].flags = '0;
          sweeps_freed++;
          cover_hits["sweep frees an entry"]++;
        end
        if (one_lan > 1) cover_hits["sweep counts several one-LAN entries"]++;
        if (one_lan == NUM_WAYS) cover_hits["sweep counts a full bucket of one-LAN entries"]++;
        sweep_visits++;
      end
      sweep_bucket = (sweep_bucket + 1) % NUM_BUCKETS;
    endfunction

    // Expected verdicts
    function void expect_head(longint cycle, dmp_hsr_model_frame frame, bit forward,
                              dmp_hsr_reason_e reason);
      dmp_hsr_head_expect_t item = '{
          cycle: frame.head_cycle + HEAD_LATENCY,
          frame_id: frame.id,
          forward: forward,
          reason: reason
      };
      head_expect[frame.port].push_back(item);
      heads_predicted++;
      if (forward) count(frame.port == PORT_A ? CNT_TX_B : CNT_TX_A, cycle);
      cover_hits[$sformatf("head %s %s", frame.port_name(), reason.name())]++;
      if (trace)
        $display(
            "[%0d] model: head %s frame %0d forward %0d %s bucket %0d sa %012h seq %04h (slot %0d)",
            item.cycle,
            frame.port_name(),
            frame.id,
            forward,
            reason.name(),
            dmp_hsr_bucket(
                frame.sa, frame.tag_seq
            ),
            frame.sa,
            frame.tag_seq,
            cycle
        );
    endfunction

    function void expect_end(longint cycle, dmp_hsr_model_frame frame, dmp_hsr_dest_t dest,
                             dmp_hsr_edit_e edit, dmp_hsr_reason_e reason, bit [SEQ_W-1:0] seq,
                             bit [LSDU_W-1:0] lsdu_size = '0);
      dmp_hsr_end_expect_t item = '{
          cycle: frame.tlast_cycle + END_LATENCY,
          frame_id: frame.id,
          dest: dest,
          edit: edit,
          reason: reason,
          seq: seq,
          lsdu_size: lsdu_size
      };
      end_expect[frame.port].push_back(item);
      ends_predicted++;
      reason_count[reason]++;
      cover_hits[$sformatf("end %s %s", frame.port_name(), reason.name())]++;
      if (dest.to_a) count(CNT_TX_A, cycle);
      if (dest.to_b) count(CNT_TX_B, cycle);
      if (dest.to_i) count(CNT_TX_C, cycle);
      if (trace)
        $display(
            "[%0d] model: end %s frame %0d dest %03b edit %0d %s seq %04h lsdu %0d bucket %0d (slot %0d)",
            item.cycle,
            frame.port_name(),
            frame.id,
            dest,
            edit,
            reason.name(),
            seq,
            lsdu_size,
            dmp_hsr_bucket(
                frame.sa, seq
            ),
            cycle
        );
    endfunction

    // Own SeqNr of a frame that gets no new one
    function bit [SEQ_W-1:0] own_seq(dmp_hsr_model_frame frame, bit prp);
      if (!prp && frame.tag_complete) return frame.tag_seq;
      if (prp && frame.trailer_good) return frame.trailer_seq;
      return '0;
    endfunction

    // Head token of a ring port
    function void head_token(longint cycle, dmp_hsr_model_frame frame);
      int bucket;
      int way;
      bit [TAG_W-1:0] tag;
      dmp_hsr_flags_t prior;
      dmp_hsr_flags_t updated;
      bit from_a = frame.port == PORT_A;
      frame.head_done = 1'b1;
      if (!frame.head_config.enable || token_flushing(cycle)) begin
        expect_head(cycle, frame, 1'b0, REASON_DISABLED);
        return;
      end
      if (frame.end_done) begin
        expect_head(cycle, frame, 1'b0, REASON_FRAME_ENDED);
        return;
      end
      bucket = int'(dmp_hsr_bucket(frame.sa, frame.tag_seq));
      tag = {frame.sa, frame.tag_seq[SEQ_W-1:BUCKET_W]};
      decided(cycle, frame.port == PORT_A ? KIND_A_HEAD : KIND_B_HEAD, bucket, tag);
      way = lookup(bucket, tag, cycle);
      frame.head_touched = 1'b1;
      frame.head_bucket = bucket;
      frame.head_tag = tag;
      if (way < 0) begin
        updated = '0;
        if (from_a) {updated.seen_a, updated.sent_b} = 2'b11;
        else {updated.seen_b, updated.sent_a} = 2'b11;
        way = insert(bucket, tag, updated, 1'b0, cycle);
        frame.head_inserted = 1'b1;
        frame.head_way = way;
        frame.head_set = updated;
        frame.head_seen_before = 1'b0;
        expect_head(cycle, frame, 1'b1, REASON_ACCEPT);
        return;
      end
      prior = table_data[bucket][way].flags;
      updated = prior;
      frame.head_way = way;
      frame.head_seen_before = from_a ? prior.seen_a : prior.seen_b;
      if (from_a) updated.seen_a = 1'b1;
      else updated.seen_b = 1'b1;
      if (prior.own) begin
        table_data[bucket][way].flags = updated;
        frame.head_set = updated & ~prior;
        expect_head(cycle, frame, 1'b0, REASON_OWN);
        return;
      end
      if (from_a ? !prior.sent_b : !prior.sent_a) begin
        if (from_a) updated.sent_b = 1'b1;
        else updated.sent_a = 1'b1;
        table_data[bucket][way].flags = updated;
        frame.head_set = updated & ~prior;
        expect_head(cycle, frame, 1'b1, REASON_ACCEPT);
      end else begin
        table_data[bucket][way].flags = updated;
        frame.head_set = updated & ~prior;
        expect_head(cycle, frame, 1'b0, REASON_DUPLICATE);
      end
    endfunction

    // Undo the flags that the head token of an errored frame set, in the entry that holds
    // its key now, which need not be the way the head token used
    function void take_back(longint cycle, dmp_hsr_model_frame frame);
      int way;
      dmp_hsr_flags_t cleared;
      if (!frame.head_touched || frame.head_set == '0) return;
      way = lookup(frame.head_bucket, frame.head_tag, cycle);
      if (way < 0) begin
        cover_hits["take-back finds no entry"]++;
        return;
      end
      if (frame.head_inserted && way != frame.head_way) cover_hits["take-back in another way"]++;
      cleared = table_data[frame.head_bucket][way].flags & ~frame.head_set;
      take_backs++;
      if (cleared == '0) cover_hits["take-back leaves the entry free"]++;
      else cover_hits["take-back clears flags"]++;
      table_data[frame.head_bucket][way].flags = cleared;
    endfunction

    // Two tokens of one key in adjacent slots
    function void decided(longint cycle, dmp_hsr_kind_e kind, int bucket, bit [TAG_W-1:0] tag);
      if (cycle - last_decided == 2 && bucket == last_bucket && tag == last_tag)
        cover_hits[$sformatf(
            "%s and %s of one key in adjacent slots", last_kind.name(), kind.name()
        )]++;
      last_decided = cycle;
      last_kind = kind;
      last_bucket = bucket;
      last_tag = tag;
      bucket_decided[bucket] = cycle;
    endfunction

    function void end_token(longint cycle, dmp_hsr_model_frame frame);
      bit prp = frame.end_config.mode == MODE_PRP;
      bit [SEQ_W-1:0] seq = prp ? frame.trailer_seq : frame.tag_seq;
      frame.end_done = 1'b1;
      if (frame.port != PORT_I && frame.head_seen && !frame.head_done && !frame.head_lost &&
          frame.head_config.mode == MODE_HSR && frame.head_config.cut_through)
        cover_hits["end token before its head token"]++;
      if (frame.port != PORT_I)
        decided(cycle, frame.port == PORT_A ? KIND_A_END : KIND_B_END, int'(dmp_hsr_bucket(
                frame.sa, seq)), {frame.sa, seq[SEQ_W-1:BUCKET_W]});
      if (!frame.end_config.enable || token_flushing(cycle)) begin
        expect_end(cycle, frame, '0, EDIT_NONE, REASON_DISABLED, own_seq(frame, prp));
        return;
      end
      if (frame.port == PORT_I) interlink_end(cycle, frame, prp);
      else if (prp) prp_end(cycle, frame);
      else hsr_end(cycle, frame);
    endfunction

    function void interlink_end(longint cycle, dmp_hsr_model_frame frame, bit prp);
      dmp_hsr_dest_t both = '{to_i: 1'b0, to_b: 1'b1, to_a: 1'b1};
      int bucket;
      int way;
      bit [TAG_W-1:0] tag;
      bit [SEQ_W-1:0] seq;
      dmp_hsr_flags_t own_flags = '{
          seen_a: 1'b0,
          seen_b: 1'b0,
          sent_a: 1'b1,
          sent_b: 1'b1,
          delivered: 1'b1,
          own: 1'b1
      };
      if (frame.mac_error) begin
        count(CNT_ERRORS_C, cycle);
        expect_end(cycle, frame, '0, EDIT_NONE, REASON_MAC_ERROR, own_seq(frame, prp));
        return;
      end
      count(CNT_RX_C, cycle);
      if (!prp && frame.hsr_tagged) begin
        count(CNT_ERRORS_C, cycle);
        expect_end(cycle, frame, '0, EDIT_NONE, REASON_TAGGED_IN, own_seq(frame, prp));
        return;
      end
      if (frame.link_local()) begin
        expect_end(cycle, frame, both, EDIT_NONE, REASON_LINK_LOCAL, own_seq(frame, prp));
        return;
      end

      // New SeqNr, and an own entry in HSR
      seq = seq_counter;
      if (seq == '1) cover_hits["sequence counter wraps"]++;
      seq_counter++;
      last_i_token = cycle;
      if (!prp) begin
        bucket = int'(dmp_hsr_bucket(frame.sa, seq));
        tag = {frame.sa, seq[SEQ_W-1:BUCKET_W]};
        decided(cycle, KIND_I_END, bucket, tag);
        way = lookup(bucket, tag, cycle);
        if (way < 0) void'(insert(bucket, tag, own_flags, 1'b0, cycle));
        else table_data[bucket][way].flags |= own_flags;
      end
      expect_end(cycle, frame, both, EDIT_ADD, REASON_ACCEPT, seq,
                 LSDU_W'(frame.length + PRP_TRAILER_OCTETS - 14 - frame.vlan));
    endfunction

    function void prp_end(longint cycle, dmp_hsr_model_frame frame);
      bit from_a = frame.port == PORT_A;
      dmp_hsr_dest_t to_i = '{to_i: 1'b1, to_b: 1'b0, to_a: 1'b0};
      int bucket;
      int way;
      bit [TAG_W-1:0] tag;
      dmp_hsr_flags_t prior;
      dmp_hsr_flags_t mine = '0;
      if (frame.mac_error) begin
        count(from_a ? CNT_ERRORS_A : CNT_ERRORS_B, cycle);
        expect_end(cycle, frame, '0, EDIT_NONE, REASON_MAC_ERROR, own_seq(frame, 1'b1));
        return;
      end
      if (!frame.trailer_good) begin
        expect_end(cycle, frame, to_i, EDIT_NONE,
                   frame.link_local() ? REASON_LINK_LOCAL : REASON_NO_TRAILER, '0);
        return;
      end
      count(from_a ? CNT_RX_A : CNT_RX_B, cycle);
      if (frame.trailer_lan != (from_a ? LAN_ID_A : LAN_ID_B))
        count(from_a ? CNT_ERR_WRONG_LAN_A : CNT_ERR_WRONG_LAN_B, cycle);
      if (from_a) mine.seen_a = 1'b1;
      else mine.seen_b = 1'b1;
      bucket = int'(dmp_hsr_bucket(frame.sa, frame.trailer_seq));
      tag = {frame.sa, frame.trailer_seq[SEQ_W-1:BUCKET_W]};
      way = lookup(bucket, tag, cycle);
      if (way < 0) begin
        mine.delivered = 1'b1;
        void'(insert(bucket, tag, mine, 1'b1, cycle));
        expect_end(cycle, frame, to_i, EDIT_STRIP, REASON_ACCEPT, frame.trailer_seq);
        return;
      end
      prior = table_data[bucket][way].flags;
      if (!prior.delivered) begin
        mine.delivered = 1'b1;
        table_data[bucket][way].flags |= mine;
        expect_end(cycle, frame, to_i, EDIT_STRIP, REASON_ACCEPT, frame.trailer_seq);
      end else begin
        if ((prior & mine) != '0) count(from_a ? CNT_MULTI_A : CNT_MULTI_B, cycle);
        else count(from_a ? CNT_DUPLICATE_A : CNT_DUPLICATE_B, cycle);
        table_data[bucket][way].flags |= mine;
        expect_end(cycle, frame, '0, EDIT_NONE, REASON_DUPLICATE, frame.trailer_seq);
      end
    endfunction

    function void hsr_end(longint cycle, dmp_hsr_model_frame frame);
      bit from_a = frame.port == PORT_A;
      dmp_hsr_dest_t dest = '0;
      dmp_hsr_edit_e edit = EDIT_NONE;
      dmp_hsr_reason_e reason;
      int bucket;
      int way;
      bit [TAG_W-1:0] tag;
      bit forward_here;
      bit seen_before;
      dmp_hsr_flags_t prior;
      dmp_hsr_flags_t updated;

      // Errors take back the head token
      if (frame.mac_error || (frame.hsr_tagged && !frame.tag_good)) begin
        count(from_a ? CNT_ERRORS_A : CNT_ERRORS_B, cycle);
        take_back(cycle, frame);
        expect_end(cycle, frame, '0, EDIT_NONE, frame.mac_error ? REASON_MAC_ERROR : REASON_BAD_TAG,
                   own_seq(frame, 1'b0));
        return;
      end

      // Untagged frames
      if (!frame.hsr_tagged) begin
        dest.to_i = frame.link_local() || untagged_decided;
        expect_end(cycle, frame, dest, EDIT_NONE,
                   frame.link_local() ? REASON_LINK_LOCAL : REASON_UNTAGGED, '0);
        return;
      end

      count(from_a ? CNT_RX_A : CNT_RX_B, cycle);

      // Forward here when no enabled head token decided before this end token
      forward_here = !frame.head_touched;
      if (forward_here && frame.head_done)
        cover_hits["end token forwards after a disabled head token"]++;
      if (forward_here && frame.head_lost) cover_hits["end token forwards after a lost head"]++;
      bucket = int'(dmp_hsr_bucket(frame.sa, frame.tag_seq));
      tag = {frame.sa, frame.tag_seq[SEQ_W-1:BUCKET_W]};
      way = lookup(bucket, tag, cycle);
      if (way < 0) begin
        updated = '0;
        if (from_a) updated.seen_a = 1'b1;
        else updated.seen_b = 1'b1;
        updated.delivered = 1'b1;
        if (forward_here) begin
          if (from_a) updated.sent_b = 1'b1;
          else updated.sent_a = 1'b1;
        end
        if (frame.head_touched) cover_hits["good end token misses its head token's entry"]++;
        void'(insert(bucket, tag, updated, 1'b0, cycle));
        if (frame.head_touched && frame.head_seen_before)
          count(from_a ? CNT_MULTI_A : CNT_MULTI_B, cycle);
        dest.to_i = 1'b1;
        if (forward_here) begin
          if (from_a) dest.to_b = 1'b1;
          else dest.to_a = 1'b1;
        end
        expect_end(cycle, frame, dest, EDIT_STRIP, REASON_ACCEPT, frame.tag_seq);
        return;
      end

      prior   = table_data[bucket][way].flags;
      updated = prior;
      if (from_a) updated.seen_a = 1'b1;
      else updated.seen_b = 1'b1;
      if (prior.own) begin
        table_data[bucket][way].flags = updated;
        count(from_a ? CNT_OWN_RX_A : CNT_OWN_RX_B, cycle);
        expect_end(cycle, frame, '0, EDIT_NONE, REASON_OWN, frame.tag_seq);
        return;
      end
      if (forward_here && (from_a ? !prior.sent_b : !prior.sent_a)) begin
        if (from_a) begin
          updated.sent_b = 1'b1;
          dest.to_b = 1'b1;
        end else begin
          updated.sent_a = 1'b1;
          dest.to_a = 1'b1;
        end
      end
      seen_before = frame.head_touched ? frame.head_seen_before : (from_a ? prior.seen_a :
                                                                   prior.seen_b);
      if (seen_before) count(from_a ? CNT_MULTI_A : CNT_MULTI_B, cycle);
      else if (prior.delivered) count(from_a ? CNT_DUPLICATE_A : CNT_DUPLICATE_B, cycle);
      if (!prior.delivered) begin
        updated.delivered = 1'b1;
        dest.to_i = 1'b1;
        edit = EDIT_STRIP;
      end
      reason = dest.to_i ? REASON_ACCEPT : REASON_DUPLICATE;
      if ((dest.to_a || dest.to_b) && !dest.to_i)
        cover_hits["end token forwards without delivery"]++;
      table_data[bucket][way].flags = updated;
      expect_end(cycle, frame, dest, edit, reason, frame.tag_seq);
    endfunction

    // Registers: the prediction of one APB access in its access cycle
    function void predict_access(longint cycle, bit write, bit [APB_ADDR_W-1:0] addr,
                                 bit [APB_DATA_W-1:0] data, bit [3:0] strb,
                                 output bit [APB_DATA_W-1:0] value,
                                 output bit [APB_DATA_W-1:0] known, output int slverr);
      value  = '0;
      known  = '0;
      slverr = 0;
      if (addr[1:0] != 2'b00 || !register_listed(addr)) begin
        slverr = 1;
        return;
      end
      if (write) begin
        slverr = write_error(cycle, addr, data, strb);
        return;
      end
      read_value(cycle, addr, value, known);
    endfunction

    function bit register_listed(bit [APB_ADDR_W-1:0] addr);
      if (addr <= REG_COUNT_CLEAR) return 1'b1;
      if (addr >= REG_TABLE_DATA && addr < REG_TABLE_DATA + 16 * NUM_WAYS) return 1'b1;
      if (addr >= REG_COUNTERS && addr < REG_COUNTERS + 4 * NUM_COUNTERS) return 1'b1;
      return 1'b0;
    endfunction

    function bit read_only(bit [APB_ADDR_W-1:0] addr);
      return addr == REG_ID || addr == REG_STATUS || addr >= REG_TABLE_DATA;
    endfunction

    // Busy windows whose exact ends the specification leaves open: 1 busy, 0 idle, -1 open
    function int flush_busy(longint cycle);
      if (!flush_active && cycle > flush_cycle + FLUSH_CYCLES + 8) return 0;
      if (cycle > flush_cycle + 2 && cycle <= flush_cycle + FLUSH_CYCLES - 4) return 1;
      if (cycle > flush_cycle + FLUSH_CYCLES + 8) return 0;
      return -1;
    endfunction

    function int read_busy(longint cycle);
      if (read_cycle < 0) return 0;
      if (cycle > read_slot + 8) return 0;
      if (cycle > read_cycle + 1 && cycle <= read_slot) return 1;
      return -1;
    endfunction

    function int ready_known(longint cycle);
      if (ready_cycle < 0) return 0;
      if (cycle < ready_cycle - 2) return 0;
      if (cycle > ready_cycle + 2) return 1;
      return -1;
    endfunction

    function int write_error(longint cycle, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data,
                             bit [3:0] strb);
      int ready_now = ready_known(cycle);
      if (strb != 4'hF || read_only(addr)) return 1;
      case (addr)
        REG_CTRL: begin
          if (regs.enable && data[3:1] != {regs.fcs_present, regs.cut_through, regs.mode}) return 1;
          if (data[0]) return flush_busy(cycle);
        end
        REG_FORGET_TIME: if (data[31:FORGET_W] != '0) return 1;
        REG_SEQ_COUNTER: if (regs.enable) return 1;
        REG_TABLE_CMD: begin
          if (data[16] == data[17]) return 1;
          if (ready_now != 1) return ready_now == 0 ? 1 : -1;
          if (data[16]) begin
            int busy = read_busy(cycle);
            int flush = flush_busy(cycle);
            if (busy == 1 || flush == 1) return 1;
            if (busy == -1 || flush == -1) return -1;
          end else begin
            int busy = read_busy(cycle);
            int flush = flush_busy(cycle);
            if (regs.enable || busy == 1 || flush == 1) return 1;
            if (busy == -1 || flush == -1) return -1;
          end
        end
        default: ;
      endcase
      return 0;
    endfunction

    // Bits that a register does not list read as 0, so every word starts fully known
    function void read_value(longint cycle, bit [APB_ADDR_W-1:0] addr,
                             output bit [APB_DATA_W-1:0] value, output bit [APB_DATA_W-1:0] known);
      int state;
      value = '0;
      known = '1;
      case (addr)
        REG_ID: value = BLOCK_ID;
        REG_CTRL: value[3:0] = {regs.fcs_present, regs.cut_through, regs.mode, regs.enable};
        REG_OPTIONS: begin
          value[4]   = regs.untagged_deliver;
          value[2:0] = regs.net_id;
        end
        REG_STATUS: begin
          state = ready_known(cycle);
          value[0] = state == 1;
          known[0] = state != -1;
          state = flush_busy(cycle);
          value[1] = state == 1;
          known[1] = state != -1;
          state = read_busy(cycle);
          value[2] = state == 1;
          known[2] = state != -1;
        end
        REG_FORGET_TIME: value[FORGET_W-1:0] = regs.forget_time;
        REG_SEQ_COUNTER: begin
          value[SEQ_W-1:0] = seq_counter;
          if (seq_write_pending || cycle - seq_taken_cycle <= 4 || cycle - last_i_token <= 8)
            known[SEQ_W-1:0] = '0;
        end
        REG_IRQ_STATUS: begin
          for (int b = 0; b < NUM_IRQ; b++) begin
            value[b] = irq_status[b];
            known[b] = irq_bit_known(cycle, b);
          end
        end
        REG_IRQ_ENABLE: value[NUM_IRQ-1:0] = regs.irq_enable;
        REG_TABLE_CMD: begin
          value[BUCKET_W-1:0] = BUCKET_W'(last_read_bucket);
          if (!read_done_once || read_busy(cycle) != 0) known[BUCKET_W-1:0] = '0;
        end
        REG_COUNT_CLEAR: ;
        default: begin
          if (addr >= REG_COUNTERS)
            counter_value(cycle, int'((addr - REG_COUNTERS) >> 2), value, known);
          else if (addr >= REG_TABLE_DATA) table_value(cycle, addr - REG_TABLE_DATA, value, known);
        end
      endcase
    endfunction

    function bit irq_bit_known(longint cycle, int b);
      return irq_known[b] && cycle - irq_event[b] > EVENT_MARGIN && cycle - irq_clear[b] > 2;
    endfunction

    function void counter_value(longint cycle, int index, output bit [APB_DATA_W-1:0] value,
                                output bit [APB_DATA_W-1:0] known);
      value = counters[index];
      known = (cycle - counter_event[index] > EVENT_MARGIN && cycle > count_clear_cycle &&
               !counter_open[index]) ? '1 : '0;
    endfunction

    // Bits of a TABLE_DATA word that hold a field, the rest read as 0
    function bit [APB_DATA_W-1:0] table_field_mask(int word);
      case (word)
        0: return '1;
        1: return APB_DATA_W'((64'd1 << (TAG_W - 32)) - 1);
        2: return APB_DATA_W'((1 << $bits(dmp_hsr_flags_t)) - 1);
        default: return APB_DATA_W'((64'd1 << AGE_W) - 1);
      endcase
    endfunction

    function void table_value(longint cycle, bit [APB_ADDR_W-1:0] offset,
                              output bit [APB_DATA_W-1:0] value, output bit [APB_DATA_W-1:0] known);
      int way = int'(offset >> 4);
      int word = int'(offset[3:2]);
      dmp_hsr_model_entry_t entry = read_data[way];
      bit [APB_DATA_W-1:0] word_known = '0;
      value = '0;
      known = ~table_field_mask(word);

      // Every word reads 0 until the first read completes
      if (!read_done_once) begin
        known = '1;
        return;
      end
      if (!read_carried) return;
      case (word)
        0: begin
          value = entry.tag[31:0];
          word_known = entry_free(entry) ? '0 : '1;
        end
        1: begin
          value[TAG_W-33:0] = entry.tag[TAG_W-1:32];
          word_known = entry_free(entry) ? '0 : '1;
        end
        2: begin
          value[5:0] = entry.flags;
          word_known = '1;
        end
        default: begin
          value[AGE_W-1:0] = entry.age;
          word_known = entry_free(entry) ? '0 : '1;
        end
      endcase
      known = word_known | ~table_field_mask(word);
    endfunction

    // Apply an access that completed, with the error that the block gave where the
    // specification leaves the outcome open
    function void apply_access(longint cycle, bit write, bit [APB_ADDR_W-1:0] addr,
                               bit [APB_DATA_W-1:0] data, bit error);
      if (!write || error) return;
      case (addr)
        REG_CTRL: begin
          regs.enable = data[0];
          regs.mode = data[1];
          regs.cut_through = data[2];
          regs.fcs_present = data[3];
        end
        REG_OPTIONS: begin
          regs.net_id = data[2:0];
          regs.untagged_deliver = data[4];
        end
        REG_FORGET_TIME: regs.forget_time = data[FORGET_W-1:0];
        REG_SEQ_COUNTER: begin
          seq_write_pending = 1'b1;
          seq_write_value   = data[SEQ_W-1:0];
          seq_write_cycle   = cycle;
        end
        REG_IRQ_STATUS: begin
          for (int b = 0; b < NUM_IRQ; b++) begin
            if (data[b]) begin
              if (cycle - irq_event[b] <= EVENT_MARGIN) irq_known[b] = 1'b0;
              irq_status[b] = 1'b0;
              irq_clear[b]  = cycle;
            end
          end
        end
        REG_IRQ_ENABLE: begin
          regs.irq_enable  = data[NUM_IRQ-1:0];
          irq_enable_write = cycle;
        end
        REG_TABLE_CMD: begin
          if (data[16]) start_read(cycle, int'(data[BUCKET_W-1:0]));
          else start_flush(cycle);
        end
        REG_COUNT_CLEAR: begin
          if (data[0]) begin
            // A count decided just before the clear can reach the counter after it, so
            // such a counter is not predicted again until the next clear
            foreach (counters[c]) begin
              counters[c] = '0;
              counter_open[c] = cycle - counter_event[c] <= EVENT_MARGIN;
            end
            count_clear_cycle = cycle;
          end
        end
        default: ;
      endcase
    endfunction

    // A read is taken in the cycle before its maintenance slot, so the slot must come at
    // least two cycles after the write. The sweeper keeps the slot after one that carried
    // a read.
    function void start_read(longint cycle, int bucket);
      longint slot = slot_of(KIND_MAINT, cycle + 2);
      if (slot == last_read_slot + PERIOD) begin
        slot += PERIOD;
        cover_hits["host read waits for a sweep"]++;
      end
      read_pending = 1'b1;
      read_bucket = bucket;
      last_read_bucket = bucket;
      read_cycle = cycle;
      read_carried = 1'b0;
      read_slot = slot;
    endfunction

    function void start_flush(longint cycle);
      cover_hits["flush"]++;
      flush_active = 1'b1;
      flush_cycle  = cycle;
      foreach (table_data[b, w]) table_data[b][w].flags = '0;
      if (trace) $display("[%0d] model: flush", cycle);
    endfunction

    // Interrupt line, or -1 where a bit it depends on is open
    function int irq_expected(longint cycle);
      bit line = 1'b0;
      if (cycle - irq_enable_write <= 2) return -1;
      for (int b = 0; b < NUM_IRQ; b++) begin
        if (regs.irq_enable[b]) begin
          if (!irq_bit_known(cycle, b)) return -1;
          line |= irq_status[b];
        end
      end
      return int'(line);
    endfunction

    // Nothing in flight: no frame on a tap, no token and no verdict to come
    function bit idle();
      foreach (current[p]) if (current[p] != null && current[p].counted) return 1'b0;
      if (tokens.size() != 0) return 1'b0;
      foreach (head_expect[p]) if (head_expect[p].size() != 0) return 1'b0;
      foreach (end_expect[p]) if (end_expect[p].size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    // Buckets that hold at least one entry
    function void used_buckets(ref int buckets[$]);
      buckets.delete();
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (!entry_free(table_data[b][w])) begin
            buckets.push_back(b);
            break;
          end
        end
      end
    endfunction

    function string entry_text(int bucket, int way);
      dmp_hsr_model_entry_t entry = table_data[bucket][way];
      return $sformatf(
          "bucket %0d way %0d tag %014h flags %06b age %04h",
          bucket,
          way,
          entry.tag,
          entry.flags,
          entry.age
      );
    endfunction
  endclass

endpackage
