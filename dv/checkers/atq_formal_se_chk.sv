// ============================================================================
// atq_formal_se_chk.sv : switch-element queue order and arrival checks
// ============================================================================
`include "atq_defs.vh"

module atq_formal_se_chk (
    input logic                           clk,
    input logic                           rst,
    input logic                           slot_start,
    input logic                           s0_valid,
    input logic                           s1_valid,
    input logic [3:0]                     q0_place_valid,
    input logic [3:0]                     q1_place_valid,
    input logic [3:0]                     q0_route,
    input logic [3:0]                     q1_route,
    input logic [15:0]                    q0_older,
    input logic [15:0]                    q1_older,
    input logic [4*`ATQ_AGE_W-1:0]        q0_count,
    input logic [4*`ATQ_AGE_W-1:0]        q1_count,
    input logic [1:0]                     q0_offer_valid,
    input logic [1:0]                     q1_offer_valid,
    input logic [3:0]                     q0_offer_place,
    input logic [3:0]                     q1_offer_place
);

  localparam int PLACES = `ATQ_SE_QUEUE_DEPTH;
  localparam int AGE_W  = `ATQ_AGE_W;

  wire [1:0][PLACES-1:0]        valid       = {q1_place_valid, q0_place_valid};
  wire [1:0][PLACES-1:0]        route       = {q1_route, q0_route};
  wire [1:0][PLACES*PLACES-1:0] older       = {q1_older, q0_older};
  wire [1:0][PLACES*AGE_W-1:0]  count       = {q1_count, q0_count};
  wire [1:0][1:0]               offer_valid = {q1_offer_valid, q0_offer_valid};
  wire [1:0][3:0]               offer_place = {q1_offer_place, q0_offer_place};
  wire [1:0]                    arrival     = {s1_valid, s0_valid} & {2{slot_start}};

  // --------------------------------------------------------------------------
  // Arrival order and contention counters
  // --------------------------------------------------------------------------
  // The older matrix must stay a strict total order over the valid places,
  // and only the offered cell of an output may hold a nonzero counter.
  function automatic logic order_ok(logic [PLACES-1:0] held, logic [PLACES*PLACES-1:0] ahead);
    order_ok = 1'b1;
    for (int a = 0; a < PLACES; a++) begin
      for (int b = 0; b < PLACES; b++) begin
        if (held[a] && held[b] && a != b && ahead[a*PLACES+b] == ahead[b*PLACES+a])
          order_ok = 1'b0;
        for (int c = 0; c < PLACES; c++) begin
          if (held[a] && held[b] && held[c] && ahead[a*PLACES+b] && ahead[b*PLACES+c] &&
              !ahead[a*PLACES+c])
            order_ok = 1'b0;
        end
      end
      if (held[a] && ahead[a*PLACES+a]) order_ok = 1'b0;
    end
  endfunction

  function automatic logic counts_ok(logic [PLACES-1:0] held, logic [PLACES-1:0] out,
                                     logic [PLACES*AGE_W-1:0] counter, logic [1:0] offered,
                                     logic [3:0] at);
    counts_ok = 1'b1;
    for (int p = 0; p < PLACES; p++) begin
      if (held[p] && !(offered[out[p]] && int'(at[out[p]*2+:2]) == p) &&
          counter[p*AGE_W+:AGE_W] != '0)
        counts_ok = 1'b0;
    end
  endfunction

  for (genvar queue = 0; queue < 2; queue++) begin : g_queue
    a_arrival_has_place :
    assert property (@(posedge clk) disable iff (rst)
        arrival[queue] |-> valid[queue] != {PLACES{1'b1}})
    else $error("queue %0d took a header with every place in use", queue);

    a_age_order :
    assert property (@(posedge clk) disable iff (rst) order_ok(valid[queue], older[queue]))
    else $error("queue %0d arrival order is not a total order", queue);

    a_count_on_offer_only :
    assert property (@(posedge clk) disable iff (rst)
        counts_ok(valid[queue], route[queue], count[queue], offer_valid[queue], offer_place[queue]))
    else $error("queue %0d holds a contention count on a cell that is not offered", queue);
  end

endmodule

bind atq_se atq_formal_se_chk u_formal_se_chk (
    .clk           (clk),
    .rst           (rst),
    .slot_start    (slot_start),
    .s0_valid      (s0_valid),
    .s1_valid      (s1_valid),
    .q0_place_valid(u_queue0.valid_reg),
    .q1_place_valid(u_queue1.valid_reg),
    .q0_route      (u_queue0.route_reg),
    .q1_route      (u_queue1.route_reg),
    .q0_older      (u_queue0.older_reg),
    .q1_older      (u_queue1.older_reg),
    .q0_count      (u_queue0.count_reg),
    .q1_count      (u_queue1.count_reg),
    .q0_offer_valid(u_queue0.oldest_valid),
    .q1_offer_valid(u_queue1.oldest_valid),
    .q0_offer_place(u_queue0.oldest_place),
    .q1_offer_place(u_queue1.oldest_place)
);
