// ============================================================================
// atq_rr_arb.v : round-robin arbiter
// ============================================================================
`include "atq_defs.vh"

module atq_rr_arb #(
    parameter WIDTH = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [WIDTH-1:0] req,
    input  wire             advance,
    output reg  [WIDTH-1:0] grant,
    output wire             grant_valid
);

  // Pointer holds a one-hot mask of the first requester with priority
  reg  [  WIDTH-1:0] pointer_reg;
  reg  [  WIDTH-1:0] pointer_next;

  wire [2*WIDTH-1:0] doubled = {req, req};
  wire [2*WIDTH-1:0] doubled_sel = doubled & ~(doubled -{{WIDTH{1'b0}}, pointer_reg});

  always @* begin
    grant = doubled_sel[WIDTH-1:0] | doubled_sel[2*WIDTH-1:WIDTH];
  end

  assign grant_valid = |req;

  always @* begin
    pointer_next = pointer_reg;
    if (advance && grant_valid) begin
      pointer_next = (grant << 1) | (grant >> (WIDTH - 1));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg <= {{(WIDTH - 1) {1'b0}}, 1'b1};
    end else begin
      pointer_reg <= pointer_next;
    end
  end

endmodule
