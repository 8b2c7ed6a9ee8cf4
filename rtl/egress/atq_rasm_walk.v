// ============================================================================
// atq_rasm_walk.v : discarded-packet freeing and bulk credit return
// ============================================================================
`include "atq_defs.vh"

module atq_rasm_walk #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = 1024,
    parameter CTXS       = N_PORTS * `ATQ_CLASSES,
    parameter CTX_W      = $clog2(CTXS),
    parameter CHAIN_W    = `ATQ_ADDR_W + 1,
    parameter DISC_DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     flush_active,
    input  wire                     disc_a_valid,
    input  wire                     disc_a_flush,
    input  wire [  `ATQ_ADDR_W-1:0] disc_a_head,
    input  wire [      CHAIN_W-1:0] disc_a_cells,
    input  wire [        CTX_W-1:0] disc_a_ctx,
    input  wire                     disc_b_valid,
    input  wire                     disc_b_flush,
    input  wire [  `ATQ_ADDR_W-1:0] disc_b_head,
    input  wire [      CHAIN_W-1:0] disc_b_cells,
    input  wire [        CTX_W-1:0] disc_b_ctx,
    input  wire                     walk_go,
    output wire                     link_ren,
    output wire [  `ATQ_ADDR_W-1:0] link_raddr,
    input  wire [  `ATQ_ADDR_W-1:0] link_rdata,
    output wire                     free_valid,
    output wire [  `ATQ_ADDR_W-1:0] free_addr,
    output wire                     rasm_credit_valid,
    input  wire                     rasm_credit_ready,
    output wire [  `ATQ_PORT_W-1:0] rasm_credit_src,
    output wire                     rasm_credit_prot,
    output wire [`ATQ_CREDIT_W-1:0] rasm_credit_count,
    output wire                     room,
    output wire                     flush_free,
    output wire                     idle,
    output wire                     overflow
);

  localparam PORT_W = $clog2(N_PORTS);
  localparam ADDR_W = `ATQ_ADDR_W;
  localparam ENTRY_W = 1 + ADDR_W + CHAIN_W + CTX_W;
  localparam PTR_W = $clog2(DISC_DEPTH);
  localparam LEVEL_W = PTR_W + 1;

  // --------------------------------------------------------------------------
  // Discard inputs
  // --------------------------------------------------------------------------
  // The discards are registered before they enter the queue, because the
  // release checks of atq_rasm_ctx decide them late in the cycle and the
  // queue write decodes the pointer from them.
  reg               disc_a_valid_reg;
  reg               disc_b_valid_reg;
  reg [ENTRY_W-1:0] entry_a_reg;
  reg [ENTRY_W-1:0] entry_b_reg;

  always @(posedge clk) begin
    if (rst) begin
      disc_a_valid_reg <= 1'b0;
      disc_b_valid_reg <= 1'b0;
    end else begin
      disc_a_valid_reg <= disc_a_valid;
      disc_b_valid_reg <= disc_b_valid;
    end
  end

  always @(posedge clk) begin
    entry_a_reg <= {disc_a_flush, disc_a_head, disc_a_cells, disc_a_ctx};
    entry_b_reg <= {disc_b_flush, disc_b_head, disc_b_cells, disc_b_ctx};
  end

  // --------------------------------------------------------------------------
  // Discard queue, two pushes per cycle
  // --------------------------------------------------------------------------
  reg  [ENTRY_W-1:0] entry_reg                                                    [0:DISC_DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [LEVEL_W-1:0] level_reg;
  reg  [LEVEL_W-1:0] level_next;

  wire [  PTR_W-1:0] wr_ptr_b = disc_a_valid_reg ? wr_ptr_reg + 1'b1 : wr_ptr_reg;
  wire [        1:0] pushes = {1'b0, disc_a_valid_reg} + {1'b0, disc_b_valid_reg};
  wire               queued = level_reg != {LEVEL_W{1'b0}};
  wire [ENTRY_W-1:0] head_entry = entry_reg[rd_ptr_reg];

  assign overflow = ({1'b0, level_reg} + {{(LEVEL_W - 1) {1'b0}}, pushes}) > DISC_DEPTH[LEVEL_W:0];

  // Room for the registered pushes and the two that a cycle can bring
  assign room = {1'b0, level_reg} + {{(LEVEL_W - 1) {1'b0}}, pushes} +
      {{(LEVEL_W - 1) {1'b0}}, 2'd2} <= DISC_DEPTH[LEVEL_W:0];

  // --------------------------------------------------------------------------
  // Walker
  // --------------------------------------------------------------------------
  reg                busy_reg;
  reg                busy_next;
  reg                fresh_reg;
  reg                fresh_next;
  reg  [ ADDR_W-1:0] addr_reg;
  reg  [ ADDR_W-1:0] addr_next;
  reg  [CHAIN_W-1:0] left_reg;
  reg  [CHAIN_W-1:0] left_next;
  reg  [CHAIN_W-1:0] cells_reg;
  reg  [CHAIN_W-1:0] cells_next;
  reg  [  CTX_W-1:0] ctx_reg;
  reg  [  CTX_W-1:0] ctx_next;
  reg                flush_reg;
  reg                flush_next;
  reg                credit_valid_reg;
  reg                credit_valid_next;
  reg  [  CTX_W-1:0] credit_ctx_reg;
  reg  [  CTX_W-1:0] credit_ctx_next;
  reg  [CHAIN_W-1:0] credit_cells_reg;
  reg  [CHAIN_W-1:0] credit_cells_next;
  reg                pop;

  // The link RAM output is used in the cycle after a read and kept in
  // addr_reg, because another reader may take the port before the walker
  // steps again.
  wire [ ADDR_W-1:0] walk_addr = fresh_reg ? link_rdata : addr_reg;
  wire               walk_last = left_reg == {{(CHAIN_W - 1) {1'b0}}, 1'b1};
  wire               credit_free = !credit_valid_reg || rasm_credit_ready || flush_active;
  wire               step = busy_reg && walk_go && (!walk_last || credit_free);

  assign free_valid = step;
  assign flush_free = step && flush_reg;
  assign idle       = !busy_reg && !queued && pushes == 2'd0 && !credit_valid_reg;
  assign free_addr  = walk_addr;
  assign link_ren   = step && !walk_last;
  assign link_raddr = walk_addr;

  always @* begin
    busy_next         = busy_reg;
    fresh_next        = 1'b0;
    addr_next         = walk_addr;
    left_next         = left_reg;
    cells_next        = cells_reg;
    ctx_next          = ctx_reg;
    flush_next        = flush_reg;
    credit_valid_next = credit_valid_reg && !rasm_credit_ready && !flush_active;
    credit_ctx_next   = credit_ctx_reg;
    credit_cells_next = credit_cells_reg;
    pop               = 1'b0;

    if (step) begin
      left_next  = left_reg - 1'b1;
      fresh_next = !walk_last;
      if (walk_last) begin
        busy_next         = 1'b0;
        credit_valid_next = !flush_active;
        credit_ctx_next   = ctx_reg;
        credit_cells_next = cells_reg;
      end
    end

    if ((!busy_reg || (step && walk_last)) && queued) begin
      pop        = 1'b1;
      busy_next  = 1'b1;
      flush_next = head_entry[ENTRY_W-1];
      addr_next  = head_entry[ENTRY_W-2-:ADDR_W];
      left_next  = head_entry[CTX_W+:CHAIN_W];
      cells_next = head_entry[CTX_W+:CHAIN_W];
      ctx_next   = head_entry[CTX_W-1:0];
    end
  end

  always @* begin
    wr_ptr_next = wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, disc_a_valid_reg} +
                  {{(PTR_W - 1) {1'b0}}, disc_b_valid_reg};
    rd_ptr_next = pop ? rd_ptr_reg + 1'b1 : rd_ptr_reg;
    level_next = level_reg + {{(LEVEL_W - 2) {1'b0}}, pushes} - {{(LEVEL_W - 1) {1'b0}}, pop};
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg       <= {PTR_W{1'b0}};
      rd_ptr_reg       <= {PTR_W{1'b0}};
      level_reg        <= {LEVEL_W{1'b0}};
      busy_reg         <= 1'b0;
      fresh_reg        <= 1'b0;
      credit_valid_reg <= 1'b0;
    end else begin
      wr_ptr_reg       <= wr_ptr_next;
      rd_ptr_reg       <= rd_ptr_next;
      level_reg        <= level_next;
      busy_reg         <= busy_next;
      fresh_reg        <= fresh_next;
      credit_valid_reg <= credit_valid_next;
    end
  end

  always @(posedge clk) begin
    addr_reg         <= addr_next;
    left_reg         <= left_next;
    cells_reg        <= cells_next;
    ctx_reg          <= ctx_next;
    flush_reg        <= flush_next;
    credit_ctx_reg   <= credit_ctx_next;
    credit_cells_reg <= credit_cells_next;
    if (disc_a_valid_reg) begin
      entry_reg[wr_ptr_reg] <= entry_a_reg;
    end
    if (disc_b_valid_reg) begin
      entry_reg[wr_ptr_b] <= entry_b_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------
  assign rasm_credit_valid = credit_valid_reg;
  assign rasm_credit_src   = {{(`ATQ_PORT_W - PORT_W) {1'b0}}, credit_ctx_reg[PORT_W-1:0]};
  assign rasm_credit_prot  = credit_ctx_reg[CTX_W-1-:`ATQ_CLASS_W] == `ATQ_PROT_CLASS;
  assign rasm_credit_count = credit_cells_reg;

endmodule
