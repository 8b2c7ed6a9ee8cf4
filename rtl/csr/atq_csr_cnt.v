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
  // order, skipped only in the cycle after an APB counter read starts. Such a
  // read starts at most every other cycle, so a counter is flushed at least
  // once every 2 * COUNTERS cycles and its pre-counter never holds more than
  // 2 * COUNTERS events (1,280 with 16 ports, within 11 bits).
  //
  // The flush and the APB read share one select over the pre-counters, because
  // the read takes it only in the cycle that the scan skips.
  //
  // Counter j of port k is RAM word k * 64 + j. The scan visits only the
  // words below ATQ_EV_W of each port, because a walk over all 64 would
  // double the flush period past what 11 bits hold.
  localparam integer EVW = `ATQ_EV_W;
  localparam integer J_W = $clog2(`ATQ_CNT_PER_PORT);
  localparam integer PORT_W = INDEX_W - J_W;
  localparam integer PRE_W = $clog2(2 * COUNTERS + 1);
  localparam integer LAST_PORT = N_PORTS - 1;
  localparam integer LAST_J = EVW - 1;
  localparam [PORT_W-1:0] LAST_PORT_INDEX = LAST_PORT[PORT_W-1:0];
  localparam [J_W-1:0] LAST_J_INDEX = LAST_J[J_W-1:0];
  localparam [INDEX_W-1:0] LAST_INDEX = {LAST_PORT_INDEX, LAST_J_INDEX};

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [COUNTERS*PRE_W-1:0] pre_reg;
  reg  [COUNTERS*PRE_W-1:0] pre_next;
  reg  [       INDEX_W-1:0] scan_reg;
  reg  [       INDEX_W-1:0] scan_next;
  reg  [       N_PORTS-1:0] scan_port_sel_reg;
  reg  [       N_PORTS-1:0] scan_port_sel_next;
  reg  [           EVW-1:0] scan_j_sel_reg;
  reg  [           EVW-1:0] scan_j_sel_next;
  reg                       scan_wrapped_reg;
  reg                       scan_wrapped_next;
  reg                       fetch_valid_reg;
  reg  [       INDEX_W-1:0] fetch_index_reg;
  reg  [         PRE_W-1:0] fetch_count_reg;
  reg                       fetch_fresh_reg;
  reg                       flush_valid_reg;
  reg  [       INDEX_W-1:0] flush_index_reg;
  reg  [         PRE_W-1:0] flush_count_reg;
  reg  [              63:0] flush_base_reg;
  reg  [              63:0] flush_base_next;
  reg                       written_all_reg;
  reg                       written_all_next;
  reg  [       N_PORTS-1:0] pick_port_sel_reg;
  reg  [       N_PORTS-1:0] pick_port_sel_next;
  reg  [           EVW-1:0] pick_j_sel_reg;
  reg  [           EVW-1:0] pick_j_sel_next;
  reg                       rd_start_reg;
  reg  [       INDEX_W-1:0] rd_index_reg;
  reg                       rd_data_valid_reg;
  reg                       rd_word_valid_reg;
  reg                       rd_word_valid_next;
  reg                       rd_collide_reg;
  reg                       rd_collide_next;
  reg  [              63:0] rd_forward_reg;
  reg  [              63:0] rd_forward_next;
  reg  [         PRE_W-1:0] rd_bypass_reg;
  reg  [         PRE_W-1:0] rd_bypass_next;
  reg  [         PRE_W-1:0] rd_live_reg;
  reg  [         PRE_W-1:0] rd_live_next;
  reg                       rd_sum_valid_reg;
  reg  [              63:0] rd_base_reg;
  reg  [              63:0] rd_base_next;
  reg  [           PRE_W:0] rd_small_reg;
  reg  [           PRE_W:0] rd_small_next;

  wire [              63:0] ram_rdata;
  wire                      take = !rd_start_reg;

  // --------------------------------------------------------------------------
  // Counter selection
  // --------------------------------------------------------------------------
  // Counters are picked by a one-hot port and a one-hot index rather than a
  // binary mux, so that no select net drives all COUNTERS counters. The pick
  // selects name the scanned counter, or the APB counter in the cycle after
  // rd_req.
  wire [ N_PORTS*PRE_W-1:0] pick_group;
  wire [       N_PORTS-1:0] port_take = scan_port_sel_reg & {N_PORTS{take}};
  wire [      COUNTERS-1:0] clear;
  wire [         PRE_W-1:0] pick;

  genvar port;
  genvar index;
  genvar bit_index;
  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_port
      for (index = 0; index < EVW; index = index + 1) begin : g_clear
        assign clear[port*EVW+index] = port_take[port] && scan_j_sel_reg[index];
      end

      for (bit_index = 0; bit_index < PRE_W; bit_index = bit_index + 1) begin : g_bit
        wire [EVW-1:0] column;

        for (index = 0; index < EVW; index = index + 1) begin : g_column
          assign column[index] = pre_reg[(port*EVW+index)*PRE_W+bit_index];
        end

        assign pick_group[port*PRE_W+bit_index] = |(column & pick_j_sel_reg);
      end
    end

    for (bit_index = 0; bit_index < PRE_W; bit_index = bit_index + 1) begin : g_pick
      wire [N_PORTS-1:0] pick_column;

      for (port = 0; port < N_PORTS; port = port + 1) begin : g_column
        assign pick_column[port] = pick_group[port*PRE_W+bit_index];
      end

      assign pick[bit_index] = |(pick_column & pick_port_sel_reg);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Pre-counters
  // --------------------------------------------------------------------------
  integer c;

  always @* begin
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (clear[c]) begin
        pre_next[c*PRE_W+:PRE_W] = {{(PRE_W - 1) {1'b0}}, ev[c]};
      end else begin
        pre_next[c*PRE_W+:PRE_W] = pre_reg[c*PRE_W+:PRE_W] + {{(PRE_W - 1) {1'b0}}, ev[c]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flush pipeline
  // --------------------------------------------------------------------------
  // A scanned word is read in the scan cycle, its RAM word is registered in
  // the next and written back with the count in the one after. A word read
  // before the scan first wrapped has never been written and counts from zero.
  wire [63:0] flush_wdata = flush_base_reg + {{(64 - PRE_W) {1'b0}}, flush_count_reg};

  always @* begin
    scan_next          = scan_reg;
    scan_port_sel_next = scan_port_sel_reg;
    scan_j_sel_next    = scan_j_sel_reg;
    scan_wrapped_next  = scan_wrapped_reg;
    flush_base_next    = fetch_fresh_reg ? 64'd0 : ram_rdata;
    written_all_next   = written_all_reg;

    if (take) begin
      scan_j_sel_next = {scan_j_sel_reg[EVW-2:0], scan_j_sel_reg[EVW-1]};
      if (scan_reg == LAST_INDEX) begin
        scan_next          = {INDEX_W{1'b0}};
        scan_port_sel_next = {{(N_PORTS - 1) {1'b0}}, 1'b1};
        scan_wrapped_next  = 1'b1;
      end else if (scan_reg[J_W-1:0] == LAST_J_INDEX) begin
        scan_next          = {scan_reg[INDEX_W-1:J_W] + 1'b1, {J_W{1'b0}}};
        scan_port_sel_next = {scan_port_sel_reg[N_PORTS-2:0], 1'b0};
      end else begin
        scan_next = scan_reg + 1'b1;
      end
    end

    if (flush_valid_reg && (flush_index_reg == LAST_INDEX)) begin
      written_all_next = 1'b1;
    end
  end

  // Shared select
  wire    [PORT_W-1:0] rd_port = rd_index[INDEX_W-1:J_W];
  wire    [   J_W-1:0] rd_j = rd_index[J_W-1:0];
  integer              k;

  always @* begin
    pick_port_sel_next = scan_port_sel_next;
    pick_j_sel_next    = scan_j_sel_next;
    k                  = 0;
    if (rd_req) begin
      for (k = 0; k < N_PORTS; k = k + 1) pick_port_sel_next[k] = rd_port == k[PORT_W-1:0];
      for (k = 0; k < EVW; k = k + 1) pick_j_sel_next[k] = rd_j == k[J_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Read pipeline
  // --------------------------------------------------------------------------
  // The RAM read waits one cycle after rd_req so that the scan stall comes
  // from a register. A read that meets the write of its own word takes the
  // write data, because the RAM macro has no read-during-write logic. A word
  // fetched but not yet written adds its count, and during the first pass
  // only the words below the oldest flush in flight hold a value.
  wire [INDEX_W-1:0] written_limit = flush_valid_reg ? flush_index_reg :
                                     fetch_valid_reg ? fetch_index_reg : scan_reg;

  always @* begin
    rd_word_valid_next = rd_word_valid_reg;
    rd_collide_next    = rd_collide_reg;
    rd_forward_next    = rd_forward_reg;
    rd_bypass_next     = rd_bypass_reg;
    rd_live_next       = rd_live_reg;
    rd_base_next       = rd_base_reg;
    rd_small_next      = rd_small_reg;

    // RAM read, forward, bypass and live count
    if (rd_start_reg) begin
      rd_word_valid_next = written_all_reg || (rd_index_reg < written_limit);
      rd_collide_next = flush_valid_reg && (flush_index_reg == rd_index_reg);
      rd_forward_next = flush_wdata;
      rd_bypass_next     = (fetch_valid_reg && (fetch_index_reg == rd_index_reg)) ?
                           fetch_count_reg : {PRE_W{1'b0}};
      rd_live_next = pick;
    end

    // RAM word and small sum registered
    if (rd_data_valid_reg) begin
      if (rd_collide_reg) begin
        rd_base_next = rd_forward_reg;
      end else if (rd_word_valid_reg) begin
        rd_base_next = ram_rdata;
      end else begin
        rd_base_next = 64'd0;
      end
      rd_small_next = {1'b0, rd_live_reg} + {1'b0, rd_bypass_reg};
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      pre_reg           <= {(COUNTERS * PRE_W) {1'b0}};
      scan_reg          <= {INDEX_W{1'b0}};
      scan_port_sel_reg <= {{(N_PORTS - 1) {1'b0}}, 1'b1};
      scan_j_sel_reg    <= {{(EVW - 1) {1'b0}}, 1'b1};
      pick_port_sel_reg <= {{(N_PORTS - 1) {1'b0}}, 1'b1};
      pick_j_sel_reg    <= {{(EVW - 1) {1'b0}}, 1'b1};
      scan_wrapped_reg  <= 1'b0;
      fetch_valid_reg   <= 1'b0;
      fetch_index_reg   <= {INDEX_W{1'b0}};
      fetch_count_reg   <= {PRE_W{1'b0}};
      fetch_fresh_reg   <= 1'b1;
      flush_valid_reg   <= 1'b0;
      flush_index_reg   <= {INDEX_W{1'b0}};
      flush_count_reg   <= {PRE_W{1'b0}};
      flush_base_reg    <= 64'd0;
      written_all_reg   <= 1'b0;
      rd_start_reg      <= 1'b0;
      rd_index_reg      <= {INDEX_W{1'b0}};
      rd_data_valid_reg <= 1'b0;
      rd_word_valid_reg <= 1'b0;
      rd_collide_reg    <= 1'b0;
      rd_forward_reg    <= 64'd0;
      rd_bypass_reg     <= {PRE_W{1'b0}};
      rd_live_reg       <= {PRE_W{1'b0}};
      rd_sum_valid_reg  <= 1'b0;
      rd_base_reg       <= 64'd0;
      rd_small_reg      <= {(PRE_W + 1) {1'b0}};
    end else begin
      pre_reg           <= pre_next;
      scan_reg          <= scan_next;
      scan_port_sel_reg <= scan_port_sel_next;
      scan_j_sel_reg    <= scan_j_sel_next;
      pick_port_sel_reg <= pick_port_sel_next;
      pick_j_sel_reg    <= pick_j_sel_next;
      scan_wrapped_reg  <= scan_wrapped_next;
      fetch_valid_reg   <= take;
      fetch_index_reg   <= scan_reg;
      fetch_count_reg   <= pick;
      fetch_fresh_reg   <= !scan_wrapped_reg;
      flush_valid_reg   <= fetch_valid_reg;
      flush_index_reg   <= fetch_index_reg;
      flush_count_reg   <= fetch_count_reg;
      flush_base_reg    <= flush_base_next;
      written_all_reg   <= written_all_next;
      rd_start_reg      <= rd_req;
      rd_data_valid_reg <= rd_start_reg;
      rd_word_valid_reg <= rd_word_valid_next;
      rd_collide_reg    <= rd_collide_next;
      rd_forward_reg    <= rd_forward_next;
      rd_bypass_reg     <= rd_bypass_next;
      rd_live_reg       <= rd_live_next;
      rd_sum_valid_reg  <= rd_data_valid_reg;
      rd_base_reg       <= rd_base_next;
      rd_small_reg      <= rd_small_next;
      if (rd_req) rd_index_reg <= rd_index;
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
      .raddr(rd_start_reg ? rd_index_reg : scan_reg),
      .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Read value
  // --------------------------------------------------------------------------
  assign rd_valid = rd_sum_valid_reg;
  assign rd_value = rd_base_reg + {{(64 - PRE_W - 1) {1'b0}}, rd_small_reg};

endmodule
