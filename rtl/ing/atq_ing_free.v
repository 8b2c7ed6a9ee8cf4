// ============================================================================
// atq_ing_free.v : ingress cell buffer free list
// ============================================================================
`include "atq_defs.vh"

module atq_ing_free #(
    parameter CELL_DEPTH = 1024,
    parameter ADDR_W     = 10,
    parameter LINK_W     = 21
) (
    input wire clk,
    input wire rst,

    // Allocation
    output wire              alloc_valid,
    output wire [ADDR_W-1:0] alloc_addr,
    input  wire              alloc_take,
    output wire              alloc_wait,
    input  wire              release_soon,

    // Chain release: dropped packet or flushed packets
    input wire              chain_valid,
    input wire [ADDR_W-1:0] chain_head,
    input wire [ADDR_W-1:0] chain_tail,
    input wire [  ADDR_W:0] chain_cells,

    // Single cell release after a fetch
    input  wire              cell_free_valid,
    input  wire [ADDR_W-1:0] cell_free_addr,
    output wire              cell_free_room,

    // Link RAM access
    input  wire              link_busy,
    output wire              link_we,
    output wire [ADDR_W-1:0] link_addr,
    output wire [LINK_W-1:0] link_wdata,
    output wire              link_ren,
    output wire [ADDR_W-1:0] link_raddr,
    input  wire [LINK_W-1:0] link_rdata,

    // Free places, for the checker
    output wire [ADDR_W:0] free_cells
);

  localparam COUNT_W = ADDR_W + 1;
  localparam READY_DEPTH = 4;
  localparam READY_CNT_W = 3;
  localparam FREED_DEPTH = 8;
  localparam FREED_CNT_W = 4;
  localparam [COUNT_W-1:0] DEPTH_COUNT = CELL_DEPTH;
  localparam [FREED_CNT_W-1:0] FREED_HIGH = 4'd4;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [    COUNT_W-1:0] fresh_reg;
  reg  [    COUNT_W-1:0] fresh_next;
  reg  [    COUNT_W-1:0] count_reg;
  reg  [    COUNT_W-1:0] count_next;
  reg  [     ADDR_W-1:0] head_reg;
  reg  [     ADDR_W-1:0] head_next;
  reg  [     ADDR_W-1:0] tail_reg;
  reg  [     ADDR_W-1:0] tail_next;
  reg                    pending_reg;
  reg                    pending_next;

  wire                   ready_s_ready;
  wire                   ready_m_valid;
  wire [     ADDR_W-1:0] ready_m_data;
  wire [READY_CNT_W-1:0] ready_count;
  wire                   freed_s_ready;
  wire                   freed_m_valid;
  wire [     ADDR_W-1:0] freed_m_data;
  wire [FREED_CNT_W-1:0] freed_count;

  // --------------------------------------------------------------------------
  // Allocation, never-used places first
  // --------------------------------------------------------------------------
  wire                   fresh_valid = fresh_reg != DEPTH_COUNT;
  wire                   ready_take = alloc_take && !fresh_valid;

  assign alloc_valid = fresh_valid || ready_m_valid;
  assign alloc_addr = fresh_valid ? fresh_reg[ADDR_W-1:0] : ready_m_data;
  assign alloc_wait  = !alloc_valid && ((count_reg != {COUNT_W{1'b0}}) || freed_m_valid || release_soon);

  // --------------------------------------------------------------------------
  // List pop into the ready queue
  // --------------------------------------------------------------------------
  // The pop reads the link of the head, so the new head arrives a cycle
  // later and the next pop waits for it.
  wire              pop = (count_reg != {COUNT_W{1'b0}}) && !pending_reg && ready_s_ready;
  wire [ADDR_W-1:0] head_now = pending_reg ? link_rdata[ADDR_W-1:0] : head_reg;

  assign link_ren   = pop && (count_reg != {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign link_raddr = head_reg;

  // --------------------------------------------------------------------------
  // List append
  // --------------------------------------------------------------------------
  wire               drain = freed_m_valid && !chain_valid && !link_busy;
  wire               append = chain_valid || drain;
  wire [ ADDR_W-1:0] append_head = chain_valid ? chain_head : freed_m_data;
  wire [ ADDR_W-1:0] append_tail = chain_valid ? chain_tail : freed_m_data;
  wire [COUNT_W-1:0] append_cells = chain_valid ? chain_cells : {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] count_after_pop = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};

  assign link_we    = append && (count_reg != {COUNT_W{1'b0}});
  assign link_addr  = tail_reg;
  assign link_wdata = {{(LINK_W - ADDR_W) {1'b0}}, append_head};

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @* begin
    fresh_next   = fresh_reg;
    count_next   = count_after_pop + (append ? append_cells : {COUNT_W{1'b0}});
    head_next    = head_now;
    tail_next    = tail_reg;
    pending_next = pop && (count_after_pop != {COUNT_W{1'b0}});

    if (alloc_take && fresh_valid) fresh_next = fresh_reg + 1'b1;

    if (append) begin
      tail_next = append_tail;
      if (count_after_pop == {COUNT_W{1'b0}}) head_next = append_head;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg   <= {COUNT_W{1'b0}};
      count_reg   <= {COUNT_W{1'b0}};
      pending_reg <= 1'b0;
    end else begin
      fresh_reg   <= fresh_next;
      count_reg   <= count_next;
      pending_reg <= pending_next;
    end
  end

  // List ends are qualified by the count
  always @(posedge clk) begin
    head_reg <= head_next;
    tail_reg <= tail_next;
  end

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  atq_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(READY_DEPTH)
  ) u_ready (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pop),
      .s_ready(ready_s_ready),
      .s_data (head_reg),
      .m_valid(ready_m_valid),
      .m_ready(ready_take),
      .m_data (ready_m_data),
      .count  (ready_count)
  );

  // Fetches cannot wait, so the queue keeps room and the stream stops first
  atq_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(FREED_DEPTH)
  ) u_freed (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cell_free_valid),
      .s_ready(freed_s_ready),
      .s_data (cell_free_addr),
      .m_valid(freed_m_valid),
      .m_ready(drain),
      .m_data (freed_m_data),
      .count  (freed_count)
  );

  assign cell_free_room = freed_count < FREED_HIGH;
  assign free_cells     = (DEPTH_COUNT - fresh_reg) + count_reg +
                          {{(COUNT_W - READY_CNT_W) {1'b0}}, ready_count} +
                          {{(COUNT_W - FREED_CNT_W) {1'b0}}, freed_count};


  wire unused_free = &{1'b0, freed_s_ready, link_rdata[LINK_W-1:ADDR_W]};

endmodule
