// ============================================================================
// atq_top_chk.sv : reset and event-ownership checks
// ============================================================================
`include "atq_defs.vh"

module atq_top_chk #(
    parameter N_PORTS = 16
) (
    input wire                            clk,
    input wire                            rst,
    input wire [N_PORTS-1:0]              s_axis_tready,
    input wire [N_PORTS-1:0]              m_axis_tvalid,
    input wire                            s_apb_pready,
    input wire                            irq,
    input wire [N_PORTS*`ATQ_EV_W-1:0]    ing_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0]    dc_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0]    pmon_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0]    rsq_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0]    rasm_ev,
    input wire [N_PORTS*`ATQ_EV_W-1:0]    egs_ev
);

  // --------------------------------------------------------------------------
  // Counter bit owners
  // --------------------------------------------------------------------------
  localparam [31:0] ING_BITS  = 32'h8000_7FFF;
  localparam [31:0] DC_BITS   = 32'h0000_8000;
  localparam [31:0] EGS_BITS  = 32'h001F_0000;
  localparam [31:0] RSQ_BITS  = 32'h19E0_0000;
  localparam [31:0] RASM_BITS = 32'h0600_0000;
  localparam [31:0] PMON_BITS = 32'h6000_0000;

  reg foreign_bit;
  integer p;

  always @* begin
    foreign_bit = 1'b0;
    for (p = 0; p < N_PORTS; p = p + 1) begin
      if (|(ing_ev[p*32+:32] & ~ING_BITS)) foreign_bit = 1'b1;
      if (|(dc_ev[p*32+:32] & ~DC_BITS)) foreign_bit = 1'b1;
      if (|(egs_ev[p*32+:32] & ~EGS_BITS)) foreign_bit = 1'b1;
      if (|(rsq_ev[p*32+:32] & ~RSQ_BITS)) foreign_bit = 1'b1;
      if (|(rasm_ev[p*32+:32] & ~RASM_BITS)) foreign_bit = 1'b1;
      if (|(pmon_ev[p*32+:32] & ~PMON_BITS)) foreign_bit = 1'b1;
    end
  end

  a_event_owner: assert property (@(posedge clk) disable iff (rst) !foreign_bit);

  // --------------------------------------------------------------------------
  // Nothing accepted or sent in reset
  // --------------------------------------------------------------------------
  // The first reset cycle is skipped because flops take their reset value only
  // at its closing edge.
  a_tready_low_in_reset: assert property (@(posedge clk) (rst && $past(rst)) |-> (s_axis_tready == '0));

  a_tvalid_low_in_reset: assert property (@(posedge clk) (rst && $past(rst)) |-> (m_axis_tvalid == '0));

  a_pready_low_in_reset: assert property (@(posedge clk) (rst && $past(rst)) |-> !s_apb_pready);

  a_irq_known: assert property (@(posedge clk) disable iff (rst) !$isunknown(irq));

endmodule

bind atq_top atq_top_chk #(
    .N_PORTS(N_PORTS)
) u_atq_top_chk (
    .clk          (clk),
    .rst          (rst),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .s_apb_pready (s_apb_pready),
    .irq          (irq),
    .ing_ev       (ing_ev),
    .dc_ev        (dc_ev),
    .pmon_ev      (pmon_ev),
    .rsq_ev       (rsq_ev),
    .rasm_ev      (rasm_ev),
    .egs_ev       (egs_ev)
);
