// ============================================================================
// atq_rsv_egress_chk.sv : credit, allowance and lock invariants
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_egress_chk #(
    parameter int N_PORTS = 16
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                pair_mode,
    input logic                                flush_active,
    input logic                                flush_restore,
    input logic [N_PORTS*2*`ATQ_CREDIT_W-1:0]  cfg_quota,
    input logic [N_PORTS-1:0]                  grant_hit,
    input logic [N_PORTS*`ATQ_CLASS_W-1:0]     grant_class,
    input logic [N_PORTS*2*(`ATQ_CREDIT_W+1)-1:0] credit_reg,
    input logic [N_PORTS*2*`ATQ_CREDIT_W-1:0]  applied_reg,
    input logic [N_PORTS*7-1:0]                allowance_reg,
    input logic [N_PORTS-1:0]                  lock_active_reg,
    input logic [N_PORTS*`ATQ_CLASS_W-1:0]     lock_class_reg
);

  localparam int QUOTA_W  = `ATQ_CREDIT_W;
  localparam int CREDIT_W = `ATQ_CREDIT_W + 1;
  localparam int ALLOW_W  = 7;
  localparam int CLASS_W  = `ATQ_CLASS_W;

  for (genvar i = 0; i < N_PORTS; i++) begin : g_ingress
    wire [CLASS_W-1:0] grant_cls = grant_class[i*CLASS_W+:CLASS_W];
    wire               grant_grp = grant_cls != `ATQ_PROT_CLASS;

    a_flush_no_take :
    assert property (@(posedge clk) disable iff (rst) grant_hit[i] |-> !flush_active)
    else $error("ingress %0d took a credit of an egress under flush", i);

    // ------------------------------------------------------------------------
    // Credit counters, group 0 protected and group 1 other
    // ------------------------------------------------------------------------
    for (genvar g = 0; g < 2; g++) begin : g_group
      localparam int C = i * 2 + g;

      wire signed [CREDIT_W-1:0] credit  = $signed(credit_reg[C*CREDIT_W+:CREDIT_W]);
      wire        [QUOTA_W-1:0]  applied = applied_reg[C*QUOTA_W+:QUOTA_W];
      wire        [QUOTA_W-1:0]  quota   = cfg_quota[C*QUOTA_W+:QUOTA_W];
      wire                       cut     = quota < applied;

      // Registered copies stand in for $past, which gave a false failure on
      // the quota compare in Verilator 5.052.
      logic signed [CREDIT_W-1:0] credit_last;
      logic                       cut_last;
      always_ff @(posedge clk) begin
        credit_last <= credit;
        cut_last    <= cut;
      end

      a_negative_after_cut :
      assert property (@(posedge clk) disable iff (rst)
          (credit < 0) && (credit < credit_last) |-> cut_last)
      else $error("credit of ingress %0d group %0d fell to %0d without a quota decrease",
                  i, g, credit);

      // A pair grant takes two protected credits
      a_take_positive :
      assert property (@(posedge clk) disable iff (rst)
          grant_hit[i] && (grant_grp == g[0]) |-> credit >= ((g == 0 && pair_mode) ? 2 : 1))
      else $error("ingress %0d group %0d granted with credit %0d", i, g, credit);

      a_restore :
      assert property (@(posedge clk) disable iff (rst)
          flush_restore |=> credit == $signed({1'b0, applied}))
      else $error("credit of ingress %0d group %0d is %0d after the flush restore, quota %0d",
                  i, g, credit, applied);

      a_below_quota :
      assert property (@(posedge clk) disable iff (rst)
          credit <= $signed({1'b0, applied}))
      else $error("credit of ingress %0d group %0d is %0d, above its quota %0d",
                  i, g, credit, applied);
    end

    // ------------------------------------------------------------------------
    // Allowance and in-progress lock
    // ------------------------------------------------------------------------
    a_allowance :
    assert property (@(posedge clk) disable iff (rst)
        grant_hit[i] |-> allowance_reg[i*ALLOW_W+:ALLOW_W] != '0)
    else $error("ingress %0d granted with no allowance left", i);

    a_lock :
    assert property (@(posedge clk) disable iff (rst)
        grant_hit[i] && grant_grp |->
        !lock_active_reg[i] || (lock_class_reg[i*CLASS_W+:CLASS_W] == grant_cls))
    else $error("ingress %0d granted class %0d inside a packet of class %0d",
                i, grant_cls, lock_class_reg[i*CLASS_W+:CLASS_W]);
  end

endmodule

bind atq_rsv_egress atq_rsv_egress_chk #(
    .N_PORTS(N_PORTS)
) u_atq_rsv_egress_chk (
    .clk            (clk),
    .rst            (rst),
    .pair_mode      (pair_mode),
    .flush_active   (flush_active),
    .flush_restore  (flush_restore),
    .cfg_quota      (cfg_quota),
    .grant_hit      (grant_hit),
    .grant_class    (grant_class),
    .credit_reg     (credit_reg),
    .applied_reg    (applied_reg),
    .allowance_reg  (allowance_reg),
    .lock_active_reg(lock_active_reg),
    .lock_class_reg (lock_class_reg)
);
