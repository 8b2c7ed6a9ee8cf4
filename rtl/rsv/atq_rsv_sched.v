// ============================================================================
// atq_rsv_sched.v : send schedule ring of one ingress
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_sched #(
    parameter N_PORTS = 16
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`ATQ_SLOT_W-1:0] slot_count,
    input  wire [`ATQ_SLOT_W-1:0] slot_next,
    input  wire [`ATQ_SLOT_W-1:0] target_slot,
    output wire [            1:0] target_fill,
    output wire                   behind,
    input  wire                   write_valid,
    input  wire [ `ATQ_VOQ_W-1:0] write_voq,
    input  wire                   write_pair,
    output wire                   sched_valid,
    output wire                   sched_two,
    output wire [ `ATQ_VOQ_W-1:0] sched_voq_a,
    output wire [ `ATQ_VOQ_W-1:0] sched_voq_b,
    input  wire                   sched_pop,
    output wire [            1:0] pop_pairs
);

  function integer log2;
    input integer value;
    integer rest;
    begin
      log2 = 0;
      for (rest = value - 1; rest > 0; rest = rest >> 1) log2 = log2 + 1;
    end
  endfunction

  localparam ENTRIES = 2 * N_PORTS;
  localparam INDEX_W = log2(ENTRIES);
  localparam FILL_W = 2;
  localparam VOQ_W = `ATQ_VOQ_W;
  localparam SLOT_W = `ATQ_SLOT_W;

  localparam [FILL_W-1:0] FILL_EMPTY = 2'd0;
  localparam [FILL_W-1:0] FILL_ONE = 2'd1;
  localparam [FILL_W-1:0] FILL_TWO = 2'd2;

  // --------------------------------------------------------------------------
  // Ring entries and read pointer
  // --------------------------------------------------------------------------
  reg [ENTRIES*FILL_W-1:0] fill_reg;
  reg [ENTRIES*FILL_W-1:0] fill_next;
  reg [       ENTRIES-1:0] lap_reg;
  reg [       ENTRIES-1:0] lap_next;
  reg [ ENTRIES*VOQ_W-1:0] voq_a_reg;
  reg [ ENTRIES*VOQ_W-1:0] voq_a_next;
  reg [ ENTRIES*VOQ_W-1:0] voq_b_reg;
  reg [ ENTRIES*VOQ_W-1:0] voq_b_next;
  reg [       ENTRIES-1:0] pair_a_reg;
  reg [       ENTRIES-1:0] pair_a_next;
  reg [       ENTRIES-1:0] pair_b_reg;
  reg [       ENTRIES-1:0] pair_b_next;
  reg [        SLOT_W-1:0] read_slot_reg;
  reg [        SLOT_W-1:0] read_slot_next;

  // --------------------------------------------------------------------------
  // Write held for one cycle
  // --------------------------------------------------------------------------
  // A grant is appended in the cycle after the pick, which keeps the class
  // choice off the entry muxes. The next pick comes two cycles later, and an
  // entry is read at the earliest in the next slot, so neither sees the delay.
  reg                      append_reg;
  reg [       INDEX_W-1:0] append_index_reg;
  reg                      append_lap_reg;
  reg [         VOQ_W-1:0] append_voq_reg;
  reg                      append_pair_reg;

  always @(posedge clk) begin
    if (rst) begin
      append_reg       <= 1'b0;
      append_index_reg <= {INDEX_W{1'b0}};
      append_lap_reg   <= 1'b0;
      append_voq_reg   <= {VOQ_W{1'b0}};
      append_pair_reg  <= 1'b0;
    end else begin
      append_reg       <= write_valid;
      append_index_reg <= target_slot[INDEX_W-1:0];
      append_lap_reg   <= target_slot[INDEX_W];
      append_voq_reg   <= write_voq;
      append_pair_reg  <= write_pair;
    end
  end

  // --------------------------------------------------------------------------
  // Offer in this cycle
  // --------------------------------------------------------------------------
  wire [INDEX_W-1:0] read_index = read_slot_reg[INDEX_W-1:0];
  wire [INDEX_W-1:0] write_index = target_slot[INDEX_W-1:0];
  wire [SLOT_W-1:0] read_lag = slot_count - read_slot_reg;

  wire [FILL_W-1:0] read_fill = fill_reg[read_index*FILL_W+:FILL_W];
  wire [FILL_W-1:0] write_fill = fill_reg[write_index*FILL_W+:FILL_W];
  wire [FILL_W-1:0] append_fill = fill_reg[append_index_reg*FILL_W+:FILL_W];

  // An entry holding cells of a later lap is passed over as empty, because the
  // read pointer can fall more than N slots behind while the data path waits.
  wire read_due = !read_lag[SLOT_W-1];
  wire read_holds = (read_fill != FILL_EMPTY) && (lap_reg[read_index] == read_slot_reg[INDEX_W]);
  wire read_skip = read_due && !read_holds;
  wire offer_now = read_due && read_holds;
  wire offer_two_now = offer_now && (read_fill == FILL_TWO);
  wire read_step = read_skip || (offer_now && sched_pop);

  assign target_fill = write_fill;

  // Pair cells taken by the data path
  wire pop_a = offer_now && sched_pop && pair_a_reg[read_index];
  wire pop_b = offer_two_now && sched_pop && pair_b_reg[read_index];
  assign pop_pairs = {1'b0, pop_a} + {1'b0, pop_b};

  // Grants stop while the data path is N slots or more behind, so that a new
  // entry can never alias an older lap that is still unread.
  assign behind    = read_due && ({16'd0, read_lag} >= N_PORTS);

  // --------------------------------------------------------------------------
  // Offer of the next cycle
  // --------------------------------------------------------------------------
  // The offer leaves from registers. Both entries that the read pointer can
  // hold next, the present one and the one after it, are looked up with this
  // cycle's append in place, and the pop only chooses between them, so the
  // data path's pop has a short path into the offer registers.
  reg  [        1:0] stay_fill;
  reg  [        1:0] step_fill;
  reg                stay_lap;
  reg                step_lap;
  reg  [  VOQ_W-1:0] stay_voq_a;
  reg  [  VOQ_W-1:0] step_voq_a;
  reg  [  VOQ_W-1:0] stay_voq_b;
  reg  [  VOQ_W-1:0] step_voq_b;

  wire [ SLOT_W-1:0] step_slot = read_slot_reg + 1'b1;
  wire [INDEX_W-1:0] step_index = step_slot[INDEX_W-1:0];
  wire [ SLOT_W-1:0] stay_lag = slot_next - read_slot_reg;
  wire [ SLOT_W-1:0] step_lag = slot_next - step_slot;
  wire               append_first = append_fill == FILL_EMPTY;

  always @* begin
    stay_fill  = read_fill;
    stay_lap   = lap_reg[read_index];
    stay_voq_a = voq_a_reg[read_index*VOQ_W+:VOQ_W];
    stay_voq_b = voq_b_reg[read_index*VOQ_W+:VOQ_W];
    if (append_reg && (append_index_reg == read_index)) begin
      stay_fill = append_first ? FILL_ONE : FILL_TWO;
      if (append_first) begin
        stay_lap   = append_lap_reg;
        stay_voq_a = append_voq_reg;
      end else begin
        stay_voq_b = append_voq_reg;
      end
    end

    step_fill  = fill_reg[step_index*FILL_W+:FILL_W];
    step_lap   = lap_reg[step_index];
    step_voq_a = voq_a_reg[step_index*VOQ_W+:VOQ_W];
    step_voq_b = voq_b_reg[step_index*VOQ_W+:VOQ_W];
    if (append_reg && (append_index_reg == step_index)) begin
      step_fill = append_first ? FILL_ONE : FILL_TWO;
      if (append_first) begin
        step_lap   = append_lap_reg;
        step_voq_a = append_voq_reg;
      end else begin
        step_voq_b = append_voq_reg;
      end
    end
  end

  wire stay_valid = !stay_lag[SLOT_W-1] && (stay_fill != FILL_EMPTY) &&
                    (stay_lap == read_slot_reg[INDEX_W]);
  wire step_valid = !step_lag[SLOT_W-1] && (step_fill != FILL_EMPTY) &&
                    (step_lap == step_slot[INDEX_W]);
  wire stay_two = stay_valid && (stay_fill == FILL_TWO);
  wire step_two = step_valid && (step_fill == FILL_TWO);

  reg offer_valid_reg;
  reg offer_two_reg;
  reg [VOQ_W-1:0] offer_voq_a_reg;
  reg [VOQ_W-1:0] offer_voq_b_reg;

  always @(posedge clk) begin
    if (rst) begin
      offer_valid_reg <= 1'b0;
      offer_two_reg   <= 1'b0;
      offer_voq_a_reg <= {VOQ_W{1'b0}};
      offer_voq_b_reg <= {VOQ_W{1'b0}};
    end else if (read_step) begin
      offer_valid_reg <= step_valid;
      offer_two_reg   <= step_two;
      offer_voq_a_reg <= step_valid ? step_voq_a : {VOQ_W{1'b0}};
      offer_voq_b_reg <= step_two ? step_voq_b : {VOQ_W{1'b0}};
    end else begin
      offer_valid_reg <= stay_valid;
      offer_two_reg   <= stay_two;
      offer_voq_a_reg <= stay_valid ? stay_voq_a : {VOQ_W{1'b0}};
      offer_voq_b_reg <= stay_two ? stay_voq_b : {VOQ_W{1'b0}};
    end
  end

  assign sched_valid = offer_valid_reg;
  assign sched_two   = offer_two_reg;
  assign sched_voq_a = offer_voq_a_reg;
  assign sched_voq_b = offer_voq_b_reg;

  // --------------------------------------------------------------------------
  // Pop and append
  // --------------------------------------------------------------------------
  always @* begin
    fill_next      = fill_reg;
    lap_next       = lap_reg;
    voq_a_next     = voq_a_reg;
    voq_b_next     = voq_b_reg;
    pair_a_next    = pair_a_reg;
    pair_b_next    = pair_b_reg;
    read_slot_next = read_slot_reg;

    if (offer_now && sched_pop) begin
      fill_next[read_index*FILL_W+:FILL_W] = FILL_EMPTY;
    end
    if (read_step) begin
      read_slot_next = step_slot;
    end

    if (append_reg) begin
      if (append_fill == FILL_EMPTY) begin
        fill_next[append_index_reg*FILL_W+:FILL_W] = FILL_ONE;
        lap_next[append_index_reg]                 = append_lap_reg;
        voq_a_next[append_index_reg*VOQ_W+:VOQ_W]  = append_voq_reg;
        pair_a_next[append_index_reg]              = append_pair_reg;
      end else begin
        fill_next[append_index_reg*FILL_W+:FILL_W] = FILL_TWO;
        voq_b_next[append_index_reg*VOQ_W+:VOQ_W]  = append_voq_reg;
        pair_b_next[append_index_reg]              = append_pair_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fill_reg      <= {ENTRIES * FILL_W{1'b0}};
      lap_reg       <= {ENTRIES{1'b0}};
      voq_a_reg     <= {ENTRIES * VOQ_W{1'b0}};
      voq_b_reg     <= {ENTRIES * VOQ_W{1'b0}};
      pair_a_reg    <= {ENTRIES{1'b0}};
      pair_b_reg    <= {ENTRIES{1'b0}};
      read_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      fill_reg      <= fill_next;
      lap_reg       <= lap_next;
      voq_a_reg     <= voq_a_next;
      voq_b_reg     <= voq_b_next;
      pair_a_reg    <= pair_a_next;
      pair_b_reg    <= pair_b_next;
      read_slot_reg <= read_slot_next;
    end
  end

endmodule
