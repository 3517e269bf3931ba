// Incoming FCS check

module dmp_tc_fcs_check
  import dmp_tc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              corrector_check_write,
    input  logic [DATA_W-1:0] corrector_check_data,
    input  logic [KEEP_W-1:0] corrector_check_keep,
    input  logic              corrector_check_first,
    input  logic              corrector_check_last,
    output logic              check_line_valid,
    output logic              check_line_bad
);

  localparam int unsigned OCTET_W = 8;

  logic              beat_valid_q;
  logic [DATA_W-1:0] beat_data_q;
  logic              beat_full_q;
  logic              beat_first_q;
  logic              beat_last_q;
  logic [      31:0] crc_q;
  logic [      31:0] crc_one;
  logic [      31:0] crc_two;
  logic              residue_one;
  logic              residue_two;
  logic              unused_keep;

  assign unused_keep = corrector_check_keep[0];

  // Register each kept beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= corrector_check_write;
    end
  end

  always_ff @(posedge clk) begin
    if (corrector_check_write) begin
      beat_data_q  <= corrector_check_data;
      beat_full_q  <= corrector_check_keep[1];
      beat_first_q <= corrector_check_first;
      beat_last_q  <= corrector_check_last;
    end
  end

  // Run the CRC over every octet, the FCS included
  dmp_tc_crc32 #(
      .OCTETS(1)
  ) u_crc_one (
      .crc_restart(beat_first_q),
      .crc_in     (crc_q),
      .crc_data   (beat_data_q[OCTET_W-1:0]),
      .crc_out    (crc_one),
      .crc_residue(residue_one)
  );

  dmp_tc_crc32 #(
      .OCTETS(2)
  ) u_crc_two (
      .crc_restart(beat_first_q),
      .crc_in     (crc_q),
      .crc_data   (beat_data_q),
      .crc_out    (crc_two),
      .crc_residue(residue_two)
  );

  always_ff @(posedge clk) begin
    if (beat_valid_q) begin
      crc_q <= beat_full_q ? crc_two : crc_one;
    end
  end

  // Judge the frame at its tlast
  assign check_line_valid = beat_valid_q && beat_last_q;
  assign check_line_bad   = beat_full_q ? !residue_two : !residue_one;

endmodule
