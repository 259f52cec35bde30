// CRC-8 step, generator x^8 + x^2 + x + 1, MSB first: the CRC register and one data byte in,
// the next register value out, combinational. Initial value and final XOR are the user's
// (the HEC's coset, the fabric link's values).
module ucs_lib_crc8 (
    input  wire [7:0] crc_in,
    input  wire [7:0] crc_data,
    output reg  [7:0] crc_out
);
  `include "ucs_lib_defs.vh"

  integer bit_idx;
  reg     lib_crc_feedback;

  // Bit-serial definition, unrolled into an XOR network: each data bit, first the most
  // significant, meets the register's top bit, and their sum adds the generator.
  always @(*) begin
    crc_out = crc_in;
    for (bit_idx = UCS_LIB_CRC8_W - 1; bit_idx >= 0; bit_idx = bit_idx - 1) begin
      lib_crc_feedback = crc_out[UCS_LIB_CRC8_W-1] ^ crc_data[bit_idx];
      crc_out = {crc_out[UCS_LIB_CRC8_W-2:0], 1'b0} ^
          ({UCS_LIB_CRC8_W{lib_crc_feedback}} & UCS_LIB_CRC8_POLY);
    end
  end

endmodule
