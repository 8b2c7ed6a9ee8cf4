// ============================================================================
// atq_secded_dec.v : extended Hamming SECDED decoder
// ============================================================================
`include "atq_defs.vh"

module atq_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = (DATA_W <= 1)  ? 2 :
                        (DATA_W <= 4)  ? 3 :
                        (DATA_W <= 11) ? 4 :
                        (DATA_W <= 26) ? 5 :
                        (DATA_W <= 57) ? 6 :
                        (DATA_W <= 120) ? 7 : 8
) (
    input  wire [DATA_W+CHECK_W:0] code,
    output reg  [DATA_W-1:0]       data,
    output reg                     corrected,
    output reg                     uncorrectable
);

  // --------------------------------------------------------------------------
  // Code geometry
  // --------------------------------------------------------------------------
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

  localparam LAST_POS = data_position(DATA_W - 1);

  wire [DATA_W-1:0]  data_in   = code[DATA_W-1:0];
  wire [CHECK_W-1:0] check_in  = code[DATA_W+CHECK_W-1:DATA_W];

  wire [8*DATA_W-1:0] position_table;
  genvar table_index;
  generate
    for (table_index = 0; table_index < DATA_W; table_index = table_index + 1) begin : g_position
      localparam integer POSITION = data_position(table_index);
      assign position_table[table_index*8+:8] = POSITION[7:0];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  reg [CHECK_W-1:0] syndrome;
  reg               parity_error;
  reg               syndrome_is_check;
  integer           bit_index;
  integer           check_index;

  always @* begin
    syndrome = check_in;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      for (check_index = 0; check_index < CHECK_W; check_index = check_index + 1) begin
        if (position_table[bit_index*8+check_index]) begin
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
  integer fix_index;

  always @* begin
    fix_index     = 0;
    data          = data_in;
    corrected     = 1'b0;
    uncorrectable = 1'b0;
    if (parity_error) begin
      if (syndrome_is_check || {{(32 - CHECK_W) {1'b0}}, syndrome} <= LAST_POS) begin
        corrected = 1'b1;
        for (fix_index = 0; fix_index < DATA_W; fix_index = fix_index + 1) begin
          if ({{(32 - CHECK_W) {1'b0}}, syndrome} == {24'd0, position_table[fix_index*8+:8]}) data[fix_index] = ~data_in[fix_index];
        end
      end else begin
        uncorrectable = 1'b1;
      end
    end else if (syndrome != {CHECK_W{1'b0}}) begin
      uncorrectable = 1'b1;
    end
  end

endmodule
