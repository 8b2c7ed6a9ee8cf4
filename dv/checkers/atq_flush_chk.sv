// ============================================================================
// atq_flush_chk.sv : flush count and restore checks for atq_flush
// ============================================================================
`include "atq_defs.vh"

module atq_flush_chk #(
    parameter N_PORTS = 16,
    parameter COUNT_W = 12,
    parameter POP_W   = 5
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       slot_start,
    input wire [        N_PORTS-1:0] flush_req,
    input wire [        N_PORTS-1:0] flush_active,
    input wire [        N_PORTS-1:0] flush_restore,
    input wire [        N_PORTS-1:0] flush_done,
    input wire [        N_PORTS-1:0] replica_owed,
    input wire [        N_PORTS-1:0] ing_flush_busy,
    input wire [        N_PORTS-1:0] egr_flush_idle,
    input wire [        N_PORTS-1:0] event_now,
    input wire [N_PORTS*COUNT_W-1:0] count,
    input wire [  N_PORTS*POP_W-1:0] pick_pop,
    input wire [  N_PORTS*POP_W-1:0] void_pop,
    input wire [  N_PORTS*POP_W-1:0] twin_pop,
    input wire [      N_PORTS*2-1:0] outlet_pop
);

  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;

  for (genvar e = 0; e < N_PORTS; e++) begin : g_egress
    wire [COUNT_W-1:0] now_count = count[e*COUNT_W+:COUNT_W];
    wire [COUNT_W+1:0] rise = {2'b00, now_count} + {{(COUNT_W + 2 - POP_W) {1'b0}}, pick_pop[e*POP_W+:POP_W]};
    wire [COUNT_W+1:0] fall = {{(COUNT_W + 2 - POP_W) {1'b0}}, void_pop[e*POP_W+:POP_W]} +
                              {{(COUNT_W + 2 - POP_W) {1'b0}}, twin_pop[e*POP_W+:POP_W]} +
                              {{COUNT_W{1'b0}}, outlet_pop[e*2+:2]};
    wire pipe_idle = (pick_pop[e*POP_W+:POP_W] == '0) && (void_pop[e*POP_W+:POP_W] == '0) &&
                     (twin_pop[e*POP_W+:POP_W] == '0) && (outlet_pop[e*2+:2] == '0);

    // ------------------------------------------------------------------------
    // In-flight count
    // ------------------------------------------------------------------------
    a_count_never_negative :
    assert property (@(posedge clk) disable iff (rst) rise >= fall);

    a_count_within_quotas :
    assert property (@(posedge clk) disable iff (rst) now_count <= `ATQ_QUOTA_MAX);

    // ------------------------------------------------------------------------
    // Flush sequence
    // ------------------------------------------------------------------------
    a_restore_conditions :
    assert property (@(posedge clk) disable iff (rst) flush_restore[e] |-> $past(
        flush_active[e] && now_count == '0 && pipe_idle &&
                                 !event_now[e] && !replica_owed[e] && ing_flush_busy == '0 &&
                                 egr_flush_idle[e]
    ));

    a_restore_after_whole_slot :
    assert property (@(posedge clk) disable iff (rst) flush_restore[e] |-> $past(
        flush_active[e], SLOT_CYCLES
    ));

    a_restore_while_active :
    assert property (@(posedge clk) disable iff (rst) flush_restore[e] |-> flush_active[e]);

    a_restore_one_cycle :
    assert property (@(posedge clk) disable iff (rst) flush_restore[e] |=> !flush_restore[e]);

    a_done_after_restore :
    assert property (@(posedge clk) disable iff (rst) flush_done[e] == $past(flush_restore[e]));

    a_active_rises_on_request :
    assert property (@(posedge clk) disable iff (rst) $rose(
        flush_active[e]
    ) |-> $past(
        flush_req[e]
    ));

    a_active_falls_after_restore :
    assert property (@(posedge clk) disable iff (rst) $fell(
        flush_active[e]
    ) |-> $past(
        flush_restore[e]
    ));

    a_request_starts_flush :
    assert property (@(posedge clk) disable iff (rst)
      flush_req[e] && !flush_active[e] |=> flush_active[e]);
  end

endmodule

bind atq_flush atq_flush_chk #(
    .N_PORTS(N_PORTS),
    .COUNT_W(COUNT_W),
    .POP_W  (POP_W)
) u_atq_flush_chk (
    .clk           (clk),
    .rst           (rst),
    .slot_start    (slot_start),
    .flush_req     (flush_req),
    .flush_active  (flush_active),
    .flush_restore (flush_restore),
    .flush_done    (flush_done),
    .replica_owed  (replica_owed),
    .ing_flush_busy(ing_flush_busy),
    .egr_flush_idle(egr_flush_idle),
    .event_now     (event_now),
    .count         (count_reg),
    .pick_pop      (pick_pop_reg),
    .void_pop      (void_pop_reg),
    .twin_pop      (twin_pop_reg),
    .outlet_pop    (outlet_pop_reg)
);
