// Ethernet CRC-32 step

module dmp_tc_crc32 #(
    parameter int unsigned OCTETS = 2
) (
    input  logic                crc_restart,
    input  logic [        31:0] crc_in,
    input  logic [8*OCTETS-1:0] crc_data,
    output logic [        31:0] crc_out,
    output logic                crc_residue
);

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  logic [31:0] crc_work;

  // Shift the octets in, earliest octet in the low bits, least significant bit first
  always_comb begin
    crc_work = crc_restart ? CRC_INIT : crc_in;
    for (int octet = 0; octet < int'(OCTETS); octet++) begin
      crc_work = crc_work ^ {24'h0, crc_data[8*octet+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc_work = crc_work[0] ? (crc_work >> 1) ^ CRC_POLY : crc_work >> 1;
      end
    end
  end

  assign crc_out = crc_work;
  assign crc_residue = crc_work == CRC_RESIDUE;

endmodule
