// ============================================================================
// atq_csr_cnt_chk.sv : pre-counter bound checks for atq_csr_cnt
// ============================================================================
`include "atq_defs.vh"

module atq_csr_cnt_chk #(
    parameter COUNTERS = 640,
    parameter FLAT_W   = 10,
    parameter PRE_W    = 11,
    parameter INDEX_W  = 10
) (
    input wire                      clk,
    input wire                      rst,
    input wire [COUNTERS-1:0]       ev,
    input wire [COUNTERS*PRE_W-1:0] pre,
    input wire                      take,
    input wire [FLAT_W-1:0]         scan,
    input wire [INDEX_W-1:0]        scan_word,
    input wire                      rd_req,
    input wire                      flush_valid,
    input wire [INDEX_W-1:0]        flush_index
);

  reg     overflow;
  reg     rd_req_prev;
  integer c;

  always @* begin
    overflow = 1'b0;
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (ev[c] && (&pre[c*PRE_W+:PRE_W]) && !(take && (scan == c[FLAT_W-1:0]))) begin
        overflow = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    rd_req_prev <= rst ? 1'b0 : rd_req;
  end

  a_pre_no_overflow: assert property (@(posedge clk) disable iff (rst) !overflow);

  // The scan visits RAM word k * 64 + j exactly when it flushes counter
  // k * ATQ_EV_W + j
  localparam J_W = $clog2(`ATQ_CNT_PER_PORT);

  a_scan_word_used: assert property (@(posedge clk) disable iff (rst)
    scan_word[J_W-1:0] < `ATQ_EV_W);

  a_scan_word_matches: assert property (@(posedge clk) disable iff (rst)
    scan == FLAT_W'(scan_word[INDEX_W-1:J_W] * `ATQ_EV_W + scan_word[J_W-1:0]));

  // The pre-counter bound rests on reads starting at most every other cycle
  a_read_spacing: assert property (@(posedge clk) disable iff (rst)
    rd_req |-> !rd_req_prev);

  // The RAM macro has no read-during-write logic, and only an APB read may
  // meet the flush of its own word
  a_scan_read_no_collision: assert property (@(posedge clk) disable iff (rst)
    (flush_valid && !rd_req) |-> (scan_word != flush_index));

endmodule

bind atq_csr_cnt atq_csr_cnt_chk #(
    .COUNTERS(COUNTERS),
    .FLAT_W  (FLAT_W),
    .PRE_W   (PRE_W),
    .INDEX_W (INDEX_W)
) u_atq_csr_cnt_chk (
    .clk   (clk),
    .rst   (rst),
    .ev    (ev),
    .pre   (pre_reg),
    .take  (take),
    .scan  (scan_flat_reg),
    .scan_word(scan_reg),
    .rd_req(rd_req),
    .flush_valid(flush_valid_reg),
    .flush_index(flush_index_reg)
);
