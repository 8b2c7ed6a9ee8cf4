// ============================================================================
// atq_csr_cnt_chk.sv : pre-counter bound checks for atq_csr_cnt
// ============================================================================
`include "atq_defs.vh"

module atq_csr_cnt_chk #(
    parameter N_PORTS  = 16,
    parameter COUNTERS = 640,
    parameter PRE_W    = 11,
    parameter INDEX_W  = 10
) (
    input wire                      clk,
    input wire                      rst,
    input wire [      COUNTERS-1:0] ev,
    input wire [COUNTERS*PRE_W-1:0] pre,
    input wire [      COUNTERS-1:0] clear,
    input wire [       INDEX_W-1:0] scan_word,
    input wire [       N_PORTS-1:0] scan_port_sel,
    input wire [     `ATQ_EV_W-1:0] scan_j_sel,
    input wire [       N_PORTS-1:0] pick_port_sel,
    input wire [     `ATQ_EV_W-1:0] pick_j_sel,
    input wire [       INDEX_W-1:0] rd_index,
    input wire                      rd_req,
    input wire                      rd_start,
    input wire                      flush_valid,
    input wire [       INDEX_W-1:0] flush_index
);

  localparam J_W = $clog2(`ATQ_CNT_PER_PORT);

  reg     overflow;
  reg     rd_req_prev;
  integer c;

  always @* begin
    overflow = 1'b0;
    for (c = 0; c < COUNTERS; c = c + 1) begin
      if (ev[c] && (&pre[c*PRE_W+:PRE_W]) && !clear[c]) overflow = 1'b1;
    end
  end

  always @(posedge clk) begin
    rd_req_prev <= rst ? 1'b0 : rd_req;
  end

  a_pre_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !overflow);

  // The scan visits RAM word k * 64 + j exactly when it flushes counter
  // k * ATQ_EV_W + j, and its one-hot selects name the same counter
  a_scan_word_used :
  assert property (@(posedge clk) disable iff (rst) scan_word[J_W-1:0] < `ATQ_EV_W);

  a_scan_port_matches :
  assert property (@(posedge clk) disable iff (rst)
    scan_port_sel == (N_PORTS'(1) << scan_word[INDEX_W-1:J_W]));

  a_scan_index_matches :
  assert property (@(posedge clk) disable iff (rst)
    scan_j_sel == (`ATQ_EV_W'(1) << scan_word[J_W-1:0]));

  // The shared select names the scanned counter except in the cycle after
  // a read starts, where it names the counter read
  a_pick_scan :
  assert property (@(posedge clk) disable iff (rst)
    !rd_start |-> pick_port_sel == scan_port_sel && pick_j_sel == scan_j_sel);

  a_pick_read :
  assert property (@(posedge clk) disable iff (rst)
    rd_start |-> pick_port_sel == (N_PORTS'(1) << rd_index[INDEX_W-1:J_W]) &&
                 pick_j_sel == (`ATQ_EV_W'(1) << rd_index[J_W-1:0]));

  a_one_clear :
  assert property (@(posedge clk) disable iff (rst) $onehot0(clear));

  // The pre-counter bound rests on reads starting at most every other cycle
  a_read_spacing :
  assert property (@(posedge clk) disable iff (rst) rd_req |-> !rd_req_prev);

  // The RAM macro has no read-during-write logic, and only an APB read may
  // meet the write of its own word
  a_scan_read_no_collision :
  assert property (@(posedge clk) disable iff (rst)
    (flush_valid && !rd_start) |-> (scan_word != flush_index));

endmodule

bind atq_csr_cnt atq_csr_cnt_chk #(
    .N_PORTS (N_PORTS),
    .COUNTERS(COUNTERS),
    .PRE_W   (PRE_W),
    .INDEX_W (INDEX_W)
) u_atq_csr_cnt_chk (
    .clk          (clk),
    .rst          (rst),
    .ev           (ev),
    .pre          (pre_reg),
    .clear        (clear),
    .scan_word    (scan_reg),
    .scan_port_sel(scan_port_sel_reg),
    .scan_j_sel   (scan_j_sel_reg),
    .pick_port_sel(pick_port_sel_reg),
    .pick_j_sel   (pick_j_sel_reg),
    .rd_index     (rd_index_reg),
    .rd_req       (rd_req),
    .rd_start     (rd_start_reg),
    .flush_valid  (flush_valid_reg),
    .flush_index  (flush_index_reg)
);
