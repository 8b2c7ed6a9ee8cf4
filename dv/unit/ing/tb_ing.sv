// ============================================================================
// tb_ing.sv : ingress unit testbench, 16-port and 8-port builds
// ============================================================================
`include "atq_defs.vh"

module tb_ing;

  localparam int WATCHDOG = 400000;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic done_wide;
  logic done_small;
  int   errors_wide;
  int   errors_small;
  int   cycle;
  initial cycle = 0;

  // --------------------------------------------------------------------------
  // Two builds side by side
  // --------------------------------------------------------------------------
  ing_env #(
      .N_PORTS   (16),
      .CELL_DEPTH(1024),
      .SEED      (1),
      .NAME      ("ing16")
  ) u_wide (
      .clk   (clk),
      .done  (done_wide),
      .errors(errors_wide)
  );

  ing_env #(
      .N_PORTS   (8),
      .CELL_DEPTH(64),
      .SEED      (2),
      .NAME      ("ing8")
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  // --------------------------------------------------------------------------
  // Verdict and watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (done_wide && done_small) begin
      if (errors_wide + errors_small == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED %0d errors", errors_wide + errors_small);
        $fatal(1);
      end
    end
  end

endmodule
