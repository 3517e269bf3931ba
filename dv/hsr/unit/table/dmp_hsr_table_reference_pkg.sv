// Duplicate table reference

package dmp_hsr_table_reference_pkg;
  import dmp_hsr_pkg::*;

  localparam int unsigned WAYS = 5;
  localparam int unsigned FLUSH_DISABLED_CYCLES = 1026;

  typedef struct {
    bit        used;
    bit [47:0] sa;
    bit [15:0] seq;
    bit        seen_a;
    bit        seen_b;
    bit        sent_a;
    bit        sent_b;
    bit        delivered;
    bit        own;
    bit [15:0] stamp;
  } ref_entry_t;

  typedef struct {
    bit decided;
    bit set_seen;
    bit set_sent;
  } ref_outcome_t;

  // CRC-10, polynomial 0x233, over 54 bits most significant first
  function automatic bit [9:0] ref_crc10(bit [53:0] data);
    bit [9:0] remainder;
    bit       feedback;
    remainder = '0;
    for (int index = 53; index >= 0; index--) begin
      feedback  = remainder[9] ^ data[index];
      remainder = {remainder[8:0], 1'b0};
      if (feedback) remainder = remainder ^ 10'h233;
    end
    return remainder;
  endfunction

  function automatic bit [9:0] ref_bucket(bit [47:0] sa, bit [15:0] seq);
    return ref_crc10({sa, seq[15:10]}) ^ seq[9:0];
  endfunction

  class dmp_hsr_table_reference;
    int unsigned            buckets;
    ref_entry_t             table_entries     [] [WAYS];
    ref_outcome_t           outcome           [2][   2];
    bit              [15:0] seq_counter;
    bit                     seq_pending;
    bit              [15:0] seq_pending_value;
    int unsigned            sweep_next;
    longint                 ready_cycle;
    longint                 flush_last_cycle;
    bit              [14:0] forget_time;
    bit                     untagged_deliver;
    bit              [15:0] now_stamp;
    longint                 stamp_unit;

    // Events of the decision in progress
    dmp_hsr_events_t        events;

    function new(int unsigned buckets, longint stamp_unit);
      this.buckets    = buckets;
      this.stamp_unit = stamp_unit;
      table_entries = new[buckets];
      reset();
    endfunction

    function void reset();
      for (int bucket = 0; bucket < buckets; bucket++) begin
        foreach (table_entries[bucket][way]) table_entries[bucket][way] = '{default: 0};
      end
      foreach (outcome[port, parity]) outcome[port][parity] = '{default: 0};
      seq_counter = 0;
      seq_pending = 0;
      seq_pending_value = 0;
      sweep_next = 0;
      ready_cycle = 0;
      flush_last_cycle = -1;
      forget_time = 15'd7813;
      untagged_deliver = 0;
    endfunction

    function int unsigned bucket_of(bit [47:0] sa, bit [15:0] seq);
      return int'(ref_bucket(sa, seq)) % buckets;
    endfunction

    function bit expired(ref_entry_t entry);
      bit [15:0] age;
      age = now_stamp - entry.stamp;
      return age >= 16'(forget_time);
    endfunction

    function bit live(ref_entry_t entry);
      return entry.used && !expired(entry);
    endfunction

    function int find(int unsigned bucket, bit [47:0] sa, bit [15:0] seq);
      for (int way = 0; way < WAYS; way++) begin
        if (live(
                table_entries[bucket][way]
            ) && table_entries[bucket][way].sa == sa && table_entries[bucket][way].seq == seq) begin
          return way;
        end
      end
      return -1;
    endfunction

    // Count an entry that leaves the table
    function void count_leaving(ref_entry_t entry, bit live_eviction, bit prp);
      bit waiting;
      if (entry.seen_a && !entry.seen_b) events.unique_a++;
      if (entry.seen_b && !entry.seen_a) events.unique_b++;
      waiting = prp ? (entry.seen_a != entry.seen_b) : !(entry.seen_a && entry.seen_b);
      if (live_eviction && waiting) events.live_evict = 1;
    endfunction

    // Insert into the expired way of the key, else the lowest free way, else the lowest
    // expired, else the oldest
    function int insert(int unsigned bucket, bit [47:0] sa, bit [15:0] seq, bit prp);
      int        chosen;
      bit [15:0] oldest_age;
      bit [15:0] age;
      chosen = -1;
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (table_entries[bucket][way].used && table_entries[bucket][way].sa == sa
            && table_entries[bucket][way].seq == seq) begin
          chosen = way;
        end
      end
      if (chosen >= 0) begin
        count_leaving(table_entries[bucket][chosen], 0, prp);
      end else begin
        for (int way = WAYS - 1; way >= 0; way--) begin
          if (!table_entries[bucket][way].used) chosen = way;
        end
      end
      if (chosen < 0) begin
        for (int way = WAYS - 1; way >= 0; way--) begin
          if (expired(table_entries[bucket][way])) chosen = way;
        end
        if (chosen >= 0) count_leaving(table_entries[bucket][chosen], 0, prp);
      end
      if (chosen < 0) begin
        oldest_age = 0;
        chosen = 0;
        for (int way = 0; way < WAYS; way++) begin
          age = now_stamp - table_entries[bucket][way].stamp;
          if (way == 0 || age > oldest_age) begin
            oldest_age = age;
            chosen = way;
          end
        end
        count_leaving(table_entries[bucket][chosen], 1, prp);
      end
      table_entries[bucket][chosen] = '{default: 0};
      table_entries[bucket][chosen].used = 1;
      table_entries[bucket][chosen].sa = sa;
      table_entries[bucket][chosen].seq = seq;
      table_entries[bucket][chosen].stamp = now_stamp;
      return chosen;
    endfunction

    function void refresh_used(int unsigned bucket, int way);
      ref_entry_t entry;
      entry = table_entries[bucket][way];
      if (!(entry.seen_a || entry.seen_b || entry.sent_a || entry.sent_b || entry.delivered
          || entry.own)) begin
        table_entries[bucket][way] = '{default: 0};
      end
    endfunction

    // Bucket image as the host reads it
    function dmp_hsr_bucket_t image(int unsigned bucket);
      dmp_hsr_bucket_t result;
      result = '0;
      for (int way = 0; way < WAYS; way++) begin
        if (table_entries[bucket][way].used) begin
          result[way].tag = {table_entries[bucket][way].sa, table_entries[bucket][way].seq[15:10]};
          result[way].flags.seen_a = table_entries[bucket][way].seen_a;
          result[way].flags.seen_b = table_entries[bucket][way].seen_b;
          result[way].flags.sent_a = table_entries[bucket][way].sent_a;
          result[way].flags.sent_b = table_entries[bucket][way].sent_b;
          result[way].flags.delivered = table_entries[bucket][way].delivered;
          result[way].flags.own = table_entries[bucket][way].own;
          result[way].age = table_entries[bucket][way].stamp;
        end
      end
      return result;
    endfunction

    function void flush(longint start_cycle);
      for (int bucket = 0; bucket < buckets; bucket++) begin
        foreach (table_entries[bucket][way]) table_entries[bucket][way] = '{default: 0};
      end
      flush_last_cycle = start_cycle + FLUSH_DISABLED_CYCLES;
    endfunction

    function void seq_write(bit [15:0] value);
      seq_pending = 1;
      seq_pending_value = value;
    endfunction

    // Set a flag of port side (0 A, 1 B)
    function void set_seen(int unsigned bucket, int way, int side);
      if (side == 0) table_entries[bucket][way].seen_a = 1;
      else table_entries[bucket][way].seen_b = 1;
    endfunction

    function void set_sent_toward(int unsigned bucket, int way, int side);
      if (side == 0) table_entries[bucket][way].sent_a = 1;
      else table_entries[bucket][way].sent_b = 1;
    endfunction

    function bit seen_of(ref_entry_t entry, int side);
      return side == 0 ? entry.seen_a : entry.seen_b;
    endfunction

    function bit sent_of(ref_entry_t entry, int side);
      return side == 0 ? entry.sent_a : entry.sent_b;
    endfunction

    // Apply one token in its decision cycle
    function dmp_hsr_result_t decide(dmp_hsr_token_t token, longint cycle, output bit host_read,
                                     output dmp_hsr_bucket_t host_data);
      dmp_hsr_result_t          result;
      dmp_hsr_end_desc_t        desc;
      bit                       disabled;
      bit                       hsr;
      int                       side;
      int                       other;
      int unsigned              bucket;
      int                       way;
      bit                       head_decided;
      ref_outcome_t             head;
      bit                       forward;
      bit                       deliver;
      bit                       seen_before;
      bit                [15:0] seq;

      now_stamp = 16'((cycle - ready_cycle) / stamp_unit);
      events = '0;
      host_read = 0;
      host_data = '0;
      desc = token.desc;
      disabled = !desc.frame_config.enable || (cycle <= flush_last_cycle);
      hsr = desc.frame_config.mode == MODE_HSR;
      side = (token.kind == KIND_B_HEAD || token.kind == KIND_B_END) ? 1 : 0;
      other = 1 - side;

      result = '0;
      result.valid = 1;
      result.kind = token.kind;
      result.slot_wait = token.slot_wait;
      result.reason = REASON_ACCEPT;
      result.edit = EDIT_NONE;
      if (hsr ? desc.hsr_tagged : desc.trailer_good) result.seq = desc.seq;

      case (token.kind)
        KIND_A_HEAD, KIND_B_HEAD: begin
          result.seq = desc.seq;
          result.valid = hsr && desc.frame_config.cut_through;
          outcome[side][desc.frame_parity] = '{default: 0};
          if (disabled) begin
            result.reason = REASON_DISABLED;
          end else if (token.frame_ended) begin
            result.reason = REASON_FRAME_ENDED;
          end else if (result.valid) begin
            bucket = bucket_of(desc.sa, desc.seq);
            way = find(bucket, desc.sa, desc.seq);
            head.decided = 1;
            if (way < 0) begin
              way = insert(bucket, desc.sa, desc.seq, 0);
              set_seen(bucket, way, side);
              set_sent_toward(bucket, way, other);
              result.forward = 1;
              head.set_seen  = 1;
              head.set_sent  = 1;
            end else if (table_entries[bucket][way].own) begin
              result.reason = REASON_OWN;
              head.set_seen = !seen_of(table_entries[bucket][way], side);
              set_seen(bucket, way, side);
            end else if (!sent_of(table_entries[bucket][way], other)) begin
              result.forward = 1;
              head.set_seen  = !seen_of(table_entries[bucket][way], side);
              head.set_sent  = 1;
              set_seen(bucket, way, side);
              set_sent_toward(bucket, way, other);
            end else begin
              result.reason = REASON_DUPLICATE;
              head.set_seen = !seen_of(table_entries[bucket][way], side);
              set_seen(bucket, way, side);
            end
            outcome[side][desc.frame_parity] = head;
          end
        end

        KIND_A_END, KIND_B_END: begin
          head = outcome[side][desc.frame_parity];
          head_decided = token.head_done && head.decided;
          bucket = bucket_of(desc.sa, desc.seq);
          if (disabled) begin
            result.reason = REASON_DISABLED;
          end else if (hsr && (desc.mac_error || (desc.hsr_tagged && !desc.tag_good))) begin
            result.reason = desc.mac_error ? REASON_MAC_ERROR : REASON_BAD_TAG;
            events.error = 1;
            way = find(bucket, desc.sa, desc.seq);
            if (head_decided && way >= 0) begin
              if (head.set_seen) begin
                if (side == 0) table_entries[bucket][way].seen_a = 0;
                else table_entries[bucket][way].seen_b = 0;
              end
              if (head.set_sent) begin
                if (other == 0) table_entries[bucket][way].sent_a = 0;
                else table_entries[bucket][way].sent_b = 0;
              end
              refresh_used(bucket, way);
            end
          end else if (!hsr && desc.mac_error) begin
            result.reason = REASON_MAC_ERROR;
            events.error  = 1;
          end else if (hsr && !desc.hsr_tagged) begin
            result.reason = desc.da_class == DA_LINK_LOCAL ? REASON_LINK_LOCAL : REASON_UNTAGGED;
            result.dest.to_i = desc.da_class == DA_LINK_LOCAL || untagged_deliver;
          end else if (!hsr && !desc.trailer_good) begin
            result.reason = desc.da_class == DA_LINK_LOCAL ? REASON_LINK_LOCAL : REASON_NO_TRAILER;
            result.dest.to_i = 1;
          end else if (hsr) begin
            events.rx = 1;
            way = find(bucket, desc.sa, desc.seq);
            if (way >= 0 && table_entries[bucket][way].own) begin
              result.reason = REASON_OWN;
              events.own_rx = 1;
              set_seen(bucket, way, side);
            end else begin
              forward = !head_decided && (way < 0 || !sent_of(table_entries[bucket][way], other));
              deliver = way < 0 || !table_entries[bucket][way].delivered;
              seen_before = head_decided ? !head.set_seen :
                  way >= 0 && seen_of(table_entries[bucket][way], side);
              events.multi = seen_before;
              events.duplicate = !seen_before && way >= 0 && table_entries[bucket][way].delivered;
              if (way < 0) begin
                way = insert(bucket, desc.sa, desc.seq, 0);
                if (forward) set_sent_toward(bucket, way, other);
              end else if (forward) begin
                set_sent_toward(bucket, way, other);
              end
              set_seen(bucket, way, side);
              table_entries[bucket][way].delivered = 1;
              result.dest.to_i = deliver;
              if (forward) begin
                if (other == 0) result.dest.to_a = 1;
                else result.dest.to_b = 1;
              end
              result.edit   = deliver ? EDIT_STRIP : EDIT_NONE;
              result.reason = deliver ? REASON_ACCEPT : REASON_DUPLICATE;
            end
          end else begin
            events.rx = 1;
            events.wrong_lan = desc.lan_id != (side == 0 ? 4'hA : 4'hB);
            way = find(bucket, desc.sa, desc.seq);
            deliver = way < 0 || !table_entries[bucket][way].delivered;
            if (way >= 0 && seen_of(table_entries[bucket][way], side)) events.multi = 1;
            else if (way >= 0 && table_entries[bucket][way].delivered) events.duplicate = 1;
            if (way < 0) way = insert(bucket, desc.sa, desc.seq, 1);
            set_seen(bucket, way, side);
            table_entries[bucket][way].delivered = 1;
            result.dest.to_i = deliver;
            result.edit = deliver ? EDIT_STRIP : EDIT_NONE;
            result.reason = deliver ? REASON_ACCEPT : REASON_DUPLICATE;
          end
        end

        KIND_I_END: begin
          if (disabled) begin
            result.reason = REASON_DISABLED;
          end else if (desc.mac_error) begin
            result.reason = REASON_MAC_ERROR;
            events.error  = 1;
          end else if (hsr && desc.hsr_tagged) begin
            result.reason = REASON_TAGGED_IN;
            events.error  = 1;
            events.rx     = 1;
          end else if (desc.da_class == DA_LINK_LOCAL) begin
            result.reason = REASON_LINK_LOCAL;
            result.dest.to_a = 1;
            result.dest.to_b = 1;
            events.rx = 1;
          end else begin
            seq = seq_counter;
            seq_counter = seq_counter + 1;
            events.rx = 1;
            result.dest.to_a = 1;
            result.dest.to_b = 1;
            result.edit = EDIT_ADD;
            result.seq = seq;
            result.lsdu_size = desc.lsdu_size;
            if (hsr) begin
              bucket = bucket_of(desc.sa, seq);
              way = find(bucket, desc.sa, seq);
              if (way < 0) way = insert(bucket, desc.sa, seq, 0);
              table_entries[bucket][way].sent_a = 1;
              table_entries[bucket][way].sent_b = 1;
              table_entries[bucket][way].delivered = 1;
              table_entries[bucket][way].own = 1;
            end
          end
        end

        default: begin
          result.seq = 0;
          if (seq_pending) begin
            seq_counter = seq_pending_value;
            seq_pending = 0;
          end
          if (token.host_read) begin
            host_read = 1;
            host_data = (cycle <= flush_last_cycle) ? '0 : image(int'(token.host_bucket) % buckets);
          end else begin
            bucket = sweep_next;
            sweep_next = (sweep_next + 1) % buckets;
            if (cycle > flush_last_cycle) begin
              for (way = 0; way < WAYS; way++) begin
                if (table_entries[bucket][way].used && expired(table_entries[bucket][way])) begin
                  if (table_entries[bucket][way].seen_a && !table_entries[bucket][way].seen_b) begin
                    events.unique_a++;
                  end
                  if (table_entries[bucket][way].seen_b && !table_entries[bucket][way].seen_a) begin
                    events.unique_b++;
                  end
                  table_entries[bucket][way] = '{default: 0};
                end
              end
            end
          end
        end
      endcase

      result.events = events;
      return result;
    endfunction
  endclass

endpackage
