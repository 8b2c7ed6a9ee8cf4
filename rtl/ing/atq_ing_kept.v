// ============================================================================
// atq_ing_kept.v : pair flags, kept cells and fetch release
// ============================================================================
`include "atq_defs.vh"

module atq_ing_kept #(
    parameter CELL_DEPTH = 1024,
    parameter ADDR_W     = 10,
    parameter KEPT_CELLS = 24,
    parameter KEPT_W     = 5
) (
    input wire clk,
    input wire rst,

    // Pair flag of a granted cell
    input wire              grant_valid,
    input wire              grant_pair,
    input wire [ADDR_W-1:0] grant_addr,

    // Fetch, with the head cell for a new fetch
    input wire                    fetch_valid,
    input wire                    fetch_mode,
    input wire [ `ATQ_PORT_W-1:0] fetch_egress,
    input wire                    fetch_flush,
    input wire [      ADDR_W-1:0] head_addr,
    input wire [`ATQ_INDEX_W-1:0] head_index,
    input wire [  `ATQ_LEN_W-1:0] head_len,

    // Buffer read request, the cycle after the fetch
    output wire                    read_valid,
    output wire [      ADDR_W-1:0] read_addr,
    output wire                    read_first,
    output wire                    read_last,
    output wire [`ATQ_INDEX_W-1:0] read_index,
    output wire [`ATQ_BYTES_W-1:0] read_bytes,
    output wire [  `ATQ_LEN_W-1:0] read_len,
    output wire                    read_pair,

    // Release to the free list
    output wire              cell_free_valid,
    output wire [ADDR_W-1:0] cell_free_addr,

    // Checker view
    output wire                  kept_hit,
    output wire                  keep_now,
    output wire [KEPT_CELLS-1:0] kept_valid
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam PORTS = `ATQ_MAX_PORTS;
  localparam PORT_W = `ATQ_PORT_W;
  localparam INDEX_W = `ATQ_INDEX_W;
  localparam LEN_W = `ATQ_LEN_W;
  localparam BYTES_W = `ATQ_BYTES_W;
  localparam SLOT_W = (KEPT_CELLS > 1) ? $clog2(KEPT_CELLS) : 1;
  localparam [KEPT_W-1:0] KEPT_ONE = {{(KEPT_W - 1) {1'b0}}, 1'b1};

  function [INDEX_W-1:0] cells_of;
    input [LEN_W-1:0] length;
    begin
      cells_of = length[LEN_W-1:6] + {{(INDEX_W - 1) {1'b0}}, |length[5:0]};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pair flag per cell, written at the grant and read at a new fetch
  // --------------------------------------------------------------------------
  wire fetch_new = fetch_valid && (fetch_mode == `ATQ_FETCH_NEW);
  wire fetch_kept = fetch_valid && (fetch_mode == `ATQ_FETCH_KEPT);
  wire flag_read;

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(1)
  ) u_pair_flag (
      .clk  (clk),
      .wen  (grant_valid),
      .waddr(grant_addr),
      .wdata(grant_pair),
      .ren  (fetch_new),
      .raddr(head_addr),
      .rdata(flag_read)
  );

  // --------------------------------------------------------------------------
  // Kept table
  // --------------------------------------------------------------------------
  // The kept cells of one VOQ leave in the order they came, so each entry
  // carries its arrival count in that VOQ and a kept fetch matches the
  // count of the next departure.
  reg     [  KEPT_CELLS-1:0] valid_reg;
  reg     [  KEPT_CELLS-1:0] valid_next;
  reg     [      PORT_W-1:0] egress_reg      [0:KEPT_CELLS-1];
  reg     [      KEPT_W-1:0] tag_reg         [0:KEPT_CELLS-1];
  reg     [      ADDR_W-1:0] addr_reg        [0:KEPT_CELLS-1];
  reg     [     INDEX_W-1:0] index_reg       [0:KEPT_CELLS-1];
  reg     [       LEN_W-1:0] len_reg         [0:KEPT_CELLS-1];
  reg     [PORTS*KEPT_W-1:0] in_count_reg;
  reg     [PORTS*KEPT_W-1:0] in_count_next;
  reg     [PORTS*KEPT_W-1:0] out_count_reg;
  reg     [PORTS*KEPT_W-1:0] out_count_next;

  // Fetch in flight
  reg                        pend_valid_reg;
  reg                        pend_kept_reg;
  reg                        pend_flush_reg;
  reg                        pend_hit_reg;
  reg     [      PORT_W-1:0] pend_egress_reg;
  reg     [      ADDR_W-1:0] pend_addr_reg;
  reg     [     INDEX_W-1:0] pend_index_reg;
  reg     [       LEN_W-1:0] pend_len_reg;

  // Kept fetch lookup. Each entry knows from the registers alone whether it
  // is the next to leave its egress, so the fetch only compares the egress.
  reg     [  KEPT_CELLS-1:0] due;
  reg     [  KEPT_CELLS-1:0] match;
  reg     [      ADDR_W-1:0] match_addr;
  reg     [     INDEX_W-1:0] match_index;
  reg     [       LEN_W-1:0] match_len;
  integer                    entry;

  always @* begin
    match       = {KEPT_CELLS{1'b0}};
    match_addr  = {ADDR_W{1'b0}};
    match_index = {INDEX_W{1'b0}};
    match_len   = {LEN_W{1'b0}};
    for (entry = 0; entry < KEPT_CELLS; entry = entry + 1) begin
      due[entry] = valid_reg[entry] &&
                   (tag_reg[entry] == out_count_reg[egress_reg[entry]*KEPT_W+:KEPT_W]);
      match[entry] = due[entry] && (egress_reg[entry] == fetch_egress);
      match_addr = match_addr | ({ADDR_W{match[entry]}} & addr_reg[entry]);
      match_index = match_index | ({INDEX_W{match[entry]}} & index_reg[entry]);
      match_len = match_len | ({LEN_W{match[entry]}} & len_reg[entry]);
    end
  end

  // Place for a new kept cell
  reg     [SLOT_W-1:0] free_slot;
  integer              slot;

  always @* begin
    free_slot = {SLOT_W{1'b0}};
    for (slot = KEPT_CELLS - 1; slot >= 0; slot = slot - 1) begin
      if (!valid_reg[slot]) free_slot = slot[SLOT_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Keep or release, the cycle after the fetch
  // --------------------------------------------------------------------------
  // A flushed egress takes its cells back even when they carry the pair flag.
  wire                 keep = pend_valid_reg && !pend_kept_reg && flag_read && !pend_flush_reg;
  wire    [KEPT_W-1:0] pend_in = in_count_reg[pend_egress_reg*KEPT_W+:KEPT_W];
  integer              port;

  always @* begin
    valid_next     = valid_reg;
    in_count_next  = in_count_reg;
    out_count_next = out_count_reg;

    if (fetch_kept) valid_next = valid_reg & ~match;
    for (port = 0; port < PORTS; port = port + 1) begin
      if (fetch_kept && (fetch_egress == port[PORT_W-1:0])) begin
        out_count_next[port*KEPT_W+:KEPT_W] = out_count_reg[port*KEPT_W+:KEPT_W] + KEPT_ONE;
      end
    end

    if (keep) begin
      valid_next[free_slot]                         = 1'b1;
      in_count_next[pend_egress_reg*KEPT_W+:KEPT_W] = pend_in + KEPT_ONE;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {KEPT_CELLS{1'b0}};
      in_count_reg   <= {(PORTS * KEPT_W) {1'b0}};
      out_count_reg  <= {(PORTS * KEPT_W) {1'b0}};
      pend_valid_reg <= 1'b0;
      pend_kept_reg  <= 1'b0;
    end else begin
      valid_reg      <= valid_next;
      in_count_reg   <= in_count_next;
      out_count_reg  <= out_count_next;
      pend_valid_reg <= fetch_valid;
      pend_kept_reg  <= fetch_kept;
    end
  end

  // Entry fields and the fetch in flight are qualified by the valid bits
  always @(posedge clk) begin
    if (keep) begin
      egress_reg[free_slot] <= pend_egress_reg;
      tag_reg[free_slot]    <= pend_in;
      addr_reg[free_slot]   <= pend_addr_reg;
      index_reg[free_slot]  <= pend_index_reg;
      len_reg[free_slot]    <= pend_len_reg;
    end
    pend_flush_reg  <= fetch_flush;
    pend_hit_reg    <= match != {KEPT_CELLS{1'b0}};
    pend_egress_reg <= fetch_egress;
    pend_addr_reg   <= fetch_kept ? match_addr : head_addr;
    pend_index_reg  <= fetch_kept ? match_index : head_index;
    pend_len_reg    <= fetch_kept ? match_len : head_len;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [INDEX_W-1:0] pend_cells = cells_of(pend_len_reg);
  wire               pend_last = pend_index_reg == pend_cells - 1'b1;

  assign read_valid = pend_valid_reg;
  assign read_addr = pend_addr_reg;
  assign read_first = pend_index_reg == {INDEX_W{1'b0}};
  assign read_last = pend_last;
  assign read_index = pend_index_reg;
  assign read_bytes = (pend_last && (pend_len_reg[5:0] != 6'd0)) ? {1'b0, pend_len_reg[5:0]} : 7'd64;
  assign read_len = pend_len_reg;
  assign read_pair = pend_kept_reg || flag_read;

  assign cell_free_valid = pend_valid_reg && !keep;
  assign cell_free_addr = pend_addr_reg;

  assign kept_hit = pend_hit_reg;
  assign keep_now = keep;
  assign kept_valid = valid_reg;

endmodule
