// ============================================================================
// atq_apb_if.sv : APB4 bus with a 16-bit address
// ============================================================================
`timescale 1ns / 1ps
interface atq_apb_if (
    input logic clk,
    input logic rst_n
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  // --------------------------------------------------------------------------
  // Transfer rules
  // --------------------------------------------------------------------------
  property p_access_follows_setup;
    @(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable);
  endproperty

  property p_access_held;
    @(posedge clk) disable iff (!rst_n)
      (psel && penable && !pready) |=> (psel && penable && $stable(
        paddr
    ) && $stable(
        pwrite
    ) && $stable(
        pwdata
    ) && $stable(
        pstrb
    ));
  endproperty

  property p_ready_known;
    @(posedge clk) disable iff (!rst_n) (psel && penable) |-> !$isunknown(
        pready
    );
  endproperty

  a_access_follows_setup :
  assert property (p_access_follows_setup)
  else $error("APB setup phase not followed by access phase");

  a_access_held :
  assert property (p_access_held)
  else $error("APB access phase changed before pready");

  a_ready_known :
  assert property (p_ready_known)
  else $error("APB pready unknown in access phase");

endinterface
