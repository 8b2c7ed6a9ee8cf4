// ============================================================================
// atq_axis_if.sv : one 128-bit AXI4-Stream port
// ============================================================================
`timescale 1ns / 1ps
interface atq_axis_if (
    input logic clk,
    input logic rst_n
);

  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic [ 15:0] tkeep;
  logic         tlast;
  logic [  7:0] tuser;

  // --------------------------------------------------------------------------
  // Stall rules
  // --------------------------------------------------------------------------
  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) (tvalid && !tready) |=> tvalid;
  endproperty

  property p_beat_held;
    @(posedge clk) disable iff (!rst_n) (tvalid && !tready) |=> ($stable(
        tdata
    ) && $stable(
        tkeep
    ) && $stable(
        tlast
    ) && $stable(
        tuser
    ));
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else $error("AXI4-Stream tvalid dropped while stalled");

  a_beat_held :
  assert property (p_beat_held)
  else $error("AXI4-Stream beat changed while stalled");

endinterface
