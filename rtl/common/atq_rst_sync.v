// ============================================================================
// atq_rst_sync.v : reset synchronizer with release stretch
// ============================================================================
`include "atq_defs.vh"

module atq_rst_sync #(
    parameter STRETCH = 4,
    parameter COPIES  = 1
) (
    input  wire              clk,
    input  wire              rst_n_in,
    output wire [COPIES-1:0] rst,
    output wire              rst_last
);

  // Assertion is asynchronous so that the switch is held in reset without a
  // running clock. Release is synchronous after the two-flop synchronizer and
  // STRETCH - 2 further cycles.
  reg  [STRETCH-2:0] shift_reg;
  reg                rst_last_reg;
  wire [STRETCH-1:0] chain = {shift_reg, 1'b0};

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      shift_reg    <= {(STRETCH - 1) {1'b1}};
      rst_last_reg <= 1'b0;
    end else begin
      shift_reg    <= chain[STRETCH-2:0];
      rst_last_reg <= chain[STRETCH-1] && !chain[STRETCH-2];
    end
  end

  assign rst_last = rst_last_reg;

  // Last stage
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg rst_reg;

      // Each copy is a register of its own, loaded from the same stage, so
      // that every copy releases on the same edge. Kept, because synthesis
      // would merge equal copies into one register.
      (* keep *) always
        @(posedge clk or negedge rst_n_in) begin
          if (!rst_n_in) begin
            rst_reg <= 1'b1;
          end else begin
            rst_reg <= chain[STRETCH-1];
          end
        end

      assign rst[copy] = rst_reg;
    end
  endgenerate

endmodule
