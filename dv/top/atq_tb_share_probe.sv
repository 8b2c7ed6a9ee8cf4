// ============================================================================
// atq_tb_share_probe.sv : hot-egress credit and queue probe
// ============================================================================
// The probe runs only with +share_probe. It watches egress 0 and the first
// four ingresses while the measurement window is open, and reports when the
// window closes.
module atq_tb_share_probe #(
    parameter N_PORTS = 16
) (
    input wire                                   clk,
    input wire                                   slot_start,
    input wire [N_PORTS*2*(`ATQ_CREDIT_W+1)-1:0] credit,
    input wire [                  N_PORTS*7-1:0] allowance,
    input wire [                    N_PORTS-1:0] lock_active,
    input wire [                    N_PORTS-1:0] demand,
    input wire [                    N_PORTS-1:0] take_hit,
    input wire [       N_PORTS*`ATQ_CLASS_W-1:0] take_class,
    input wire [       N_PORTS*`ATQ_CLASSES-1:0] voq_pending,
    input wire [       N_PORTS*`ATQ_CLASSES-1:0] ctx_pkt,
    input wire                                   allowance_reload
);
  import atq_tb_pkg::*;

  localparam SENDERS = 4;
  localparam CREDIT_W = `ATQ_CREDIT_W + 1;

  bit     enabled;
  bit     was_open;
  longint slots;
  longint cycles_open;
  longint reloads;
  longint no_credit   [SENDERS];
  longint locked      [SENDERS];
  longint spent       [SENDERS];
  longint no_demand   [SENDERS];
  longint no_pending  [SENDERS];
  longint credit_sum  [SENDERS];
  longint grants      [SENDERS] [4];
  longint queue_empty [SENDERS] [4];

  // Credit trace, one line per trace period of the window
  localparam TRACE_SLOTS = 192;
  longint trace_slots;
  longint trace_sum   [SENDERS];
  int     trace_min   [SENDERS];

  initial enabled = $test$plusargs("share_probe");

  always @(posedge clk) begin
    if (enabled && window_open) begin
      cycles_open++;
      for (int i = 0; i < SENDERS; i++) begin
        for (int c = 1; c < 4; c++) if (!ctx_pkt[c*N_PORTS+i]) queue_empty[i][c]++;
        if (take_hit[i]) grants[i][take_class[i*`ATQ_CLASS_W+:`ATQ_CLASS_W]]++;
      end
      if (slot_start) begin
        slots++;
        if (allowance_reload) reloads++;
        for (int i = 0; i < SENDERS; i++) begin
          automatic logic [CREDIT_W-1:0] other;
          other = credit[(i*2+1)*CREDIT_W+:CREDIT_W];
          credit_sum[i] += other[CREDIT_W-1] ? 0 : longint'(other);
          if (other[CREDIT_W-1] || other == 0) no_credit[i]++;
          if (lock_active[i]) locked[i]++;
          if (allowance[i*7+:7] == 0) spent[i]++;
          if (!demand[i]) no_demand[i]++;
          if (voq_pending[i*`ATQ_CLASSES+:`ATQ_CLASSES] == 0) no_pending[i]++;
          trace_sum[i] += longint'($signed(other));
          if (trace_slots == 0 || int'($signed(other)) < trace_min[i])
            trace_min[i] = int'($signed(other));
        end
        trace_slots++;
        if (trace_slots == TRACE_SLOTS) begin
          $display(
              "share_probe: slot %0d other credit mean %.1f %.1f %.1f %.1f, minimum %0d %0d %0d %0d",
              slots, real'(trace_sum[0]) / TRACE_SLOTS, real'(trace_sum[1]) / TRACE_SLOTS,
              real'(trace_sum[2]) / TRACE_SLOTS, real'(trace_sum[3]) / TRACE_SLOTS, trace_min[0],
              trace_min[1], trace_min[2], trace_min[3]);
          trace_slots = 0;
          for (int i = 0; i < SENDERS; i++) trace_sum[i] = 0;
        end
      end
    end
    if (enabled && was_open && !window_open) begin
      $display("share_probe: %0d slots, %0d allowance reloads", slots, reloads);
      for (int i = 0; i < SENDERS; i++) begin
        $display(
            "share_probe: ingress %0d slots without other credit %.3f, locked %.3f, allowance spent %.3f, no demand %.3f, no pending VOQ %.3f, mean other credit %.1f",
            i, real'(no_credit[i]) / slots, real'(locked[i]) / slots, real'(spent[i]) / slots,
            real'(no_demand[i]) / slots, real'(no_pending[i]) / slots,
            real'(credit_sum[i]) / slots);
        $display(
            "share_probe: ingress %0d grants by class %0d %0d %0d %0d, egress queue empty class 1 %.3f, class 2 %.3f, class 3 %.3f",
            i, grants[i][0], grants[i][1], grants[i][2], grants[i][3],
            real'(queue_empty[i][1]) / cycles_open, real'(queue_empty[i][2]) / cycles_open,
            real'(queue_empty[i][3]) / cycles_open);
      end
    end
    was_open <= window_open;
  end
endmodule

bind atq_top atq_tb_share_probe #(
    .N_PORTS(N_PORTS)
) u_tb_share_probe (
    .clk             (clk),
    .slot_start      (slot_start),
    .credit          (u_rsv.g_egress[0].u_egress.credit_live),
    .allowance       (u_rsv.g_egress[0].u_egress.allowance_reg),
    .lock_active     (u_rsv.g_egress[0].u_egress.lock_active_reg),
    .demand          (u_rsv.g_egress[0].u_egress.demand),
    .take_hit        (u_rsv.g_egress[0].u_egress.take_hit),
    .take_class      (u_rsv.g_egress[0].u_egress.take_class),
    .voq_pending     (u_rsv.g_egress[0].u_egress.voq_pending),
    .ctx_pkt         (g_egress[0].u_egs.ctx_pkt),
    .allowance_reload(u_rsv.g_egress[0].u_egress.allowance_reload)
);
