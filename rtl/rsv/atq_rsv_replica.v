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
    input  wire [    N_PORTS-1:0] pair_pending,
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

  // A pair grant reaches its count one cycle late, from the registered
  // grant, because the live grant ends the pick path too late for the count
  // update. Every reader adds the pending grant, so each count reads as if
  // the grant had been applied in its own cycle.
  genvar e;
  generate
    for (e = 0; e < N_PORTS; e = e + 1) begin : g_egress
      wire [REPLICA_W-1:0] count = replicas_reg[e*REPLICA_W+:REPLICA_W];
      wire                 add = pair_add[e];
      wire                 pending = pair_pending[e];
      wire                 take = replica_valid && (replica_egress == e);

      // Count with the pending grant
      wire                 count_zero = count == {REPLICA_W{1'b0}};
      wire                 count_one = count == {{(REPLICA_W - 1) {1'b0}}, 1'b1};
      wire                 owed_one = (count_one && !pending) || (count_zero && pending);

      assign replica_owed[e] = !count_zero || pending;

      // Owed after this cycle, with the live pair grant at the end
      assign owed_next[e]    = add || (replica_owed[e] && !owed_one) || (owed_one && !take);
      assign wanted[e]       = replica_owed[e] && table_room[e];

      // Pending grant in, replica pick out
      wire [REPLICA_W-1:0] count_up = count + 1'b1;
      wire [REPLICA_W-1:0] count_down = count - 1'b1;
      wire                 step_up = pending && !take;
      wire                 step_down = take && !pending;

      assign replicas_next[e*REPLICA_W+:REPLICA_W] =
          step_up ? count_up : step_down ? count_down : count;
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
