// ============================================================================
// tb_rsv.sv : reservation scheduler against the reference model
// ============================================================================
`include "atq_defs.vh"

module tb_rsv;

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed = 1;
  int          cycle = 0;
  logic        done_16;
  logic        done_8;
  int          errors_16;
  int          errors_8;

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
  end

  // --------------------------------------------------------------------------
  // Both builds in turn, because the model holds one scheduler
  // --------------------------------------------------------------------------
  rsv_env #(
      .N_PORTS(16)
  ) u_env_16 (
      .clk   (clk),
      .seed  (seed),
      .start (1'b1),
      .done  (done_16),
      .errors(errors_16)
  );

  rsv_env #(
      .N_PORTS(8)
  ) u_env_8 (
      .clk   (clk),
      .seed  (seed + 1000),
      .start (done_16),
      .done  (done_8),
      .errors(errors_8)
  );

  // --------------------------------------------------------------------------
  // Watchdog and verdict
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  initial begin
    @(posedge clk);
    wait (done_16 === 1'b1 && done_8 === 1'b1);
    if (errors_16 + errors_8 == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED seed %0d: %0d errors at 16 ports, %0d at 8 ports", seed, errors_16,
               errors_8);
      $fatal(1);
    end
  end

endmodule
