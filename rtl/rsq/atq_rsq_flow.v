// ============================================================================
// atq_rsq_flow.v : per-flow resequencing state and release step
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_flow #(
    parameter N_PORTS    = 16,
    parameter SEQ_WINDOW = 64,
    parameter FLOWS      = N_PORTS * `ATQ_CLASSES,
    parameter FLOW_W     = $clog2(FLOWS),
    parameter WIN_W      = $clog2(SEQ_WINDOW)
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`ATQ_SLOT_W-1:0] slot_count,
    input  wire [`ATQ_SLOT_W-1:0] cfg_gap_age,
    input  wire                   flush_active,
    input  wire                   flush_restore_early,
    input  wire                   gap_arm_all_in,
    input  wire [     FLOW_W-1:0] lookup_flow,
    input  wire [      FLOWS-1:0] lookup_sel,
    input  wire [ `ATQ_SEQ_W-1:0] lookup_seq,
    input  wire                   arr_good,
    input  wire                   arr_stale,
    input  wire                   fail_arm,
    input  wire [     FLOW_W-1:0] fail_flow,
    input  wire                   pick_valid,
    input  wire [     FLOW_W-1:0] pick_flow,
    input  wire [      FLOWS-1:0] pick_sel,
    input  wire                   pick_forced,
    input  wire                   flush_step,
    output wire [     FLOW_W-1:0] arr_flow,
    output wire                   store,
    output wire                   park,
    output wire [      WIN_W-1:0] store_pos,
    output wire                   dropped,
    output wire                   stale_elim,
    output wire                   rel_go,
    output wire [     FLOW_W-1:0] rel_flow,
    output wire [      WIN_W-1:0] rel_pos,
    output wire                   rel_gap,
    output wire                   gap_alone,
    output wire                   place_valid,
    output wire [     FLOW_W-1:0] place_flow,
    output wire [      WIN_W-1:0] place_pos,
    output wire [      FLOWS-1:0] flow_ready,
    output wire [      FLOWS-1:0] flow_pend,
    output wire [      FLOWS-1:0] flow_held,
    output wire                   force_valid,
    output wire [     FLOW_W-1:0] force_flow,
    output wire                   park_idle
);

  localparam SEQ_W = `ATQ_SEQ_W;
  localparam LOST_W = SEQ_W;
  localparam HIGH_W = SEQ_W - WIN_W;

  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_RUN = 2'd1;
  localparam [1:0] T_WAIT = 2'd2;
  localparam [1:0] T_PEND = 2'd3;

  // ==========================================================================
  // Restore copies
  // ==========================================================================
  // The restore clears every flow table in one cycle, so it is registered
  // from its early form once per pair of flows, once for the forced release
  // and once for the arrival and step registers. No copy drives more than
  // about two hundred flops. Reset still clears the tables directly, because
  // its tree is built at placement.
  localparam CLEAR_SHIFT = 1;
  localparam CLEAR_GROUPS = (FLOWS + (1 << CLEAR_SHIFT) - 1) >> CLEAR_SHIFT;
  localparam CLEAR_FORCE = CLEAR_GROUPS;
  localparam CLEAR_PIPE = CLEAR_GROUPS + 1;
  localparam CLEAR_COPIES = CLEAR_GROUPS + 2;

  wire [CLEAR_COPIES-1:0] clear_copy;
  wire                    flush_restore;

  // Each copy is a register of its own. Synthesis merges the equal bits of
  // one vector register whatever its attributes.
  genvar copy;
  generate
    for (copy = 0; copy < CLEAR_COPIES; copy = copy + 1) begin : g_clear
      reg clear_reg;

      // Kept, because synthesis would merge equal copies into one register
      (* keep *) always
        @(posedge clk) begin
          if (rst) clear_reg <= 1'b0;
          else clear_reg <= flush_restore_early;
        end

      assign clear_copy[copy] = clear_reg;
    end
  endgenerate

  assign flush_restore = clear_copy[CLEAR_PIPE];

  // ==========================================================================
  // Flow tables
  // ==========================================================================
  reg     [     SEQ_W-1:0] exp_reg           [0:FLOWS-1];
  reg     [     SEQ_W-1:0] exp_next          [0:FLOWS-1];
  reg     [SEQ_WINDOW-1:0] held_reg          [0:FLOWS-1];
  reg     [SEQ_WINDOW-1:0] held_next         [0:FLOWS-1];
  reg     [    LOST_W-1:0] lost_reg          [0:FLOWS-1];
  reg     [    LOST_W-1:0] lost_next         [0:FLOWS-1];
  reg     [    LOST_W-1:0] known_reg         [0:FLOWS-1];
  reg     [    LOST_W-1:0] known_next        [0:FLOWS-1];
  reg     [           1:0] timer_reg         [0:FLOWS-1];
  reg     [           1:0] timer_next        [0:FLOWS-1];
  reg     [     SEQ_W-1:0] start_reg         [0:FLOWS-1];
  reg     [     SEQ_W-1:0] start_next        [0:FLOWS-1];
  reg     [     FLOWS-1:0] start_turn_reg;
  reg     [     FLOWS-1:0] start_turn_next;
  reg     [     FLOWS-1:0] ready_reg;
  reg     [     FLOWS-1:0] ready_next;
  reg     [     FLOWS-1:0] gap_next_reg;
  reg     [     FLOWS-1:0] gap_next_next;
  reg     [     FLOWS-1:0] sent_reg;
  reg     [     FLOWS-1:0] sent_next;

  // One forced release at a time. The target is the new expected number and
  // the mask holds the cells below it still to be released. A park bit marks
  // an arrival whose position is still taken by a cell below the target, and
  // a pending bit a parked cell that a later move has put below the target.
  reg                      force_reg;
  reg                      force_next;
  reg     [    FLOW_W-1:0] force_flow_reg;
  reg     [     FLOWS-1:0] force_sel_reg;
  reg     [    FLOW_W-1:0] force_flow_next;
  reg     [     SEQ_W-1:0] force_target_reg;
  reg     [     SEQ_W-1:0] force_target_next;
  reg     [SEQ_WINDOW-1:0] force_mask_reg;
  reg     [SEQ_WINDOW-1:0] force_mask_next;
  reg     [SEQ_WINDOW-1:0] park_reg;
  reg     [SEQ_WINDOW-1:0] park_next;
  reg     [SEQ_WINDOW-1:0] pend_reg;
  reg     [SEQ_WINDOW-1:0] pend_next;
  reg                      place_reg;
  reg     [     WIN_W-1:0] place_pos_reg;

  reg     [     FLOWS-1:0] scan_sel_reg;

  // The expected number and ready flag that a release step computes are
  // written one cycle later, so that the search does not also drive the
  // write to every flow. Readers take the pending values through the views.
  reg                      step_valid_reg;
  reg     [    FLOW_W-1:0] step_flow_reg;
  reg     [     SEQ_W-1:0] step_exp_reg;
  reg                      step_more_reg;
  reg     [     FLOWS-1:0] ready_view;

  reg     [     FLOWS-1:0] held_any;
  reg     [     FLOWS-1:0] pend_any;
  reg     [     FLOWS-1:0] known_any;
  integer                  any_index;

  always @* begin
    for (any_index = 0; any_index < FLOWS; any_index = any_index + 1) begin
      held_any[any_index]  = |held_reg[any_index];
      pend_any[any_index]  = timer_reg[any_index] == T_PEND;
      known_any[any_index] = |known_reg[any_index];
    end
  end

  integer view_index;

  always @* begin
    for (view_index = 0; view_index < FLOWS; view_index = view_index + 1) begin
      ready_view[view_index] = (step_valid_reg && (step_flow_reg == view_index[FLOW_W-1:0]))
                             ? step_more_reg : ready_reg[view_index];
    end
  end

  assign flow_ready  = ready_view;
  assign flow_pend   = pend_any;
  assign flow_held   = held_any;
  assign force_valid = force_reg;
  assign force_flow  = force_flow_reg;

  wire park_free = !force_reg && (park_reg == {SEQ_WINDOW{1'b0}});
  wire force_left = |force_mask_reg;
  wire pend_left = |pend_reg;

  // The flush control reads the store one cycle late. No forced release can
  // start while a flush runs, so the lag never lets a flush complete early.
  reg  park_idle_reg;

  always @(posedge clk) begin
    if (rst) park_idle_reg <= 1'b1;
    else park_idle_reg <= park_free;
  end

  assign park_idle = park_idle_reg;

  // ==========================================================================
  // Arrival classification
  // ==========================================================================
  // The flow of a forced release measures from its target. A position is
  // taken when the flow holds a cell there, which for an arrival inside the
  // window is a cell below the target, or for a stale copy its own twin. The
  // held row of the flow was read in the lookup cycle, and the writes below
  // go through the one-hot flow, so that no flow index drives the tables.
  reg  [    FLOW_W-1:0] arr_flow_reg;
  reg  [     WIN_W-1:0] arr_pos_reg;
  reg  [     SEQ_W-1:0] arr_dist_reg;
  reg  [     SEQ_W-1:0] arr_slide_reg;
  reg                   arr_forced_reg;
  reg  [SEQ_WINDOW-1:0] arr_below_reg;
  reg  [     FLOWS-1:0] arr_sel_reg;
  reg  [SEQ_WINDOW-1:0] arr_row_reg;
  reg                   arr_lowest_reg;

  wire [SEQ_WINDOW-1:0] arr_held = arr_row_reg;
  wire                  arr_low = |(arr_held & arr_below_reg);
  wire                  arr_taken = arr_held[arr_pos_reg];
  wire                  arr_forced_taken = arr_forced_reg && arr_taken;
  wire                  arr_parked = arr_forced_reg && park_reg[arr_pos_reg];
  wire                  arr_behind = arr_dist_reg[SEQ_W-1];
  wire                  arr_in_win = !arr_behind && (arr_dist_reg < SEQ_WINDOW[SEQ_W-1:0]);
  wire                  arr_beyond = !arr_behind && !arr_in_win;
  wire                  arr_on_time = arr_dist_reg == {SEQ_W{1'b0}};

  // The flow of a forced release is named again at the move of its target,
  // so that the held row of another flow can never reach its mask
  wire                  force_own = force_reg && (force_flow_reg == arr_flow_reg);

  // Stale copy whose twin is released, held or parked
  wire                  arr_own_held = arr_taken && !force_mask_reg[arr_pos_reg];
  wire                  arr_twin_kept = arr_forced_reg ? (arr_parked || arr_own_held) : arr_taken;
  wire                  arr_dup = arr_stale && (arr_behind || (arr_in_win && arr_twin_kept));
  wire                  arr_keep = arr_good && !arr_dup;

  // Cases of a kept cell. A move with no held cell below the target needs
  // no forced release, whatever the flow holds above it. A cell beyond the
  // window of a forced release moves its target again. The store has one
  // entry per position, so a cell whose position is taken and parked on
  // already is dropped.
  wire                  case_late = arr_keep && arr_behind;
  wire                  case_clash = arr_keep && !arr_behind && arr_taken && arr_parked;
  wire                  case_park = arr_keep && arr_in_win && arr_forced_taken && !arr_parked;
  wire                  case_hold = arr_keep && arr_in_win && !arr_forced_taken;
  wire                  case_slide = arr_keep && !arr_forced_reg && !arr_low && arr_beyond;
  wire                  case_force = arr_keep && (arr_forced_reg || arr_low) && arr_beyond;
  wire                  force_start = case_force && !arr_forced_reg && park_free;
  wire                  force_extend = case_force && arr_forced_reg && !case_clash && force_own;
  wire                  force_move = force_start || force_extend;
  wire                  force_lost = (case_force && !force_move) || case_clash;

  assign store      = case_hold || case_slide || (force_move && !arr_taken);
  assign park       = case_park || (force_move && arr_taken);
  assign store_pos  = arr_pos_reg;
  assign dropped    = case_late || force_lost;
  assign stale_elim = arr_good && arr_dup;

  // ==========================================================================
  // Arrival lookup
  // ==========================================================================
  // The distance to the base of a flow is formed in the cycle before its
  // cell is handled, when no step of that flow is taken. A move of the same
  // flow handled in the lookup cycle is forwarded, and so is a restore. The
  // cells below the target of a move are marked by their distance from the
  // expected number, or from the current target for the flow of a forced
  // release, whose held cells at or above that target and parked cells all
  // lie in the window above it. Every candidate base is compared in
  // parallel, so that the case of the cell handled in the lookup cycle only
  // selects.
  function [SEQ_WINDOW-1:0] below_mask;
    input [SEQ_W-1:0] target;
    input [SEQ_W-1:0] expected;
    reg     [SEQ_W-1:0] span;
    reg     [WIN_W-1:0] offset;
    integer             index;
    begin
      span = target - expected;
      for (index = 0; index < SEQ_WINDOW; index = index + 1) begin
        offset = index[WIN_W-1:0] - expected[WIN_W-1:0];
        below_mask[index] = (span >= SEQ_WINDOW[SEQ_W-1:0])
                         || ({{(SEQ_W - WIN_W) {1'b0}}, offset} < span);
      end
    end
  endfunction

  // Positions from the base up to the arriving cell, itself left out. Only
  // a cell inside the window is held under this mask, so the low bits of
  // the sequence numbers are enough.
  function [SEQ_WINDOW-1:0] between_mask;
    input [WIN_W-1:0] base;
    input [WIN_W-1:0] pos;
    reg     [WIN_W-1:0] place;
    integer             index;
    begin
      for (index = 0; index < SEQ_WINDOW; index = index + 1) begin
        place = index[WIN_W-1:0];
        between_mask[index] = (base <= pos) ? (place >= base && place < pos)
                                            : (place >= base || place < pos);
      end
    end
  endfunction

  // Row of the arriving flow, read through its one-hot lookup
  reg     [     SEQ_W-1:0] lookup_exp_read;
  reg     [SEQ_WINDOW-1:0] lookup_row_read;
  integer                  read_index;

  always @* begin
    lookup_exp_read = {SEQ_W{1'b0}};
    lookup_row_read = {SEQ_WINDOW{1'b0}};
    for (read_index = 0; read_index < FLOWS; read_index = read_index + 1) begin
      lookup_exp_read = lookup_exp_read | ({SEQ_W{lookup_sel[read_index]}} & exp_reg[read_index]);
      lookup_row_read = lookup_row_read
                      | ({SEQ_WINDOW{lookup_sel[read_index]}} & held_reg[read_index]);
    end
  end

  wire                  lookup_forced = force_reg && (force_flow_reg == lookup_flow);
  wire                  lookup_step = step_valid_reg && (step_flow_reg == lookup_flow);
  wire [     SEQ_W-1:0] lookup_exp = lookup_step ? step_exp_reg : lookup_exp_read;
  wire                  lookup_same = arr_flow_reg == lookup_flow;
  wire                  lookup_placed = place_reg && |(lookup_sel & force_sel_reg);
  wire [     SEQ_W-1:0] lookup_target = lookup_seq - (SEQ_WINDOW[SEQ_W-1:0] - 1'b1);

  // Candidates
  wire [     SEQ_W-1:0] dist_exp = lookup_seq - lookup_exp;
  wire [     SEQ_W-1:0] dist_target = lookup_seq - force_target_reg;
  wire [     SEQ_W-1:0] dist_slide = lookup_seq - arr_slide_reg;
  wire [SEQ_WINDOW-1:0] below_exp = below_mask(lookup_target, lookup_exp);
  wire [SEQ_WINDOW-1:0] below_slide = below_mask(lookup_target, arr_slide_reg);
  wire [SEQ_WINDOW-1:0] below_zero = below_mask(lookup_target, {SEQ_W{1'b0}});
  wire [SEQ_WINDOW-1:0] below_target = below_mask(lookup_target, force_target_reg);

  // Lowest held cell: no held cell from the base up to the arrival. The
  // read row and the forwarded writes are masked for both candidate bases,
  // so that the case of the cell handled in the lookup cycle only selects.
  wire [     WIN_W-1:0] lookup_pos = lookup_seq[WIN_W-1:0];
  wire [     WIN_W-1:0] target_low = force_target_reg[WIN_W-1:0];
  wire [     WIN_W-1:0] base_read = lookup_forced ? target_low : lookup_exp[WIN_W-1:0];
  wire [SEQ_WINDOW-1:0] between_read = between_mask(base_read, lookup_pos);
  wire [SEQ_WINDOW-1:0] between_slide = between_mask(arr_slide_reg[WIN_W-1:0], lookup_pos);
  wire                  clear_read = ~|(lookup_row_read & between_read);
  wire                  clear_slide = ~|(lookup_row_read & between_slide);

  reg  [     SEQ_W-1:0] dist_next;
  reg                   forced_next;
  reg  [SEQ_WINDOW-1:0] below_next;
  reg  [SEQ_WINDOW-1:0] row_next;
  reg                   lowest_next;

  // The row takes the store of this cycle's arrival and the placement of a
  // parked cell, the only writes that can meet a lookup of the same flow
  wire [SEQ_WINDOW-1:0] store_bit = {{(SEQ_WINDOW - 1) {1'b0}}, 1'b1} << arr_pos_reg;
  wire [SEQ_WINDOW-1:0] place_bit = {{(SEQ_WINDOW - 1) {1'b0}}, 1'b1} << place_pos_reg;
  wire                  lookup_stored = lookup_same && store;
  wire                  lookup_moved = lookup_same && (case_slide || force_move);
  wire                  store_read = |(store_bit & between_read);
  wire                  store_slide = |(store_bit & between_slide);
  wire                  place_read = |(place_bit & between_read);
  wire                  place_slide = |(place_bit & between_slide);

  always @* begin
    dist_next   = lookup_forced ? dist_target : dist_exp;
    below_next  = lookup_forced ? below_target : below_exp;
    forced_next = lookup_forced;
    row_next    = lookup_row_read;
    if (lookup_stored) begin
      row_next = row_next | store_bit;
    end
    if (lookup_placed) begin
      row_next = row_next | place_bit;
    end
    if (lookup_same && case_slide) begin
      dist_next   = dist_slide;
      below_next  = below_slide;
      forced_next = 1'b0;
    end else if (lookup_same && force_move) begin
      dist_next   = dist_slide;
      below_next  = below_slide;
      forced_next = 1'b1;
    end
    if (lookup_moved) begin
      lowest_next = clear_slide && !(lookup_stored && store_slide)
                 && !(lookup_placed && place_slide);
    end else begin
      lowest_next = clear_read && !(lookup_stored && store_read) && !(lookup_placed && place_read);
    end
    if (flush_restore) begin
      dist_next   = lookup_seq;
      below_next  = below_zero;
      forced_next = 1'b0;
      row_next    = {SEQ_WINDOW{1'b0}};
      lowest_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      arr_flow_reg   <= {FLOW_W{1'b0}};
      arr_pos_reg    <= {WIN_W{1'b0}};
      arr_dist_reg   <= {SEQ_W{1'b0}};
      arr_slide_reg  <= {SEQ_W{1'b0}};
      arr_forced_reg <= 1'b0;
      arr_below_reg  <= {SEQ_WINDOW{1'b0}};
      arr_sel_reg    <= {{(FLOWS - 1) {1'b0}}, 1'b1};
      arr_row_reg    <= {SEQ_WINDOW{1'b0}};
      arr_lowest_reg <= 1'b1;
    end else begin
      arr_flow_reg   <= lookup_flow;
      arr_pos_reg    <= lookup_seq[WIN_W-1:0];
      arr_dist_reg   <= dist_next;
      arr_slide_reg  <= lookup_target;
      arr_forced_reg <= forced_next;
      arr_below_reg  <= below_next;
      arr_sel_reg    <= lookup_sel;
      arr_row_reg    <= row_next;
      arr_lowest_reg <= lowest_next;
    end
  end

  assign arr_flow = arr_flow_reg;

  // ==========================================================================
  // Release step
  // ==========================================================================
  // The picked flow releases its lowest held cell from the expected number
  // on, searched as the first set bit at or above the expected place, else
  // the first set bit below it. The flow of a forced release searches only
  // the cells below its target. A plain pick of a flow whose forced release
  // started after the pick is void, so that the release keeps its phases.
  // The flow of a forced release is also kept one-hot, so that the release
  // step finds it from the one-hot pick, off the fanout of the pick flow.
  wire                     rel_forced = |(pick_sel & force_sel_reg);
  wire                     rel_pick = pick_valid && (pick_forced || !rel_forced);
  // Row of the picked flow, read through the one-hot pick
  reg     [SEQ_WINDOW-1:0] rel_row;
  reg     [     SEQ_W-1:0] rel_exp_read;
  reg                      rel_any_read;
  reg                      rel_ready;
  reg                      rel_pend;
  reg                      rel_gap_read;
  reg                      rel_known;
  reg                      rel_sent;
  integer                  pick_index;

  always @* begin
    rel_row      = {SEQ_WINDOW{1'b0}};
    rel_exp_read = {SEQ_W{1'b0}};
    rel_any_read = 1'b0;
    rel_ready    = 1'b0;
    rel_pend     = 1'b0;
    rel_gap_read = 1'b0;
    rel_known    = 1'b0;
    rel_sent     = 1'b0;
    for (pick_index = 0; pick_index < FLOWS; pick_index = pick_index + 1) begin
      rel_row      = rel_row | ({SEQ_WINDOW{pick_sel[pick_index]}} & held_reg[pick_index]);
      rel_exp_read = rel_exp_read | ({SEQ_W{pick_sel[pick_index]}} & exp_reg[pick_index]);
      rel_any_read = rel_any_read || (pick_sel[pick_index] && held_any[pick_index]);
      rel_ready    = rel_ready || (pick_sel[pick_index] && ready_view[pick_index]);
      rel_pend     = rel_pend || (pick_sel[pick_index] && pend_any[pick_index]);
      rel_gap_read = rel_gap_read || (pick_sel[pick_index] && gap_next_reg[pick_index]);
      rel_known    = rel_known || (pick_sel[pick_index] && known_any[pick_index]);
      rel_sent     = rel_sent || (pick_sel[pick_index] && sent_reg[pick_index]);
    end
  end

  wire    [SEQ_WINDOW-1:0] rel_held = rel_forced ? force_mask_reg : rel_row;
  wire                     rel_step = step_valid_reg && (step_flow_reg == rel_flow);
  wire    [     SEQ_W-1:0] rel_exp = rel_step ? step_exp_reg : rel_exp_read;
  wire    [     WIN_W-1:0] rel_base = rel_exp[WIN_W-1:0];
  wire    [    HIGH_W-1:0] rel_high = rel_exp[SEQ_W-1:WIN_W];
  wire                     rel_any = rel_forced ? force_left : rel_any_read;

  reg     [SEQ_WINDOW-1:0] rel_upper;
  integer                  bit_index;

  always @* begin
    for (bit_index = 0; bit_index < SEQ_WINDOW; bit_index = bit_index + 1) begin
      rel_upper[bit_index] = rel_held[bit_index] && (bit_index[WIN_W-1:0] >= rel_base);
    end
  end

  wire             upper_found;
  wire [WIN_W-1:0] upper_pos;
  wire [WIN_W-1:0] lower_pos;

  atq_rsq_first #(
      .WIDTH(SEQ_WINDOW)
  ) u_upper (
      .bits (rel_upper),
      .found(upper_found),
      .index(upper_pos)
  );

  atq_rsq_first #(
      .WIDTH(SEQ_WINDOW)
  ) u_lower (
      .bits (rel_held),
      .found(),
      .index(lower_pos)
  );

  // The upper sequence bits are incremented alongside the search, so that
  // only a select follows it.
  wire [HIGH_W-1:0] high_plus1 = rel_high + 1'b1;
  wire [HIGH_W-1:0] high_plus2 = rel_high + {{(HIGH_W - 2) {1'b0}}, 2'd2};
  wire rel_wrap = !upper_found;
  wire rel_last = &rel_pos;
  wire [HIGH_W-1:0] next_high = rel_wrap ? high_plus2 : high_plus1;
  wire [SEQ_W-1:0] rel_seq = {rel_wrap ? high_plus1 : rel_high, rel_pos};
  wire [SEQ_W-1:0]      rel_next_seq = rel_last ? {next_high, {WIN_W{1'b0}}}
                                                : {rel_seq[SEQ_W-1:WIN_W], rel_seq[WIN_W-1:0] + 1'b1};

  wire [SEQ_WINDOW-1:0] rel_later = {rel_row[0], rel_row[SEQ_WINDOW-1:1]};
  wire rel_more = rel_later[rel_pos];
  wire rel_skip = rel_pos != rel_base;
  wire [WIN_W-1:0] rel_offset = rel_pos - rel_base;

  assign rel_flow = pick_flow;
  assign rel_pos = upper_found ? upper_pos : lower_pos;
  assign rel_gap = rel_gap_read || rel_skip;

  // A flush discards held cells only in the steps that flush_step allows
  assign rel_go  = rel_pick && rel_any
                && (flush_active ? flush_step : (rel_ready || rel_pend || rel_forced));

  // The step that releases a cell below the target places the parked cell
  // of the same position in the next cycle, when no arrival writes the held
  // table. The forced release ends at a pick with no cell below the target
  // left, during a flush too, so that the flush can discard the placed cells.
  wire rel_place = rel_go && rel_forced && park_reg[rel_pos];
  wire rel_settle = rel_pick && rel_forced && !force_left && !pend_left;
  wire settle_skip = rel_exp != force_target_reg;
  wire settle_ready = rel_row[force_target_reg[WIN_W-1:0]]
                   || (place_reg && (place_pos_reg == force_target_reg[WIN_W-1:0]));
  wire rel_idle_pend = rel_pick && !rel_any && rel_pend && !rel_forced && !flush_active;

  // A pending flow with nothing held sends its gap alone, so that reassembly
  // discards the open packet and returns its credits. The next cell of the
  // flow may need exactly those credits to be sent. The known-loss count is
  // read again at the pick, because a skip can take it to zero after the
  // expiry.
  assign gap_alone = rel_idle_pend && rel_known && rel_sent;

  // The hard block keeps a release off the flow of the cell handled in the
  // same cycle. The mask of a move still leaves out such a release, so that
  // the place proof holds without modelling the block.
  wire [SEQ_WINDOW-1:0] rel_taken = (rel_go && (rel_flow == arr_flow_reg))
                                  ? ({{(SEQ_WINDOW - 1) {1'b0}}, 1'b1} << rel_pos)
                                  : {SEQ_WINDOW{1'b0}};

  assign place_valid = place_reg;
  assign place_flow  = force_flow_reg;
  assign place_pos   = place_pos_reg;

  // ==========================================================================
  // Gap cover
  // ==========================================================================
  // Numbers skipped by a timed-out gap are taken off the lost count in the
  // next cycle, off the path of the search. In between the timer of the
  // flow may read as running, which no decision depends on. The known-loss
  // count also takes off the numbers that a step of a forced release, its
  // end or a window move skips, each one cycle later. No flow is stepped in
  // the cycle of its own arrival, so the skip of a step and that of a move
  // never fall on one flow in one cycle.
  reg              cover_valid_reg;
  reg [FLOW_W-1:0] cover_flow_reg;
  reg [ WIN_W-1:0] cover_count_reg;
  reg              cover_forced_reg;
  reg              settle_valid_reg;
  reg [ SEQ_W-1:0] settle_count_reg;
  reg              slide_valid_reg;
  reg [FLOW_W-1:0] slide_flow_reg;
  reg [ SEQ_W-1:0] slide_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      cover_valid_reg  <= 1'b0;
      cover_flow_reg   <= {FLOW_W{1'b0}};
      cover_count_reg  <= {WIN_W{1'b0}};
      cover_forced_reg <= 1'b0;
      settle_valid_reg <= 1'b0;
      settle_count_reg <= {SEQ_W{1'b0}};
      slide_valid_reg  <= 1'b0;
      slide_flow_reg   <= {FLOW_W{1'b0}};
      slide_count_reg  <= {SEQ_W{1'b0}};
    end else begin
      cover_valid_reg  <= rel_go && rel_skip && rel_pend && !rel_forced && !flush_restore;
      cover_flow_reg   <= rel_flow;
      cover_count_reg  <= rel_offset;
      cover_forced_reg <= rel_go && rel_skip && rel_forced && !flush_restore;
      settle_valid_reg <= rel_settle && !flush_restore;
      settle_count_reg <= force_target_reg - rel_exp;
      slide_valid_reg  <= case_slide && !flush_restore;
      slide_flow_reg   <= arr_flow_reg;
      slide_count_reg  <= arr_dist_reg - (SEQ_WINDOW[SEQ_W-1:0] - 1'b1);
    end
  end

  wire [SEQ_W-1:0] cover_count_wide = {{(SEQ_W - WIN_W) {1'b0}}, cover_count_reg};
  wire             skip_valid = cover_valid_reg || cover_forced_reg || settle_valid_reg;
  wire [SEQ_W-1:0] skip_count = settle_valid_reg ? settle_count_reg : cover_count_wide;

  always @(posedge clk) begin
    if (rst) begin
      step_valid_reg <= 1'b0;
      step_flow_reg  <= {FLOW_W{1'b0}};
      step_exp_reg   <= {SEQ_W{1'b0}};
      step_more_reg  <= 1'b0;
    end else begin
      step_valid_reg <= rel_go && !flush_restore;
      step_flow_reg  <= rel_flow;
      step_exp_reg   <= rel_next_seq;
      step_more_reg  <= rel_more;
    end
  end

  // ==========================================================================
  // Slot count turn
  // ==========================================================================
  // Timer starts and ages carry one bit above the slot count, which toggles
  // when the count wraps. A running timer then stays at or above any GAP_AGE
  // for more than a turn of the count, far longer than the scan takes to
  // reach it. The bit is formed from the count itself, so that it is exact
  // in the cycle of the wrap too.
  reg  slot_top_reg;
  reg  slot_turn_reg;

  wire slot_wrap = slot_top_reg && !slot_count[`ATQ_SLOT_W-1];
  wire slot_turn = slot_turn_reg ^ slot_wrap;

  always @(posedge clk) begin
    if (rst) begin
      slot_top_reg  <= 1'b0;
      slot_turn_reg <= 1'b0;
    end else begin
      slot_top_reg  <= slot_count[`ATQ_SLOT_W-1];
      slot_turn_reg <= slot_turn;
    end
  end

  // ==========================================================================
  // Timer scan
  // ==========================================================================
  // One flow is compared per cycle, so an expiry is seen at most FLOWS
  // cycles after the gap age is reached. The flow is kept one-hot.
  reg     [SEQ_W-1:0] scan_start;
  reg                 scan_turn;
  reg                 scan_run;
  reg                 scan_held;
  reg                 scan_sent;
  reg                 scan_known;
  integer             scan_index;

  always @* begin
    scan_start = {SEQ_W{1'b0}};
    scan_turn  = 1'b0;
    scan_run   = 1'b0;
    scan_held  = 1'b0;
    scan_sent  = 1'b0;
    scan_known = 1'b0;
    for (scan_index = 0; scan_index < FLOWS; scan_index = scan_index + 1) begin
      scan_start = scan_start | ({SEQ_W{scan_sel_reg[scan_index]}} & start_reg[scan_index]);
      scan_turn  = scan_turn || (scan_sel_reg[scan_index] && start_turn_reg[scan_index]);
      scan_run   = scan_run || (scan_sel_reg[scan_index] && (timer_reg[scan_index] == T_RUN));
      scan_held  = scan_held || (scan_sel_reg[scan_index] && held_any[scan_index]);
      scan_sent  = scan_sent || (scan_sel_reg[scan_index] && sent_reg[scan_index]);
      scan_known = scan_known || (scan_sel_reg[scan_index] && known_any[scan_index]);
    end
  end

  wire    [   SEQ_W:0] scan_age = {slot_turn, slot_count} - {scan_turn, scan_start};
  wire                 scan_expired = scan_run && (scan_age >= {1'b0, cfg_gap_age});

  // ==========================================================================
  // Flow state update
  // ==========================================================================
  reg     [LOST_W-1:0] lost_base;
  reg     [  LOST_W:0] lost_sum;
  reg     [       1:0] lost_count;
  reg                  lost_add;
  reg                  cover_hit;
  reg     [ FLOWS-1:0] lost_none;
  reg                  own_add;
  reg     [ FLOWS-1:0] arm_start;
  reg                  skip_hit;
  reg                  slide_hit;
  reg     [ SEQ_W-1:0] known_drop;
  reg     [LOST_W-1:0] known_base;
  reg     [LOST_W-1:0] known_up;
  reg                  known_add;
  integer              flow;

  always @* begin
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      exp_next[flow]   = exp_reg[flow];
      held_next[flow]  = held_reg[flow];
      lost_next[flow]  = lost_reg[flow];
      known_next[flow] = known_reg[flow];
      timer_next[flow] = timer_reg[flow];
      start_next[flow] = start_reg[flow];
    end
    ready_next        = ready_reg;
    start_turn_next   = start_turn_reg;
    gap_next_next     = gap_next_reg;
    sent_next         = sent_reg;
    force_next        = force_reg;
    force_flow_next   = force_flow_reg;
    force_target_next = force_target_reg;
    force_mask_next   = force_mask_reg;
    park_next         = park_reg;
    pend_next         = pend_reg;
    lost_base         = {LOST_W{1'b0}};
    lost_sum          = {(LOST_W + 1) {1'b0}};
    lost_count        = 2'd0;
    lost_add          = 1'b0;
    cover_hit         = 1'b0;
    lost_none         = {FLOWS{1'b0}};
    own_add           = 1'b0;
    arm_start         = {FLOWS{1'b0}};
    skip_hit          = 1'b0;
    slide_hit         = 1'b0;
    known_drop        = {SEQ_W{1'b0}};
    known_base        = {LOST_W{1'b0}};
    known_up          = {LOST_W{1'b0}};
    known_add         = 1'b0;

    // Write of the last release step
    if (step_valid_reg) begin
      exp_next[step_flow_reg]   = step_exp_reg;
      ready_next[step_flow_reg] = step_more_reg;
    end

    // Expiry found by the scan. A flow with nothing held is pending too when
    // it has a known loss and has released a cell since its last gap alone,
    // because reassembly can then hold an open packet that cannot complete,
    // and its pick sends the gap alone. Every restart below overrides it.
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (scan_expired && scan_sel_reg[flow]) begin
        timer_next[flow] = (scan_held || (scan_sent && scan_known)) ? T_PEND : T_WAIT;
      end
    end

    // Lost cells: the cover of the last step, a sole-copy failure of known
    // flow, every flow on a blind failure, and a cell beyond the window
    // while the park store is taken
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      cover_hit = cover_valid_reg && (cover_flow_reg == flow[FLOW_W-1:0]);
      lost_base = lost_reg[flow];
      if (cover_hit) begin
        lost_base = (lost_reg[flow] > {{(LOST_W - WIN_W) {1'b0}}, cover_count_reg})
                  ? lost_reg[flow] - {{(LOST_W - WIN_W) {1'b0}}, cover_count_reg}
                  : {LOST_W{1'b0}};
      end
      lost_count = {1'b0, gap_arm_all_in}
                 + {1'b0, fail_arm && (fail_flow == flow[FLOW_W-1:0])}
                 + {1'b0, force_lost && arr_sel_reg[flow]};
      lost_add = lost_count != 2'd0;
      lost_sum = {1'b0, lost_base} + {{(LOST_W - 1) {1'b0}}, lost_count};
      lost_next[flow] = lost_sum[LOST_W] ? {LOST_W{1'b1}} : lost_sum[LOST_W-1:0];

      // A loss of the flow's own starts a stopped or waiting timer, and
      // restarts it in any state while the flow holds nothing. With cells
      // held the next move of the expected number restarts it.
      own_add = (fail_arm && (fail_flow == flow[FLOW_W-1:0])) || (force_lost && arr_sel_reg[flow]);
      arm_start[flow] = (lost_add && (timer_reg[flow] == T_IDLE || timer_reg[flow] == T_WAIT))
                     || (own_add && !held_any[flow]);

      // The empty count is found from the registers, off the adders
      lost_none[flow] = !lost_add
                     && ((lost_reg[flow] == {LOST_W{1'b0}})
                         || (cover_hit
                             && (lost_reg[flow] <= {{(LOST_W - WIN_W) {1'b0}}, cover_count_reg})));
    end

    // Known losses: a loss of the flow's own or a late cell adds one, and
    // the numbers skipped by the last step or move come off. The increment
    // arrives late in the cycle, so it only selects.
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      skip_hit   = skip_valid && (cover_flow_reg == flow[FLOW_W-1:0]);
      slide_hit  = slide_valid_reg && (slide_flow_reg == flow[FLOW_W-1:0]);
      known_drop = skip_hit ? skip_count : slide_count_reg;
      known_base = known_reg[flow];
      if (skip_hit || slide_hit) begin
        known_base = (known_reg[flow] > known_drop) ? known_reg[flow] - known_drop : {LOST_W{1'b0}};
      end
      known_up = (&known_base) ? known_base : known_base + 1'b1;
      known_add = (fail_arm && (fail_flow == flow[FLOW_W-1:0]))
               || ((force_lost || case_late) && arr_sel_reg[flow]);
      known_next[flow] = known_add ? known_up : known_base;
    end

    // Arrival, written through the one-hot flow
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (store && arr_sel_reg[flow]) begin
        held_next[flow][store_pos] = 1'b1;
        if (case_hold && arr_on_time) begin
          ready_next[flow] = 1'b1;
        end
        if (case_slide) begin
          exp_next[flow]      = arr_slide_reg;
          ready_next[flow]    = arr_held[arr_slide_reg[WIN_W-1:0]];
          gap_next_next[flow] = 1'b1;
        end
        // A cell held below every other held cell restarts the timer too,
        // so that a timed gap never skips a cell sent before it
        if (case_slide && (lost_reg[flow] != {LOST_W{1'b0}})) begin
          timer_next[flow]      = T_RUN;
          start_next[flow]      = slot_count;
          start_turn_next[flow] = slot_turn;
        end else if (case_hold && !arr_on_time && arr_lowest_reg && timer_reg[flow] != T_IDLE) begin
          timer_next[flow]      = T_RUN;
          start_next[flow]      = slot_count;
          start_turn_next[flow] = slot_turn;
        end
      end
    end
    if (park) begin
      park_next[store_pos] = 1'b1;
    end
    if (force_start) begin
      force_next        = 1'b1;
      force_flow_next   = arr_flow;
      force_target_next = arr_slide_reg;
      force_mask_next   = arr_held & arr_below_reg & ~rel_taken;
    end
    if (force_extend) begin
      force_target_next = arr_slide_reg;
      force_mask_next   = force_mask_reg | (arr_held & arr_below_reg & ~rel_taken);
      pend_next         = pend_reg | (park_reg & arr_below_reg);
    end

    // Release, written through the one-hot pick
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (rel_go && pick_sel[flow]) begin
        held_next[flow][rel_pos] = 1'b0;
        gap_next_next[flow]      = 1'b0;
        sent_next[flow]          = 1'b1;
        timer_next[flow]         = T_RUN;
        start_next[flow]         = slot_count;
        start_turn_next[flow]    = slot_turn;
      end
      if (rel_settle && pick_sel[flow]) begin
        exp_next[flow]      = force_target_reg;
        gap_next_next[flow] = gap_next_reg[flow] || settle_skip;
        ready_next[flow]    = settle_ready;
        if (lost_reg[flow] != {LOST_W{1'b0}}) begin
          timer_next[flow]      = T_RUN;
          start_next[flow]      = slot_count;
          start_turn_next[flow] = slot_turn;
        end
      end
      if (rel_idle_pend && pick_sel[flow]) begin
        timer_next[flow] = T_WAIT;
      end
      if (gap_alone && pick_sel[flow]) begin
        sent_next[flow] = 1'b0;
      end
    end
    if (rel_go && rel_forced) begin
      force_mask_next[rel_pos] = 1'b0;
    end
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (place_reg && force_sel_reg[flow]) begin
        held_next[flow][place_pos_reg] = 1'b1;
      end
    end
    if (place_reg) begin
      park_next[place_pos_reg]       = 1'b0;
      pend_next[place_pos_reg]       = 1'b0;
      force_mask_next[place_pos_reg] = pend_reg[place_pos_reg];
    end
    if (rel_settle) begin
      force_next = 1'b0;
    end

    // Arming, after the release so that it overrides the wait of a pick
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (arm_start[flow]) begin
        timer_next[flow]      = T_RUN;
        start_next[flow]      = slot_count;
        start_turn_next[flow] = slot_turn;
      end
    end

    // A flow with no lost cell has no timer
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (lost_none[flow]) begin
        timer_next[flow] = T_IDLE;
      end
    end

    // Restore at the end of an egress flush
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (clear_copy[flow>>CLEAR_SHIFT]) begin
        exp_next[flow]        = {SEQ_W{1'b0}};
        held_next[flow]       = {SEQ_WINDOW{1'b0}};
        lost_next[flow]       = {LOST_W{1'b0}};
        known_next[flow]      = {LOST_W{1'b0}};
        timer_next[flow]      = T_IDLE;
        start_next[flow]      = {SEQ_W{1'b0}};
        start_turn_next[flow] = 1'b0;
        ready_next[flow]      = 1'b0;
        gap_next_next[flow]   = 1'b0;
        sent_next[flow]       = 1'b0;
      end
    end
    if (clear_copy[CLEAR_FORCE]) begin
      force_next      = 1'b0;
      force_mask_next = {SEQ_WINDOW{1'b0}};
      park_next       = {SEQ_WINDOW{1'b0}};
      pend_next       = {SEQ_WINDOW{1'b0}};
    end
  end

  integer reg_index;

  always @(posedge clk) begin
    if (rst) begin
      for (reg_index = 0; reg_index < FLOWS; reg_index = reg_index + 1) begin
        exp_reg[reg_index]   <= {SEQ_W{1'b0}};
        held_reg[reg_index]  <= {SEQ_WINDOW{1'b0}};
        lost_reg[reg_index]  <= {LOST_W{1'b0}};
        known_reg[reg_index] <= {LOST_W{1'b0}};
        timer_reg[reg_index] <= T_IDLE;
        start_reg[reg_index] <= {SEQ_W{1'b0}};
      end
      start_turn_reg   <= {FLOWS{1'b0}};
      ready_reg        <= {FLOWS{1'b0}};
      gap_next_reg     <= {FLOWS{1'b0}};
      sent_reg         <= {FLOWS{1'b0}};
      force_reg        <= 1'b0;
      force_flow_reg   <= {FLOW_W{1'b0}};
      force_sel_reg    <= {FLOWS{1'b0}};
      force_target_reg <= {SEQ_W{1'b0}};
      force_mask_reg   <= {SEQ_WINDOW{1'b0}};
      park_reg         <= {SEQ_WINDOW{1'b0}};
      pend_reg         <= {SEQ_WINDOW{1'b0}};
      place_reg        <= 1'b0;
      place_pos_reg    <= {WIN_W{1'b0}};
      scan_sel_reg     <= {{(FLOWS - 1) {1'b0}}, 1'b1};
    end else begin
      for (reg_index = 0; reg_index < FLOWS; reg_index = reg_index + 1) begin
        exp_reg[reg_index]   <= exp_next[reg_index];
        held_reg[reg_index]  <= held_next[reg_index];
        lost_reg[reg_index]  <= lost_next[reg_index];
        known_reg[reg_index] <= known_next[reg_index];
        timer_reg[reg_index] <= timer_next[reg_index];
        start_reg[reg_index] <= start_next[reg_index];
      end
      start_turn_reg <= start_turn_next;
      ready_reg <= ready_next;
      gap_next_reg <= gap_next_next;
      sent_reg <= sent_next;
      force_reg <= force_next;
      force_flow_reg <= force_flow_next;
      force_sel_reg    <= force_next ? ({{(FLOWS - 1) {1'b0}}, 1'b1} << force_flow_next)
                                     : {FLOWS{1'b0}};
      force_target_reg <= force_target_next;
      force_mask_reg <= force_mask_next;
      park_reg <= park_next;
      pend_reg <= pend_next;
      place_reg <= rel_place && !flush_restore;
      place_pos_reg <= rel_pos;
      scan_sel_reg <= {scan_sel_reg[FLOWS-2:0], scan_sel_reg[FLOWS-1]};
    end
  end

endmodule
