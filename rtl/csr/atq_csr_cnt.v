// ============================================================================
// atq_csr_cnt.v : 64-bit event counters in RAM
// ============================================================================
`include "atq_defs.vh"

module atq_csr_cnt #(
    parameter N_PORTS  = 16,
    parameter COUNTERS = N_PORTS * `ATQ_EV_W,
    parameter INDEX_W  = $clog2(COUNTERS)
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [N_PORTS*`ATQ_EV_W-1:0] ev,
    input  wire                         rd_req,
    input  wire [          INDEX_W-1:0] rd_index,
    output wire [                 63:0] rd_value
);

  // Every counter is a pre-counter in flops plus a 64-bit word in RAM. One
  // pre-counter is flushed per cycle by a read-modify-write in round-robin
  // order, skipped only in a cycle that starts an APB counter read. Such a
  // read starts at most every other cycle, so a counter is flushed at least
  // once every 2 * COUNTERS cycles and its pre-counter never holds more than
  // 2 * COUNTERS events. An APB read returns the RAM word plus the flush in
  // flight plus the live pre-counter.
  localparam integer PRE_W = $clog2(2 * COUNTERS + 1);
  localparam integer LAST = COUNTERS - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST[INDEX_W-1:0];

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg     [COUNTERS*PRE_W-1:0] pre_reg;
  reg     [COUNTERS*PRE_W-1:0] pre_next;
  reg     [       INDEX_W-1:0] scan_reg;
  reg     [       INDEX_W-1:0] scan_next;
  reg                          flush_valid_reg;
  reg                          flush_valid_next;
  reg     [       INDEX_W-1:0] flush_index_reg;
  reg     [       INDEX_W-1:0] flush_index_next;
  reg     [         PRE_W-1:0] flush_count_reg;
  reg     [         PRE_W-1:0] flush_count_next;
  reg                          init_done_reg;
  reg                          init_done_next;
  reg     [       INDEX_W-1:0] rd_index_reg;
  reg     [       INDEX_W-1:0] rd_index_next;
  reg                          rd_word_valid_reg;
  reg                          rd_word_valid_next;
  reg     [         PRE_W-1:0] rd_bypass_reg;
  reg     [         PRE_W-1:0] rd_bypass_next;

  wire    [              63:0] ram_rdata;
  wire                         take = !rd_req;

  // --------------------------------------------------------------------------
  // Pre-counters
  // --------------------------------------------------------------------------
  integer                      c;

  always @* begin
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (take && (scan_reg == c[INDEX_W-1:0])) begin
        pre_next[c*PRE_W+:PRE_W] = {{(PRE_W - 1) {1'b0}}, ev[c]};
      end else begin
        pre_next[c*PRE_W+:PRE_W] = pre_reg[c*PRE_W+:PRE_W] + {{(PRE_W - 1) {1'b0}}, ev[c]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flush and read pipeline
  // --------------------------------------------------------------------------
  // During the first pass after reset a RAM word is valid only once its first
  // flush has been written, because the RAM itself is not reset.
  wire [INDEX_W-1:0] written_limit = flush_valid_reg ? flush_index_reg : scan_reg;

  always @* begin
    scan_next          = scan_reg;
    flush_valid_next   = take;
    flush_index_next   = scan_reg;
    flush_count_next   = pre_reg[scan_reg*PRE_W+:PRE_W];
    init_done_next     = init_done_reg;
    rd_index_next      = rd_index_reg;
    rd_word_valid_next = rd_word_valid_reg;
    rd_bypass_next     = rd_bypass_reg;

    if (take) begin
      scan_next = scan_reg + 1'b1;
    end

    if (flush_valid_reg && (flush_index_reg == LAST_INDEX)) begin
      init_done_next = 1'b1;
    end

    if (rd_req) begin
      rd_index_next = rd_index;
      rd_word_valid_next = init_done_reg || (rd_index < written_limit);
      rd_bypass_next     = (flush_valid_reg && (flush_index_reg == rd_index)) ?
                           flush_count_reg : {PRE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pre_reg           <= {(COUNTERS * PRE_W) {1'b0}};
      scan_reg          <= {INDEX_W{1'b0}};
      flush_valid_reg   <= 1'b0;
      flush_index_reg   <= {INDEX_W{1'b0}};
      flush_count_reg   <= {PRE_W{1'b0}};
      init_done_reg     <= 1'b0;
      rd_index_reg      <= {INDEX_W{1'b0}};
      rd_word_valid_reg <= 1'b0;
      rd_bypass_reg     <= {PRE_W{1'b0}};
    end else begin
      pre_reg           <= pre_next;
      scan_reg          <= scan_next;
      flush_valid_reg   <= flush_valid_next;
      flush_index_reg   <= flush_index_next;
      flush_count_reg   <= flush_count_next;
      init_done_reg     <= init_done_next;
      rd_index_reg      <= rd_index_next;
      rd_word_valid_reg <= rd_word_valid_next;
      rd_bypass_reg     <= rd_bypass_next;
    end
  end

  // --------------------------------------------------------------------------
  // Counter RAM
  // --------------------------------------------------------------------------
  wire [63:0] flush_base = init_done_reg ? ram_rdata : 64'd0;
  wire [63:0] flush_wdata = flush_base + {{(64 - PRE_W) {1'b0}}, flush_count_reg};

  atq_ram_2p #(
      .DEPTH(COUNTERS),
      .WIDTH(64)
  ) u_ram (
      .clk  (clk),
      .wen  (flush_valid_reg),
      .waddr(flush_index_reg),
      .wdata(flush_wdata),
      .ren  (1'b1),
      .raddr(rd_req ? rd_index : scan_reg),
      .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Read value
  // --------------------------------------------------------------------------
  wire [63:0] rd_base = rd_word_valid_reg ? ram_rdata : 64'd0;
  wire [PRE_W-1:0] rd_live = pre_reg[rd_index_reg*PRE_W+:PRE_W];

  assign rd_value = rd_base + {{(64 - PRE_W) {1'b0}}, rd_bypass_reg} +
                    {{(64 - PRE_W) {1'b0}}, rd_live};

endmodule
