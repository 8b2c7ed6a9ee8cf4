// ============================================================================
// atq_secded_enc.v : extended Hamming SECDED encoder
// ============================================================================
`include "atq_defs.vh"

module atq_secded_enc #(
    parameter DATA_W = 64,
    parameter CHECK_W = (DATA_W <= 1)  ? 2 :
                        (DATA_W <= 4)  ? 3 :
                        (DATA_W <= 11) ? 4 :
                        (DATA_W <= 26) ? 5 :
                        (DATA_W <= 57) ? 6 :
                        (DATA_W <= 120) ? 7 : 8
) (
    input  wire [      DATA_W-1:0] data,
    output wire [DATA_W+CHECK_W:0] code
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

  // --------------------------------------------------------------------------
  // Check bits and overall parity
  // --------------------------------------------------------------------------
  reg     [CHECK_W-1:0] check;
  reg                   parity;
  integer               bit_index;
  integer               check_index;

  always @* begin
    check = {CHECK_W{1'b0}};
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      for (check_index = 0; check_index < CHECK_W; check_index = check_index + 1) begin
        if (POSITION_TABLE[bit_index*8+check_index]) begin
          check[check_index] = check[check_index] ^ data[bit_index];
        end
      end
    end
    parity = (^data) ^ (^check);
  end

  assign code = {parity, check, data};

endmodule
