// ============================================================================
// atq_tb_latency.sv : latency step probe for the netlist build
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

// The step probe of the RTL build reads internal nets of the scheduler,
// ingress and egress by hierarchical name, which a netlist does not keep.
// This module takes its place with the same ports and records no steps.
module atq_tb_latency #(
    parameter int N = 16
) (
    input logic                      clk,
    input logic [             N-1:0] s_axis_tvalid,
    input logic [             N-1:0] s_axis_tready,
    input logic [             N-1:0] s_axis_tlast,
    input logic [N*`ATQ_TUSER_W-1:0] s_axis_tuser,
    input logic [             N-1:0] m_axis_tvalid,
    input logic [             N-1:0] m_axis_tready,
    input logic [             N-1:0] m_axis_tlast,
    input logic [N*`ATQ_TUSER_W-1:0] m_axis_tuser
);

  function automatic void report();
    $display("LATENCY_SPLIT not recorded in the netlist build");
  endfunction

endmodule
