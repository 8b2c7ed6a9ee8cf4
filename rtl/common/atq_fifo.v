// ============================================================================
// atq_fifo.v : flip-flop FIFO with valid/ready ports
// ============================================================================
`include "atq_defs.vh"

module atq_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [  WIDTH-1:0] storage                   [0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] head_next;
  reg  [  PTR_W-1:0] tail_reg;
  reg  [  PTR_W-1:0] tail_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;

  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  assign s_ready = count_reg != DEPTH[COUNT_W-1:0];
  assign m_valid = count_reg != {COUNT_W{1'b0}};
  assign m_data  = storage[head_reg];
  assign count   = count_reg;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  always @* begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    if (push) begin
      tail_next = (tail_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
    end
    if (pop) begin
      head_next = (head_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : head_reg + 1'b1;
    end
    if (push && !pop) count_next = count_reg + 1'b1;
    if (pop && !push) count_next = count_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
    end
  end

  // Storage is data only and needs no reset
  always @(posedge clk) begin
    if (push) storage[tail_reg] <= s_data;
  end

endmodule
