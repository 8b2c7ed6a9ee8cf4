// ============================================================================
// atq_dc_twin.v : send-side twin records and per-egress copy order
// ============================================================================
`include "atq_defs.vh"

module atq_dc_twin #(
    parameter STAMP_W   = 5,
    parameter PHANTOM_W = 5
) (
    input wire clk,
    input wire rst,

    // Per-egress copy order, looked up at a fetch decision
    input  wire [`ATQ_PORT_W-1:0] decide_egress,
    output wire                   decide_owed,
    output wire                   decide_phantom,
    output wire [    STAMP_W-1:0] decide_stamp,
    input  wire                   second_taken,
    input  wire                   phantom_taken,

    // Pair answers of new fetches
    input  wire                   answer_pair,
    input  wire                   answer_void,
    input  wire [`ATQ_PORT_W-1:0] answer_egress,
    output wire [    STAMP_W-1:0] answer_stamp,

    // Record of a second copy, found by egress and order
    input  wire [`ATQ_PORT_W-1:0] find_egress,
    input  wire [    STAMP_W-1:0] find_stamp,
    output wire                   find_hit,
    output wire [`ATQ_PAIR_W-1:0] find_pair,

    // Record writes at the plan of a first copy
    input wire                   plan_write,
    input wire                   plan_take,
    input wire [`ATQ_PAIR_W-1:0] plan_pair,
    input wire [`ATQ_PORT_W-1:0] plan_dest,
    input wire [ `ATQ_SEQ_W-1:0] plan_seq,
    input wire [  `ATQ_TS_W-1:0] plan_ts,
    input wire                   plan_plane,
    input wire [    STAMP_W-1:0] plan_stamp,

    // First copy sent, second copy sent or cancelled
    input wire                     first_sent,
    input wire [  `ATQ_PAIR_W-1:0] first_pair,
    input wire [              1:0] release_valid,
    input wire [2*`ATQ_PAIR_W-1:0] release_pair,

    // Record read for a second copy
    input  wire [`ATQ_PAIR_W-1:0] read_pair,
    output wire                   read_sent,
    output wire [ `ATQ_SEQ_W-1:0] read_seq,
    output wire [  `ATQ_TS_W-1:0] read_ts,
    output wire                   read_plane,

    // Checker view
    output wire [`ATQ_TWIN_RECORDS-1:0] busy,
    output wire [`ATQ_TWIN_RECORDS-1:0] sent
);

  localparam RECORDS = `ATQ_TWIN_RECORDS;
  localparam PORTS = `ATQ_MAX_PORTS;
  localparam PORT_W = `ATQ_PORT_W;
  localparam PAIR_W = `ATQ_PAIR_W;
  localparam [STAMP_W-1:0] STAMP_ONE = {{(STAMP_W - 1) {1'b0}}, 1'b1};
  localparam [PHANTOM_W-1:0] PHANTOM_ONE = {{(PHANTOM_W - 1) {1'b0}}, 1'b1};

  // --------------------------------------------------------------------------
  // Per-egress order of first and second copies
  // --------------------------------------------------------------------------
  // Every pair cell of an egress gets the count of first copies before it.
  // Second copies are fetched in the same order, so an egress owes a second
  // copy while the two counts differ. A phantom is the replica grant of a
  // pair cell that a flush discarded at its first fetch.
  reg  [  PORTS*STAMP_W-1:0] first_count_reg;
  reg  [  PORTS*STAMP_W-1:0] first_count_next;
  reg  [  PORTS*STAMP_W-1:0] second_count_reg;
  reg  [  PORTS*STAMP_W-1:0] second_count_next;
  reg  [PORTS*PHANTOM_W-1:0] phantom_reg;
  reg  [PORTS*PHANTOM_W-1:0] phantom_next;

  wire [        STAMP_W-1:0] decide_first = first_count_reg[decide_egress*STAMP_W+:STAMP_W];
  wire [        STAMP_W-1:0] decide_second = second_count_reg[decide_egress*STAMP_W+:STAMP_W];
  wire [      PHANTOM_W-1:0] decide_phantoms = phantom_reg[decide_egress*PHANTOM_W+:PHANTOM_W];
  wire [        STAMP_W-1:0] answer_first = first_count_reg[answer_egress*STAMP_W+:STAMP_W];

  assign decide_owed    = decide_first != decide_second;
  assign decide_phantom = decide_phantoms != {PHANTOM_W{1'b0}};
  assign decide_stamp   = decide_second;
  assign answer_stamp   = answer_first;

  always @* begin
    first_count_next  = first_count_reg;
    second_count_next = second_count_reg;
    phantom_next      = phantom_reg;

    if (second_taken) second_count_next[decide_egress*STAMP_W+:STAMP_W] = decide_second + STAMP_ONE;
    if (phantom_taken) begin
      phantom_next[decide_egress*PHANTOM_W+:PHANTOM_W] = decide_phantoms - PHANTOM_ONE;
    end

    if (answer_pair && !answer_void) begin
      first_count_next[answer_egress*STAMP_W+:STAMP_W] = answer_first + STAMP_ONE;
    end
    if (answer_pair && answer_void) begin
      phantom_next[answer_egress*PHANTOM_W+:PHANTOM_W] =
          phantom_next[answer_egress*PHANTOM_W+:PHANTOM_W] + PHANTOM_ONE;
    end
  end

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  reg [   RECORDS-1:0] busy_reg;
  reg [   RECORDS-1:0] busy_next;
  reg [   RECORDS-1:0] sent_reg;
  reg [   RECORDS-1:0] sent_next;
  reg [    PORT_W-1:0] dest_reg  [0:RECORDS-1];
  reg [   STAMP_W-1:0] stamp_reg [0:RECORDS-1];
  reg [`ATQ_SEQ_W-1:0] seq_reg   [0:RECORDS-1];
  reg [ `ATQ_TS_W-1:0] ts_reg    [0:RECORDS-1];
  reg [   RECORDS-1:0] plane_reg;

  always @* begin
    busy_next = busy_reg;
    sent_next = sent_reg;
    if (release_valid[0]) busy_next[release_pair[0+:PAIR_W]] = 1'b0;
    if (release_valid[1]) busy_next[release_pair[PAIR_W+:PAIR_W]] = 1'b0;
    if (plan_write && plan_take) begin
      busy_next[plan_pair] = 1'b1;
      sent_next[plan_pair] = 1'b0;
    end
    if (first_sent) sent_next[first_pair] = 1'b1;
  end

  // Second copy lookup, one match at most
  reg     [RECORDS-1:0] find_match;
  reg     [ PAIR_W-1:0] find_index;
  integer               record;

  always @* begin
    find_index = {PAIR_W{1'b0}};
    for (record = 0; record < RECORDS; record = record + 1) begin
      find_match[record] = busy_reg[record] && (dest_reg[record] == find_egress) &&
                           (stamp_reg[record] == find_stamp);
      if (find_match[record]) find_index = find_index | record[PAIR_W-1:0];
    end
  end

  assign find_hit   = find_match != {RECORDS{1'b0}};
  assign find_pair  = find_index;
  assign read_sent  = sent_reg[read_pair];
  assign read_seq   = seq_reg[read_pair];
  assign read_ts    = ts_reg[read_pair];
  assign read_plane = plane_reg[read_pair];
  assign busy       = busy_reg;
  assign sent       = sent_reg;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      first_count_reg  <= {(PORTS * STAMP_W) {1'b0}};
      second_count_reg <= {(PORTS * STAMP_W) {1'b0}};
      phantom_reg      <= {(PORTS * PHANTOM_W) {1'b0}};
      busy_reg         <= {RECORDS{1'b0}};
      sent_reg         <= {RECORDS{1'b0}};
    end else begin
      first_count_reg  <= first_count_next;
      second_count_reg <= second_count_next;
      phantom_reg      <= phantom_next;
      busy_reg         <= busy_next;
      sent_reg         <= sent_next;
    end
  end

  // Record fields are qualified by the busy bits
  always @(posedge clk) begin
    if (plan_write) begin
      ts_reg[plan_pair]    <= plan_ts;
      plane_reg[plan_pair] <= plan_plane;
      if (plan_take) begin
        dest_reg[plan_pair]  <= plan_dest;
        seq_reg[plan_pair]   <= plan_seq;
        stamp_reg[plan_pair] <= plan_stamp;
      end
    end
  end

endmodule
