// ============================================================================
// tb_plane_smoke.sv : plane delivery and order testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_plane_smoke;

  localparam int WATCHDOG = 100000;
  localparam int RESET_AT = 1203;

  // --------------------------------------------------------------------------
  // Clock, reset and slot
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  logic [`ATQ_PHASE_W-1:0] slot_phase;
  logic                    slot_start;
  logic [ `ATQ_SLOT_W-1:0] slot_count;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // One plane per build size
  // --------------------------------------------------------------------------
  logic [6:0] done;
  int         errors[7];

  plane_smoke_env #(
      .N_PORTS(16),
      .CELLS  (200),
      .SEED   (32'h1234_5678),
      .AGING  (8'd16)
  ) u_env16 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[0]),
      .errors    (errors[0])
  );

  plane_smoke_env #(
      .N_PORTS(8),
      .CELLS  (300),
      .SEED   (32'h0bad_cafe),
      .AGING  (8'd4)
  ) u_env8 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[1]),
      .errors    (errors[1])
  );

  plane_smoke_env #(
      .N_PORTS(4),
      .CELLS  (400),
      .SEED   (32'h5eed_0004),
      .AGING  (8'd1)
  ) u_env4 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[2]),
      .errors    (errors[2])
  );

  se_stress_env #(
      .CELLS(400),
      .SEED (32'h2468_ace1),
      .AGING(8'd3)
  ) u_element_aging3 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[3]),
      .errors    (errors[3])
  );

  se_stress_env #(
      .CELLS(400),
      .SEED (32'h1357_9bdf),
      .AGING(8'd1)
  ) u_element_aging1 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[4]),
      .errors    (errors[4])
  );

  twin_pair_env #(
      .N_PORTS(4),
      .CELLS  (600),
      .SEED   (32'h7a11_0004),
      .AGING  (8'd4),
      .LAG    (3'd1)
  ) u_pairs4 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[5]),
      .errors    (errors[5])
  );

  twin_pair_env #(
      .N_PORTS(8),
      .CELLS  (800),
      .SEED   (32'h7a11_0008),
      .AGING  (8'd8),
      .LAG    (3'd2)
  ) u_pairs8 (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .done      (done[6]),
      .errors    (errors[6])
  );

  // Reset once more in mid-traffic; every driver sends in the first cycle
  // after it when it has credit.
  initial begin
    repeat (8) @(posedge clk);
    rst <= 1'b0;
    repeat (RESET_AT) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    wait (&done);
    if (errors.sum() != 0) begin
      $display("TEST FAILED %0d errors", errors.sum());
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
