// ============================================================================
// atq_rasm_ctx.v : reassembly contexts and complete-packet queues
// ============================================================================
`include "atq_defs.vh"

module atq_rasm_ctx #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = 1024,
    parameter CTXS       = N_PORTS * `ATQ_CLASSES,
    parameter CTX_W      = $clog2(CTXS),
    parameter CHAIN_W    = `ATQ_ADDR_W + 1
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       rel_valid,
    input  wire [    `ATQ_ADDR_W-1:0] rel_addr,
    // Source bits above the port count are unused in the smaller builds
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `ATQ_PORT_W-1:0] rel_src,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `ATQ_CLASS_W-1:0] rel_class,
    input  wire                       rel_first,
    input  wire                       rel_last,
    input  wire [   `ATQ_INDEX_W-1:0] rel_index,
    input  wire [   `ATQ_BYTES_W-1:0] rel_bytes,
    input  wire [     `ATQ_LEN_W-1:0] rel_pkt_len,
    input  wire                       gap_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `ATQ_PORT_W-1:0] gap_src,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `ATQ_CLASS_W-1:0] gap_class,
    input  wire                       flush_active,
    input  wire                       walk_room,
    output reg                        link_wen,
    output reg  [    `ATQ_ADDR_W-1:0] link_waddr,
    output reg  [    `ATQ_ADDR_W-1:0] link_wdata,
    output reg                        disc_rel_valid,
    output reg                        disc_rel_flush,
    output reg                        disc_rel_double,
    output reg  [    `ATQ_ADDR_W-1:0] disc_rel_head,
    output reg  [        CHAIN_W-1:0] disc_rel_cells,
    output wire [          CTX_W-1:0] disc_rel_ctx,
    output reg                        disc_gap_valid,
    output wire                       disc_gap_flush,
    output wire [    `ATQ_ADDR_W-1:0] disc_gap_head,
    output wire [        CHAIN_W-1:0] disc_gap_cells,
    output wire [          CTX_W-1:0] disc_gap_ctx,
    output reg                        complete,
    output wire [           CTXS-1:0] ctx_pkt,
    output wire [           CTXS-1:0] ctx_head_valid,
    output wire [CTXS*`ATQ_LEN_W-1:0] ctx_head_len,
    input  wire                       pop_valid,
    input  wire [          CTX_W-1:0] pop_ctx,
    output wire [    `ATQ_ADDR_W-1:0] pop_first,
    output wire [     `ATQ_LEN_W-1:0] pop_len,
    output wire                       ctx_idle
);

  localparam PORT_W = $clog2(N_PORTS);
  localparam ADDR_W = `ATQ_ADDR_W;
  localparam LEN_W = `ATQ_LEN_W;
  localparam INDEX_W = `ATQ_INDEX_W;
  localparam BYTES_W = `ATQ_BYTES_W;
  localparam RAM_AW = $clog2(CELL_DEPTH);
  localparam COUNT_W = ADDR_W + 1;
  localparam DESC_W = ADDR_W + LEN_W;

  localparam [BYTES_W-1:0] FULL_CELL = `ATQ_PAYLOAD_BYTES;
  localparam [LEN_W:0] FULL_CELL_SUM = `ATQ_PAYLOAD_BYTES;

  integer               k;

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------
  reg                   r_valid_reg;
  reg     [ ADDR_W-1:0] r_addr_reg;
  reg     [  CTX_W-1:0] r_ctx_reg;
  reg                   r_first_reg;
  reg                   r_last_reg;
  reg     [INDEX_W-1:0] r_index_reg;
  reg     [BYTES_W-1:0] r_bytes_reg;
  reg     [  LEN_W-1:0] r_len_reg;
  reg                   g_valid_reg;
  reg     [  CTX_W-1:0] g_ctx_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
      g_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= rel_valid;
      g_valid_reg <= gap_valid;
    end
  end

  always @(posedge clk) begin
    r_addr_reg  <= rel_addr;
    r_ctx_reg   <= {rel_class, rel_src[PORT_W-1:0]};
    r_first_reg <= rel_first;
    r_last_reg  <= rel_last;
    r_index_reg <= rel_index;
    r_bytes_reg <= rel_bytes;
    r_len_reg   <= rel_pkt_len;
    g_ctx_reg   <= {gap_class, gap_src[PORT_W-1:0]};
  end

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------
  reg [CTXS-1:0] open_reg;
  reg [CTXS-1:0] bad_reg;
  reg [ADDR_W-1:0] chain_head_reg[0:CTXS-1];
  reg [ADDR_W-1:0] chain_tail_reg[0:CTXS-1];
  reg [CHAIN_W-1:0] chain_cells_reg[0:CTXS-1];
  reg [INDEX_W-1:0] expect_reg[0:CTXS-1];
  reg [LEN_W-1:0] total_reg[0:CTXS-1];

  reg [COUNT_W-1:0] queue_count_reg[0:CTXS-1];
  reg [CTXS-1:0] head_valid_reg;
  reg [ADDR_W-1:0] head_first_reg[0:CTXS-1];
  reg [LEN_W-1:0] head_len_reg[0:CTXS-1];
  reg [ADDR_W-1:0] tail_first_reg[0:CTXS-1];
  reg refetch_reg;
  reg [CTX_W-1:0] refetch_ctx_reg;

  wire cur_open = open_reg[r_ctx_reg];
  wire cur_bad = bad_reg[r_ctx_reg];
  wire [ADDR_W-1:0] cur_head = chain_head_reg[r_ctx_reg];
  wire [ADDR_W-1:0] cur_tail = chain_tail_reg[r_ctx_reg];
  wire [CHAIN_W-1:0] cur_cells = chain_cells_reg[r_ctx_reg];
  wire [INDEX_W-1:0] cur_exp = expect_reg[r_ctx_reg];
  wire [LEN_W-1:0] cur_total = total_reg[r_ctx_reg];

  // --------------------------------------------------------------------------
  // Cell checks
  // --------------------------------------------------------------------------
  // A gap on the flow of this release is applied first, so the release sees
  // the context closed.
  wire gap_hit = g_valid_reg && r_valid_reg && (g_ctx_reg == r_ctx_reg);
  wire open_eff = cur_open && !gap_hit;
  wire kill_old = r_valid_reg && cur_open && (gap_hit || r_first_reg);
  wire new_chain = !open_eff || r_first_reg;

  wire [LEN_W:0] bytes_ext = {{(LEN_W + 1 - BYTES_W) {1'b0}}, r_bytes_reg};
  wire [LEN_W:0] len_ext = {1'b0, r_len_reg};
  wire [LEN_W:0] sum = {1'b0, cur_total} + bytes_ext;
  wire bytes_ok = r_bytes_reg != {BYTES_W{1'b0}};

  // Every cell but the last carries a full payload and leaves at least one
  // byte for the last, which keeps the running total inside LEN_W bits.
  wire first_ok = r_first_reg && bytes_ok &&
                  (r_last_reg ? (bytes_ext == len_ext)
                              : (r_bytes_reg == FULL_CELL && FULL_CELL_SUM < len_ext));

  wire cont_ok  = !cur_bad && bytes_ok && (r_index_reg == cur_exp) &&
                  (r_last_reg ? (sum == len_ext)
                              : (r_bytes_reg == FULL_CELL && sum < len_ext));

  wire cell_ok = new_chain ? first_ok : cont_ok;

  // --------------------------------------------------------------------------
  // Flush scan
  // --------------------------------------------------------------------------
  // A flush visits every context once. It discards the open packet, then
  // pops and discards the queued packets one at a time, and moves on when
  // the context is empty. Cells released while the flush runs are discarded
  // one by one instead of entering a context.
  reg scan_done_reg;
  reg [CTX_W-1:0] scan_ctx_reg;

  wire scan_on = flush_active && !scan_done_reg;
  wire scan_open = open_reg[scan_ctx_reg];
  wire scan_queued = queue_count_reg[scan_ctx_reg] != {COUNT_W{1'b0}};
  wire scan_close = scan_on && scan_open && walk_room;
  wire scan_pop = scan_on && !scan_open && scan_queued && head_valid_reg[scan_ctx_reg] && walk_room;
  wire scan_step = scan_on && !scan_open && !scan_queued;
  wire pop_go = pop_valid || scan_pop;
  wire [CTX_W-1:0] pop_index = scan_on ? scan_ctx_reg : pop_ctx;
  wire scan_last = scan_ctx_reg == CTXS[CTX_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (rst || !flush_active) begin
      scan_done_reg <= 1'b0;
      scan_ctx_reg  <= {CTX_W{1'b0}};
    end else if (scan_step) begin
      if (scan_last) begin
        scan_done_reg <= 1'b1;
      end else begin
        scan_ctx_reg <= scan_ctx_reg + 1'b1;
      end
    end
  end

  // The discard of the scan is read through a copy of the scan context, and
  // the flush input only picks it over the discard of a gap. A shared index
  // would put the flush input ahead of the 64-way reads that feed the
  // walker. The copy is kept, because synthesis would merge it with
  // scan_ctx_reg.
  reg [CTX_W-1:0] scan_read_reg;

  (* keep *) always @(posedge clk) begin
    if (rst || !flush_active) begin
      scan_read_reg <= {CTX_W{1'b0}};
    end else if (scan_step && !scan_last) begin
      scan_read_reg <= scan_read_reg + 1'b1;
    end
  end

  wire [LEN_W-1:0] scan_len = head_len_reg[scan_read_reg];
  wire [CHAIN_W-1:0] scan_pop_cells = {{(CHAIN_W - LEN_W + 6) {1'b0}}, scan_len[LEN_W-1:6]}
                                    + {{(CHAIN_W - 1) {1'b0}}, |scan_len[5:0]};
  wire [ADDR_W-1:0] scan_head = scan_open ? chain_head_reg[scan_read_reg] : head_first_reg[scan_read_reg];
  wire [CHAIN_W-1:0] scan_cells = scan_open ? chain_cells_reg[scan_read_reg] : scan_pop_cells;

  wire [ADDR_W-1:0] chain_head = new_chain ? r_addr_reg : cur_head;
  wire [CHAIN_W-1:0] chain_cells = new_chain ? {{(CHAIN_W - 1) {1'b0}}, 1'b1} : cur_cells + 1'b1;
  wire chain_end = r_valid_reg && r_last_reg;
  wire chain_drop = chain_end && !cell_ok;

  // --------------------------------------------------------------------------
  // Release outcome
  // --------------------------------------------------------------------------
  // When the old chain and a one-cell new chain are both dropped, the new cell
  // is linked behind the old tail so that one discard entry covers both.
  always @* begin
    link_wen        = 1'b0;
    link_waddr      = cur_tail;
    link_wdata      = r_addr_reg;
    disc_rel_valid  = 1'b0;
    disc_rel_flush  = 1'b0;
    disc_rel_double = 1'b0;
    disc_rel_head   = cur_head;
    disc_rel_cells  = cur_cells;
    complete        = chain_end && cell_ok && !flush_active;

    if (flush_active) begin
      disc_rel_valid = r_valid_reg;
      disc_rel_flush = 1'b1;
      disc_rel_head  = r_addr_reg;
      disc_rel_cells = {{(CHAIN_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (r_valid_reg && !new_chain) begin
        link_wen = 1'b1;
      end

      if (kill_old && chain_drop) begin
        link_wen        = 1'b1;
        disc_rel_valid  = 1'b1;
        disc_rel_double = 1'b1;
        disc_rel_cells  = cur_cells + 1'b1;
      end else if (kill_old) begin
        disc_rel_valid = 1'b1;
      end else if (chain_drop) begin
        disc_rel_valid = 1'b1;
        disc_rel_head  = chain_head;
        disc_rel_cells = chain_cells;
      end
    end
  end

  assign disc_rel_ctx = r_ctx_reg;

  // Gap on a flow with no release this cycle. The flush scan shares this
  // discard port, which a flush leaves unused otherwise.
  wire gap_alone = g_valid_reg && !gap_hit && !flush_active;

  always @* begin
    disc_gap_valid = (gap_alone && open_reg[g_ctx_reg]) || scan_close || scan_pop;
  end

  assign disc_gap_flush = scan_on;
  assign disc_gap_head  = scan_on ? scan_head : chain_head_reg[g_ctx_reg];
  assign disc_gap_cells = scan_on ? scan_cells : chain_cells_reg[g_ctx_reg];
  assign disc_gap_ctx   = scan_on ? scan_ctx_reg : g_ctx_reg;

  // --------------------------------------------------------------------------
  // Context update
  // --------------------------------------------------------------------------
  wire [INDEX_W-1:0] expect_next = r_index_reg + 1'b1;
  wire [  LEN_W-1:0] total_next = new_chain ? bytes_ext[LEN_W-1:0] : sum[LEN_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {CTXS{1'b0}};
      bad_reg  <= {CTXS{1'b0}};
    end else begin
      if (gap_alone) begin
        open_reg[g_ctx_reg] <= 1'b0;
      end
      if (scan_close) begin
        open_reg[scan_ctx_reg] <= 1'b0;
      end
      if (r_valid_reg && !flush_active) begin
        open_reg[r_ctx_reg] <= !r_last_reg;
        bad_reg[r_ctx_reg]  <= !cell_ok;
      end
    end
  end

  always @(posedge clk) begin
    if (r_valid_reg && !flush_active) begin
      chain_head_reg[r_ctx_reg]  <= chain_head;
      chain_tail_reg[r_ctx_reg]  <= r_addr_reg;
      chain_cells_reg[r_ctx_reg] <= chain_cells;
      expect_reg[r_ctx_reg]      <= expect_next;
      total_reg[r_ctx_reg]       <= total_next;
    end
  end

  // --------------------------------------------------------------------------
  // Complete-packet queues
  // --------------------------------------------------------------------------
  // Queued packets after the head are linked by descriptors held at the first
  // cell address of the packet in front, so each push and each pop costs one
  // RAM access.
  wire [COUNT_W-1:0] push_count = queue_count_reg[r_ctx_reg];
  wire [COUNT_W-1:0] pop_count = queue_count_reg[pop_index];
  wire pop_same = pop_go && (pop_index == r_ctx_reg);
  wire               push_direct = (push_count == {COUNT_W{1'b0}}) ||
                                   (pop_same && push_count == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire pop_more = pop_count > {{(COUNT_W - 1) {1'b0}}, 1'b1};

  // Every queue count steps on its own. A pop then needs no read of its
  // count through the pop index, which the flush input selects late. The
  // packet flags to the scheduler are registers kept beside the counts.
  reg [CTXS-1:0] queued_reg;
  wire [CTXS-1:0] count_up = {{(CTXS - 1) {1'b0}}, complete} << r_ctx_reg;
  wire [CTXS-1:0] count_down = {{(CTXS - 1) {1'b0}}, pop_go} << pop_index;

  wire desc_wen = complete && !push_direct;
  wire desc_ren = pop_go && pop_more;
  wire [DESC_W-1:0] desc_rdata;

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk  (clk),
      .wen  (desc_wen),
      .waddr(tail_first_reg[r_ctx_reg][RAM_AW-1:0]),
      .wdata({chain_head, r_len_reg}),
      .ren  (desc_ren),
      .raddr(head_first_reg[pop_index][RAM_AW-1:0]),
      .rdata(desc_rdata)
  );

  assign pop_first = head_first_reg[pop_index];
  assign pop_len   = head_len_reg[pop_index];
  assign ctx_idle  = !(|open_reg) && !r_valid_reg && !g_valid_reg && !refetch_reg;

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < CTXS; k = k + 1) begin
        queue_count_reg[k] <= {COUNT_W{1'b0}};
      end
      head_valid_reg <= {CTXS{1'b0}};
      queued_reg     <= {CTXS{1'b0}};
      refetch_reg    <= 1'b0;
    end else begin
      refetch_reg <= desc_ren;
      if (refetch_reg) begin
        head_valid_reg[refetch_ctx_reg] <= 1'b1;
      end
      if (pop_go) begin
        head_valid_reg[pop_index] <= 1'b0;
      end
      if (complete && push_direct) begin
        head_valid_reg[r_ctx_reg] <= 1'b1;
      end

      for (k = 0; k < CTXS; k = k + 1) begin
        if (count_up[k] && !count_down[k]) begin
          queue_count_reg[k] <= queue_count_reg[k] + 1'b1;
          queued_reg[k]      <= 1'b1;
        end else if (count_down[k] && !count_up[k]) begin
          queue_count_reg[k] <= queue_count_reg[k] - 1'b1;
          queued_reg[k]      <= queue_count_reg[k] != {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (desc_ren) begin
      refetch_ctx_reg <= pop_index;
    end
    if (refetch_reg) begin
      head_first_reg[refetch_ctx_reg] <= desc_rdata[DESC_W-1:LEN_W];
      head_len_reg[refetch_ctx_reg]   <= desc_rdata[LEN_W-1:0];
    end
    if (complete && push_direct) begin
      head_first_reg[r_ctx_reg] <= chain_head;
      head_len_reg[r_ctx_reg]   <= r_len_reg;
    end
    if (complete) begin
      tail_first_reg[r_ctx_reg] <= chain_head;
    end
  end

  // --------------------------------------------------------------------------
  // Status to the scheduler
  // --------------------------------------------------------------------------
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_status
      assign ctx_pkt[ctx]                   = queued_reg[ctx];
      assign ctx_head_valid[ctx]            = head_valid_reg[ctx];
      assign ctx_head_len[ctx*LEN_W+:LEN_W] = head_len_reg[ctx];
    end
  endgenerate

endmodule
