// ============================================================================
// atq_csr_chk.sv : APB4 and interrupt checks for atq_csr
// ============================================================================
`include "atq_defs.vh"

module atq_csr_chk #(
    parameter N_PORTS = 16
) (
    input wire                      clk,
    input wire                      rst,
    input wire                      psel,
    input wire                      penable,
    input wire                      pwrite,
    input wire [15:0]               paddr,
    input wire [31:0]               pwdata,
    input wire                      pready,
    input wire                      pslverr,
    input wire [31:0]               prdata,
    input wire                      irq,
    input wire [`ATQ_IRQ_W-1:0]     irq_status,
    input wire [`ATQ_IRQ_W-1:0]     irq_enable,
    input wire                      inj_active,
    input wire [15:0]               inj_count,
    input wire                      cnt_lo,
    input wire [63:0]               cnt_value
);

  localparam COUNTERS = N_PORTS * `ATQ_EV_W;
  localparam INDEX_W  = $clog2(COUNTERS);

  wire access   = psel && penable;
  wire complete = access && pready;

  // --------------------------------------------------------------------------
  // APB4 protocol
  // --------------------------------------------------------------------------
  a_pready_low_in_reset: assert property (@(posedge clk) (rst && $past(rst)) |-> !pready);

  a_pready_only_in_access: assert property (@(posedge clk) disable iff (rst)
    pready |-> access);

  a_pslverr_with_pready: assert property (@(posedge clk) disable iff (rst)
    pslverr |-> pready);

  a_access_completes: assert property (@(posedge clk) disable iff (rst)
    (psel && !penable) |=> !psel || pready);

  a_setup_then_access: assert property (@(posedge clk) disable iff (rst)
    (psel && !penable) |=> !psel || penable);

  a_access_stable: assert property (@(posedge clk) disable iff (rst)
    (psel && !penable) |=> !psel || ($stable(paddr) && $stable(pwrite) && $stable(pwdata)));

  a_prdata_known: assert property (@(posedge clk) disable iff (rst)
    (complete && !pwrite) |-> !$isunknown(prdata));

  // --------------------------------------------------------------------------
  // Interrupt and injection state
  // --------------------------------------------------------------------------
  a_irq_is_enabled_status: assert property (@(posedge clk) disable iff (rst)
    irq == |(irq_status & irq_enable));

  a_inj_needs_count: assert property (@(posedge clk) disable iff (rst)
    inj_active |-> (inj_count != 16'd0));

  // --------------------------------------------------------------------------
  // Counters never move backwards modulo 2^64
  // --------------------------------------------------------------------------
  reg [63:0]        last_value [0:COUNTERS-1];
  reg [63:0]        step;
  reg               step_valid;
  wire [INDEX_W-1:0] index = {paddr[8+:$clog2(N_PORTS)], paddr[7:3]};
  integer           i;

  always @(posedge clk) begin
    step_valid <= 1'b0;
    if (rst) begin
      for (i = 0; i < COUNTERS; i = i + 1) last_value[i] <= 64'd0;
    end else if (complete && !pwrite && cnt_lo) begin
      step            <= cnt_value - last_value[index];
      step_valid      <= 1'b1;
      last_value[index] <= cnt_value;
    end
  end

  a_counter_monotonic: assert property (@(posedge clk) disable iff (rst)
    step_valid |-> !step[63]);

endmodule

bind atq_csr atq_csr_chk #(
    .N_PORTS(N_PORTS)
) u_atq_csr_chk (
    .clk       (clk),
    .rst       (rst),
    .psel      (s_apb_psel),
    .penable   (s_apb_penable),
    .pwrite    (s_apb_pwrite),
    .paddr     (s_apb_paddr),
    .pwdata    (s_apb_pwdata),
    .pready    (s_apb_pready),
    .pslverr   (s_apb_pslverr),
    .prdata    (s_apb_prdata),
    .irq       (irq),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg),
    .inj_active(inj_active_reg),
    .inj_count (inj_count_reg),
    .cnt_lo    (cnt_lo_reg),
    .cnt_value (cnt_value)
);
