// ============================================================================
// atq_dc_crc.v : CRC-32 over a data span and zero beats
// ============================================================================
`include "atq_defs.vh"

module atq_dc_crc #(
    parameter                  DATA_W = 128,
    parameter                  ZERO_W = 0,
    parameter [`ATQ_CRC_W-1:0] INIT   = {`ATQ_CRC_W{1'b0}}
) (
    input  wire [    DATA_W-1:0] data,
    output wire [`ATQ_CRC_W-1:0] crc
);

  localparam CRC_W = `ATQ_CRC_W;
  localparam SPAN_W = DATA_W + ZERO_W;

  localparam [CRC_W-1:0] POLY_REFLECTED = 32'hEDB88320;

  // --------------------------------------------------------------------------
  // Parity masks
  // --------------------------------------------------------------------------
  // The update is linear, so the whole span folds into one parity tree per
  // output bit. A chain of per-beat steps would put five trees in series on
  // the header path.
  function [CRC_W-1:0] zero_steps;
    input [CRC_W-1:0] start;
    input integer steps;
    integer step;
    begin
      zero_steps = start;
      for (step = 0; step < steps; step = step + 1) begin
        zero_steps = (zero_steps >> 1) ^ (zero_steps[0] ? POLY_REFLECTED : {CRC_W{1'b0}});
      end
    end
  endfunction

  // A data bit at position k loads the polynomial and is then carried
  // through the rest of the span. The columns are built from the last bit
  // back so that elaboration stays within the constant-evaluation step limit
  // of the slang front end.
  function [CRC_W*DATA_W-1:0] masks;
    input integer unused;
    reg     [CRC_W-1:0] column;
    integer             data_bit;
    integer             out_bit;
    begin
      column = zero_steps(POLY_REFLECTED, ZERO_W);
      for (data_bit = DATA_W - 1; data_bit >= 0; data_bit = data_bit - 1) begin
        for (out_bit = 0; out_bit < CRC_W; out_bit = out_bit + 1) begin
          masks[out_bit*DATA_W+data_bit] = column[out_bit];
        end
        column = zero_steps(column, 1);
      end
    end
  endfunction

  localparam [CRC_W*DATA_W-1:0] MASKS = masks(0);
  localparam [CRC_W-1:0] INIT_TERM = zero_steps(INIT, SPAN_W);

  // --------------------------------------------------------------------------
  // Parity trees
  // --------------------------------------------------------------------------
  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < CRC_W; out_bit = out_bit + 1) begin : g_bit
      assign crc[out_bit] = INIT_TERM[out_bit] ^ (^(data & MASKS[out_bit*DATA_W+:DATA_W]));
    end
  endgenerate

endmodule
