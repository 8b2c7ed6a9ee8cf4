// ============================================================================
// atq_rsv_pick.v : class and VOQ pick of one ingress
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_pick #(
    parameter N_PORTS = 16
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  pick_en,
    input  wire [ `ATQ_VOQS-1:0] voq_pending,
    input  wire [ `ATQ_VOQS-1:0] voq_eligible,
    input  wire [           4:0] cfg_depth,
    input  wire [          15:0] cfg_class_wt,
    output wire                  grant_valid,
    output wire [`ATQ_VOQ_W-1:0] grant_voq,
    output wire [ `ATQ_VOQS-1:0] grant_onehot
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
  localparam WINDOW_W = RING_W + 1;
  localparam DEPTH_W = 5;
  localparam WEIGHT_W = 4;
  localparam CLASSES = `ATQ_CLASSES;
  localparam CLASS_W = `ATQ_CLASS_W;
  localparam CLASS_VOQ = `ATQ_MAX_PORTS;
  localparam PORT_W = `ATQ_PORT_W;

  // --------------------------------------------------------------------------
  // WRR and VOQ pointers
  // --------------------------------------------------------------------------
  reg [         CLASS_W-1:0] class_ptr_reg;
  reg [         CLASS_W-1:0] class_ptr_next;
  reg [CLASSES*WEIGHT_W-1:0] class_count_reg;
  reg [CLASSES*WEIGHT_W-1:0] class_count_next;
  reg [  CLASSES*RING_W-1:0] voq_ptr_reg;
  reg [  CLASSES*RING_W-1:0] voq_ptr_next;

  // --------------------------------------------------------------------------
  // Search depth
  // --------------------------------------------------------------------------
  // A local copy keeps the register file out of the window compare. The depth
  // changes only while the scheduler is disabled, so the extra cycle is never
  // seen.
  reg [         DEPTH_W-1:0] depth_reg;

  always @(posedge clk) begin
    depth_reg <= cfg_depth;
  end

  // --------------------------------------------------------------------------
  // Search per class
  // --------------------------------------------------------------------------
  // The window counts the candidates ahead of every position in pointer order
  // with a prefix tree. The first eligible VOQ is searched beside it in egress
  // order, from the pointer and then from egress 0, so no adder follows the
  // search.
  localparam LEVELS = RING_W;

  wire [        CLASSES-1:0] class_found;
  wire [ CLASSES*RING_W-1:0] class_egress;
  wire [CLASSES*N_PORTS-1:0] class_onehot;

  genvar class_gen;
  genvar slot;
  genvar level;
  generate
    for (class_gen = 0; class_gen < CLASSES; class_gen = class_gen + 1) begin : g_class
      wire [                     RING_W-1:0] pointer = voq_ptr_reg[class_gen*RING_W+:RING_W];
      wire [                    N_PORTS-1:0] pending = voq_pending[class_gen*CLASS_VOQ+:N_PORTS];
      wire [                    N_PORTS-1:0] eligible = voq_eligible[class_gen*CLASS_VOQ+:N_PORTS];

      // Pointer order
      wire [                  2*N_PORTS-1:0] pending_twice = {pending, pending} >> pointer;
      wire [                  2*N_PORTS-1:0] eligible_twice = {eligible, eligible} >> pointer;
      wire [                    N_PORTS-1:0] ring_pending = pending_twice[N_PORTS-1:0];
      wire [                    N_PORTS-1:0] ring_eligible = eligible_twice[N_PORTS-1:0];

      // Candidates up to and including each position, one level per power of
      // two, level l at bits [l*N_PORTS*WINDOW_W +: N_PORTS*WINDOW_W]
      wire [(LEVELS+1)*N_PORTS*WINDOW_W-1:0] upto;

      for (slot = 0; slot < N_PORTS; slot = slot + 1) begin : g_leaf
        assign upto[slot*WINDOW_W+:WINDOW_W] = {{RING_W{1'b0}}, ring_pending[slot]};
      end

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        for (slot = 0; slot < N_PORTS; slot = slot + 1) begin : g_node
          localparam HERE = (level * N_PORTS + slot) * WINDOW_W;
          localparam NEXT = HERE + N_PORTS * WINDOW_W;
          localparam BACK = HERE - (1 << level) * WINDOW_W;

          if (slot >= (1 << level)) begin : g_add
            assign upto[NEXT+:WINDOW_W] = upto[HERE+:WINDOW_W] + upto[BACK+:WINDOW_W];
          end else begin : g_pass
            assign upto[NEXT+:WINDOW_W] = upto[HERE+:WINDOW_W];
          end
        end
      end

      // Positions with fewer than d candidates ahead
      wire [N_PORTS-1:0] in_window;

      assign in_window[0] = depth_reg != {DEPTH_W{1'b0}};
      for (slot = 1; slot < N_PORTS; slot = slot + 1) begin : g_window
        localparam AHEAD = (LEVELS * N_PORTS + slot - 1) * WINDOW_W;

        assign in_window[slot] =
            {{(DEPTH_W + 1 - WINDOW_W) {1'b0}}, upto[AHEAD+:WINDOW_W]} < {1'b0, depth_reg};
      end

      // First eligible VOQ in egress order from the pointer
      wire [N_PORTS-1:0] from_pointer = eligible & ({N_PORTS{1'b1}} << pointer);
      wire [N_PORTS-1:0] search = (|from_pointer) ? from_pointer : eligible;
      wire [N_PORTS-1:0] first = search & ~(search - 1'b1);
      reg  [ RING_W-1:0] first_egress;

      always @* begin : encode
        integer bit_idx;

        first_egress = {RING_W{1'b0}};
        for (bit_idx = 0; bit_idx < N_PORTS; bit_idx = bit_idx + 1) begin
          first_egress = first_egress | ({RING_W{first[bit_idx]}} & bit_idx[RING_W-1:0]);
        end
      end

      // The upper halves of the rotation and the total count are not needed
      wire unused_rotation = &{
        1'b0,
        pending_twice[2*N_PORTS-1:N_PORTS],
        eligible_twice[2*N_PORTS-1:N_PORTS],
        upto[(LEVELS*N_PORTS+N_PORTS-1)*WINDOW_W+:WINDOW_W]
      };

      assign class_found[class_gen]                   = |(ring_eligible & in_window);
      assign class_egress[class_gen*RING_W+:RING_W]   = first_egress;
      assign class_onehot[class_gen*N_PORTS+:N_PORTS] = first;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Class choice
  // --------------------------------------------------------------------------
  // The first class from p among the ready classes, and among the found
  // classes for a reload, are both searched before the reload is known. The
  // choice is kept one-hot, because it selects every grant output.
  reg  [CLASSES-1:0] class_ready;
  reg  [CLASSES-1:0] ready_first;
  reg  [CLASSES-1:0] found_first;
  reg  [CLASS_W-1:0] class_try;
  reg                ready_taken;
  reg                found_taken;

  wire               any_found = |class_found;
  wire               counts_reload = !(|class_ready) && any_found;
  wire [CLASSES-1:0] class_select = counts_reload ? found_first : ready_first;

  always @* begin : class_choice
    integer class_idx;
    integer order_idx;

    for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
      class_ready[class_idx] = class_found[class_idx] &&
          (class_count_reg[class_idx*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
    end

    // Order p, p+1, p+2, p+3
    ready_first = {CLASSES{1'b0}};
    found_first = {CLASSES{1'b0}};
    ready_taken = 1'b0;
    found_taken = 1'b0;
    for (order_idx = 0; order_idx < CLASSES; order_idx = order_idx + 1) begin
      class_try = class_ptr_reg + order_idx[CLASS_W-1:0];
      if (!ready_taken && class_ready[class_try]) begin
        ready_first[class_try] = 1'b1;
        ready_taken            = 1'b1;
      end
      if (!found_taken && class_found[class_try]) begin
        found_first[class_try] = 1'b1;
        found_taken            = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  reg [`ATQ_VOQ_W-1:0] voq_chosen;
  reg [ `ATQ_VOQS-1:0] onehot_chosen;

  always @* begin : grant_select
    integer class_idx;

    voq_chosen    = {`ATQ_VOQ_W{1'b0}};
    onehot_chosen = {`ATQ_VOQS{1'b0}};
    for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
      voq_chosen = voq_chosen | ({`ATQ_VOQ_W{class_select[class_idx]}} & {
          class_idx[CLASS_W-1:0],
          {(PORT_W - RING_W) {1'b0}},
          class_egress[class_idx*RING_W+:RING_W]
      });
      onehot_chosen[class_idx*CLASS_VOQ+:N_PORTS] =
          {N_PORTS{class_select[class_idx]}} & class_onehot[class_idx*N_PORTS+:N_PORTS];
    end
  end

  assign grant_valid  = pick_en && any_found;
  assign grant_voq    = voq_chosen;
  assign grant_onehot = {`ATQ_VOQS{grant_valid}} & onehot_chosen;

  // --------------------------------------------------------------------------
  // Pointer and count update
  // --------------------------------------------------------------------------
  // The pointers and counts take a grant one cycle after the pick, which
  // keeps the class choice off their muxes. The next pick comes two cycles
  // later and already sees them.
  reg                taken_reg;
  reg                reload_reg;
  reg [ CLASSES-1:0] select_reg;
  reg [ CLASS_W-1:0] chosen_reg;
  reg [  RING_W-1:0] egress_reg;
  reg [WEIGHT_W-1:0] chosen_count;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg  <= 1'b0;
      reload_reg <= 1'b0;
      select_reg <= {CLASSES{1'b0}};
      chosen_reg <= {CLASS_W{1'b0}};
      egress_reg <= {RING_W{1'b0}};
    end else begin
      taken_reg  <= grant_valid;
      reload_reg <= counts_reload;
      select_reg <= class_select;
      chosen_reg <= voq_chosen[PORT_W+:CLASS_W];
      egress_reg <= voq_chosen[RING_W-1:0];
    end
  end

  always @* begin : pointer_update
    integer class_idx;

    class_ptr_next   = class_ptr_reg;
    class_count_next = (taken_reg && reload_reg) ? cfg_class_wt : class_count_reg;
    voq_ptr_next     = voq_ptr_reg;
    chosen_count     = {WEIGHT_W{1'b0}};

    for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
      if (taken_reg && select_reg[class_idx]) begin
        chosen_count = class_count_next[class_idx*WEIGHT_W+:WEIGHT_W] - 1'b1;
        class_count_next[class_idx*WEIGHT_W+:WEIGHT_W] = chosen_count;
        voq_ptr_next[class_idx*RING_W+:RING_W] = egress_reg + 1'b1;
      end
    end

    if (taken_reg) begin
      class_ptr_next = (chosen_count == {WEIGHT_W{1'b0}}) ? chosen_reg + 1'b1 : chosen_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      class_ptr_reg   <= {CLASS_W{1'b0}};
      class_count_reg <= cfg_class_wt;
      voq_ptr_reg     <= {CLASSES * RING_W{1'b0}};
    end else begin
      class_ptr_reg   <= class_ptr_next;
      class_count_reg <= class_count_next;
      voq_ptr_reg     <= voq_ptr_next;
    end
  end

  // Egress bits above the port count are never pending
  wire unused_voq = &{1'b0, voq_pending, voq_eligible};

endmodule
