// Transparent-clock registers and interrupt

module dmp_tc_regs
  import dmp_tc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic                [APB_ADDR_W-1:0] paddr,
    input  logic                [APB_DATA_W-1:0] pwdata,
    input  logic                [           3:0] pstrb,
    input  logic                [           2:0] pprot,
    output logic                [APB_DATA_W-1:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 irq,
    output dmp_tc_config_t                       regs_units_config,
    output dmp_tc_port_config_t [ NUM_PORTS-1:0] regs_units_port_config,
    output logic                [APB_DATA_W-1:0] regs_step_min,
    output logic                [APB_DATA_W-1:0] regs_step_max,
    input  logic                [   EPOCH_W-1:0] step_units_epoch_q,
    input  logic                                 step_regs_detected_q,
    input  dmp_tc_port_events_t [ NUM_PORTS-1:0] corrector_regs_events,
    output logic                                 regs_queue_pop,
    input  logic                                 queue_regs_head_valid,
    input  dmp_tc_record_t                       queue_regs_head,
    input  logic                [   LEVEL_W-1:0] queue_regs_level,
    input  logic                                 queue_regs_drop
);

  localparam int unsigned NUM_EVENTS = $bits(dmp_tc_port_events_t);
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_EVENTS);
  localparam int unsigned PORT_BLOCK_W = $clog2(REG_PORT_STRIDE);
  localparam logic [APB_ADDR_W-1:0] PORT_BLOCKS_SIZE = APB_ADDR_W'(NUM_PORTS) * REG_PORT_STRIDE;
  localparam logic [3:0] PSTRB_FULL = 4'hF;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_DOMAIN,
    SEL_MAX_RESIDENCE,
    SEL_STEP_MIN,
    SEL_STEP_MAX,
    SEL_STEP_COUNT,
    SEL_EPOCH,
    SEL_CAPTURE_MASK,
    SEL_INT_STATUS,
    SEL_INT_MASK,
    SEL_LEVEL,
    SEL_THRESHOLD,
    SEL_DROP_COUNT,
    SEL_COMMAND,
    SEL_WORD0,
    SEL_WORD1,
    SEL_WORD2,
    SEL_WORD3,
    SEL_RX_LATENCY,
    SEL_TX_LATENCY,
    SEL_LINK_DELAY,
    SEL_COUNTER
  } select_e;

  // Register words
  typedef struct packed {
    logic         fcs_present;
    dmp_tc_mode_e mode;
    logic         enable;
  } ctrl_fields_t;

  localparam ctrl_fields_t CTRL_RESET = '{fcs_present: 1'b1, mode: MODE_E2E, enable: 1'b0};

  typedef struct packed {
    logic [APB_DATA_W-DOMAIN_W-2:0] reserved;
    logic                           filter;
    logic [DOMAIN_W-1:0]            number;
  } domain_word_t;

  typedef struct packed {
    logic [HOST_TAG_W-1:0]    host_tag;
    logic [DOMAIN_W-1:0]      domain;
    logic [SEQUENCE_ID_W-1:0] sequence_id;
  } word2_t;

  typedef struct packed {
    logic                      valid;
    logic [22:0]               reserved;
    dmp_tc_direction_e         direction;
    logic [PORT_W-1:0]         port;
    logic [MESSAGE_TYPE_W-1:0] message_type;
  } word3_t;

  // Address decode and read capture
  logic                [          APB_ADDR_W-1:0]                              port_offset;
  logic                [          APB_ADDR_W-1:0]                              port_word;
  logic                [              PORT_W-1:0]                              setup_port;
  logic                [     COUNTER_INDEX_W-1:0]                              setup_counter;
  select_e                                                                     setup_select;
  logic                [          APB_DATA_W-1:0]                              read_value;
  select_e                                                                     access_select_q;
  logic                [              PORT_W-1:0]                              access_port_q;
  logic                [          APB_DATA_W-1:0]                              read_data_q;
  logic                                                                        access_head_valid_q;
  dmp_tc_record_t                                                              head_record;

  // Access checks and write strobes
  logic                                                                        read_only;
  logic                                                                        access_error;
  logic                                                                        write_enable;
  ctrl_fields_t                                                                ctrl_write;
  domain_word_t                                                                domain_write;
  logic                                                                        counters_clear;

  // Configuration
  ctrl_fields_t                                                                ctrl_q;
  logic                [            DOMAIN_W-1:0]                              domain_number_q;
  logic                                                                        domain_filter_q;
  logic                [         RESIDENCE_W-1:0]                              max_residence_q;
  logic                [          APB_DATA_W-1:0]                              step_min_q;
  logic                [          APB_DATA_W-1:0]                              step_max_q;
  logic                [MESSAGE_CLASS_MASK_W-1:0]                              capture_mask_q;
  logic                [             LEVEL_W-1:0]                              threshold_q;
  dmp_tc_port_config_t [           NUM_PORTS-1:0]                              port_config_q;

  // Counters
  logic                [             COUNT_W-1:0]                              step_count_q;
  logic                [             COUNT_W-1:0]                              drop_count_q;
  logic                [           NUM_PORTS-1:0][NUM_EVENTS-1:0][COUNT_W-1:0] port_count_q;

  // Interrupt
  logic                [               INT_W-1:0]                              int_mask_q;
  logic                [               INT_W-1:1]                              int_sticky_q;
  logic                [               INT_W-1:1]                              int_set;
  logic                [               INT_W-1:1]                              int_clear;
  logic                [               INT_W-1:1]                              sticky_seen_q;
  logic                                                                        level_reached;
  logic                [               INT_W-1:0]                              int_status;
  logic                [             LEVEL_W-1:0]                              level_seen_q;
  logic                                                                        irq_level_reached;
  logic                [               INT_W-1:0]                              irq_status;
  logic                [           NUM_PORTS-1:0]                              port_saturated;
  logic                [           NUM_PORTS-1:0]                              port_reset_drop;
  logic                [           NUM_PORTS-1:0]                              port_damaged;

  logic                                                                        unused_inputs;

  // Decode the address in the setup phase
  assign port_offset = paddr - REG_PORT_BASE;
  assign port_word = port_offset & (REG_PORT_STRIDE - APB_ADDR_W'(1));
  assign setup_port = port_offset[PORT_BLOCK_W+:PORT_W];
  assign setup_counter = COUNTER_INDEX_W'((port_word - REG_PORT_CNT_CORRECTED) >> 2);

  always_comb begin
    setup_select = SEL_NONE;
    if (paddr[1:0] == 2'b00) begin
      unique case (paddr)
        REG_ID:                 setup_select = SEL_ID;
        REG_CTRL:               setup_select = SEL_CTRL;
        REG_DOMAIN:             setup_select = SEL_DOMAIN;
        REG_MAX_RESIDENCE:      setup_select = SEL_MAX_RESIDENCE;
        REG_TOD_STEP_MIN:       setup_select = SEL_STEP_MIN;
        REG_TOD_STEP_MAX:       setup_select = SEL_STEP_MAX;
        REG_TOD_STEP_COUNT:     setup_select = SEL_STEP_COUNT;
        REG_TOD_EPOCH:          setup_select = SEL_EPOCH;
        REG_RX_CAPTURE_MASK:    setup_select = SEL_CAPTURE_MASK;
        REG_INT_STATUS:         setup_select = SEL_INT_STATUS;
        REG_INT_MASK:           setup_select = SEL_INT_MASK;
        REG_CAPTURE_LEVEL:      setup_select = SEL_LEVEL;
        REG_CAPTURE_THRESHOLD:  setup_select = SEL_THRESHOLD;
        REG_CAPTURE_DROP_COUNT: setup_select = SEL_DROP_COUNT;
        REG_COMMAND:            setup_select = SEL_COMMAND;
        REG_CAPTURE_WORD0:      setup_select = SEL_WORD0;
        REG_CAPTURE_WORD1:      setup_select = SEL_WORD1;
        REG_CAPTURE_WORD2:      setup_select = SEL_WORD2;
        REG_CAPTURE_WORD3:      setup_select = SEL_WORD3;
        default: begin
          if ((paddr >= REG_PORT_BASE) && (port_offset < PORT_BLOCKS_SIZE)) begin
            unique case (port_word)
              REG_PORT_RX_LATENCY: setup_select = SEL_RX_LATENCY;
              REG_PORT_TX_LATENCY: setup_select = SEL_TX_LATENCY;
              REG_PORT_LINK_DELAY: setup_select = SEL_LINK_DELAY;
              REG_PORT_CNT_CORRECTED,
              REG_PORT_CNT_UNCHANGED,
              REG_PORT_CNT_SATURATED,
              REG_PORT_CNT_RESET_DROP,
              REG_PORT_CNT_DAMAGED:
              setup_select = SEL_COUNTER;
              default: setup_select = SEL_NONE;
            endcase
          end
        end
      endcase
    end
  end

  // Select the read value in the setup phase
  assign head_record = queue_regs_head_valid ? queue_regs_head : '0;

  always_comb begin
    read_value = '0;
    unique case (setup_select)
      SEL_ID:            read_value = ID_VALUE;
      SEL_CTRL:          read_value = APB_DATA_W'(ctrl_q);
      SEL_DOMAIN: begin
        read_value = domain_word_t'{
            reserved: '0,
            filter: domain_filter_q,
            number: domain_number_q
        };
      end
      SEL_MAX_RESIDENCE: read_value = APB_DATA_W'(max_residence_q);
      SEL_STEP_MIN:      read_value = step_min_q;
      SEL_STEP_MAX:      read_value = step_max_q;
      SEL_STEP_COUNT:    read_value = step_count_q;
      SEL_EPOCH:         read_value = APB_DATA_W'(step_units_epoch_q);
      SEL_CAPTURE_MASK:  read_value = APB_DATA_W'(capture_mask_q);
      SEL_INT_STATUS:    read_value = APB_DATA_W'(int_status);
      SEL_INT_MASK:      read_value = APB_DATA_W'(int_mask_q);
      SEL_LEVEL:         read_value = APB_DATA_W'(queue_regs_level);
      SEL_THRESHOLD:     read_value = APB_DATA_W'(threshold_q);
      SEL_DROP_COUNT:    read_value = drop_count_q;
      SEL_WORD0:         read_value = head_record.wire_time[APB_DATA_W-1:0];
      SEL_WORD1:         read_value = head_record.wire_time[WIRE_TIME_W-1:APB_DATA_W];
      SEL_WORD2: begin
        read_value = word2_t'{
            host_tag: head_record.host_tag,
            domain: head_record.domain,
            sequence_id: head_record.sequence_id
        };
      end
      SEL_WORD3: begin
        read_value = word3_t'{
            valid: queue_regs_head_valid,
            reserved: '0,
            direction: head_record.direction,
            port: head_record.port,
            message_type: head_record.message_type
        };
      end
      SEL_RX_LATENCY:    read_value = port_config_q[setup_port].rx_latency;
      SEL_TX_LATENCY:    read_value = port_config_q[setup_port].tx_latency;
      SEL_LINK_DELAY:    read_value = port_config_q[setup_port].link_delay;
      SEL_COUNTER:       read_value = port_count_q[setup_port][setup_counter];
      default:           read_value = '0;
    endcase
  end

  // Read data is captured while psel is high and without reset, so a transfer
  // whose setup phase lies in reset completes in the first cycle after it
  always_ff @(posedge clk) begin
    if (psel) begin
      access_select_q     <= setup_select;
      access_port_q       <= setup_port;
      read_data_q         <= read_value;
      access_head_valid_q <= queue_regs_head_valid;
    end
  end

  // Complete every access at once out of reset
  assign pready = psel && penable && rst_n;
  assign prdata = (pready && !pwrite) ? read_data_q : '0;

  // Refuse unlisted offsets, partial writes and writes to read-only words
  always_comb begin
    unique case (access_select_q)
      SEL_ID, SEL_STEP_COUNT, SEL_EPOCH, SEL_LEVEL, SEL_DROP_COUNT, SEL_WORD0, SEL_WORD1,
          SEL_WORD2, SEL_WORD3, SEL_COUNTER:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  assign access_error = (access_select_q == SEL_NONE)
      || (pwrite && ((pstrb != PSTRB_FULL) || read_only));
  assign pslverr = pready && access_error;
  assign write_enable = pready && pwrite && !access_error;

  assign ctrl_write = ctrl_fields_t'(pwdata[$bits(ctrl_fields_t)-1:0]);
  assign domain_write = domain_word_t'(pwdata);

  // Engine configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
    end else if (write_enable && (access_select_q == SEL_CTRL)) begin
      ctrl_q <= ctrl_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_number_q <= '0;
      domain_filter_q <= 1'b0;
    end else if (write_enable && (access_select_q == SEL_DOMAIN)) begin
      domain_number_q <= domain_write.number;
      domain_filter_q <= domain_write.filter;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_residence_q <= MAX_RESIDENCE_RESET;
    end else if (write_enable && (access_select_q == SEL_MAX_RESIDENCE)) begin
      max_residence_q <= pwdata[RESIDENCE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_min_q <= TOD_STEP_MIN_RESET;
    end else if (write_enable && (access_select_q == SEL_STEP_MIN)) begin
      step_min_q <= pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_max_q <= TOD_STEP_MAX_RESET;
    end else if (write_enable && (access_select_q == SEL_STEP_MAX)) begin
      step_max_q <= pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_mask_q <= RX_CAPTURE_MASK_RESET;
    end else if (write_enable && (access_select_q == SEL_CAPTURE_MASK)) begin
      capture_mask_q <= pwdata[MESSAGE_CLASS_MASK_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= CAPTURE_THRESHOLD_RESET;
    end else if (write_enable && (access_select_q == SEL_THRESHOLD)) begin
      threshold_q <= pwdata[LEVEL_W-1:0];
    end
  end

  always_comb begin
    regs_units_config = '{
        enable: ctrl_q.enable,
        mode: ctrl_q.mode,
        fcs_present: ctrl_q.fcs_present,
        domain_filter: domain_filter_q,
        domain: domain_number_q,
        max_residence: max_residence_q,
        rx_capture_mask: capture_mask_q
    };
  end

  assign regs_step_min = step_min_q;
  assign regs_step_max = step_max_q;

  // Port latencies and link delays
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_config_q[port] <= '0;
      end else if (write_enable && (access_port_q == PORT_W'(port))) begin
        if (access_select_q == SEL_RX_LATENCY) begin
          port_config_q[port].rx_latency <= pwdata;
        end
        if (access_select_q == SEL_TX_LATENCY) begin
          port_config_q[port].tx_latency <= pwdata;
        end
        if (access_select_q == SEL_LINK_DELAY) begin
          port_config_q[port].link_delay <= pwdata;
        end
      end
    end

    dmp_tc_regs_counters u_counters (
        .clk                  (clk),
        .rst_n                (rst_n),
        .corrector_regs_events(corrector_regs_events[port]),
        .counters_clear       (counters_clear),
        .counters_count_q     (port_count_q[port])
    );

    assign port_saturated[port]  = corrector_regs_events[port].saturated;
    assign port_reset_drop[port] = corrector_regs_events[port].reset_drop;
    assign port_damaged[port]    = corrector_regs_events[port].damaged;
  end

  assign regs_units_port_config = port_config_q;

  // Commands act in the access cycle, so the queue shows the next record
  // before the setup phase of any later access
  assign counters_clear = write_enable && (access_select_q == SEL_COMMAND)
      && pwdata[COMMAND_CLEAR_COUNTERS];

  // Pop only a record that the setup cycle already showed. A record can reach
  // the head between setup and access, and no read could have shown it yet.
  assign regs_queue_pop = write_enable && (access_select_q == SEL_COMMAND)
      && pwdata[COMMAND_CAPTURE_POP] && access_head_valid_q;

  // Count steps and dropped records, a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count_q <= '0;
    end else if (counters_clear) begin
      step_count_q <= '0;
    end else if (step_regs_detected_q) begin
      step_count_q <= step_count_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (counters_clear) begin
      drop_count_q <= '0;
    end else if (queue_regs_drop) begin
      drop_count_q <= drop_count_q + COUNT_W'(1);
    end
  end

  // Interrupt mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_mask_q <= '0;
    end else if (write_enable && (access_select_q == SEL_INT_MASK)) begin
      int_mask_q <= pwdata[INT_W-1:0];
    end
  end

  // Sticky status, an event wins over a clear
  always_comb begin
    int_set                   = '0;
    int_set[INT_CAPTURE_DROP] = queue_regs_drop;
    int_set[INT_SATURATED]    = port_saturated != '0;
    int_set[INT_TOD_STEP]     = step_regs_detected_q;
    int_set[INT_RESET_DROP]   = port_reset_drop != '0;
    int_set[INT_DAMAGED]      = port_damaged != '0;
  end

  assign int_clear = (write_enable && (access_select_q == SEL_INT_STATUS)) ? pwdata[INT_W-1:1] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_sticky_q <= '0;
    end else if ((int_set != '0) || (int_clear != '0)) begin
      int_sticky_q <= (int_sticky_q & ~int_clear) | int_set;
    end
  end

  // The level bit follows the queue
  assign level_reached = (threshold_q != '0) && (queue_regs_level >= threshold_q);
  always_comb begin
    int_status                    = '0;
    int_status[INT_W-1:1]         = int_sticky_q;
    int_status[INT_CAPTURE_LEVEL] = level_reached;
  end

  // A read returns the level of its setup cycle. The level bit behind irq
  // follows a read in its access cycle instead, so it takes the level one
  // cycle later, with a pop of that cycle already removed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_seen_q <= '0;
    end else begin
      level_seen_q <= queue_regs_level - LEVEL_W'(regs_queue_pop && queue_regs_head_valid);
    end
  end

  assign irq_level_reached = (threshold_q != '0) && (level_seen_q >= threshold_q);

  // Delay the sticky bits for irq the same way. A clear counts at once, as
  // for the level.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_seen_q <= '0;
    end else begin
      sticky_seen_q <= int_sticky_q & ~int_clear;
    end
  end

  always_comb begin
    irq_status                    = int_status;
    irq_status[INT_W-1:1]         = sticky_seen_q;
    irq_status[INT_CAPTURE_LEVEL] = irq_level_reached;
  end

  // Drive the line from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= (irq_status & int_mask_q) != '0;
    end
  end

  // Inputs the block does not need
  assign unused_inputs = ^{pprot, domain_write.reserved};

endmodule
