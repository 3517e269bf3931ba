// Scoreboard against the reference model

`include "dmp_coverage.svh"

class dmp_scoreboard;
  dmp_ref_model model;
  dmp_coverage  coverage;
  localparam int LATENCY_WINDOW = 8;

  // Verdict figures
  int verdicts_checked;
  int verdicts_missing;
  int verdicts_extra;
  int latency_min;
  int latency_max;
  int reason_checked[NUM_REASONS];
  int port_checked[NUM_PORTS];

  // Register, record and state figures
  int reads_checked;
  int reads_unknown;
  int state_checks;
  int records_checked;
  int alarms_checked;
  int clears_checked;
  longint unsigned last_record_ts;
  bit have_record_ts;
  longint last_record_raised;
  longint step_back_cycles[$];
  bit record_stepped_back;
  longint unsigned lateness_max_ns;
  int irq_checked;
  int irq_expected[$];
  bit outputs_checked_in_reset;

  bit trace;

  function new(dmp_ref_model model);
    this.model = model;
    coverage = new(model);
    trace = $test$plusargs("TRACE");
    latency_min = 1 << 30;
    latency_max = -1;
  endfunction

  function void fail(longint cycle, string text);
    dmp_report::error(cycle, text);
  endfunction

  // A read returns the values of its setup cycle, so predict there
  bit [31:0] predicted_value;
  bit [31:0] predicted_known;
  bit predicted_slverr;
  bit [11:0] predicted_addr;

  function void predict_read(longint c, observation_t obs);
    model.predict_read(obs.paddr, c, predicted_value, predicted_known, predicted_slverr);
    predicted_addr = obs.paddr;
  endfunction

  function void check_read(longint c, observation_t obs);
    bit [31:0] value = predicted_value;
    bit [31:0] known = predicted_known;
    if (predicted_addr != obs.paddr) fail(c, "paddr changed between setup and access");
    if (obs.pslverr != predicted_slverr)
      fail(c, $sformatf(
           "read of 0x%03h: pslverr %0d, expected %0d", obs.paddr, obs.pslverr, predicted_slverr));
    if (known == 0) begin
      reads_unknown++;
      return;
    end
    reads_checked++;
    if (obs.paddr >= REG_RESULT_STNUM && obs.paddr <= REG_RESULT_DEADLINE_HI &&
        model.cmd_opcode == OP_STATE_READ && !model.cmd_pending)
      state_checks++;
    if ((obs.prdata & known) != (value & known))
      fail(c, $sformatf(
           "read of 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)",
           obs.paddr,
           obs.prdata,
           value,
           known
           ));

    // The busy bit going low tells the model the command finished
    if ((obs.paddr == REG_CMD_STATUS && !obs.prdata[0]) ||
        (obs.paddr == REG_STATUS && !obs.prdata[1]))
      model.cmd_done_seen = 1'b1;
  endfunction

  // Interrupt level, allowed to lag the status by two cycles
  function void check_irq(longint c, observation_t obs);
    int expected = model.irq_at(c);
    irq_expected.push_back(expected);
    if (irq_expected.size() > 3) void'(irq_expected.pop_front());
    if (irq_expected.size() < 3) return;
    if (expected == 2 || irq_expected[0] != expected || irq_expected[1] != expected) return;
    irq_checked++;
    if (obs.irq != expected[0]) fail(c, $sformatf("irq %0d, expected %0d", obs.irq, expected));
  endfunction

  function void check_verdict(longint c, int p, verdict_t verdict, observation_t obs);
    int latency = int'(c - verdict.t0);
    bit [1:0] action_now;
    verdicts_checked++;
    port_checked[p]++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency != VERDICT_LATENCY)
      fail(c, $sformatf("port %0d verdict %0d cycles after tlast at %0d", p, latency, verdict.t0));
    if (!verdict.resolved) begin
      fail(c, $sformatf("port %0d verdict before its slot was processed", p));
      return;
    end
    reason_checked[verdict.reason]++;
    coverage.verdict_checked(verdict);
    if (trace)
      $display(
          "[%0d] verdict port %0d tlast %0d S5 %0d %s sub %0d action %0d",
          c,
          p,
          verdict.t0,
          verdict.s5,
          reason_name(
              verdict.reason
          ),
          verdict.sub_id,
          verdict.action
      );
    action_now = model.action_of(verdict.reason);
    if (obs.verdict_reason[p] != verdict.reason[4:0] || obs.verdict_hit[p] != verdict.hit ||
        obs.verdict_sub_id[p] != verdict.sub_id || obs.verdict_timestamp[p] != verdict.timestamp ||
        (obs.verdict_action[p] != verdict.action && obs.verdict_action[p] != action_now))
      fail(c, $sformatf(
           "port %0d tlast %0d: reason %0d hit %0d sub %0d action %0d T 0x%016h, expected %s hit %0d sub %0d action %0d T 0x%016h",
           p,
           verdict.t0,
           obs.verdict_reason[p],
           obs.verdict_hit[p],
           obs.verdict_sub_id[p],
           obs.verdict_action[p],
           obs.verdict_timestamp[p],
           reason_name(
               verdict.reason
           ),
           verdict.hit,
           verdict.sub_id,
           verdict.action,
           verdict.timestamp
           ));
  endfunction

  // Verdicts of every port in this cycle
  function void check_verdicts(longint c, observation_t obs);
    verdict_t verdict;
    int id;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (model.port_pending[p].size() != 0) begin
        id = model.port_pending[p][0];
        if (model.verdicts[id].t0 + VERDICT_LATENCY + LATENCY_WINDOW >= c) break;
        verdicts_missing++;
        fail(c, $sformatf(
             "port %0d: no verdict for the frame with tlast at %0d (%s expected)",
             p,
             model.verdicts[id].t0,
             reason_name(
                 model.verdicts[id].reason
             )
             ));
        void'(model.port_pending[p].pop_front());
        model.verdicts.delete(id);
      end
      if (obs.verdict_valid[p]) begin
        if (model.port_pending[p].size() != 0 &&
            model.verdicts[model.port_pending[p][0]].t0 + VERDICT_LATENCY - LATENCY_WINDOW <= c) begin
          id = model.port_pending[p].pop_front();
          verdict = model.verdicts[id];
          model.verdicts.delete(id);
          check_verdict(c, p, verdict, obs);
        end else begin
          verdicts_extra++;
          fail(c, $sformatf(
               "port %0d: verdict (reason %0d) with no accepted frame", p, obs.verdict_reason[p]));
        end
      end else if (obs.verdict_action[p] != 0 || obs.verdict_reason[p] != 0 || obs.verdict_hit[p] ||
                   obs.verdict_sub_id[p] != 0 || obs.verdict_timestamp[p] != 0) begin
        fail(c, $sformatf("port %0d: verdict outputs not zero while verdict_valid is low", p));
      end
    end
  endfunction

  // Everything seen in one cycle
  function void sample (longint c, observation_t obs);
    bit access = obs.psel && obs.penable;
    bit read_done = access && obs.pready && !obs.pwrite;
    if (obs.psel && !obs.penable) predict_read(c, obs);
    if (read_done) check_read(c, obs);
    else if (obs.prdata != 0) fail(c, $sformatf("prdata 0x%08h outside a read access", obs.prdata));
    if (obs.rst_n) check_irq(c, obs);
    else irq_expected.delete();
    coverage.before_step(c, obs);
    model.step(c, obs);
    coverage.after_step(c, obs);
    if (model.tod_now < model.tod_previous) step_back_cycles.push_back(c);

    // Outputs held low in reset and for two cycles after
    if (!obs.rst_n || c < model.reset_rise + RESET_SYNC_CYCLES) begin
      outputs_checked_in_reset = 1'b1;
      if (obs.verdict_valid != 0 || obs.ready || obs.irq || (access && obs.pready))
        fail(c, $sformatf(
             "in reset: verdict_valid 0x%02h ready %0d irq %0d pready %0d",
             obs.verdict_valid,
             obs.ready,
             obs.irq,
             obs.pready
             ));
    end else if (obs.pready != access)
      fail(c, $sformatf("pready %0d with psel %0d penable %0d", obs.pready, obs.psel, obs.penable));
    if (obs.rst_n) check_verdicts(c, obs);
  endfunction

  function bit record_matches(record_t record, bit [31:0] info, longint unsigned timestamp);
    return info[9:0] == record.sub_id && info[16] == record.kind && info[17] == record.source &&
        timestamp == record.timestamp;
  endfunction

  // A record read at the queue head, compared with the model's head
  function void check_record(longint c, bit [31:0] info, longint unsigned timestamp);
    record_t record;
    if (model.head_index >= model.records.size()) begin
      fail(c, $sformatf("queue record sub %0d type %0d with none expected", info[9:0], info[16]));
      return;
    end
    record = model.records[model.head_index];
    records_checked++;
    if (trace)
      $display(
          "[%0d] record sub %0d %s from %s raised %0d ts %0d lapse %0d",
          c,
          record.sub_id,
          record.kind ? "CLEAR" : "ALARM",
          record.source ? "frame" : "sweeper",
          record.raised,
          record.timestamp,
          record.lapse_ns
      );
    if (!record_matches(record, info, timestamp))
      fail(c, $sformatf(
           "record sub %0d %s source %0d ts 0x%016h, expected sub %0d %s source %0d ts 0x%016h (raised at %0d)",
           info[9:0],
           info[16] ? "CLEAR" : "ALARM",
           info[17],
           timestamp,
           record.sub_id,
           record.kind ? "CLEAR" : "ALARM",
           record.source,
           record.timestamp,
           record.raised
           ));

    // Excuse a lower timestamp only for a backward step after the previous record's raise
    while (step_back_cycles.size() != 0 && step_back_cycles[0] <= last_record_raised)
    void'(step_back_cycles.pop_front());
    record_stepped_back = step_back_cycles.size() != 0 && step_back_cycles[0] <= record.raised;
    if (have_record_ts && timestamp < last_record_ts && !record_stepped_back)
      fail(c, $sformatf(
           "queue timestamp 0x%016h below the previous 0x%016h", timestamp, last_record_ts));
    last_record_ts = timestamp;
    last_record_raised = record.raised;
    have_record_ts = 1'b1;
    if (record.kind == RECORD_ALARM) begin
      alarms_checked++;
      if (!record.time_stepped) begin
        if (timestamp < record.lapse_ns + ((record.source == SOURCE_SWEEPER) ? 64'd512 : 64'd0))
          fail(c, $sformatf(
               "ALARM for sub %0d at 0x%016h before its deadline 0x%016h",
               record.sub_id,
               timestamp,
               record.lapse_ns
               ));
        if (record.source == SOURCE_SWEEPER && timestamp - record.lapse_ns > lateness_max_ns)
          lateness_max_ns = timestamp - record.lapse_ns;
      end
    end else clears_checked++;
  endfunction
endclass
