// ============================================================================
// atq_rst_sync.v : reset synchronizer with release stretch
// ============================================================================
`include "atq_defs.vh"

module atq_rst_sync #(
    parameter STRETCH = 4
) (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst,
    output wire rst_last
);

  // Assertion is asynchronous so that the switch is held in reset without a
  // running clock. Release is synchronous after the two-flop synchronizer and
  // STRETCH - 2 further cycles.
  reg [STRETCH-1:0] shift_reg;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      shift_reg <= {STRETCH{1'b1}};
    end else begin
      shift_reg <= {shift_reg[STRETCH-2:0], 1'b0};
    end
  end

  assign rst      = shift_reg[STRETCH-1];
  assign rst_last = shift_reg[STRETCH-1] && !shift_reg[STRETCH-2];

endmodule
