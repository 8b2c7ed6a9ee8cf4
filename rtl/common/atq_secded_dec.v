// ============================================================================
// atq_secded_dec.v : extended Hamming SECDED decoder
// ============================================================================
`include "atq_defs.vh"

module atq_secded_dec #(
    parameter DATA_W = 64,
    parameter CHECK_W = (DATA_W <= 1)  ? 2 :
                        (DATA_W <= 4)  ? 3 :
                        (DATA_W <= 11) ? 4 :
                        (DATA_W <= 26) ? 5 :
                        (DATA_W <= 57) ? 6 :
                        (DATA_W <= 120) ? 7 : 8
) (
    input  wire [DATA_W+CHECK_W:0] code,
    output reg  [      DATA_W-1:0] data,
    output reg                     corrected,
    output reg                     uncorrectable
);

  // --------------------------------------------------------------------------
  // Code geometry
  // --------------------------------------------------------------------------
  // Hamming positions of the data bits, eight bits each, skipping powers
  // of two
  function [8*DATA_W-1:0] position_list;
    input integer count;
    integer       index;
    reg     [7:0] position;
    begin
      position_list = {8 * DATA_W{1'b0}};
      position      = 8'd2;
      for (index = 0; index < count; index = index + 1) begin
        position = position + 8'd1;
        if ((position & (position - 8'd1)) == 8'd0) position = position + 8'd1;
        position_list[index*8+:8] = position;
      end
    end
  endfunction

  // The table is a parameter so that the loops below fold to fixed parity
  // trees when elaborated, rather than a test of every bit in simulation.
  localparam [8*DATA_W-1:0] POSITION_TABLE = position_list(DATA_W);
  localparam [7:0] LAST_POS = POSITION_TABLE[8*DATA_W-1-:8];

  wire    [ DATA_W-1:0] data_in = code[DATA_W-1:0];
  wire    [CHECK_W-1:0] check_in = code[DATA_W+CHECK_W-1:DATA_W];

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  reg     [CHECK_W-1:0] syndrome;
  reg                   parity_error;
  reg                   syndrome_is_check;
  integer               bit_index;
  integer               check_index;

  always @* begin
    syndrome = check_in;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      for (check_index = 0; check_index < CHECK_W; check_index = check_index + 1) begin
        if (POSITION_TABLE[bit_index*8+check_index]) begin
          syndrome[check_index] = syndrome[check_index] ^ data_in[bit_index];
        end
      end
    end
    parity_error      = ^code;
    syndrome_is_check = (syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}};
  end

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  // The syndrome names the Hamming position of a single flipped bit
  wire    [(1<<CHECK_W)-1:0] position_hit = {{((1 << CHECK_W) - 1) {1'b0}}, 1'b1} << syndrome;
  reg     [      DATA_W-1:0] flip;
  integer                    fix_index;

  always @* begin
    for (fix_index = 0; fix_index < DATA_W; fix_index = fix_index + 1) begin
      flip[fix_index] = position_hit[POSITION_TABLE[fix_index*8+:CHECK_W]];
    end
  end

  always @* begin
    data          = data_in;
    corrected     = 1'b0;
    uncorrectable = 1'b0;
    if (parity_error) begin
      if (syndrome_is_check || {{(32 - CHECK_W) {1'b0}}, syndrome} <= {24'd0, LAST_POS}) begin
        corrected = 1'b1;
        data      = data_in ^ flip;
      end else begin
        uncorrectable = 1'b1;
      end
    end else if (syndrome != {CHECK_W{1'b0}}) begin
      uncorrectable = 1'b1;
    end
  end

endmodule
