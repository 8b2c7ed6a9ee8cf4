// ============================================================================
// atq_csr_cnt.v : 64-bit event counters in RAM
// ============================================================================
`include "atq_defs.vh"

module atq_csr_cnt #(
    parameter N_PORTS  = 16,
    parameter COUNTERS = N_PORTS * `ATQ_EV_W,
    parameter INDEX_W  = $clog2(N_PORTS * `ATQ_CNT_PER_PORT)
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire [N_PORTS*`ATQ_EV_W-1:0] ev,
    input  wire                         rd_req,
    input  wire [          INDEX_W-1:0] rd_index,
    output wire                         rd_valid,
    output wire [                 63:0] rd_value
);

  // Every counter is a pre-counter in flops plus a 64-bit word in RAM. One
  // pre-counter is flushed per cycle by a read-modify-write in round-robin
  // order, skipped only in a cycle that starts an APB counter read. Such a
  // read starts at most every other cycle, so a counter is flushed at least
  // once every 2 * COUNTERS cycles and its pre-counter never holds more than
  // 2 * COUNTERS events (1,280 with 16 ports, within 11 bits). An APB read
  // returns the RAM word plus the live pre-counter one cycle later, and the
  // sum is ready two cycles after rd_req.
  //
  // Counter j of port k is RAM word k * 64 + j. The scan visits only the
  // words below ATQ_EV_W of each port, because a walk over all 64 would
  // double the flush period past what 11 bits hold.
  localparam integer EVW = `ATQ_EV_W;
  localparam integer J_W = $clog2(`ATQ_CNT_PER_PORT);
  localparam integer PORT_W = INDEX_W - J_W;
  localparam integer PRE_W = $clog2(2 * COUNTERS + 1);
  localparam integer FLAT_W = $clog2(COUNTERS);
  localparam integer LAST_PORT = N_PORTS - 1;
  localparam integer LAST_J = EVW - 1;
  localparam [PORT_W-1:0] LAST_PORT_INDEX = LAST_PORT[PORT_W-1:0];
  localparam [J_W-1:0] LAST_J_INDEX = LAST_J[J_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = {LAST_PORT_INDEX, LAST_J_INDEX};
  localparam [FLAT_W-1:0] EVW_FLAT = EVW[FLAT_W-1:0];

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg     [COUNTERS*PRE_W-1:0] pre_reg;
  reg     [COUNTERS*PRE_W-1:0] pre_next;
  reg     [       INDEX_W-1:0] scan_reg;
  reg     [       INDEX_W-1:0] scan_next;
  reg     [        FLAT_W-1:0] scan_flat_reg;
  reg     [        FLAT_W-1:0] scan_flat_next;
  reg                          flush_valid_reg;
  reg                          flush_valid_next;
  reg     [       INDEX_W-1:0] flush_index_reg;
  reg     [       INDEX_W-1:0] flush_index_next;
  reg     [         PRE_W-1:0] flush_count_reg;
  reg     [         PRE_W-1:0] flush_count_next;
  reg                          init_done_reg;
  reg                          init_done_next;
  reg                          rd_start_reg;
  reg     [        FLAT_W-1:0] rd_flat_reg;
  reg     [        FLAT_W-1:0] rd_flat_next;
  reg                          rd_word_valid_reg;
  reg                          rd_word_valid_next;
  reg                          rd_collide_reg;
  reg                          rd_collide_next;
  reg     [              63:0] rd_forward_reg;
  reg     [              63:0] rd_forward_next;
  reg                          rd_sum_valid_reg;
  reg     [              63:0] rd_base_reg;
  reg     [              63:0] rd_base_next;
  reg     [         PRE_W-1:0] rd_live_reg;
  reg     [         PRE_W-1:0] rd_live_next;

  wire    [              63:0] ram_rdata;
  wire                         take = !rd_req;

  // --------------------------------------------------------------------------
  // Pre-counters
  // --------------------------------------------------------------------------
  integer                      c;

  always @* begin
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (take && (scan_flat_reg == c[FLAT_W-1:0])) begin
        pre_next[c*PRE_W+:PRE_W] = {{(PRE_W - 1) {1'b0}}, ev[c]};
      end else begin
        pre_next[c*PRE_W+:PRE_W] = pre_reg[c*PRE_W+:PRE_W] + {{(PRE_W - 1) {1'b0}}, ev[c]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flush pipeline
  // --------------------------------------------------------------------------
  // During the first pass after reset a RAM word is valid only once its first
  // flush has been written, because the RAM itself is not reset.
  wire [INDEX_W-1:0] written_limit = flush_valid_reg ? flush_index_reg : scan_reg;
  wire [       63:0] flush_base = init_done_reg ? ram_rdata : 64'd0;
  wire [       63:0] flush_wdata = flush_base + {{(64 - PRE_W) {1'b0}}, flush_count_reg};

  always @* begin
    scan_next        = scan_reg;
    scan_flat_next   = scan_flat_reg;
    flush_valid_next = take;
    flush_index_next = scan_reg;
    flush_count_next = pre_reg[scan_flat_reg*PRE_W+:PRE_W];
    init_done_next   = init_done_reg;

    // Scan order is ascending in RAM words, so the first-pass limit below
    // holds in RAM word numbers
    if (take) begin
      if (scan_reg == LAST_INDEX) begin
        scan_next      = {INDEX_W{1'b0}};
        scan_flat_next = {FLAT_W{1'b0}};
      end else if (scan_reg[J_W-1:0] == LAST_J_INDEX) begin
        scan_next      = {scan_reg[INDEX_W-1:J_W] + 1'b1, {J_W{1'b0}}};
        scan_flat_next = scan_flat_reg + 1'b1;
      end else begin
        scan_next      = scan_reg + 1'b1;
        scan_flat_next = scan_flat_reg + 1'b1;
      end
    end

    if (flush_valid_reg && (flush_index_reg == LAST_INDEX)) begin
      init_done_next = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read pipeline
  // --------------------------------------------------------------------------
  // The RAM macro returns undefined data when a word is read in the cycle it
  // is written. A read that meets the flush of its own word therefore takes
  // the flush write data and ignores the RAM output.
  wire [PORT_W-1:0] rd_port = rd_index[INDEX_W-1:J_W];
  wire [FLAT_W-1:0] rd_flat = {{(FLAT_W - PORT_W) {1'b0}}, rd_port} * EVW_FLAT +
                              {{(FLAT_W - J_W) {1'b0}}, rd_index[J_W-1:0]};

  always @* begin
    rd_flat_next       = rd_flat_reg;
    rd_word_valid_next = rd_word_valid_reg;
    rd_collide_next    = rd_collide_reg;
    rd_forward_next    = rd_forward_reg;
    rd_base_next       = rd_base_reg;
    rd_live_next       = rd_live_reg;

    // Stage 1, RAM read issued
    if (rd_req) begin
      rd_flat_next       = rd_flat;
      rd_word_valid_next = init_done_reg || (rd_index < written_limit);
      rd_collide_next    = flush_valid_reg && (flush_index_reg == rd_index);
      rd_forward_next    = flush_wdata;
    end

    // Stage 2, RAM word and pre-counter registered
    if (rd_start_reg) begin
      rd_live_next = pre_reg[rd_flat_reg*PRE_W+:PRE_W];
      if (rd_collide_reg) begin
        rd_base_next = rd_forward_reg;
      end else if (rd_word_valid_reg) begin
        rd_base_next = ram_rdata;
      end else begin
        rd_base_next = 64'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      pre_reg           <= {(COUNTERS * PRE_W) {1'b0}};
      scan_reg          <= {INDEX_W{1'b0}};
      scan_flat_reg     <= {FLAT_W{1'b0}};
      flush_valid_reg   <= 1'b0;
      flush_index_reg   <= {INDEX_W{1'b0}};
      flush_count_reg   <= {PRE_W{1'b0}};
      init_done_reg     <= 1'b0;
      rd_start_reg      <= 1'b0;
      rd_flat_reg       <= {FLAT_W{1'b0}};
      rd_word_valid_reg <= 1'b0;
      rd_collide_reg    <= 1'b0;
      rd_forward_reg    <= 64'd0;
      rd_sum_valid_reg  <= 1'b0;
      rd_base_reg       <= 64'd0;
      rd_live_reg       <= {PRE_W{1'b0}};
    end else begin
      pre_reg           <= pre_next;
      scan_reg          <= scan_next;
      scan_flat_reg     <= scan_flat_next;
      flush_valid_reg   <= flush_valid_next;
      flush_index_reg   <= flush_index_next;
      flush_count_reg   <= flush_count_next;
      init_done_reg     <= init_done_next;
      rd_start_reg      <= rd_req;
      rd_flat_reg       <= rd_flat_next;
      rd_word_valid_reg <= rd_word_valid_next;
      rd_collide_reg    <= rd_collide_next;
      rd_forward_reg    <= rd_forward_next;
      rd_sum_valid_reg  <= rd_start_reg;
      rd_base_reg       <= rd_base_next;
      rd_live_reg       <= rd_live_next;
    end
  end

  // --------------------------------------------------------------------------
  // Counter RAM
  // --------------------------------------------------------------------------
  atq_ram_2p #(
      .DEPTH(N_PORTS * `ATQ_CNT_PER_PORT),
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
  assign rd_valid = rd_sum_valid_reg;
  assign rd_value = rd_base_reg + {{(64 - PRE_W) {1'b0}}, rd_live_reg};

endmodule
