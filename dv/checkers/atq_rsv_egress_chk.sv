// ============================================================================
// atq_rsv_egress_chk.sv : credit, allowance and lock invariants
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_egress_chk #(
    parameter int N_PORTS = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   flush_active,
    input logic                                   flush_restore,
    input logic [    N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota,
    input logic [                    N_PORTS-1:0] take_hit,
    input logic [       N_PORTS*`ATQ_CLASS_W-1:0] take_class,
    input logic [                    N_PORTS-1:0] take_pair,
    input logic [N_PORTS*2*(`ATQ_CREDIT_W+1)-1:0] credit_live,
    input logic [    N_PORTS*2*`ATQ_CREDIT_W-1:0] applied_reg,
    input logic [                  N_PORTS*7-1:0] allowance_reg,
    input logic [                    N_PORTS-1:0] lock_active_reg,
    input logic [       N_PORTS*`ATQ_CLASS_W-1:0] lock_class_reg
);

  localparam int QUOTA_W = `ATQ_CREDIT_W;
  localparam int CREDIT_W = `ATQ_CREDIT_W + 1;
  localparam int ALLOW_W = 7;
  localparam int CLASS_W = `ATQ_CLASS_W;
  localparam int COUNTERS = 2 * N_PORTS;

  // Loop bounds are variables so that Verilator keeps the loops instead of
  // writing out every counter of every egress instance
  int                         counter_total = COUNTERS;
  int                         port_total = N_PORTS;

  // --------------------------------------------------------------------------
  // Counters as arrays, group 0 protected and group 1 other
  // --------------------------------------------------------------------------
  logic signed [CREDIT_W-1:0] credit                   [COUNTERS];
  logic        [ QUOTA_W-1:0] applied                  [COUNTERS];
  logic        [COUNTERS-1:0] cut;
  logic        [COUNTERS-1:0] taken;
  logic        [COUNTERS-1:0] taken_pair;

  always_comb begin
    for (int c = 0; c < counter_total; c++) begin
      credit[c] = $signed(credit_live[c*CREDIT_W+:CREDIT_W]);
      applied[c] = applied_reg[c*QUOTA_W+:QUOTA_W];
      cut[c] = cfg_quota[c*QUOTA_W+:QUOTA_W] < applied[c];
      taken[c]      = take_hit[c/2] &&
                      ((take_class[(c/2)*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS) == (c % 2 == 1));
      taken_pair[c] = (c % 2 == 0) && take_pair[c/2];
    end
  end

  // Registered copies stand in for $past, which gave a false failure on the
  // quota compare in Verilator 5.052. A take lands one cycle after its pick,
  // so a decrease two cycles back can also leave a counter negative.
  logic signed [CREDIT_W-1:0] credit_last  [COUNTERS];
  logic        [COUNTERS-1:0] cut_last;
  logic        [COUNTERS-1:0] cut_prev;
  logic                       flush_last;
  logic                       restore_last;

  always_ff @(posedge clk) begin
    credit_last  <= credit;
    cut_last     <= cut;
    cut_prev     <= cut_last;
    flush_last   <= flush_active;
    restore_last <= flush_restore;
  end

  // --------------------------------------------------------------------------
  // Violations per counter
  // --------------------------------------------------------------------------
  logic [COUNTERS-1:0] negative_bad;
  logic [COUNTERS-1:0] take_bad;
  logic [COUNTERS-1:0] restore_bad;
  logic [COUNTERS-1:0] quota_bad;
  logic [ N_PORTS-1:0] flush_bad;
  logic [ N_PORTS-1:0] allowance_bad;
  logic [ N_PORTS-1:0] lock_bad;

  always_comb begin
    for (int c = 0; c < counter_total; c++) begin
      negative_bad[c] = (credit[c] < 0) && (credit[c] < credit_last[c]) &&
                        !cut_last[c] && !cut_prev[c];
      take_bad[c] = taken[c] && (credit_last[c] < (taken_pair[c] ? 2 : 1));
      restore_bad[c] = restore_last && (credit[c] != $signed({1'b0, applied[c]}));
      quota_bad[c] = credit[c] > $signed({1'b0, applied[c]});
    end
    for (int i = 0; i < port_total; i++) begin
      flush_bad[i] = take_hit[i] && flush_last;
      allowance_bad[i] = take_hit[i] && (allowance_reg[i*ALLOW_W+:ALLOW_W] == '0);
      lock_bad[i]      = take_hit[i] && (take_class[i*CLASS_W+:CLASS_W] != `ATQ_PROT_CLASS) &&
                         lock_active_reg[i] &&
                         (lock_class_reg[i*CLASS_W+:CLASS_W] != take_class[i*CLASS_W+:CLASS_W]);
    end
  end

  // Counter c belongs to ingress c/2, group c%2
  function automatic int first_set(logic [COUNTERS-1:0] flags);
    for (int c = 0; c < counter_total; c++) if (flags[c]) return c;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_negative_after_cut :
  assert property (@(posedge clk) disable iff (rst) negative_bad == '0)
  else
    $error("credit counter %0d fell below zero without a quota decrease", first_set(negative_bad));

  a_take_positive :
  assert property (@(posedge clk) disable iff (rst) take_bad == '0)
  else $error("counter %0d granted with too few credits", first_set(take_bad));

  a_restore :
  assert property (@(posedge clk) disable iff (rst) restore_bad == '0)
  else $error("counter %0d differs from its quota after the flush restore", first_set(restore_bad));

  a_below_quota :
  assert property (@(posedge clk) disable iff (rst) quota_bad == '0)
  else $error("counter %0d holds more credits than its quota", first_set(quota_bad));

  a_flush_no_take :
  assert property (@(posedge clk) disable iff (rst) flush_bad == '0)
  else $error("ingresses 0x%0h took a credit of an egress under flush", flush_bad);

  a_allowance :
  assert property (@(posedge clk) disable iff (rst) allowance_bad == '0)
  else $error("ingresses 0x%0h granted with no allowance left", allowance_bad);

  a_lock :
  assert property (@(posedge clk) disable iff (rst) lock_bad == '0)
  else $error("ingresses 0x%0h granted a class inside a packet of another class", lock_bad);

endmodule

bind atq_rsv_egress atq_rsv_egress_chk #(
    .N_PORTS(N_PORTS)
) u_atq_rsv_egress_chk (
    .clk            (clk),
    .rst            (rst),
    .flush_active   (flush_on),
    .flush_restore  (flush_restore_reg),
    .cfg_quota      (cfg_quota),
    .take_hit       (take_hit),
    .take_class     (take_class),
    .take_pair      (take_pair),
    .credit_live    (credit_live),
    .applied_reg    (applied_reg),
    .allowance_reg  (allowance_reg),
    .lock_active_reg(lock_active_reg),
    .lock_class_reg (lock_class_reg)
);
