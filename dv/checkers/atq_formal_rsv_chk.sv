// ============================================================================
// atq_formal_rsv_chk.sv : credit balance of one egress
// ============================================================================
`include "atq_defs.vh"

module atq_formal_rsv_chk #(
    parameter int N_PORTS = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   flush_active,
    input logic                                   flush_restore,
    input logic [                    N_PORTS-1:0] twin_hit,
    input logic                                   credit_valid,
    input logic [                `ATQ_PORT_W-1:0] credit_src,
    input logic                                   credit_prot,
    input logic [              `ATQ_CREDIT_W-1:0] credit_count,
    input logic [    N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota,
    input logic [                    N_PORTS-1:0] take_hit,
    input logic [       N_PORTS*`ATQ_CLASS_W-1:0] take_class,
    input logic [                    N_PORTS-1:0] take_pair,
    input logic [N_PORTS*2*(`ATQ_CREDIT_W+1)-1:0] credit_live,
    input logic [    N_PORTS*2*`ATQ_CREDIT_W-1:0] applied_reg
);

  localparam int QUOTA_W = `ATQ_CREDIT_W;
  localparam int CREDIT_W = `ATQ_CREDIT_W + 1;
  localparam int CLASS_W = `ATQ_CLASS_W;
  localparam int COUNTERS = 2 * N_PORTS;

  // A variable loop bound keeps Verilator from writing out every counter of
  // every egress instance
  int                  counter_total = COUNTERS;

  // --------------------------------------------------------------------------
  // Credits held by granted cells, rebuilt from takes and returns
  // --------------------------------------------------------------------------
  // Counter c belongs to ingress c/2, group c%2 (0 protected). A pair grant
  // holds two credits. Returns under flush are dropped, and the restore gives
  // every held credit back.
  logic [CREDIT_W-1:0] held_reg                 [COUNTERS];
  logic [ QUOTA_W-1:0] quota_last_reg           [COUNTERS];
  logic [COUNTERS-1:0] cut_reg;
  logic [CREDIT_W-1:0] held_next                [COUNTERS];
  logic [ QUOTA_W-1:0] quota                    [COUNTERS];

  always_comb begin
    for (int c = 0; c < counter_total; c++) begin
      automatic int ingress = c / 2;
      automatic logic prot = (c % 2) == 0;
      automatic
      logic
      take = take_hit[ingress] &&
          ((take_class[ingress*CLASS_W+:CLASS_W] == `ATQ_PROT_CLASS) == prot);
      automatic logic back = credit_valid && (int'(credit_src) == ingress) && (credit_prot == prot);
      automatic
      logic [CREDIT_W-1:0]
      taken = !take ? '0 : (prot && take_pair[ingress]) ? CREDIT_W'(2) : CREDIT_W'(1);
      automatic
      logic [CREDIT_W-1:0]
      returned = flush_active ? '0 :
          (back ? CREDIT_W'(credit_count) : '0) + CREDIT_W'(twin_hit[ingress] && prot);

      quota[c]     = cfg_quota[c*QUOTA_W+:QUOTA_W];
      held_next[c] = flush_restore ? '0 : held_reg[c] + taken - returned;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_reg       <= '{default: '0};
      quota_last_reg <= quota;
      cut_reg        <= '0;
    end else begin
      held_reg       <= held_next;
      quota_last_reg <= quota;
      for (int c = 0; c < counter_total; c++) begin
        cut_reg[c] <= cut_reg[c] || (quota[c] < quota_last_reg[c]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Violations per counter
  // --------------------------------------------------------------------------
  logic [COUNTERS-1:0] balance_bad;
  logic [COUNTERS-1:0] negative_bad;
  logic [COUNTERS-1:0] held_bad;

  always_comb begin
    for (int c = 0; c < counter_total; c++) begin
      automatic logic [CREDIT_W-1:0] credit = credit_live[c*CREDIT_W+:CREDIT_W];
      automatic logic [ QUOTA_W-1:0] applied = applied_reg[c*QUOTA_W+:QUOTA_W];
      balance_bad[c]  = credit != CREDIT_W'({1'b0, applied}) - held_reg[c];
      negative_bad[c] = credit[CREDIT_W-1] && !cut_reg[c];
      held_bad[c]     = !cut_reg[c] && (held_reg[c] > CREDIT_W'(applied));
    end
  end

  function automatic int first_set(logic [COUNTERS-1:0] flags);
    for (int c = 0; c < counter_total; c++) if (flags[c]) return c;
    return -1;
  endfunction

  a_credit_balance :
  assert property (@(posedge clk) disable iff (rst) balance_bad == '0)
  else
    $error(
        "credit counter %0d differs from its quota less the credits held", first_set(balance_bad)
    );

  a_negative_only_after_cut :
  assert property (@(posedge clk) disable iff (rst) negative_bad == '0)
  else $error("credit counter %0d is negative with no quota decrease", first_set(negative_bad));

  a_held_within_quota :
  assert property (@(posedge clk) disable iff (rst) held_bad == '0)
  else $error("credit counter %0d holds more credits than its quota", first_set(held_bad));

endmodule

bind atq_rsv_egress atq_formal_rsv_chk #(
    .N_PORTS(N_PORTS)
) u_atq_formal_rsv_chk (
    .clk          (clk),
    .rst          (rst),
    .flush_active (flush_on),
    .flush_restore(flush_restore_reg),
    .twin_hit     (twin_hit),
    .credit_valid (credit_valid),
    .credit_src   (credit_src),
    .credit_prot  (credit_prot),
    .credit_count (credit_count),
    .cfg_quota    (cfg_quota),
    .take_hit     (take_hit),
    .take_class   (take_class),
    .take_pair    (take_pair),
    .credit_live  (credit_live),
    .applied_reg  (applied_reg)
);
