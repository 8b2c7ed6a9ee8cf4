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
    input  wire [`ATQ_VOQS-1:0]  voq_pending,
    input  wire [`ATQ_VOQS-1:0]  voq_eligible,
    input  wire [4:0]            cfg_depth,
    input  wire [15:0]           cfg_class_wt,
    output wire                  grant_valid,
    output wire [`ATQ_VOQ_W-1:0] grant_voq
);

  function integer log2;
    input integer value;
    integer rest;
    begin
      log2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) log2 = log2 + 1;
    end
  endfunction

  localparam RING_W    = log2(N_PORTS);
  localparam WINDOW_W  = RING_W + 1;
  localparam DEPTH_W   = 5;
  localparam WEIGHT_W  = 4;
  localparam CLASSES   = `ATQ_CLASSES;
  localparam CLASS_W   = `ATQ_CLASS_W;

  // --------------------------------------------------------------------------
  // WRR and VOQ pointers
  // --------------------------------------------------------------------------
  reg [CLASS_W-1:0]          class_ptr_reg;
  reg [CLASS_W-1:0]          class_ptr_next;
  reg [CLASSES*WEIGHT_W-1:0] class_count_reg;
  reg [CLASSES*WEIGHT_W-1:0] class_count_next;
  reg [CLASSES*RING_W-1:0]   voq_ptr_reg;
  reg [CLASSES*RING_W-1:0]   voq_ptr_next;

  // --------------------------------------------------------------------------
  // Search depth
  // --------------------------------------------------------------------------
  // A local copy keeps the register file out of the window compare. The depth
  // changes only while the scheduler is disabled, so the extra cycle is never
  // seen.
  reg [DEPTH_W-1:0] depth_reg;

  always @(posedge clk) begin
    depth_reg <= cfg_depth;
  end

  // --------------------------------------------------------------------------
  // Search window per class
  // --------------------------------------------------------------------------
  // The window test counts the candidates ahead of every position, which
  // needs no eligible VOQ, so it runs beside the search for the first
  // eligible VOQ instead of after it.
  reg [N_PORTS-1:0]        ring_pending;
  reg [N_PORTS-1:0]        ring_eligible;
  reg [N_PORTS-1:0]        first_onehot;
  reg [N_PORTS-1:0]        in_window;
  reg [WINDOW_W-1:0]       ahead_count;
  reg [RING_W-1:0]         first_offset;
  reg [RING_W-1:0]         position;
  reg [`ATQ_VOQ_W-1:0]     voq_index;
  reg [CLASSES-1:0]        class_found;
  reg [CLASSES*RING_W-1:0] class_egress;

  always @* begin : window_search
    integer class_idx;
    integer slot_idx;

    class_found  = {CLASSES{1'b0}};
    class_egress = {CLASSES * RING_W{1'b0}};

    for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
      for (slot_idx = 0; slot_idx < N_PORTS; slot_idx = slot_idx + 1) begin
        position                = voq_ptr_reg[class_idx*RING_W+:RING_W] + slot_idx[RING_W-1:0];
        voq_index               = {class_idx[CLASS_W-1:0], {(`ATQ_PORT_W - RING_W) {1'b0}}, position};
        ring_pending[slot_idx]  = voq_pending[voq_index];
        ring_eligible[slot_idx] = voq_eligible[voq_index];
      end

      // Positions with fewer than d candidates ahead
      ahead_count = {WINDOW_W{1'b0}};
      for (slot_idx = 0; slot_idx < N_PORTS; slot_idx = slot_idx + 1) begin
        in_window[slot_idx] =
            {{(DEPTH_W + 1 - WINDOW_W) {1'b0}}, ahead_count} < {1'b0, depth_reg};
        ahead_count = ahead_count + {{RING_W{1'b0}}, ring_pending[slot_idx]};
      end

      // First eligible VOQ
      first_onehot = ring_eligible & ~(ring_eligible - 1'b1);
      first_offset = {RING_W{1'b0}};
      for (slot_idx = 0; slot_idx < N_PORTS; slot_idx = slot_idx + 1) begin
        first_offset = first_offset | ({RING_W{first_onehot[slot_idx]}} & slot_idx[RING_W-1:0]);
      end

      class_found[class_idx] = |(ring_eligible & in_window);
      class_egress[class_idx*RING_W+:RING_W] = voq_ptr_reg[class_idx*RING_W+:RING_W] + first_offset;
    end
  end

  // --------------------------------------------------------------------------
  // Class choice
  // --------------------------------------------------------------------------
  // The first class from p among the ready classes, and among the found
  // classes for a reload, are both searched before the reload is known.
  reg  [CLASSES-1:0]          class_ready;
  reg  [CLASS_W-1:0]          ready_first;
  reg  [CLASS_W-1:0]          found_first;
  reg  [CLASS_W-1:0]          class_try;
  reg                         ready_taken;
  reg                         found_taken;
  reg  [CLASSES*WEIGHT_W-1:0] count_less;
  reg  [CLASSES*WEIGHT_W-1:0] weight_less;

  wire                        any_found     = |class_found;
  wire                        counts_reload = !(|class_ready) && any_found;
  wire [CLASS_W-1:0]          class_chosen  = counts_reload ? found_first : ready_first;
  wire [CLASSES*WEIGHT_W-1:0] counts_base   = counts_reload ? cfg_class_wt : class_count_reg;
  wire [CLASSES*WEIGHT_W-1:0] counts_less   = counts_reload ? weight_less : count_less;
  wire [WEIGHT_W-1:0]         chosen_count  = counts_less[class_chosen*WEIGHT_W+:WEIGHT_W];
  wire [RING_W-1:0]           chosen_egress = class_egress[class_chosen*RING_W+:RING_W];

  always @* begin : class_choice
    integer class_idx;
    integer order_idx;

    for (class_idx = 0; class_idx < CLASSES; class_idx = class_idx + 1) begin
      class_ready[class_idx] = class_found[class_idx] &&
          (class_count_reg[class_idx*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
      count_less[class_idx*WEIGHT_W+:WEIGHT_W] =
          class_count_reg[class_idx*WEIGHT_W+:WEIGHT_W] - 1'b1;
      weight_less[class_idx*WEIGHT_W+:WEIGHT_W] =
          cfg_class_wt[class_idx*WEIGHT_W+:WEIGHT_W] - 1'b1;
    end

    // Order p, p+1, p+2, p+3
    ready_first = class_ptr_reg;
    found_first = class_ptr_reg;
    ready_taken = 1'b0;
    found_taken = 1'b0;
    for (order_idx = 0; order_idx < CLASSES; order_idx = order_idx + 1) begin
      class_try = class_ptr_reg + order_idx[CLASS_W-1:0];
      if (!ready_taken && class_ready[class_try]) begin
        ready_first = class_try;
        ready_taken = 1'b1;
      end
      if (!found_taken && class_found[class_try]) begin
        found_first = class_try;
        found_taken = 1'b1;
      end
    end
  end

  assign grant_valid = pick_en && any_found;
  assign grant_voq   = {class_chosen, {(`ATQ_PORT_W - RING_W) {1'b0}}, chosen_egress};

  // --------------------------------------------------------------------------
  // Pointer and count update
  // --------------------------------------------------------------------------
  always @* begin : pointer_update
    class_ptr_next   = class_ptr_reg;
    class_count_next = class_count_reg;
    voq_ptr_next     = voq_ptr_reg;

    if (grant_valid) begin
      class_count_next = counts_base;
      class_count_next[class_chosen*WEIGHT_W+:WEIGHT_W] = chosen_count;
      class_ptr_next = (chosen_count == {WEIGHT_W{1'b0}}) ? class_chosen + 1'b1 : class_chosen;
      voq_ptr_next[class_chosen*RING_W+:RING_W] = chosen_egress + 1'b1;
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
