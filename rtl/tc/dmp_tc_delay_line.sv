// Transmit delay line and output stage

module dmp_tc_delay_line
  import dmp_tc_pkg::*;
#(
    parameter int unsigned DEPTH   = DELAY_LINE_BEATS,
    parameter int unsigned LATENCY = DELAY_CYCLES
) (
    input logic clk,
    input logic rst_n,

    // Beats kept by the corrector
    input  logic              corrector_line_write,
    input  logic [DATA_W-1:0] corrector_line_data,
    input  logic [KEEP_W-1:0] corrector_line_keep,
    input  logic              corrector_line_last,
    input  logic              corrector_line_first,
    input  logic              corrector_line_user,
    input  logic              corrector_line_enable,
    input  logic              corrector_line_fcs,
    input  logic              corrector_line_cf,
    input  logic [       1:0] corrector_line_cf_index,
    output logic              line_in_tready,
    output logic              line_corrector_ready,

    // Incoming FCS of the last tlast written, one cycle after it
    input logic check_line_valid,
    input logic check_line_bad,

    // Correction of the frame in flight
    input logic                    corrector_line_known,
    input logic                    corrector_line_correct,
    input logic                    correction_line_ready,
    input logic [CORRECTION_W-1:0] correction_line_value,

    // Stream to the MAC
    output logic              out_tvalid,
    output logic [DATA_W-1:0] out_tdata,
    output logic [KEEP_W-1:0] out_tkeep,
    output logic              out_tlast,
    output logic              out_tuser,
    input  logic              out_tready,

    // Frame boundaries taken by the MAC
    output logic line_corrector_first_taken,
    output logic line_corrector_last_taken,
    output logic line_corrector_damaged
);

  localparam int unsigned OCTET_W = 8;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned RELEASE_AGE = LATENCY - 2;
  localparam int unsigned AGE_W = $clog2(RELEASE_AGE + 1);
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(DEPTH - 1);
  localparam logic [AGE_W-1:0] AGE_RELEASE = AGE_W'(RELEASE_AGE);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              first;
    logic              user;
    logic              enable;
    logic              fcs;
    logic              cf;
    logic [1:0]        cf_index;
  } slot_t;

  // Slots, ages and pointers
  slot_t [  DEPTH-1:0]            slot_q;
  logic  [  DEPTH-1:0]            fcs_bad_q;
  logic  [  DEPTH-1:0][AGE_W-1:0] age_q;
  logic  [  DEPTH-1:0]            slot_damaged;
  logic  [INDEX_W-1:0]            write_index_q;
  logic  [INDEX_W-1:0]            read_index_q;
  logic  [INDEX_W-1:0]            next_index;
  logic  [INDEX_W-1:0]            after_index;
  logic  [INDEX_W-1:0]            tail_index_q;
  logic  [ FILL_W-1:0]            fill_q;
  logic  [ FILL_W-1:0]            held_q;
  logic  [ FILL_W-1:0]            held_next;
  logic                           ready_q;

  // Head and the two beats behind it
  slot_t                          head;
  slot_t                          next;
  slot_t                          after;
  logic                           has_next;
  logic                           has_after;
  logic                           tail_here;
  logic                           tail_next;
  logic                           tail_after;
  logic                           tail_damaged;
  logic                           write_fcs;

  // Release rules
  logic                           age_ok;
  logic                           fcs_room_ok;
  logic                           cf_ok;
  logic                           out_free;
  logic                           move;

  // Output composition
  logic  [ DATA_W-1:0]            cf_word;
  logic  [ DATA_W-1:0]            data_corrected;
  logic  [ DATA_W-1:0]            data_out;
  logic  [       31:0]            crc_q;
  logic  [       31:0]            crc_one;
  logic  [       31:0]            crc_two;
  logic  [       31:0]            crc_base;
  logic  [       31:0]            fcs_source;
  logic  [       31:0]            fcs_word;
  logic  [       31:0]            crc_next;
  logic                           unused_residue;
  logic                           unused_residue_one;
  logic                           unused_slot_fields;

  // Output register
  logic                           out_valid_q;
  logic  [ DATA_W-1:0]            out_data_q;
  logic  [ KEEP_W-1:0]            out_keep_q;
  logic                           out_last_q;
  logic                           out_user_q;
  logic                           out_first_q;
  logic                           out_abort_q;
  logic                           out_take;

  // Advance a slot index around the ring
  function automatic logic [INDEX_W-1:0] index_plus_one(logic [INDEX_W-1:0] index);
    return index == INDEX_LAST ? '0 : index + 1'b1;
  endfunction

  assign next_index  = index_plus_one(read_index_q);
  assign after_index = index_plus_one(next_index);

  // Write slots in order, reset the age of a written slot
  always_ff @(posedge clk) begin
    if (corrector_line_write) begin
      slot_q[write_index_q] <= '{
          data: corrector_line_data,
          keep: corrector_line_keep,
          last: corrector_line_last,
          first: corrector_line_first,
          user: corrector_line_user,
          enable: corrector_line_enable,
          fcs: corrector_line_fcs,
          cf: corrector_line_cf,
          cf_index: corrector_line_cf_index
      };
    end
    if (check_line_valid) begin
      fcs_bad_q[tail_index_q] <= check_line_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int index = 0; index < int'(DEPTH); index++) begin
        if (corrector_line_write && write_index_q == INDEX_W'(index)) begin
          age_q[index] <= '0;
        end else if (age_q[index] != AGE_RELEASE) begin
          age_q[index] <= age_q[index] + 1'b1;
        end
      end
    end
  end

  // Pointers and fill levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      tail_index_q  <= '0;
      fill_q        <= '0;
      held_q        <= '0;
      ready_q       <= 1'b1;
    end else begin
      if (corrector_line_write) begin
        write_index_q <= index_plus_one(write_index_q);
      end
      if (corrector_line_write && corrector_line_last) begin
        tail_index_q <= write_index_q;
      end
      if (move) begin
        read_index_q <= next_index;
      end
      fill_q  <= fill_q + FILL_W'(corrector_line_write) - FILL_W'(move);
      held_q  <= held_next;
      ready_q <= held_next < FILL_W'(DEPTH);
    end
  end

  assign held_next = held_q + FILL_W'(corrector_line_write) - FILL_W'(out_take && !out_abort_q);

  // Look at the head and the two beats behind it
  assign head = slot_q[read_index_q];
  assign next = slot_q[next_index];
  assign after = slot_q[after_index];
  assign has_next = fill_q >= FILL_W'(2);
  assign has_after = fill_q >= FILL_W'(3);

  for (genvar index = 0; index < DEPTH; index++) begin : g_damaged
    assign slot_damaged[index] = slot_q[index].user ||
        (slot_q[index].enable && slot_q[index].fcs && fcs_bad_q[index]);
  end

  // Find the FCS octets by where the frame ends
  assign tail_here = head.last;
  assign tail_next = !head.last && has_next && next.last;
  assign tail_after = !head.last && has_next && !next.last && has_after && after.last &&
      !after.keep[1];
  assign write_fcs = head.enable && head.fcs;

  always_comb begin
    tail_damaged = slot_damaged[read_index_q];
    if (tail_next) begin
      tail_damaged = slot_damaged[next_index];
    end else if (tail_after) begin
      tail_damaged = slot_damaged[after_index];
    end
  end

  // Release the head by its age and the hold rules
  assign age_ok = age_q[read_index_q] == AGE_RELEASE;
  // With an FCS, wait until the tlast or the second beat behind the head has aged one cycle,
  // which also gives the incoming FCS check of that tlast time to land in its slot
  assign fcs_room_ok = !head.fcs || head.last ||
      (has_next && next.last && age_q[next_index] != '0) ||
      (has_next && !next.last && has_after && age_q[after_index] != '0);
  assign cf_ok = !head.cf ||
      (corrector_line_known && (!corrector_line_correct || correction_line_ready));
  assign out_free = !out_valid_q || out_tready;
  assign move = fill_q != '0 && age_ok && fcs_room_ok && cf_ok && out_free;

  // Put the new correctionField in
  assign cf_word = correction_line_value[CORRECTION_W-1-DATA_W*head.cf_index-:DATA_W];
  assign data_corrected = head.cf && corrector_line_correct ?
      {cf_word[OCTET_W-1:0], cf_word[DATA_W-1:OCTET_W]} : head.data;

  // Run the outgoing CRC and write the FCS
  dmp_tc_crc32 #(
      .OCTETS(1)
  ) u_crc_one (
      .crc_restart(head.first),
      .crc_in     (crc_q),
      .crc_data   (head.data[OCTET_W-1:0]),
      .crc_out    (crc_one),
      .crc_residue(unused_residue_one)
  );

  dmp_tc_crc32 #(
      .OCTETS(2)
  ) u_crc_two (
      .crc_restart(head.first),
      .crc_in     (crc_q),
      .crc_data   (data_corrected),
      .crc_out    (crc_two),
      .crc_residue(unused_residue)
  );

  assign crc_base   = head.first ? '1 : crc_q;
  assign fcs_source = tail_after ? crc_one : crc_base;
  assign fcs_word   = tail_damaged ? fcs_source : ~fcs_source;

  always_comb begin
    data_out = data_corrected;
    if (write_fcs) begin
      if (tail_here && head.keep[1]) begin
        data_out = fcs_word[4*OCTET_W-1:2*OCTET_W];
      end else if (tail_here) begin
        data_out[OCTET_W-1:0] = fcs_word[4*OCTET_W-1:3*OCTET_W];
      end else if (tail_next && next.keep[1]) begin
        data_out = fcs_word[2*OCTET_W-1:0];
      end else if (tail_next) begin
        data_out = fcs_word[3*OCTET_W-1:OCTET_W];
      end else if (tail_after) begin
        data_out[DATA_W-1:OCTET_W] = fcs_word[OCTET_W-1:0];
      end
    end
  end

  always_comb begin
    crc_next = crc_two;
    if (tail_here || tail_next) begin
      crc_next = crc_base;
    end else if (tail_after) begin
      crc_next = crc_one;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      crc_q <= crc_next;
    end
  end

  // Load the output register, starting with the null abort beat
  assign out_take = out_valid_q && out_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b1;
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b1;
      out_user_q  <= 1'b1;
      out_first_q <= 1'b0;
      out_abort_q <= 1'b1;
    end else if (move) begin
      out_valid_q <= 1'b1;
      out_data_q  <= data_out;
      out_keep_q  <= head.keep;
      out_last_q  <= head.last;
      out_user_q  <= head.last && slot_damaged[read_index_q];
      out_first_q <= head.first;
      out_abort_q <= 1'b0;
    end else if (out_take) begin
      out_valid_q <= 1'b0;
    end
  end

  // Only the framing of the beats behind the head is looked at
  assign unused_slot_fields = ^{head.user, next, after};

  // Hold the stream ports low until the reset is released
  assign out_tvalid = out_valid_q && rst_n;
  assign out_tdata = out_data_q;
  assign out_tkeep = out_keep_q;
  assign out_tlast = out_last_q;
  assign out_tuser = out_user_q;
  assign line_in_tready = ready_q && rst_n;
  assign line_corrector_ready = ready_q;

  // Tell the corrector which frame boundaries left
  assign line_corrector_first_taken = out_take && out_first_q && !out_abort_q;
  assign line_corrector_last_taken = out_take && out_last_q && !out_abort_q;
  assign line_corrector_damaged = out_user_q;

endmodule
