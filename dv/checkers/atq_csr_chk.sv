// ============================================================================
// atq_csr_chk.sv : APB4 and interrupt checks for atq_csr
// ============================================================================
`include "atq_defs.vh"

module atq_csr_chk #(
    parameter N_PORTS = 16
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  rst_last,
    input wire                  psel,
    input wire                  penable,
    input wire                  pwrite,
    input wire [          15:0] paddr,
    input wire [          31:0] pwdata,
    input wire                  pready,
    input wire                  pslverr,
    input wire [          31:0] prdata,
    input wire                  irq,
    input wire [`ATQ_IRQ_W-1:0] irq_status,
    input wire [`ATQ_IRQ_W-1:0] irq_enable,
    input wire                  inj_active,
    input wire [          15:0] inj_count,
    input wire                  cnt_wait,
    input wire                  cnt_valid,
    input wire [          63:0] cnt_value,
    input wire [   N_PORTS-1:0] out_flush,
    input wire [   N_PORTS-1:0] flush_req,
    input wire [   N_PORTS-1:0] flush_done,
    input wire [   N_PORTS-1:0] unid_stat,
    input wire [   N_PORTS-1:0] unid_fail,
    input wire                  wr_unid_stat
);

  localparam COUNTERS = N_PORTS * `ATQ_CNT_PER_PORT;
  localparam INDEX_W = $clog2(COUNTERS);
  localparam J_W = $clog2(`ATQ_CNT_PER_PORT);
  localparam PORT_LSB = $clog2(`ATQ_CNT_STRIDE);

  wire access = psel && penable;
  wire complete = access && pready;

  // --------------------------------------------------------------------------
  // APB4 protocol
  // --------------------------------------------------------------------------
  a_pready_low_in_reset :
  assert property (@(posedge clk) (rst && $past(rst)) |-> !pready);

  a_held_access_completes_first :
  assert property (@(posedge clk) (rst_last && psel) |=> !psel || pready);

  a_pready_only_in_access :
  assert property (@(posedge clk) disable iff (rst) pready |-> access);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> pready);

  a_access_completes :
  assert property (@(posedge clk) disable iff (rst)
    (psel && !penable) |=> !psel || pready || cnt_wait);

  a_counter_read_waits_three :
  assert property (@(posedge clk) disable iff (rst) (psel && $rose(
      cnt_wait
  )) |-> !pready ##1 (!psel || !pready) ##1 (!psel || !pready) ##1 (!psel || pready));

  a_counter_value_in_time :
  assert property (@(posedge clk) disable iff (rst) (psel && $rose(
      cnt_wait
  )) |-> ##2 (!psel || (cnt_wait && cnt_valid)));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst) (psel && !penable) |=> !psel || penable);

  a_access_stable :
  assert property (@(posedge clk) disable iff (rst) (psel && !penable) |=> !psel || ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  )));

  a_prdata_known :
  assert property (@(posedge clk) disable iff (rst) (complete && !pwrite) |-> !$isunknown(prdata));

  // --------------------------------------------------------------------------
  // Interrupt and injection state
  // --------------------------------------------------------------------------
  a_irq_is_enabled_status :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_enable));

  a_inj_needs_count :
  assert property (@(posedge clk) disable iff (rst) inj_active |-> (inj_count != 16'd0));

  // --------------------------------------------------------------------------
  // Counters never move backwards modulo 2^64
  // --------------------------------------------------------------------------
  reg     [       63:0] last_value                                                [0:COUNTERS-1];
  reg     [       63:0] step;
  reg                   step_valid;
  wire    [INDEX_W-1:0] index = {paddr[PORT_LSB+:$clog2(N_PORTS)], paddr[3+:J_W]};
  integer               i;

  always @(posedge clk) begin
    step_valid <= 1'b0;
    if (rst) begin
      for (i = 0; i < COUNTERS; i = i + 1) last_value[i] <= 64'd0;
    end else if (psel && cnt_wait && cnt_valid) begin
      step              <= cnt_value - last_value[index];
      step_valid        <= 1'b1;
      last_value[index] <= cnt_value;
    end
  end

  a_counter_monotonic :
  assert property (@(posedge clk) disable iff (rst) step_valid |-> !step[63]);

  // --------------------------------------------------------------------------
  // Egress flush bits and cells of no identity
  // --------------------------------------------------------------------------
  for (genvar e = 0; e < N_PORTS; e++) begin : g_egress
    a_out_flush_clears_on_done :
    assert property (@(posedge clk) disable iff (rst) $fell(out_flush[e]) |-> $past(flush_done[e]));

    a_out_flush_set_on_request :
    assert property (@(posedge clk) disable iff (rst) flush_req[e] |=> out_flush[e]);

    a_done_only_while_flushing :
    assert property (@(posedge clk) disable iff (rst) flush_done[e] |-> out_flush[e]);

    a_unid_set_wins :
    assert property (@(posedge clk) disable iff (rst) unid_fail[e] |=> unid_stat[e]);

    a_unid_clears_on_write :
    assert property (@(posedge clk) disable iff (rst) $fell(
        unid_stat[e]
    ) |-> $past(
        wr_unid_stat && pwdata[e]
    ));
  end

  a_unid_raises_status :
  assert property (@(posedge clk) disable iff (rst) (|unid_fail) |=> irq_status[`ATQ_IRQ_UNID]);

  a_flush_done_raises_status :
  assert property (@(posedge clk) disable iff (rst)
    (|flush_done) |=> irq_status[`ATQ_IRQ_FLUSH_DONE]);

endmodule

bind atq_csr atq_csr_chk #(
    .N_PORTS(N_PORTS)
) u_atq_csr_chk (
    .clk         (clk),
    .rst         (rst),
    .rst_last    (rst_last),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .paddr       (s_apb_paddr),
    .pwdata      (s_apb_pwdata),
    .pready      (s_apb_pready),
    .pslverr     (s_apb_pslverr),
    .prdata      (s_apb_prdata),
    .irq         (irq),
    .irq_status  (irq_status_reg),
    .irq_enable  (irq_enable_reg),
    .inj_active  (inj_active_reg),
    .inj_count   (inj_count_reg),
    .cnt_wait    (cnt_wait_reg),
    .cnt_valid   (cnt_valid),
    .cnt_value   (cnt_value),
    .out_flush   (out_flush_reg),
    .flush_req   (flush_req),
    .flush_done  (flush_done),
    .unid_stat   (unid_stat_reg),
    .unid_fail   (unid_fail),
    .wr_unid_stat(wr_unid_stat)
);
