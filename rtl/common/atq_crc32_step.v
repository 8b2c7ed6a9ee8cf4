// ============================================================================
// atq_crc32_step.v : CRC-32 advance over one 128-bit beat
// ============================================================================
`include "atq_defs.vh"

module atq_crc32_step (
    input  wire [ `ATQ_CRC_W-1:0] crc_in,
    input  wire [`ATQ_BEAT_W-1:0] data,
    output wire [ `ATQ_CRC_W-1:0] crc_out
);

  localparam CRC_W = `ATQ_CRC_W;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam IN_W = CRC_W + BEAT_W;

  localparam [CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;

  // Each output bit is the parity of a fixed subset of the inputs. The
  // subsets are found at elaboration by running the bit-serial update on
  // every unit input, and the parity operator then builds a tree about eight
  // gates deep instead of the long chain that the serial form synthesizes to.
  function [CRC_W*IN_W-1:0] masks;
    input integer unused;
    integer              input_index;
    integer              bit_index;
    integer              out_index;
    reg     [ CRC_W-1:0] crc;
    reg     [BEAT_W-1:0] beat;
    reg                  feedback;
    begin
      masks = {CRC_W * IN_W{1'b0}};
      for (input_index = 0; input_index < IN_W; input_index = input_index + 1) begin
        crc  = {CRC_W{1'b0}};
        beat = {BEAT_W{1'b0}};
        if (input_index < CRC_W) begin
          crc[input_index] = 1'b1;
        end else begin
          beat[input_index-CRC_W] = 1'b1;
        end
        for (bit_index = 0; bit_index < BEAT_W; bit_index = bit_index + 1) begin
          feedback = crc[0] ^ beat[bit_index];
          crc      = crc >> 1;
          if (feedback) crc = crc ^ POLY_REFLECTED;
        end
        for (out_index = 0; out_index < CRC_W; out_index = out_index + 1) begin
          masks[out_index*IN_W+input_index] = crc[out_index];
        end
      end
    end
  endfunction

  localparam [CRC_W*IN_W-1:0] MASKS = masks(0);

  wire [IN_W-1:0] inputs = {data, crc_in};

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < CRC_W; out_bit = out_bit + 1) begin : g_bit
      assign crc_out[out_bit] = ^(inputs & MASKS[out_bit*IN_W+:IN_W]);
    end
  endgenerate

endmodule
