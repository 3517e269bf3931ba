// Verdict, register and reset monitor against the reference model

class dmp_hsr_monitor;
  virtual dmp_hsr_tb_if vif;
  dmp_hsr_model model;

  // A verdict this many cycles from its expected cycle is still taken as that frame's
  localparam int MATCH_WINDOW = 10;

  // Figures
  int heads_checked;
  int ends_checked;
  int heads_missing;
  int ends_missing;
  int verdicts_extra;
  int head_latency_min;
  int head_latency_max;
  int end_latency_min;
  int end_latency_max;
  int reason_checked[16];
  int reads_checked;
  int reads_open;
  int counter_reads_checked;
  int table_words_checked;
  int table_flag_words_checked;
  int errors_checked;
  int irq_checked;
  int reset_cycles_checked;
  bit trace;
  bit trace_reads;

  function new(virtual dmp_hsr_tb_if vif, dmp_hsr_model model);
    this.vif = vif;
    this.model = model;
    trace = $test$plusargs("TRACE");
    trace_reads = $test$plusargs("TRACE_READS");
    clear_latency();
  endfunction

  function void clear_latency();
    head_latency_min = 1 << 30;
    head_latency_max = -1;
    end_latency_min  = 1 << 30;
    end_latency_max  = -1;
  endfunction

  function void fail(longint cycle, string text);
    dmp_hsr_report::error(cycle, text);
  endfunction

  function dmp_hsr_sample_t capture();
    dmp_hsr_sample_t sample;
    sample.rst_n = vif.rst_n;
    sample.tap_tvalid = vif.tap_tvalid;
    sample.tap_tdata = vif.tap_tdata;
    sample.tap_tkeep = vif.tap_tkeep;
    sample.tap_tlast = vif.tap_tlast;
    sample.tap_tuser = vif.tap_tuser;
    sample.psel = vif.psel;
    sample.penable = vif.penable;
    sample.pwrite = vif.pwrite;
    sample.paddr = vif.paddr;
    sample.pwdata = vif.pwdata;
    sample.pstrb = vif.pstrb;
    sample.prdata = vif.prdata;
    sample.pready = vif.pready;
    sample.pslverr = vif.pslverr;
    sample.ready = vif.ready;
    sample.irq = vif.irq;
    sample.head_valid = vif.verdict_head_valid;
    sample.head_forward = vif.verdict_head_forward;
    for (int p = 0; p < NUM_RING; p++) sample.head_reason[p] = vif.verdict_head_reason[p];
    sample.end_valid = vif.verdict_end_valid;
    for (int p = 0; p < NUM_TAPS; p++) begin
      sample.end_dest[p]   = vif.verdict_end_dest[p];
      sample.end_edit[p]   = vif.verdict_end_edit[p];
      sample.end_reason[p] = vif.verdict_end_reason[p];
    end
    sample.end_seq = vif.verdict_end_seq;
    sample.end_lsdu_size = vif.verdict_end_lsdu_size;
    return sample;
  endfunction

  // Sample just after the falling edge, where the drivers have acted
  task run();
    forever begin
      @(negedge vif.clk);
      #1;
      check_cycle(vif.cycle, capture());
    end
  endtask

  function void check_cycle(longint cycle, dmp_hsr_sample_t sample);
    bit out_of_reset;
    model.step(cycle, sample);
    out_of_reset = model.core_out_of_reset(cycle);

    // Outputs held low in reset
    if (!out_of_reset) begin
      reset_cycles_checked++;
      if (sample.head_valid != '0 || sample.end_valid != '0)
        fail(cycle, "verdict valid while the core is in reset");
      if (sample.ready) fail(cycle, "ready high while the core is in reset");
      if (sample.irq) fail(cycle, "irq high while the core is in reset");
      if (sample.psel && sample.penable && sample.pready)
        fail(cycle, "APB transfer completed while the core is in reset");
      return;
    end

    if (sample.ready != model.ready_at(cycle))
      fail(cycle, $sformatf(
           "ready %0d, expected %0d (rises in cycle %0d, %0d after rst_n)",
           sample.ready,
           model.ready_at(
               cycle
           ),
           model.ready_cycle,
           READY_AFTER_RESET
           ));

    check_apb(cycle, sample);
    check_heads(cycle, sample);
    check_ends(cycle, sample);
    check_irq(cycle, sample);
  endfunction

  function void check_apb(longint cycle, dmp_hsr_sample_t sample);
    bit [31:0] value;
    bit [31:0] known;
    int slverr;
    if (!(sample.psel && sample.penable)) return;
    if (!sample.pready) begin
      fail(cycle, $sformatf("APB access to 0x%03h waited, no wait state expected", sample.paddr));
      return;
    end
    model.predict_access(cycle, sample.pwrite, sample.paddr, sample.pwdata, sample.pstrb, value,
                         known, slverr);
    if (cycle == model.reset_release + RESET_SYNC_CYCLES)
      model.cover_hits["APB access in the first cycle out of reset"]++;
    if (slverr == 1) model.cover_hits["pslverr"]++;
    if (slverr < 0) reads_open++;
    else if (sample.pslverr != slverr[0])
      fail(cycle, $sformatf(
           "%s 0x%03h data 0x%08h strb %h: pslverr %0d, expected %0d",
           sample.pwrite ? "write to" : "read of",
           sample.paddr,
           sample.pwdata,
           sample.pstrb,
           sample.pslverr,
           slverr
           ));
    else errors_checked += slverr;
    if (!sample.pwrite && !sample.pslverr && slverr == 0) begin
      if (known == 0) reads_open++;
      else reads_checked++;
      if (known != 0 && sample.paddr >= REG_COUNTERS) counter_reads_checked++;

      // A table word counts as checked only when its field was predicted
      if (sample.paddr >= REG_TABLE_DATA && sample.paddr < REG_COUNTERS &&
          (known & model.table_field_mask(
              int'(sample.paddr[3:2])
          )) != 0) begin
        table_words_checked++;
        if (sample.paddr[3:2] == 2'd2) table_flag_words_checked++;
      end
      if (trace_reads)
        $display(
            "[%0d] read 0x%03h = 0x%08h, model 0x%08h mask 0x%08h",
            cycle,
            sample.paddr,
            sample.prdata,
            value,
            known
        );
      if ((sample.prdata & known) != (value & known))
        fail(cycle, $sformatf(
             "read of 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)%s",
             sample.paddr,
             sample.prdata,
             value,
             known,
             (sample.paddr >= REG_TABLE_DATA && sample.paddr < REG_COUNTERS) ? $sformatf(
                 " in bucket %0d", model.last_read_bucket
             ) : ""
             ));
    end
    model.apply_access(cycle, sample.pwrite, sample.paddr, sample.pwdata, sample.pslverr);
  endfunction

  // Head verdicts are matched to frames in order, so a late one still counts as its frame's
  function void check_heads(longint cycle, dmp_hsr_sample_t sample);
    for (int p = 0; p < NUM_RING; p++) begin
      while (model.head_expect[p].size() != 0 &&
             model.head_expect[p][0].cycle < cycle - MATCH_WINDOW) begin
        dmp_hsr_head_expect_t item = model.head_expect[p].pop_front();
        heads_missing++;
        fail(cycle, $sformatf(
             "no head verdict on %s for frame %0d, expected in cycle %0d",
             p == PORT_A ? "A" : "B",
             item.frame_id,
             item.cycle
             ));
      end
      if (!sample.head_valid[p]) continue;
      if (model.head_expect[p].size() == 0 ||
          model.head_expect[p][0].cycle > cycle + MATCH_WINDOW) begin
        verdicts_extra++;
        fail(cycle, $sformatf(
             "unexpected head verdict on %s: forward %0d reason %0d",
             p == PORT_A ? "A" : "B",
             sample.head_forward[p],
             sample.head_reason[p]
             ));
        continue;
      end
      begin
        dmp_hsr_head_expect_t item = model.head_expect[p].pop_front();
        int latency = HEAD_LATENCY + int'(cycle - item.cycle);
        heads_checked++;
        reason_checked[item.reason]++;
        if (latency < head_latency_min) head_latency_min = latency;
        if (latency > head_latency_max) head_latency_max = latency;
        if (cycle != item.cycle)
          fail(cycle, $sformatf(
               "head verdict on %s for frame %0d in cycle %0d, expected %0d",
               p == PORT_A ? "A" : "B",
               item.frame_id,
               cycle,
               item.cycle
               ));
        if (sample.head_forward[p] != item.forward || sample.head_reason[p] != item.reason)
          fail(cycle, $sformatf(
               "head verdict on %s for frame %0d: forward %0d %s, expected forward %0d %s",
               p == PORT_A ? "A" : "B",
               item.frame_id,
               sample.head_forward[p],
               reason_name(
                   sample.head_reason[p]
               ),
               item.forward,
               item.reason.name()
               ));
        else if (trace)
          $display(
              "[%0d] head %s frame %0d forward %0d %s",
              cycle,
              p == PORT_A ? "A" : "B",
              item.frame_id,
              item.forward,
              item.reason.name()
          );
      end
    end
  endfunction

  function void check_ends(longint cycle, dmp_hsr_sample_t sample);
    string names[NUM_TAPS] = '{"A", "B", "I"};
    for (int p = 0; p < NUM_TAPS; p++) begin
      while (model.end_expect[p].size() != 0 &&
             model.end_expect[p][0].cycle < cycle - MATCH_WINDOW) begin
        dmp_hsr_end_expect_t item = model.end_expect[p].pop_front();
        ends_missing++;
        fail(cycle, $sformatf(
             "no end verdict on %s for frame %0d, expected in cycle %0d",
             names[p],
             item.frame_id,
             item.cycle
             ));
      end
      if (!sample.end_valid[p]) continue;
      if (model.end_expect[p].size() == 0 ||
          model.end_expect[p][0].cycle > cycle + MATCH_WINDOW) begin
        verdicts_extra++;
        fail(cycle, $sformatf(
             "unexpected end verdict on %s: dest %03b reason %0d",
             names[p],
             sample.end_dest[p],
             sample.end_reason[p]
             ));
        continue;
      end
      begin
        dmp_hsr_end_expect_t item = model.end_expect[p].pop_front();
        int latency = END_LATENCY + int'(cycle - item.cycle);
        ends_checked++;
        reason_checked[item.reason]++;
        if (latency < end_latency_min) end_latency_min = latency;
        if (latency > end_latency_max) end_latency_max = latency;
        if (cycle != item.cycle)
          fail(cycle, $sformatf(
               "end verdict on %s for frame %0d in cycle %0d, expected %0d",
               names[p],
               item.frame_id,
               cycle,
               item.cycle
               ));
        if (sample.end_dest[p] != item.dest || sample.end_edit[p] != item.edit ||
            sample.end_reason[p] != item.reason || sample.end_seq[p] != item.seq ||
            sample.end_lsdu_size[p] != item.lsdu_size)
          fail(cycle, $sformatf(
               "end verdict on %s for frame %0d: dest %03b edit %0d %s seq %04h lsdu %0d, expected dest %03b edit %0d %s seq %04h lsdu %0d",
               names[p],
               item.frame_id,
               sample.end_dest[p],
               sample.end_edit[p],
               reason_name(
                   sample.end_reason[p]
               ),
               sample.end_seq[p],
               sample.end_lsdu_size[p],
               item.dest,
               item.edit,
               item.reason.name(),
               item.seq,
               item.lsdu_size
               ));
        else if (trace)
          $display(
              "[%0d] end %s frame %0d dest %03b %s",
              cycle,
              names[p],
              item.frame_id,
              item.dest,
              item.reason.name()
          );
      end
    end
  endfunction

  function void check_irq(longint cycle, dmp_hsr_sample_t sample);
    int expected = model.irq_expected(cycle);
    if (expected < 0) return;
    irq_checked++;
    if (sample.irq != expected[0])
      fail(cycle, $sformatf("irq %0d, expected %0d", sample.irq, expected));
  endfunction

  function int verdicts_checked();
    return heads_checked + ends_checked;
  endfunction
endclass
