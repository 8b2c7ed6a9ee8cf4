// ============================================================================
// atq_twin_ingress.v : the twin records of one ingress
// ============================================================================
`include "atq_defs.vh"

module atq_twin_ingress #(
    parameter N_PORTS = 16,
    parameter STAGES  = 4
) (
    input wire                        clk,
    input wire                        rst,
    input wire [`ATQ_SLOT_CYCLES-1:0] phase,

    // Requests of atq_dc
    output wire                     free_valid,
    output wire [  `ATQ_PAIR_W-1:0] free_pair,
    input  wire                     take_valid,
    input  wire [  `ATQ_PORT_W-1:0] take_dest,
    input  wire [   `ATQ_SEQ_W-1:0] take_seq,
    input  wire [              1:0] sent_valid,
    input  wire [2*`ATQ_PAIR_W-1:0] sent_pair,
    input  wire [              1:0] sent_second,
    input  wire                     cancel_valid,
    input  wire [  `ATQ_PAIR_W-1:0] cancel_pair,
    input  wire [  `ATQ_PAIR_W-1:0] query_pair,
    output wire                     query_passed,
    output wire                     query_failed,

    // Plane events for the records of this ingress, plane 0 in the low half
    input wire [2*STAGES*`ATQ_TWIN_RECORDS-1:0] move_hit,
    input wire [       2*`ATQ_TWIN_RECORDS-1:0] drop_hit,

    // Outlet verdicts, link L = plane * N_PORTS + egress
    input  wire [2*N_PORTS*`ATQ_TWIN_RECORDS-1:0] outlet_hit,
    input  wire [                  2*N_PORTS-1:0] outlet_good,
    input  wire [                  2*N_PORTS-1:0] outlet_header,
    input  wire [                  8*N_PORTS-1:0] outlet_nibble,
    output wire [                  2*N_PORTS-1:0] outlet_matched,
    output wire [                  2*N_PORTS-1:0] outlet_elim,
    output wire [                  2*N_PORTS-1:0] outlet_sole,

    input wire timer_tick,

    // Credit return
    output reg                   credit_valid,
    output reg [`ATQ_PORT_W-1:0] credit_dest,
    output reg                   credit_lag,

    // Views for the element lookups, plane 0 in the low half
    output wire [2*`ATQ_TWIN_RECORDS*(`ATQ_ROLE_W+`ATQ_POS_W)-1:0] view,
    output wire [                           `ATQ_TWIN_RECORDS-1:0] busy
);

  // Kept as a Verilator module of its own
  /* verilator no_inline_module */

  localparam RECORDS = `ATQ_TWIN_RECORDS;
  localparam LINKS = 2 * N_PORTS;
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam VIEW_W = `ATQ_ROLE_W + `ATQ_POS_W;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  wire [       RECORDS-1:0] owed;
  wire [       RECORDS-1:0] owed_lag;
  wire [       RECORDS-1:0] passed;
  wire [       RECORDS-1:0] failed;
  wire [       RECORDS-1:0] credit_pick;
  wire [RECORDS*PORT_W-1:0] egress;
  wire [       RECORDS-1:0] match       [0:1];
  wire [       RECORDS-1:0] elim        [0:1];
  wire [       RECORDS-1:0] sole        [0:1];

  genvar index;
  genvar link;
  genvar stage;
  generate
    for (index = 0; index < RECORDS; index = index + 1) begin : g_record
      wire [   LINKS-1:0] hit;
      wire [2*STAGES-1:0] move_stage;
      wire [2*VIEW_W-1:0] record_view;
      wire [         1:0] record_match;
      wire [         1:0] record_elim;
      wire [         1:0] record_sole;
      wire [         1:0] sent_here;

      // A record has at most one copy reported per cycle
      assign sent_here[0] = sent_valid[0] && sent_pair[0+:PAIR_W] == index;
      assign sent_here[1] = sent_valid[1] && sent_pair[PAIR_W+:PAIR_W] == index;

      for (link = 0; link < LINKS; link = link + 1) begin : g_link
        assign hit[link] = outlet_hit[link*RECORDS+index];
      end
      for (stage = 0; stage < 2 * STAGES; stage = stage + 1) begin : g_stage
        assign move_stage[stage] = move_hit[stage*RECORDS+index];
      end

      atq_twin_record #(
          .N_PORTS(N_PORTS),
          .STAGES (STAGES)
      ) u_record (
          .clk          (clk),
          .rst          (rst),
          .phase        (phase),
          .take         (take_valid && free_pair == index),
          .take_dest    (take_dest),
          .take_seq     (take_seq),
          .sent         (|sent_here),
          .sent_plane   (sent_here[1]),
          .sent_second  (sent_here[1] ? sent_second[1] : sent_second[0]),
          .cancel       (cancel_valid && cancel_pair == index),
          .move_stage   (move_stage),
          .drop         ({drop_hit[RECORDS+index], drop_hit[index]}),
          .outlet_hit   (hit),
          .outlet_good  (outlet_good),
          .outlet_header(outlet_header),
          .outlet_nibble(outlet_nibble),
          .timer_tick   (timer_tick),
          .credit_take  (credit_pick[index]),
          .busy         (busy[index]),
          .egress       (egress[index*PORT_W+:PORT_W]),
          .owed         (owed[index]),
          .owed_lag     (owed_lag[index]),
          .view         (record_view),
          .first_passed (passed[index]),
          .first_failed (failed[index]),
          .match        (record_match),
          .elim         (record_elim),
          .sole         (record_sole)
      );

      assign view[index*VIEW_W+:VIEW_W]           = record_view[0+:VIEW_W];
      assign view[(RECORDS+index)*VIEW_W+:VIEW_W] = record_view[VIEW_W+:VIEW_W];
      assign match[0][index]                      = record_match[0];
      assign match[1][index]                      = record_match[1];
      assign elim[0][index]                       = record_elim[0];
      assign elim[1][index]                       = record_elim[1];
      assign sole[0][index]                       = record_sole[0];
      assign sole[1][index]                       = record_sole[1];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Free record and queries
  // --------------------------------------------------------------------------
  wire [RECORDS-1:0] free = ~busy;
  wire [RECORDS-1:0] free_first = free & (~free + 1'b1);

  atq_twin_encode u_free_encode (
      .onehot(free_first),
      .index (free_pair)
  );

  assign free_valid   = |free;
  assign query_passed = passed[query_pair];
  assign query_failed = failed[query_pair];

  // --------------------------------------------------------------------------
  // Credit return, lowest owed record first
  // --------------------------------------------------------------------------
  wire [PAIR_W-1:0] credit_index;

  assign credit_pick = owed & (~owed + 1'b1);

  atq_twin_encode u_credit_encode (
      .onehot(credit_pick),
      .index (credit_index)
  );

  always @(posedge clk) begin
    if (rst) begin
      credit_valid <= 1'b0;
      credit_dest  <= {PORT_W{1'b0}};
      credit_lag   <= 1'b0;
    end else begin
      credit_valid <= |owed;
      credit_dest  <= egress[credit_index*PORT_W+:PORT_W];
      credit_lag   <= owed_lag[credit_index];
    end
  end

  // --------------------------------------------------------------------------
  // Outlet answers of this ingress's records
  // --------------------------------------------------------------------------
  // Only a busy record of the outlet's egress can answer for a cell there.
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_outlet
      localparam PLANE = link / N_PORTS;
      localparam [31:0] PORT_VALUE = link % N_PORTS;
      localparam [PORT_W-1:0] PORT = PORT_VALUE[PORT_W-1:0];
      wire [RECORDS-1:0] here;

      for (index = 0; index < RECORDS; index = index + 1) begin : g_here
        assign here[index] = busy[index] && egress[index*PORT_W+:PORT_W] == PORT;
      end

      wire [RECORDS-1:0] named = outlet_hit[link*RECORDS+:RECORDS] & here;

      assign outlet_matched[link] = |(named & match[PLANE]);
      assign outlet_elim[link]    = |(named & elim[PLANE]);
      assign outlet_sole[link]    = |(named & sole[PLANE]);
    end
  endgenerate

endmodule
