// ============================================================================
// atq_csr_cnt_chk.sv : pre-counter bound checks for atq_csr_cnt
// ============================================================================
`include "atq_defs.vh"

module atq_csr_cnt_chk #(
    parameter COUNTERS = 512,
    parameter INDEX_W  = 9,
    parameter PRE_W    = 11
) (
    input wire                      clk,
    input wire                      rst,
    input wire [COUNTERS-1:0]       ev,
    input wire [COUNTERS*PRE_W-1:0] pre,
    input wire                      take,
    input wire [INDEX_W-1:0]        scan,
    input wire                      rd_req
);

  reg     overflow;
  reg     rd_req_prev;
  integer c;

  always @* begin
    overflow = 1'b0;
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (ev[c] && (&pre[c*PRE_W+:PRE_W]) && !(take && (scan == c[INDEX_W-1:0]))) begin
        overflow = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    rd_req_prev <= rst ? 1'b0 : rd_req;
  end

  a_pre_no_overflow: assert property (@(posedge clk) disable iff (rst) !overflow);

  // The pre-counter bound rests on reads starting at most every other cycle
  a_read_spacing: assert property (@(posedge clk) disable iff (rst)
    rd_req |-> !rd_req_prev);

endmodule

bind atq_csr_cnt atq_csr_cnt_chk #(
    .COUNTERS(COUNTERS),
    .INDEX_W (INDEX_W),
    .PRE_W   (PRE_W)
) u_atq_csr_cnt_chk (
    .clk   (clk),
    .rst   (rst),
    .ev    (ev),
    .pre   (pre_reg),
    .take  (take),
    .scan  (scan_reg),
    .rd_req(rd_req)
);
