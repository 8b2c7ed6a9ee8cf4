// ============================================================================
// atq_top_chk.sv : reset and event-ownership checks
// ============================================================================
`include "atq_defs.vh"

module atq_top_chk #(
    parameter N_PORTS = 16
) (
    input wire                         clk,
    input wire                         rst,
    input wire [          N_PORTS-1:0] s_axis_tready,
    input wire [          N_PORTS-1:0] m_axis_tvalid,
    input wire                         s_apb_pready,
    input wire                         irq,
    input wire [N_PORTS*`ATQ_EV_W-1:0] ing_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0] dc_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0] pmon_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0] rsq_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0] rasm_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0] egs_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0] twin_ev,
    input wire [          N_PORTS-1:0] flush_active,
    input wire [          N_PORTS-1:0] flush_restore,
    input wire [          N_PORTS-1:0] out_flush
);

  // --------------------------------------------------------------------------
  // Counter bit owners
  // --------------------------------------------------------------------------
  localparam EVW = `ATQ_EV_W;
  localparam [EVW-1:0] ING_BITS = 40'h04_8000_7FFF;
  localparam [EVW-1:0] DC_BITS = 40'h0A_0000_8000;
  localparam [EVW-1:0] EGS_BITS = 40'h00_001F_0000;
  localparam [EVW-1:0] RSQ_BITS = 40'h10_19E0_0000;
  localparam [EVW-1:0] RASM_BITS = 40'h20_0600_0000;
  localparam [EVW-1:0] PMON_BITS = 40'h00_6000_0000;
  localparam [EVW-1:0] TWIN_BITS = 40'h01_0000_0000;

  reg     foreign_bit;
  integer p;

  always @* begin
    foreign_bit = 1'b0;
    for (p = 0; p < N_PORTS; p = p + 1) begin
      if (|(ing_ev[p*EVW+:EVW] & ~ING_BITS)) foreign_bit = 1'b1;
      if (|(dc_ev[p*EVW+:EVW] & ~DC_BITS)) foreign_bit = 1'b1;
      if (|(egs_ev[p*EVW+:EVW] & ~EGS_BITS)) foreign_bit = 1'b1;
      if (|(rsq_ev[p*EVW+:EVW] & ~RSQ_BITS)) foreign_bit = 1'b1;
      if (|(rasm_ev[p*EVW+:EVW] & ~RASM_BITS)) foreign_bit = 1'b1;
      if (|(pmon_ev[p*EVW+:EVW] & ~PMON_BITS)) foreign_bit = 1'b1;
      if (|(twin_ev[p*EVW+:EVW] & ~TWIN_BITS)) foreign_bit = 1'b1;
    end
  end

  a_event_owner :
  assert property (@(posedge clk) disable iff (rst) !foreign_bit);

  // --------------------------------------------------------------------------
  // Nothing accepted or sent in reset
  // --------------------------------------------------------------------------
  // The first reset cycle is skipped because flops take their reset value only
  // at its closing edge. $past has no defined value at the first clock edge
  // of a simulation, so that edge is skipped as well.
  bit past_valid = 1'b0;

  always @(posedge clk) past_valid <= 1'b1;

  a_tready_low_in_reset :
  assert property (@(posedge clk) (past_valid && rst && $past(rst)) |-> (s_axis_tready == '0));

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) (past_valid && rst && $past(rst)) |-> (m_axis_tvalid == '0));

  a_pready_low_in_reset :
  assert property (@(posedge clk) (past_valid && rst && $past(rst)) |-> !s_apb_pready);

  a_irq_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(irq));

  // --------------------------------------------------------------------------
  // Egress flush against its register bit
  // --------------------------------------------------------------------------
  // OUT_FLUSH is set in the cycle that flush_active rises and clears one
  // cycle after flush_active falls, with flush_done.
  a_active_within_out_flush :
  assert property (@(posedge clk) disable iff (rst) (flush_active & ~out_flush) == '0);

  a_restore_while_active :
  assert property (@(posedge clk) disable iff (rst) (flush_restore & ~flush_active) == '0);

endmodule

bind atq_top atq_top_chk #(
    .N_PORTS(N_PORTS)
) u_atq_top_chk (
    .clk          (clk),
    .rst          (rst[RST_SLOT]),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .s_apb_pready (s_apb_pready),
    .irq          (irq),
    .ing_ev       (ing_ev),
    .dc_ev        (dc_ev),
    .pmon_ev      (pmon_ev),
    .rsq_ev       (rsq_ev),
    .rasm_ev      (rasm_ev),
    .egs_ev       (egs_ev),
    .twin_ev      (twin_ev),
    .flush_active (flush_active),
    .flush_restore(flush_restore),
    .out_flush    (u_csr.out_flush_reg)
);
