// HSR registers, table commands and interrupt

module dmp_hsr_regs
  import dmp_hsr_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            psel,
    input  logic                                            penable,
    input  logic                                            pwrite,
    input  logic            [  APB_ADDR_W-1:0]              paddr,
    input  logic            [  APB_DATA_W-1:0]              pwdata,
    input  logic            [             3:0]              pstrb,
    input  logic            [             2:0]              pprot,
    output logic            [  APB_DATA_W-1:0]              prdata,
    output logic                                            pready,
    output logic                                            pslverr,
    output logic                                            irq,
    input  logic                                            table_units_ready,
    output dmp_hsr_config_t                                 regs_units_config,
    output logic                                            regs_sched_read_valid,
    output logic            [    BUCKET_W-1:0]              regs_sched_read_bucket,
    input  logic                                            sched_regs_read_taken,
    input  logic                                            table_regs_read_valid,
    input  dmp_hsr_bucket_t                                 table_regs_read_data,
    output logic                                            regs_table_flush_start,
    input  logic                                            table_regs_flush_busy,
    output logic                                            regs_table_seq_write_valid,
    output logic            [       SEQ_W-1:0]              regs_table_seq_write_value,
    input  logic            [       SEQ_W-1:0]              table_regs_seq_counter,
    output logic                                            regs_verdict_count_clear,
    input  logic            [NUM_COUNTERS-1:0][COUNT_W-1:0] verdict_regs_counters,
    input  logic                                            verdict_regs_live_evict,
    input  logic            [    NUM_TAPS-1:0]              parser_units_overrun
);

  localparam int unsigned TABLE_DATA_BYTES = 16;
  localparam int unsigned TABLE_DATA_END = 32'(REG_TABLE_DATA) + NUM_WAYS * TABLE_DATA_BYTES;
  localparam int unsigned COUNTERS_END = 32'(REG_COUNTERS) + NUM_COUNTERS * 4;
  localparam int unsigned WORD_INDEX_W = 5;
  localparam logic [3:0] PSTRB_FULL = 4'hF;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_OPTIONS,
    SEL_STATUS,
    SEL_FORGET_TIME,
    SEL_SEQ_COUNTER,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_TABLE_CMD,
    SEL_COUNT_CLEAR,
    SEL_TABLE_DATA,
    SEL_COUNTER
  } select_e;

  // Register words
  typedef struct packed {
    logic          fcs_present;
    logic          cut_through;
    dmp_hsr_mode_e mode;
    logic          enable;
  } ctrl_fields_t;

  typedef struct packed {
    logic [APB_DATA_W-$bits(ctrl_fields_t)-1:0] reserved;
    ctrl_fields_t                               fields;
  } ctrl_word_t;

  localparam ctrl_fields_t CTRL_RESET = '{
      fcs_present: 1'b0,
      cut_through: 1'b1,
      mode: MODE_HSR,
      enable: 1'b0
  };

  typedef struct packed {
    logic [APB_DATA_W-6:0] reserved_high;
    logic                  untagged_deliver;
    logic                  reserved_middle;
    logic [NET_ID_W-1:0]   net_id;
  } options_word_t;

  typedef struct packed {
    logic [APB_DATA_W-4:0] reserved;
    logic                  read_busy;
    logic                  flush_busy;
    logic                  ready;
  } status_word_t;

  typedef struct packed {
    logic [APB_DATA_W-19:0] reserved_high;
    logic                   flush;
    logic                   read;
    logic [5:0]             reserved_low;
    logic [BUCKET_W-1:0]    bucket;
  } table_cmd_word_t;

  // Address decode and read capture
  select_e                            setup_select;
  logic            [WORD_INDEX_W-1:0] setup_index;
  logic            [       WAY_W-1:0] setup_way;
  logic            [             1:0] setup_field;
  logic            [  APB_DATA_W-1:0] read_value;
  select_e                            access_select_q;
  logic            [  APB_DATA_W-1:0] read_data_q;

  // Access checks and write strobes
  ctrl_word_t                         ctrl_write;
  table_cmd_word_t                    cmd_write;
  logic                               access_error;
  logic                               write_enable;
  logic                               read_start;
  logic                               flush_start;

  // Control registers
  ctrl_fields_t                       ctrl_q;
  logic            [    NET_ID_W-1:0] net_id_q;
  logic                               untagged_deliver_q;
  logic            [    FORGET_W-1:0] forget_time_q;

  // Sequence counter write and read-back
  logic                               seq_write;
  logic                               seq_write_valid_q;
  logic                               seq_shadow_valid_q;
  logic            [       SEQ_W-1:0] seq_shadow_q;
  logic            [       SEQ_W-1:0] seq_read_value;

  // Table commands
  logic            [    BUCKET_W-1:0] read_bucket_q;
  logic                               read_pending_q;
  logic                               read_busy_q;
  logic                               read_done;
  dmp_hsr_bucket_t                    table_data_q;
  logic                               flush_start_q;
  logic                               flush_requested_q;
  logic                               flush_busy_last_q;
  logic                               flush_busy;
  logic                               flush_done;

  // Interrupt
  logic            [     NUM_IRQ-1:0] irq_enable_q;
  logic            [     NUM_IRQ-1:0] irq_status_q;
  logic            [     NUM_IRQ-1:0] irq_set;
  logic            [     NUM_IRQ-1:0] irq_clear;

  logic                               unused_inputs;

  // Decode the address in the setup phase
  always_comb begin
    setup_select = SEL_NONE;
    setup_index  = paddr[WORD_INDEX_W+1:2];
    setup_way    = WAY_W'((paddr - REG_TABLE_DATA) >> 4);
    setup_field  = paddr[3:2];
    if (paddr[1:0] == 2'b00) begin
      unique case (paddr)
        REG_ID:          setup_select = SEL_ID;
        REG_CTRL:        setup_select = SEL_CTRL;
        REG_OPTIONS:     setup_select = SEL_OPTIONS;
        REG_STATUS:      setup_select = SEL_STATUS;
        REG_FORGET_TIME: setup_select = SEL_FORGET_TIME;
        REG_SEQ_COUNTER: setup_select = SEL_SEQ_COUNTER;
        REG_IRQ_STATUS:  setup_select = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE:  setup_select = SEL_IRQ_ENABLE;
        REG_TABLE_CMD:   setup_select = SEL_TABLE_CMD;
        REG_COUNT_CLEAR: setup_select = SEL_COUNT_CLEAR;
        default: begin
          if ((paddr >= REG_TABLE_DATA) && (32'(paddr) < TABLE_DATA_END)) begin
            setup_select = SEL_TABLE_DATA;
          end else if ((paddr >= REG_COUNTERS) && (32'(paddr) < COUNTERS_END)) begin
            setup_select = SEL_COUNTER;
          end
        end
      endcase
    end
  end

  // Select the read value in the setup phase
  always_comb begin
    read_value = '0;
    unique case (setup_select)
      SEL_ID:          read_value = BLOCK_ID;
      SEL_CTRL:        read_value = APB_DATA_W'(ctrl_q);
      SEL_OPTIONS: begin
        read_value = options_word_t'{
            reserved_high: '0,
            untagged_deliver: untagged_deliver_q,
            reserved_middle: 1'b0,
            net_id: net_id_q
        };
      end
      SEL_STATUS: begin
        read_value = status_word_t'{
            reserved: '0,
            read_busy: read_busy_q,
            flush_busy: flush_busy,
            ready: table_units_ready
        };
      end
      SEL_FORGET_TIME: read_value = APB_DATA_W'(forget_time_q);
      SEL_SEQ_COUNTER: read_value = APB_DATA_W'(seq_read_value);
      SEL_IRQ_STATUS:  read_value = APB_DATA_W'(irq_status_q);
      SEL_IRQ_ENABLE:  read_value = APB_DATA_W'(irq_enable_q);
      SEL_TABLE_CMD:   read_value = APB_DATA_W'(read_bucket_q);
      SEL_TABLE_DATA: begin
        unique case (setup_field)
          2'd0: read_value = table_data_q[setup_way].tag[APB_DATA_W-1:0];
          2'd1: read_value = APB_DATA_W'(table_data_q[setup_way].tag[TAG_W-1:APB_DATA_W]);
          2'd2: read_value = APB_DATA_W'(table_data_q[setup_way].flags);
          default: read_value = APB_DATA_W'(table_data_q[setup_way].age);
        endcase
      end
      SEL_COUNTER:     read_value = verdict_regs_counters[setup_index];
      default:         read_value = '0;
    endcase
  end

  // Read data is captured while psel is high and without reset, so a transfer
  // whose setup phase lies in reset completes in the first cycle after it
  always_ff @(posedge clk) begin
    if (psel) begin
      access_select_q <= setup_select;
      read_data_q     <= read_value;
    end
  end

  // Complete every access at once out of reset
  assign pready = psel && penable && rst_n;
  assign prdata = (pready && !pwrite) ? read_data_q : '0;

  // Check the access
  assign ctrl_write = ctrl_word_t'(pwdata);
  assign cmd_write = table_cmd_word_t'(pwdata);

  always_comb begin
    access_error = 1'b0;
    if (access_select_q == SEL_NONE) begin
      access_error = 1'b1;
    end else if (pwrite) begin
      if (pstrb != PSTRB_FULL) begin
        access_error = 1'b1;
      end
      unique case (access_select_q)
        SEL_ID, SEL_STATUS, SEL_TABLE_DATA, SEL_COUNTER: begin
          access_error = 1'b1;
        end
        SEL_CTRL: begin
          if (ctrl_q.enable && ((ctrl_write.fields.mode != ctrl_q.mode)
              || (ctrl_write.fields.cut_through != ctrl_q.cut_through)
              || (ctrl_write.fields.fcs_present != ctrl_q.fcs_present))) begin
            access_error = 1'b1;
          end
          if (ctrl_write.fields.enable && flush_busy) begin
            access_error = 1'b1;
          end
        end
        SEL_FORGET_TIME: begin
          if (pwdata[APB_DATA_W-1:FORGET_W] != '0) begin
            access_error = 1'b1;
          end
        end
        SEL_SEQ_COUNTER: begin
          if (ctrl_q.enable) begin
            access_error = 1'b1;
          end
        end
        SEL_TABLE_CMD: begin
          if (cmd_write.read == cmd_write.flush) begin
            access_error = 1'b1;
          end
          if (cmd_write.read && (!table_units_ready || read_busy_q || flush_busy)) begin
            access_error = 1'b1;
          end
          if (cmd_write.flush && (!table_units_ready || ctrl_q.enable || flush_busy || read_busy_q)) begin
            access_error = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assign pslverr = pready && access_error;
  assign write_enable = pready && pwrite && !access_error;

  // Control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
    end else if (write_enable && (access_select_q == SEL_CTRL)) begin
      ctrl_q <= ctrl_write.fields;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_id_q           <= '0;
      untagged_deliver_q <= 1'b0;
    end else if (write_enable && (access_select_q == SEL_OPTIONS)) begin
      net_id_q           <= pwdata[NET_ID_W-1:0];
      untagged_deliver_q <= pwdata[4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget_time_q <= FORGET_TIME_RESET;
    end else if (write_enable && (access_select_q == SEL_FORGET_TIME)) begin
      forget_time_q <= pwdata[FORGET_W-1:0];
    end
  end

  always_comb begin
    regs_units_config.enable           = ctrl_q.enable;
    regs_units_config.mode             = ctrl_q.mode;
    regs_units_config.cut_through      = ctrl_q.cut_through;
    regs_units_config.fcs_present      = ctrl_q.fcs_present;
    regs_units_config.net_id           = net_id_q;
    regs_units_config.untagged_deliver = untagged_deliver_q;
    regs_units_config.forget_time      = forget_time_q;
  end

  // Pass a sequence counter write to the table the cycle after the access
  assign seq_write = write_enable && (access_select_q == SEL_SEQ_COUNTER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_write_valid_q <= 1'b0;
    end else begin
      seq_write_valid_q <= seq_write;
    end
  end

  // The table loads the value only in its next maintenance slot, so the
  // written value is read back until the counter shows it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_shadow_valid_q <= 1'b0;
      seq_shadow_q       <= '0;
    end else if (seq_write) begin
      seq_shadow_valid_q <= 1'b1;
      seq_shadow_q       <= pwdata[SEQ_W-1:0];
    end else if (seq_shadow_valid_q && !seq_write_valid_q
        && (table_regs_seq_counter == seq_shadow_q)) begin
      seq_shadow_valid_q <= 1'b0;
    end
  end

  assign seq_read_value = seq_shadow_valid_q ? seq_shadow_q : table_regs_seq_counter;
  assign regs_table_seq_write_valid = seq_write_valid_q;
  assign regs_table_seq_write_value = seq_shadow_q;

  // Start a table command
  assign read_start = write_enable && (access_select_q == SEL_TABLE_CMD) && cmd_write.read;
  assign flush_start = write_enable && (access_select_q == SEL_TABLE_CMD) && cmd_write.flush;

  // Host read, waiting for the maintenance slot and then for the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bucket_q <= '0;
    end else if (read_start) begin
      read_bucket_q <= cmd_write.bucket;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else if (read_start) begin
      read_pending_q <= 1'b1;
    end else if (sched_regs_read_taken) begin
      read_pending_q <= 1'b0;
    end
  end

  assign read_done = read_busy_q && table_regs_read_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
    end else if (read_start) begin
      read_busy_q <= 1'b1;
    end else if (read_done) begin
      read_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_data_q <= '0;
    end else if (read_done) begin
      table_data_q <= table_regs_read_data;
    end
  end

  assign regs_sched_read_valid  = read_pending_q;
  assign regs_sched_read_bucket = read_bucket_q;

  // Flush, busy from the write until the table drops its busy flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_start_q <= 1'b0;
    end else begin
      flush_start_q <= flush_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_requested_q <= 1'b0;
    end else if (flush_start) begin
      flush_requested_q <= 1'b1;
    end else if (table_regs_flush_busy) begin
      flush_requested_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_busy_last_q <= 1'b0;
    end else begin
      flush_busy_last_q <= table_regs_flush_busy;
    end
  end

  assign flush_busy = flush_requested_q || table_regs_flush_busy;
  assign flush_done = flush_busy_last_q && !table_regs_flush_busy;
  assign regs_table_flush_start = flush_start_q;

  // Clear the counters in the access cycle
  assign regs_verdict_count_clear = write_enable && (access_select_q == SEL_COUNT_CLEAR)
      && pwdata[0];

  // Interrupt enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_enable && (access_select_q == SEL_IRQ_ENABLE)) begin
      irq_enable_q <= pwdata[NUM_IRQ-1:0];
    end
  end

  // Sticky interrupt sources, an event wins over a clear
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_LIVE_EVICT] = verdict_regs_live_evict;
    irq_set[IRQ_OVERRUN]    = |parser_units_overrun;
    irq_set[IRQ_FLUSH_DONE] = flush_done;
    irq_set[IRQ_READ_DONE]  = read_done;
  end

  assign irq_clear = (write_enable && (access_select_q == SEL_IRQ_STATUS))
      ? pwdata[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  // Drive the line from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Inputs the block does not need
  assign unused_inputs = ^{pprot, ctrl_write.reserved, cmd_write.reserved_high,
                           cmd_write.reserved_low};

endmodule
