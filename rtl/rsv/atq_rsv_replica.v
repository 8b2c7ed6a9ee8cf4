// ============================================================================
// atq_rsv_replica.v : replica counts and replica pick of one ingress
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_replica #(
    parameter N_PORTS = 16
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   replica_en,
    input  wire [    N_PORTS-1:0] table_room,
    input  wire [    N_PORTS-1:0] pair_add,
    output wire                   replica_valid,
    output reg  [`ATQ_PORT_W-1:0] replica_egress,
    output wire [    N_PORTS-1:0] replica_owed,
    output wire [    N_PORTS-1:0] owed_next
);

  function integer log2;
    input integer value;
    integer rest;
    begin
      log2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) log2 = log2 + 1;
    end
  endfunction

  localparam RING_W = log2(N_PORTS);
  localparam PORT_W = `ATQ_PORT_W;
  localparam REPLICA_W = `ATQ_CREDIT_W;

  localparam [N_PORTS-1:0] ONE = 1;

  // --------------------------------------------------------------------------
  // Replica pointer and counts per egress
  // --------------------------------------------------------------------------
  reg  [           RING_W-1:0] pointer_reg;
  reg  [           RING_W-1:0] pointer_next;
  reg  [N_PORTS*REPLICA_W-1:0] replicas_reg;
  wire [N_PORTS*REPLICA_W-1:0] replicas_next;
  wire [          N_PORTS-1:0] wanted;

  genvar e;
  generate
    for (e = 0; e < N_PORTS; e = e + 1) begin : g_egress
      wire [REPLICA_W-1:0] count = replicas_reg[e*REPLICA_W+:REPLICA_W];
      wire                 add = pair_add[e];
      wire                 take = replica_valid && (replica_egress == e);

      // Both sums are formed ahead of the late pair grant, which only selects
      wire [REPLICA_W-1:0] count_kept = count - {{(REPLICA_W - 1) {1'b0}}, take};
      wire [REPLICA_W-1:0] count_added = count_kept + 1'b1;

      assign replica_owed[e] = count != {REPLICA_W{1'b0}};

      // Owed after this cycle, with the late pair grant and pick at the end
      wire count_one = count == {{(REPLICA_W - 1) {1'b0}}, 1'b1};
      assign owed_next[e] = add || (replica_owed[e] && !count_one) || (count_one && !take);
      assign wanted[e] = replica_owed[e] && table_room[e];
      assign replicas_next[e*REPLICA_W+:REPLICA_W] =
          ({REPLICA_W{add}} & count_added) | ({REPLICA_W{!add}} & count_kept);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // First wanted egress from the pointer
  // --------------------------------------------------------------------------
  // Egresses at or after the pointer come first, then the wrap
  wire [N_PORTS-1:0] from_pointer = wanted & ~((ONE << pointer_reg) - ONE);
  wire [N_PORTS-1:0] search = (|from_pointer) ? from_pointer : wanted;
  wire [N_PORTS-1:0] first_onehot = search & (~search + ONE);

  always @* begin : encode
    integer bit_idx;

    replica_egress = {PORT_W{1'b0}};
    for (bit_idx = 0; bit_idx < N_PORTS; bit_idx = bit_idx + 1) begin
      replica_egress = replica_egress | ({PORT_W{first_onehot[bit_idx]}} & bit_idx[PORT_W-1:0]);
    end
  end

  assign replica_valid = replica_en && (|wanted);

  always @* begin
    pointer_next = pointer_reg;
    if (replica_valid) begin
      pointer_next = replica_egress[RING_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg  <= {RING_W{1'b0}};
      replicas_reg <= {N_PORTS * REPLICA_W{1'b0}};
    end else begin
      pointer_reg  <= pointer_next;
      replicas_reg <= replicas_next;
    end
  end

endmodule
