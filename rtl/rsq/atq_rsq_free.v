// ============================================================================
// atq_rsq_free.v : egress buffer free list
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_free #(
    parameter CELL_DEPTH = 1024
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   alloc,
    output wire                   alloc_ready,
    output wire [`ATQ_ADDR_W-1:0] alloc_addr,
    input  wire                   free_valid,
    input  wire [`ATQ_ADDR_W-1:0] free_addr,
    output wire                   free_overflow
);

  localparam ADDR_W = `ATQ_ADDR_W;
  localparam RAM_AW = $clog2(CELL_DEPTH);
  localparam COUNT_W = $clog2(CELL_DEPTH + 1);
  localparam PREFETCH = 4;
  localparam PREFETCH_W = $clog2(PREFETCH + 1);

  // --------------------------------------------------------------------------
  // Fresh pointer and returned ring
  // --------------------------------------------------------------------------
  // Never-used addresses go out first, so no RAM word is read before it is
  // written. Returned addresses go round a ring RAM and are read ahead into
  // a short flop queue, so an allocation never waits for a RAM read.
  reg [ADDR_W:0] fresh_reg;
  reg [ADDR_W:0] fresh_next;
  reg [RAM_AW-1:0] wr_ptr_reg;
  reg [RAM_AW-1:0] wr_ptr_next;
  reg [RAM_AW-1:0] rd_ptr_reg;
  reg [RAM_AW-1:0] rd_ptr_next;
  reg [COUNT_W-1:0] ring_count_reg;
  reg [COUNT_W-1:0] ring_count_next;
  reg inflight_reg;
  reg inflight_next;

  wire fresh_left = fresh_reg != CELL_DEPTH[ADDR_W:0];
  wire queue_valid;
  wire [ADDR_W-1:0] queue_addr;
  wire [PREFETCH_W-1:0] queue_count;
  wire [ADDR_W-1:0] ring_rdata;
  wire queue_pop = alloc && !fresh_left;
  wire ring_push = free_valid && (ring_count_reg != CELL_DEPTH[COUNT_W-1:0]);
  wire                  ring_read   = (ring_count_reg != {COUNT_W{1'b0}})
                                   && ({1'b0, queue_count} + {{PREFETCH_W{1'b0}}, inflight_reg}
                                       < PREFETCH[PREFETCH_W:0]);

  assign alloc_ready   = fresh_left || queue_valid;
  assign alloc_addr    = fresh_left ? fresh_reg[ADDR_W-1:0] : queue_addr;
  assign free_overflow = free_valid && !ring_push;

  always @* begin
    fresh_next      = fresh_reg;
    wr_ptr_next     = wr_ptr_reg;
    rd_ptr_next     = rd_ptr_reg;
    ring_count_next = ring_count_reg;
    inflight_next   = ring_read;
    if (alloc && fresh_left) begin
      fresh_next = fresh_reg + 1'b1;
    end
    if (ring_push) begin
      wr_ptr_next = wr_ptr_reg + 1'b1;
    end
    if (ring_read) begin
      rd_ptr_next = rd_ptr_reg + 1'b1;
    end
    if (ring_push && !ring_read) begin
      ring_count_next = ring_count_reg + 1'b1;
    end else if (ring_read && !ring_push) begin
      ring_count_next = ring_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg      <= {(ADDR_W + 1) {1'b0}};
      wr_ptr_reg     <= {RAM_AW{1'b0}};
      rd_ptr_reg     <= {RAM_AW{1'b0}};
      ring_count_reg <= {COUNT_W{1'b0}};
      inflight_reg   <= 1'b0;
    end else begin
      fresh_reg      <= fresh_next;
      wr_ptr_reg     <= wr_ptr_next;
      rd_ptr_reg     <= rd_ptr_next;
      ring_count_reg <= ring_count_next;
      inflight_reg   <= inflight_next;
    end
  end

  // --------------------------------------------------------------------------
  // Ring RAM and read-ahead queue
  // --------------------------------------------------------------------------
  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(ADDR_W)
  ) u_ring (
      .clk  (clk),
      .wen  (ring_push),
      .waddr(wr_ptr_reg),
      .wdata(free_addr),
      .ren  (ring_read),
      .raddr(rd_ptr_reg),
      .rdata(ring_rdata)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  atq_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(PREFETCH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(inflight_reg),
      .s_ready(),
      .s_data (ring_rdata),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_addr),
      .count  (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
