// ============================================================================
// atq_secded_enc.v : extended Hamming SECDED encoder
// ============================================================================
`include "atq_defs.vh"

module atq_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = (DATA_W <= 1)  ? 2 :
                        (DATA_W <= 4)  ? 3 :
                        (DATA_W <= 11) ? 4 :
                        (DATA_W <= 26) ? 5 :
                        (DATA_W <= 57) ? 6 :
                        (DATA_W <= 120) ? 7 : 8
) (
    input  wire [DATA_W-1:0]            data,
    output wire [DATA_W+CHECK_W:0]      code
);

  // --------------------------------------------------------------------------
  // Code geometry
  // --------------------------------------------------------------------------
  // Hamming position of data bit index, skipping powers of two
  function integer data_position;
    input integer index;
    integer position;
    integer count;
    begin
      count    = -1;
      position = 2;
      while (count < index) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) count = count + 1;
      end
      data_position = position;
    end
  endfunction

  wire [8*DATA_W-1:0] position_table;
  genvar table_index;
  generate
    for (table_index = 0; table_index < DATA_W; table_index = table_index + 1) begin : g_position
      localparam integer POSITION = data_position(table_index);
      assign position_table[table_index*8+:8] = POSITION[7:0];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Check bits and overall parity
  // --------------------------------------------------------------------------
  reg [CHECK_W-1:0] check;
  reg               parity;
  integer           bit_index;
  integer           check_index;

  always @* begin
    check = {CHECK_W{1'b0}};
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      for (check_index = 0; check_index < CHECK_W; check_index = check_index + 1) begin
        if (position_table[bit_index*8+check_index]) begin
          check[check_index] = check[check_index] ^ data[bit_index];
        end
      end
    end
    parity = (^data) ^ (^check);
  end

  assign code = {parity, check, data};

endmodule
