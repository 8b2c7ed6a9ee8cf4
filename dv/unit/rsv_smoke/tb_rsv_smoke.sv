// ============================================================================
// tb_rsv_smoke.sv : reservation scheduler smoke test
// ============================================================================
`include "atq_defs.vh"

module tb_rsv_smoke;

  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_4;
  logic done_16;
  int   errors_4;
  int   errors_16;
  int   cycle = 0;

  // --------------------------------------------------------------------------
  // Four ports with directed cases, sixteen ports with random traffic
  // --------------------------------------------------------------------------
  rsv_smoke_env #(
      .N_PORTS (4),
      .DIRECTED(1'b1),
      .CYCLES  (20000),
      .SEED    (32'h1357_9bdf)
  ) u_env_4 (
      .clk   (clk),
      .done  (done_4),
      .errors(errors_4)
  );

  rsv_smoke_env #(
      .N_PORTS (16),
      .DIRECTED(1'b0),
      .CYCLES  (20000),
      .SEED    (32'h2468_ace1)
  ) u_env_16 (
      .clk   (clk),
      .done  (done_16),
      .errors(errors_16)
  );

  // --------------------------------------------------------------------------
  // Verdict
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
    wait (done_4 === 1'b1 && done_16 === 1'b1);
    if (errors_4 + errors_16 == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED %0d errors", errors_4 + errors_16);
      $fatal(1);
    end
  end

endmodule
