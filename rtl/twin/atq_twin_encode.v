// ============================================================================
// atq_twin_encode.v : one-hot to index encoder
// ============================================================================
`include "atq_defs.vh"

module atq_twin_encode (
    input  wire [`ATQ_TWIN_RECORDS-1:0] onehot,
    output reg  [      `ATQ_PAIR_W-1:0] index
);

  integer position;

  // Bit b of the index is the OR of the inputs whose position has bit b set
  always @* begin
    index = {`ATQ_PAIR_W{1'b0}};
    for (position = 0; position < `ATQ_TWIN_RECORDS; position = position + 1) begin
      if (onehot[position]) index = index | position[`ATQ_PAIR_W-1:0];
    end
  end

endmodule
