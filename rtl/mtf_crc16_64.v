// CRC-16 CCITT next state over one 64-bit lane beat, most significant bit first.

module mtf_crc16_64 (
    crc_in,
    data,
    crc_out
);

  `include "mtf_defs.vh"

  input wire [CRC_W-1:0] crc_in;
  input wire [LANE_DATA_W-1:0] data;
  output reg [CRC_W-1:0] crc_out;

  integer bit_index;
  reg feedback;

  // Unrolled bit-serial LFSR, which synthesis flattens into one XOR tree per bit.
  always @* begin
    crc_out  = crc_in;
    feedback = 1'b0;
    for (bit_index = LANE_DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback = crc_out[CRC_W-1] ^ data[bit_index];
      crc_out  = {crc_out[CRC_W-2:0], 1'b0} ^ ({CRC_W{feedback}} & CRC_POLY);
    end
  end

endmodule
