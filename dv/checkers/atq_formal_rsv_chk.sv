// ============================================================================
// atq_formal_rsv_chk.sv : credit balance of one egress
// ============================================================================
`include "atq_defs.vh"

module atq_formal_rsv_chk #(
    parameter int N_PORTS = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   pair_mode,
    input logic                                   flush_active,
    input logic                                   flush_restore,
    input logic [N_PORTS-1:0]                     twin_hit,
    input logic                                   credit_valid,
    input logic [`ATQ_PORT_W-1:0]                 credit_src,
    input logic                                   credit_prot,
    input logic [`ATQ_CREDIT_W-1:0]               credit_count,
    input logic [N_PORTS*2*`ATQ_CREDIT_W-1:0]     cfg_quota,
    input logic [N_PORTS-1:0]                     grant_hit,
    input logic [N_PORTS*`ATQ_CLASS_W-1:0]        grant_class,
    input logic [N_PORTS*2*(`ATQ_CREDIT_W+1)-1:0] credit_reg,
    input logic [N_PORTS*2*`ATQ_CREDIT_W-1:0]     applied_reg
);

  localparam int QUOTA_W  = `ATQ_CREDIT_W;
  localparam int CREDIT_W = `ATQ_CREDIT_W + 1;
  localparam int CLASS_W  = `ATQ_CLASS_W;

  for (genvar i = 0; i < N_PORTS; i++) begin : g_ingress
    for (genvar g = 0; g < 2; g++) begin : g_group
      localparam int C = i * 2 + g;

      wire [CREDIT_W-1:0] credit  = credit_reg[C*CREDIT_W+:CREDIT_W];
      wire [QUOTA_W-1:0]  applied = applied_reg[C*QUOTA_W+:QUOTA_W];
      wire [QUOTA_W-1:0]  quota   = cfg_quota[C*QUOTA_W+:QUOTA_W];
      wire                take    = grant_hit[i] &&
          ((grant_class[i*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS) == (g == 1));
      wire                back    = credit_valid && (int'(credit_src) == i) &&
          (credit_prot == (g == 0));
      wire                twin    = twin_hit[i] && (g == 0);

      // A pair grant holds two credits. Returns under flush are dropped, and
      // the restore gives every held credit back.
      wire [CREDIT_W-1:0] taken    = !take ? '0 : (g == 0 && pair_mode) ? CREDIT_W'(2) : CREDIT_W'(1);
      wire [CREDIT_W-1:0] returned = flush_active ? '0 :
          (back ? CREDIT_W'(credit_count) : '0) + CREDIT_W'(twin);

      // Credits held by granted cells, rebuilt from grants and returns
      logic [CREDIT_W-1:0] held_reg;
      logic [QUOTA_W-1:0]  quota_last_reg;
      logic                cut_reg;

      always_ff @(posedge clk) begin
        if (rst) begin
          held_reg       <= '0;
          quota_last_reg <= quota;
          cut_reg        <= 1'b0;
        end else begin
          held_reg       <= flush_restore ? '0 : held_reg + taken - returned;
          quota_last_reg <= quota;
          cut_reg        <= cut_reg || (quota < quota_last_reg);
        end
      end

      a_credit_balance :
      assert property (@(posedge clk) disable iff (rst)
          credit == CREDIT_W'({1'b0, applied}) - held_reg)
      else $error("credit of ingress %0d group %0d is %0d, quota %0d less %0d held",
                  i, g, credit, applied, held_reg);

      a_negative_only_after_cut :
      assert property (@(posedge clk) disable iff (rst)
          credit[CREDIT_W-1] |-> cut_reg)
      else $error("credit of ingress %0d group %0d is negative with no quota decrease", i, g);

      a_held_within_quota :
      assert property (@(posedge clk) disable iff (rst)
          !cut_reg |-> held_reg <= CREDIT_W'(applied))
      else $error("ingress %0d group %0d holds %0d credits over its quota %0d",
                  i, g, held_reg, applied);
    end
  end

endmodule

bind atq_rsv_egress atq_formal_rsv_chk #(
    .N_PORTS(N_PORTS)
) u_atq_formal_rsv_chk (
    .clk         (clk),
    .rst          (rst),
    .pair_mode    (pair_mode),
    .flush_active (flush_active),
    .flush_restore(flush_restore),
    .twin_hit     (twin_hit),
    .credit_valid(credit_valid),
    .credit_src  (credit_src),
    .credit_prot (credit_prot),
    .credit_count(credit_count),
    .cfg_quota   (cfg_quota),
    .grant_hit   (grant_hit),
    .grant_class (grant_class),
    .credit_reg  (credit_reg),
    .applied_reg (applied_reg)
);
