// ============================================================================
// atq_crc32_step.v : CRC-32 advance over one 128-bit beat
// ============================================================================
`include "atq_defs.vh"

module atq_crc32_step (
    input  wire [`ATQ_CRC_W-1:0]  crc_in,
    input  wire [`ATQ_BEAT_W-1:0] data,
    output reg  [`ATQ_CRC_W-1:0]  crc_out
);

  localparam [`ATQ_CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;

  // Bit-serial form, unrolled into an XOR network by synthesis. Byte 0 is
  // data[7:0] and every byte is taken least significant bit first.
  reg     feedback;
  integer bit_index;

  always @* begin
    crc_out = crc_in;
    for (bit_index = 0; bit_index < `ATQ_BEAT_W; bit_index = bit_index + 1) begin
      feedback = crc_out[0] ^ data[bit_index];
      crc_out  = crc_out >> 1;
      if (feedback) crc_out = crc_out ^ POLY_REFLECTED;
    end
  end

endmodule
