// ============================================================================
// atq_twin_record.v : one twin record and its update
// ============================================================================
`include "atq_defs.vh"

module atq_twin_record #(
    parameter N_PORTS = 16,
    parameter STAGES  = 4
) (
    input wire                        clk,
    input wire                        rst,
    input wire [`ATQ_SLOT_CYCLES-1:0] phase,

    // Requests of atq_dc
    input wire                   take,
    input wire [`ATQ_PORT_W-1:0] take_dest,
    input wire [ `ATQ_SEQ_W-1:0] take_seq,
    input wire                   sent,
    input wire                   sent_plane,
    input wire                   sent_second,
    input wire                   cancel,

    // Plane events, plane 0 in the low bits
    input wire [2*STAGES-1:0] move_stage,
    input wire [         1:0] drop,

    // Outlet verdicts naming this record, and what every outlet carries
    input wire [2*N_PORTS-1:0] outlet_hit,
    input wire [2*N_PORTS-1:0] outlet_good,
    input wire [2*N_PORTS-1:0] outlet_header,
    input wire [8*N_PORTS-1:0] outlet_nibble,

    input wire timer_tick,
    input wire credit_take,

    output wire                                  busy,
    output wire [               `ATQ_PORT_W-1:0] egress,
    output wire                                  owed,
    output wire                                  owed_lag,
    output wire [2*(`ATQ_ROLE_W+`ATQ_POS_W)-1:0] view,
    output wire                                  first_passed,
    output wire                                  first_failed,
    output wire [                           1:0] match,
    output wire [                           1:0] elim,
    output wire [                           1:0] sole
);

  // Kept as a Verilator module of its own
  /* verilator no_inline_module */

  localparam VIEW_W = `ATQ_ROLE_W + `ATQ_POS_W;
  localparam POS_W = `ATQ_POS_W;
  localparam SEQ_W = `ATQ_SEQ_W;

  // Copy states
  localparam [2:0] UNSENT = 3'd0;
  localparam [2:0] FLIGHT = 3'd1;
  localparam [2:0] PASSED = 3'd2;
  localparam [2:0] FAILED = 3'd3;
  localparam [2:0] DROPPED = 3'd4;
  localparam [2:0] CANCELLED = 3'd5;

  localparam [POS_W-1:0] POS_UNSENT = {POS_W{1'b1}};
  localparam [31:0] STAGES_VALUE = STAGES;
  localparam [POS_W-1:0] POS_PASSED = STAGES_VALUE[POS_W-1:0];

  localparam [1:0] TIMER_DONE = 2'd2;
  localparam PORT_INDEX_W = $clog2(N_PORTS);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg                    busy_reg;
  reg                    busy_next;
  reg  [`ATQ_PORT_W-1:0] egress_reg;
  reg  [`ATQ_PORT_W-1:0] egress_next;
  reg  [      SEQ_W-1:0] seq_reg;
  reg  [      SEQ_W-1:0] seq_next;
  reg  [            1:0] plane_reg;
  reg  [            1:0] plane_next;
  reg  [    2*POS_W-1:0] pos_reg;
  reg  [    2*POS_W-1:0] pos_next;
  reg  [            5:0] state_reg;
  reg  [            5:0] state_next;
  reg                    original_reg;
  reg                    original_next;
  reg  [            1:0] owed_reg;
  reg  [            1:0] owed_next;
  reg  [            1:0] owed_lag_reg;
  reg  [            1:0] owed_lag_next;
  reg  [            1:0] timer_reg;
  reg  [            1:0] timer_next;
  reg  [            1:0] seq_match_reg;
  reg  [            1:0] seq_match_next;

  wire [            2:0] state0 = state_reg[2:0];
  wire [            2:0] state1 = state_reg[5:3];

  function lost;
    input [2:0] state;
    begin
      lost = (state == FAILED) || (state == DROPPED) || (state == CANCELLED);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Copy held by each plane
  // --------------------------------------------------------------------------
  // A second copy shares the plane of its first copy only after the first
  // has failed, so each plane holds at most one copy in flight.
  wire [1:0] on_plane0 = {state1 == FLIGHT && !plane_reg[1], state0 == FLIGHT && !plane_reg[0]};
  wire [1:0] on_plane1 = {state1 == FLIGHT && plane_reg[1], state0 == FLIGHT && plane_reg[0]};
  wire [1:0] present = {|on_plane1, |on_plane0} & {2{busy_reg}};
  wire [1:0] copy_of = {!on_plane1[0], !on_plane0[0]};

  wire [2:0] twin_state0 = copy_of[0] ? state0 : state1;
  wire [2:0] twin_state1 = copy_of[1] ? state0 : state1;

  // --------------------------------------------------------------------------
  // Outlet verdicts
  // --------------------------------------------------------------------------
  // Only the outlets of the record's own egress can carry its copies.
  wire [PORT_INDEX_W-1:0] port = egress_reg[PORT_INDEX_W-1:0];
  wire [N_PORTS-1:0] hit0 = outlet_hit[0+:N_PORTS];
  wire [N_PORTS-1:0] hit1 = outlet_hit[N_PORTS+:N_PORTS];
  wire [N_PORTS-1:0] good0 = outlet_good[0+:N_PORTS];
  wire [N_PORTS-1:0] good1 = outlet_good[N_PORTS+:N_PORTS];
  wire [N_PORTS-1:0] header0 = outlet_header[0+:N_PORTS];
  wire [N_PORTS-1:0] header1 = outlet_header[N_PORTS+:N_PORTS];
  wire [4*N_PORTS-1:0] nibbles0 = outlet_nibble[0+:4*N_PORTS];
  wire [4*N_PORTS-1:0] nibbles1 = outlet_nibble[4*N_PORTS+:4*N_PORTS];
  wire [1:0] hit = {hit1[port], hit0[port]};
  wire [1:0] good = {good1[port], good0[port]};
  wire [1:0] header = {header1[port], header0[port]};

  assign match = hit & present & (~header | seq_match_reg);

  // A cancel in the cycle of a failed first copy counts as already lost, so
  // that the failure still answers as the last copy of the pair.
  wire [1:0] twin_cancelled = {cancel && !copy_of[1], cancel && !copy_of[0]};
  wire       twin_lost0 = lost(twin_state0) || twin_cancelled[0];
  wire       twin_lost1 = lost(twin_state1) || twin_cancelled[1];

  // Plane 1 sees the verdict of plane 0 in the same cycle
  assign elim[0] = match[0] && good[0] && twin_state0 == PASSED;
  assign elim[1] = match[1] && good[1] && (twin_state1 == PASSED || (match[0] && good[0]));
  assign sole[0] = match[0] && !good[0] && twin_lost0;
  assign sole[1] = match[1] && !good[1] && (twin_lost1 || (match[0] && !good[0]));

  // The sequence number of the cell on each outlet of the egress is compared
  // a nibble per phase, from phase 1 to 4 of the slot of its header.
  reg     [3:0] own_nibble;
  integer       nibble;

  always @* begin
    own_nibble = 4'd0;
    for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
      own_nibble = own_nibble | ({4{phase[nibble+1]}} & seq_reg[nibble*4+:4]);
    end
  end

  wire    [        3:0] outlet_nibble0 = nibbles0[port*4+:4];
  wire    [        3:0] outlet_nibble1 = nibbles1[port*4+:4];
  wire    [        1:0] nibble_equal = {outlet_nibble1 == own_nibble, outlet_nibble0 == own_nibble};

  // --------------------------------------------------------------------------
  // Moves
  // --------------------------------------------------------------------------
  reg     [        1:0] moved;
  reg     [2*POS_W-1:0] moved_to;
  integer               stage;

  always @* begin
    moved    = 2'b00;
    moved_to = {2 * POS_W{1'b0}};
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (move_stage[stage]) begin
        moved[0]           = 1'b1;
        moved_to[0+:POS_W] = stage[POS_W-1:0] + 1'b1;
      end
      if (move_stage[STAGES+stage]) begin
        moved[1]               = 1'b1;
        moved_to[POS_W+:POS_W] = stage[POS_W-1:0] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  reg     [      1:0] copy;
  reg     [POS_W-1:0] pos_original;
  reg     [POS_W-1:0] pos_replica;
  reg                 timer_release;
  integer             plane;

  always @* begin
    busy_next      = busy_reg;
    egress_next    = egress_reg;
    seq_next       = seq_reg;
    plane_next     = plane_reg;
    pos_next       = pos_reg;
    state_next     = state_reg;
    original_next  = original_reg;
    owed_next      = owed_reg;
    owed_lag_next  = owed_lag_reg;
    timer_next     = timer_reg;
    seq_match_next = seq_match_reg;
    copy           = 2'b00;
    pos_original   = {POS_W{1'b0}};
    pos_replica    = {POS_W{1'b0}};
    timer_release  = 1'b0;

    // sequence check of the cells at the outlets
    if (phase[1]) seq_match_next = nibble_equal;
    else if (!phase[0]) seq_match_next = seq_match_reg & nibble_equal;

    // reservation
    if (take) begin
      busy_next      = 1'b1;
      egress_next    = take_dest;
      seq_next       = take_seq;
      plane_next     = 2'b00;
      pos_next       = {2{POS_UNSENT}};
      state_next     = {UNSENT, UNSENT};
      original_next  = 1'b0;
      owed_next      = 2'b00;
      owed_lag_next  = 2'b00;
      timer_next     = 2'd0;
      seq_match_next = 2'b00;
    end

    // copy entering a plane
    if (sent) begin
      plane_next[sent_second]            = sent_plane;
      pos_next[sent_second*POS_W+:POS_W] = {POS_W{1'b0}};
      state_next[sent_second*3+:3]       = FLIGHT;
    end

    if (cancel) begin
      state_next[5:3]  = CANCELLED;
      owed_next[1]     = 1'b1;
      owed_lag_next[1] = 1'b0;
    end

    // moves, lag drops and verdicts of the copy on each plane
    for (plane = 0; plane < 2; plane = plane + 1) begin
      copy[plane] = (plane == 0) ? copy_of[0] : copy_of[1];
      if (present[plane] && moved[plane]) begin
        pos_next[copy[plane]*POS_W+:POS_W] = moved_to[plane*POS_W+:POS_W];
      end
      if (present[plane] && drop[plane]) begin
        state_next[copy[plane]*3+:3] = DROPPED;
        owed_next[copy[plane]]       = 1'b1;
        owed_lag_next[copy[plane]]   = 1'b1;
      end
      if (match[plane]) begin
        state_next[copy[plane]*3+:3] = good[plane] ? PASSED : FAILED;
        if (good[plane]) pos_next[copy[plane]*POS_W+:POS_W] = POS_PASSED;
      end
    end

    // The copy in front is the original
    pos_original = pos_next[original_next*POS_W+:POS_W];
    pos_replica  = pos_next[!original_next*POS_W+:POS_W];
    if (!lost(
            state_next[2:0]
        ) && !lost(
            state_next[5:3]
        ) && $signed(
            pos_replica
        ) > $signed(
            pos_original
        )) begin
      original_next = !original_next;
    end

    // credit return, first copy first
    if (credit_take) begin
      if (owed_reg[0]) owed_next[0] = 1'b0;
      else owed_next[1] = 1'b0;
    end

    // record timer, armed once both copies are sent or cancelled
    if (timer_tick && busy_reg && state0 != UNSENT && state1 != UNSENT &&
        timer_reg != TIMER_DONE) begin
      timer_next = timer_reg + 2'd1;
    end
    timer_release = timer_next == TIMER_DONE;

    // release
    if (busy_reg && owed_next == 2'b00 &&
        ((state_next[2:0] != UNSENT && state_next[2:0] != FLIGHT &&
          state_next[5:3] != UNSENT && state_next[5:3] != FLIGHT) || timer_release)) begin
      busy_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= 1'b0;
      egress_reg    <= {`ATQ_PORT_W{1'b0}};
      seq_reg       <= {SEQ_W{1'b0}};
      plane_reg     <= 2'b00;
      pos_reg       <= {2{POS_UNSENT}};
      state_reg     <= {UNSENT, UNSENT};
      original_reg  <= 1'b0;
      owed_reg      <= 2'b00;
      owed_lag_reg  <= 2'b00;
      timer_reg     <= 2'd0;
      seq_match_reg <= 2'b00;
    end else begin
      busy_reg      <= busy_next;
      egress_reg    <= egress_next;
      seq_reg       <= seq_next;
      plane_reg     <= plane_next;
      pos_reg       <= pos_next;
      state_reg     <= state_next;
      original_reg  <= original_next;
      owed_reg      <= owed_next;
      owed_lag_reg  <= owed_lag_next;
      timer_reg     <= timer_next;
      seq_match_reg <= seq_match_next;
    end
  end

  // --------------------------------------------------------------------------
  // Views for the element lookups
  // --------------------------------------------------------------------------
  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_view
      wire own = copy_of[side];
      wire [2:0] twin_state = own ? state0 : state1;
      wire [POS_W-1:0] twin_pos = own ? pos_reg[0+:POS_W] : pos_reg[POS_W+:POS_W];
      wire [`ATQ_ROLE_W-1:0] role = (!present[side] || lost(
          twin_state
      )) ? `ATQ_ROLE_SINGLE : (original_reg == own) ? `ATQ_ROLE_ORIGINAL : `ATQ_ROLE_REPLICA;

      assign view[side*VIEW_W+:VIEW_W] = {role, twin_pos};
    end
  endgenerate

  assign busy         = busy_reg;
  assign egress       = egress_reg;
  assign owed         = |owed_reg;
  assign owed_lag     = owed_reg[0] ? owed_lag_reg[0] : owed_lag_reg[1];
  assign first_passed = busy_reg && state0 == PASSED;
  assign first_failed = busy_reg && state0 == FAILED;

endmodule
