// Register port checker

module dmp_tc_regs_port_checker
  import dmp_tc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq
);

  localparam int unsigned GLOBAL_WORDS = 32'(REG_PORT_BASE) / 4;
  localparam int unsigned PORT_WORDS = 32'(REG_PORT_STRIDE) / 4;
  localparam int unsigned WORDS = GLOBAL_WORDS + NUM_PORTS * PORT_WORDS;

  typedef enum logic [1:0] {
    ACCESS_NONE,
    ACCESS_READ_ONLY,
    ACCESS_READ_WRITE,
    ACCESS_WRITE_ONLY
  } access_e;

  logic                         access;
  logic                         setup_q;
  logic                         waiting_q;
  access_e                      kind;
  logic        [APB_DATA_W-1:0] field_mask;
  logic        [APB_DATA_W-1:0] reset_value;
  logic        [APB_DATA_W-1:0] read_mask;
  logic                         expect_error;
  logic        [APB_DATA_W-1:0] shadow_q     [WORDS];
  logic        [     WORDS-1:0] shadow_set_q;
  logic                         word_known;
  int unsigned                  word;

  // Describe the register at an offset
  function automatic void describe(input logic [APB_ADDR_W-1:0] address,
                                   output access_e access_kind, output logic [APB_DATA_W-1:0] mask,
                                   output logic [APB_DATA_W-1:0] value);
    logic [APB_ADDR_W-1:0] offset;
    access_kind = ACCESS_NONE;
    mask        = '0;
    value       = '0;
    if (address >= REG_PORT_BASE) begin
      offset = (address - REG_PORT_BASE) % REG_PORT_STRIDE;
      if (32'(address) >= 32'(REG_PORT_BASE) + NUM_PORTS * 32'(REG_PORT_STRIDE)) return;
      case (offset)
        REG_PORT_RX_LATENCY, REG_PORT_TX_LATENCY, REG_PORT_LINK_DELAY: begin
          access_kind = ACCESS_READ_WRITE;
          mask        = '1;
        end
        REG_PORT_CNT_CORRECTED, REG_PORT_CNT_UNCHANGED, REG_PORT_CNT_SATURATED,
            REG_PORT_CNT_RESET_DROP, REG_PORT_CNT_DAMAGED:
        access_kind = ACCESS_READ_ONLY;
        default: ;
      endcase
      return;
    end
    case (address)
      REG_ID: begin
        access_kind = ACCESS_READ_ONLY;
        mask        = '1;
        value       = ID_VALUE;
      end
      REG_CTRL: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = 32'h7;
        value       = 32'h4;
      end
      REG_DOMAIN: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = 32'h1FF;
      end
      REG_MAX_RESIDENCE: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = 32'h7FFF_FFFF;
        value       = 32'(MAX_RESIDENCE_RESET);
      end
      REG_TOD_STEP_MIN: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = '1;
        value       = TOD_STEP_MIN_RESET;
      end
      REG_TOD_STEP_MAX: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = '1;
        value       = TOD_STEP_MAX_RESET;
      end
      REG_RX_CAPTURE_MASK: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = 32'hF;
        value       = 32'(RX_CAPTURE_MASK_RESET);
      end
      REG_INT_MASK: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = 32'h3F;
      end
      REG_CAPTURE_THRESHOLD: begin
        access_kind = ACCESS_READ_WRITE;
        mask        = 32'h7FF;
        value       = 32'(CAPTURE_THRESHOLD_RESET);
      end
      REG_INT_STATUS: access_kind = ACCESS_READ_WRITE;
      REG_COMMAND: access_kind = ACCESS_WRITE_ONLY;
      REG_TOD_STEP_COUNT, REG_TOD_EPOCH, REG_CAPTURE_LEVEL, REG_CAPTURE_DROP_COUNT,
          REG_CAPTURE_WORD0, REG_CAPTURE_WORD1, REG_CAPTURE_WORD2, REG_CAPTURE_WORD3:
      access_kind = ACCESS_READ_ONLY;
      default: ;
    endcase
  endfunction

  assign access = psel && penable;
  assign word = 32'(paddr) / 4;
  assign word_known = word < WORDS && shadow_set_q[word];

  always_comb begin
    describe(paddr, kind, field_mask, reset_value);
    expect_error = kind == ACCESS_NONE || paddr[1:0] != 2'b00
        || (pwrite && (kind == ACCESS_READ_ONLY || pstrb != 4'hF));
  end

  // Bits a read may set
  always_comb begin
    case (paddr)
      REG_TOD_EPOCH: read_mask = 32'(2 ** EPOCH_W - 1);
      REG_INT_STATUS: read_mask = 32'(2 ** INT_W - 1);
      REG_CAPTURE_LEVEL: read_mask = 32'(2 ** LEVEL_W - 1);
      REG_CAPTURE_WORD2: read_mask = 32'hFFFF_FFFF;
      REG_CAPTURE_WORD3: read_mask = 32'h8000_00FF;
      REG_COMMAND: read_mask = '0;
      default: read_mask = kind == ACCESS_READ_WRITE && field_mask != '0 ? field_mask : '1;
    endcase
  end

  // Follow the transfer phases, in reset too, because a setup phase may come before ready
  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    waiting_q <= psel && penable && !pready;
  end

  // Keep what was written to each read-write register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_set_q <= '0;
    end else if (access && pready && pwrite && !pslverr && kind == ACCESS_READ_WRITE
                 && field_mask != '0 && word < WORDS) begin
      shadow_q[word]     <= pwdata & field_mask;
      shadow_set_q[word] <= 1'b1;
    end
  end

  // Hold the reset checks until the first reset edge, because flops start random in simulation
  bit reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end


  // Manager rules
  apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> setup_q || waiting_q)
  else $error("access phase without a setup phase");

  apb_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  apb_held_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {pwrite, paddr, pprot}
  ) && (!pwrite || $stable(
      {pwdata, pstrb}
  )))
  else $error("transfer changed between setup and access");

  apb_held_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pprot}
  ) && (!pwrite || $stable(
      {pwdata, pstrb}
  )))
  else $error("transfer changed while waiting");

  // Subordinate rules
  apb_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
  else $error("wait state at offset %03h", paddr);

  apb_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !pready)
  else $error("pready high in reset");

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !irq)
  else $error("irq high in reset");

  apb_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> pslverr == expect_error)
  else
    $error(
        "pslverr %0d at offset %03h write %0d pstrb %h, expected %0d",
        pslverr,
        paddr,
        pwrite,
        pstrb,
        expect_error
    );

  // Read values of the configuration registers
  apb_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && !pwrite && paddr == REG_ID |-> prdata == ID_VALUE)
  else $error("ID reads %h", prdata);

  apb_write_only_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && !pwrite && paddr == REG_COMMAND |-> prdata == '0)
  else $error("COMMAND reads %h", prdata);

  apb_reset_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && !pwrite && !expect_error && kind == ACCESS_READ_WRITE
      && field_mask != '0 && !word_known |-> prdata == reset_value)
  else $error("offset %03h reads %h before any write, reset value %h", paddr, prdata, reset_value);

  apb_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && !pwrite && !expect_error && kind == ACCESS_READ_WRITE
      && field_mask != '0 && word_known |-> prdata == shadow_q[word])
  else $error("offset %03h reads %h, written %h", paddr, prdata, shadow_q[word]);

  apb_unlisted_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && !pwrite && !expect_error |-> (prdata & ~read_mask) == '0)
  else $error("offset %03h reads %h outside its fields", paddr, prdata);

endmodule

bind dmp_tc_regs dmp_tc_regs_port_checker u_port_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq)
);
