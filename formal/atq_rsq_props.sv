// ============================================================================
// atq_rsq_props.sv : formal harness for one resequencer
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_props #(
    parameter N_PORTS    = 4,
    parameter CELL_DEPTH = 8,
    parameter SEQ_WINDOW = 4,
    parameter SPAN       = 8,
    parameter PART       = 0
) (
    input wire                      clk,
    input wire                      rst,
    input wire [               1:0] link_request,
    input wire [   `ATQ_BEAT_W-1:0] link_data0,
    input wire [   `ATQ_BEAT_W-1:0] link_data1,
    input wire [               1:0] verdict_crc_ok,
    input wire [               1:0] verdict_sb_ok,
    input wire [               1:0] verdict_sb_unc,
    input wire [`ATQ_SB_DATA_W-1:0] verdict_sb_id0,
    input wire [`ATQ_SB_DATA_W-1:0] verdict_sb_id1,
    input wire [               1:0] answer_elim,
    input wire [               1:0] answer_stale,
    input wire [               1:0] answer_sole,
    input wire                      arm_all,
    input wire                      free_valid,
    input wire [   `ATQ_ADDR_W-1:0] free_addr,
    input wire                      credit_ready,
    input wire [   `ATQ_SLOT_W-1:0] gap_age,
    input wire                      flush_active,
    input wire                      flush_restore_early,
    input wire                      issue,
    input wire [   `ATQ_PORT_W-1:0] watch_src,
    input wire [  `ATQ_CLASS_W-1:0] watch_class,
    input wire [    `ATQ_SEQ_W-1:0] watch_seq,
    input wire [   `ATQ_SLOT_W-1:0] slot_free
);

  localparam BEAT_W = `ATQ_BEAT_W;
  localparam SEQ_W = `ATQ_SEQ_W;
  localparam ADDR_W = `ATQ_ADDR_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam CLASS_W = `ATQ_CLASS_W;
  localparam COUNT_W = $clog2(CELL_DEPTH + 1) + 1;
  localparam RAM_AW = $clog2(CELL_DEPTH);
  localparam RECENT = `ATQ_SLOT_CYCLES;
  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;
  wire [ `ATQ_SLOT_W-1:0] slot_count;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // Outlet links and verdicts
  // --------------------------------------------------------------------------
  // A cell holds its link for a whole slot and gets its verdict at phase 0 of
  // the next slot, with the twin answer one cycle later, as the plane monitor
  // and the twin records deliver them.
  reg  [       1:0] link_busy_reg;
  reg  [       1:0] verdict_reg;
  reg  [       1:0] answer_reg;
  reg  [BEAT_W-1:0] head_reg                                               [0:1];
  reg  [BEAT_W-1:0] verdict_head_reg                                       [0:1];
  reg  [       1:0] good_reg;
  wire [       1:0] link_valid = slot_start ? link_request : link_busy_reg;
  wire [       1:0] verdict = verdict_reg & {2{slot_start}};

  always @(posedge clk) begin
    if (rst) begin
      link_busy_reg <= 2'b00;
      verdict_reg   <= 2'b00;
      answer_reg    <= 2'b00;
      good_reg      <= 2'b00;
    end else begin
      link_busy_reg <= link_valid;
      if (slot_phase == LAST_PHASE) verdict_reg <= link_valid;
      else if (slot_start) verdict_reg <= 2'b00;
      answer_reg <= verdict;
      good_reg   <= verdict & verdict_crc_ok & verdict_sb_ok;
    end
  end

  always @(posedge clk) begin
    if (slot_start) begin
      head_reg[0]         <= link_data0;
      head_reg[1]         <= link_data1;
      verdict_head_reg[0] <= head_reg[0];
      verdict_head_reg[1] <= head_reg[1];
    end
  end

  // --------------------------------------------------------------------------
  // Resequencer under proof
  // --------------------------------------------------------------------------
  wire                   rel_valid;
  wire [     ADDR_W-1:0] rel_addr;
  wire [     PORT_W-1:0] rel_src;
  wire [    CLASS_W-1:0] rel_class;
  wire                   rsq_idle;

  // Part 3 drives the slot count of the resequencer from a free input
  wire [`ATQ_SLOT_W-1:0] slot_rsq = (PART == 3) ? slot_free : slot_count;

  atq_rsq #(
      .N_PORTS   (N_PORTS),
      .PORT_INDEX(0),
      .CELL_DEPTH(CELL_DEPTH),
      .SEQ_WINDOW(SEQ_WINDOW)
  ) u_rsq (
      .clk                (clk),
      .rst                (rst),
      .slot_phase         (slot_phase),
      .slot_start         (slot_start),
      .slot_count         (slot_rsq),
      .s_p0_valid         (link_valid[0]),
      .s_p0_data          (link_data0),
      .s_p0_sb            ({`ATQ_SB_CODE_W{1'b0}}),
      .s_p1_valid         (link_valid[1]),
      .s_p1_data          (link_data1),
      .s_p1_sb            ({`ATQ_SB_CODE_W{1'b0}}),
      .chk_p0_valid       (verdict[0]),
      .chk_p0_crc_ok      (verdict_crc_ok[0]),
      .chk_p0_sb_ok       (verdict_sb_ok[0]),
      .chk_p0_sb_id       (verdict_sb_id0),
      .chk_p0_sb_unc      (verdict_sb_unc[0]),
      .chk_p1_valid       (verdict[1]),
      .chk_p1_crc_ok      (verdict_crc_ok[1]),
      .chk_p1_sb_ok       (verdict_sb_ok[1]),
      .chk_p1_sb_id       (verdict_sb_id1),
      .chk_p1_sb_unc      (verdict_sb_unc[1]),
      .tw_p0_out_valid    (answer_reg[0]),
      .tw_p0_out_elim     (answer_elim[0]),
      .tw_p0_out_stale    (answer_stale[0]),
      .tw_p0_out_sole     (answer_sole[0]),
      .tw_p1_out_valid    (answer_reg[1]),
      .tw_p1_out_elim     (answer_elim[1]),
      .tw_p1_out_stale    (answer_stale[1]),
      .tw_p1_out_sole     (answer_sole[1]),
      .gap_arm_all_in     (arm_all),
      .gap_arm_all_out    (),
      .rel_valid          (rel_valid),
      .rel_addr           (rel_addr),
      .rel_src            (rel_src),
      .rel_class          (rel_class),
      .rel_first          (),
      .rel_last           (),
      .rel_index          (),
      .rel_bytes          (),
      .rel_pkt_len        (),
      .gap_valid          (),
      .gap_src            (),
      .gap_class          (),
      .rd_req             (1'b0),
      .rd_addr            ({ADDR_W{1'b0}}),
      .rd_valid           (),
      .rd_cell            (),
      .rd_unc             (),
      .free_valid         (free_valid),
      .free_addr          (free_addr),
      .rsq_credit_valid   (),
      .rsq_credit_ready   (credit_ready),
      .rsq_credit_src     (),
      .rsq_credit_prot    (),
      .rsq_credit_count   (),
      .cfg_gap_age        (gap_age),
      .flush_active       (flush_active),
      .flush_restore_early(flush_restore_early),
      .rsq_idle           (rsq_idle),
      .rsq_force_idle     (),
      .ev                 ()
  );

  // Restore as the unit applies it, one cycle after its early form
  wire                  flush_restore = u_rsq.u_flow.flush_restore;

  // --------------------------------------------------------------------------
  // Places of the cell RAM
  // --------------------------------------------------------------------------
  // Observed at the ports of the RAM wrapper and of the free list. A place is
  // in use from its write until the free list takes it back, and released
  // from its release until the reassembly frees it.
  wire                  write_valid = u_rsq.u_buf.wr_valid;
  wire [    RAM_AW-1:0] write_addr = u_rsq.u_buf.wr_addr[RAM_AW-1:0];
  wire [    BEAT_W-1:0] write_head = u_rsq.u_buf.wr_cell[BEAT_W-1:0];
  wire                  list_valid = u_rsq.u_free.free_valid;
  wire [    RAM_AW-1:0] list_addr = u_rsq.u_free.free_addr[RAM_AW-1:0];

  reg  [CELL_DEPTH-1:0] in_use_reg;
  reg  [CELL_DEPTH-1:0] released_reg;
  reg  [CELL_DEPTH-1:0] watched_reg;
  reg  [    RECENT-1:0] recent_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_use_reg   <= {CELL_DEPTH{1'b0}};
      released_reg <= {CELL_DEPTH{1'b0}};
      watched_reg  <= {CELL_DEPTH{1'b0}};
      recent_reg   <= {RECENT{1'b0}};
    end else begin
      if (list_valid) in_use_reg[list_addr] <= 1'b0;
      if (write_valid) in_use_reg[write_addr] <= 1'b1;
      if (free_valid) released_reg[free_addr[RAM_AW-1:0]] <= 1'b0;
      if (rel_valid) released_reg[rel_addr[RAM_AW-1:0]] <= 1'b1;
      if (write_valid)
        watched_reg[write_addr] <= write_head[`ATQ_HDR_SRC] == watch_src &&
          write_head[`ATQ_HDR_CLASS] == watch_class && write_head[`ATQ_HDR_SEQ] == watch_seq;
      recent_reg <= {recent_reg[RECENT-2:0], list_valid};
    end
  end

  function [COUNT_W-1:0] ones;
    input [CELL_DEPTH-1:0] bits;
    integer index;
    begin
      ones = {COUNT_W{1'b0}};
      for (index = 0; index < CELL_DEPTH; index = index + 1)
      ones = ones + {{(COUNT_W - 1) {1'b0}}, bits[index]};
    end
  endfunction

  function [COUNT_W-1:0] recent_ones;
    input [RECENT-1:0] bits;
    integer index;
    begin
      recent_ones = {COUNT_W{1'b0}};
      for (index = 0; index < RECENT; index = index + 1)
      recent_ones = recent_ones + {{(COUNT_W - 1) {1'b0}}, bits[index]};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Watched cell
  // --------------------------------------------------------------------------
  // One sequence number of one flow, both free. The ingress counter of that
  // flow advances by one per issue, and a cell of the flow reaches the
  // outlet only while it is among the last SPAN numbers issued, counting an
  // issue in the same cycle, which is the credit bound on cells in flight.
  // A new issue of the watched number starts its count again.
  reg  [  SEQ_W-1:0] issued_reg;
  reg  [        1:0] delivered_reg;
  reg                passed_reg;
  reg  [ PORT_W-1:0] src_reg;
  reg  [CLASS_W-1:0] class_reg;
  reg  [  SEQ_W-1:0] seq_reg;

  wire               watch_issue = issue && issued_reg == watch_seq;
  wire               watch_release = rel_valid && watched_reg[rel_addr[RAM_AW-1:0]];

  function is_watched;
    input [BEAT_W-1:0] head;
    begin
      is_watched = head[`ATQ_HDR_SRC] == watch_src && head[`ATQ_HDR_CLASS] == watch_class &&
          head[`ATQ_HDR_SEQ] == watch_seq;
    end
  endfunction

  function issued_recently;
    input [BEAT_W-1:0] head;
    reg [SEQ_W-1:0] age;
    begin
      age = issued_reg + {{(SEQ_W - 1) {1'b0}}, issue} - head[`ATQ_HDR_SEQ];
      issued_recently = head[`ATQ_HDR_SRC] != watch_src || head[`ATQ_HDR_CLASS] != watch_class ||
          (age != {SEQ_W{1'b0}} && age <= SPAN);
    end
  endfunction

  wire [1:0] answer_watched = answer_reg & good_reg & {is_watched(
      verdict_head_reg[1]
  ), is_watched(
      verdict_head_reg[0]
  )};

  always @(posedge clk) begin
    if (rst || flush_restore) begin
      issued_reg    <= {SEQ_W{1'b0}};
      delivered_reg <= 2'd0;
      passed_reg    <= 1'b0;
    end else begin
      if (issue) issued_reg <= issued_reg + 1'b1;
      if (watch_issue) delivered_reg <= 2'd0;
      else if (watch_release && delivered_reg != 2'd3) delivered_reg <= delivered_reg + 1'b1;
      if (watch_issue) passed_reg <= 1'b0;
      else if (answer_watched != 2'b00) passed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    src_reg   <= watch_src;
    class_reg <= watch_class;
    seq_reg   <= watch_seq;
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Copies of one pair carry the same header. The twin records eliminate a
  // good copy once a copy of the same number has passed its outlet check,
  // and the plane 1 copy when both pass in one cycle, unless the record is
  // gone and the copy is stale. A cell arrives only
  // with a place for it in the egress RAM, counting places freed in the last
  // slot as taken, because the free list reads them ahead.
  reg flush_restore_reg;
  reg flush_active_reg;

  always @(posedge clk) begin
    flush_restore_reg <= flush_restore;
    flush_active_reg  <= flush_active;
  end

  wire [COUNT_W-1:0] places_taken = ones(
      in_use_reg
  ) + recent_ones(
      recent_reg
  ) + {{(COUNT_W - 1) {1'b0}}, verdict[0]} + {{(COUNT_W - 1) {1'b0}}, verdict[1]};

  always @* begin
    assume (rst == !started_reg);
    if (started_reg) begin
      assume (watch_src == src_reg);
      assume (watch_class == class_reg);
      assume (watch_seq == seq_reg);
    end
    assume (watch_src < N_PORTS);

    // Part 3 leaves the inputs of the flow tables free and needs none of
    // the rules below
    if (PART != 3) begin
      // Headers name this egress and a real ingress. A corrupted header fails
      // its verdict, and its sideband identity stays free.
      if (slot_start && link_request[0]) begin
        assume (link_data0[`ATQ_HDR_SRC] < N_PORTS && link_data0[`ATQ_HDR_DEST] == 0);
        assume (issued_recently(link_data0));
      end
      if (slot_start && link_request[1]) begin
        assume (link_data1[`ATQ_HDR_SRC] < N_PORTS && link_data1[`ATQ_HDR_DEST] == 0);
        assume (issued_recently(link_data1));
      end

      // Elimination by the twin records
      if (answer_watched[0]) begin
        assume (answer_stale[0] ? !answer_elim[0] : (answer_elim[0] == passed_reg));
      end
      if (answer_watched[1]) begin
        assume (answer_stale[1] ? !answer_elim[1]
                                : (answer_elim[1] == (passed_reg || answer_watched[0])));
      end

      // Room in the egress RAM
      if (verdict != 2'b00) assume (places_taken <= CELL_DEPTH);

      // Frees of released places only
      if (free_valid) assume (free_addr < CELL_DEPTH && released_reg[free_addr[RAM_AW-1:0]]);

      // Flush sequence of the flush control
      if (flush_restore) assume (flush_active && rsq_idle);
      if (flush_restore_reg) assume (!flush_active);
      if (flush_active_reg && !flush_restore_reg) assume (flush_active);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Part 0 checks the order of one flow, part 1 the places of the RAM,
  // part 2 the gap timer rule and part 3 the expiry of the gap timer
  always @* begin
    if (!rst && PART == 0) begin
      a_no_repeat : assert (delivered_reg <= 2'd1);
    end
    if (!rst && PART == 1) begin
      a_place_free : assert (!write_valid || !in_use_reg[write_addr]);
    end
  end

  // --------------------------------------------------------------------------
  // Place invariants
  // --------------------------------------------------------------------------
  // Every place of the cell RAM is in exactly one spot: on the free list
  // (fresh, ring, ring read, prefetch queue) or in use (held table, park
  // table, release pipeline, released, discard queue). A place that is in
  // use need not be anywhere, because a cell stored twice at one window
  // position overwrites its table entry and that place is never freed.
  localparam FLOWS = N_PORTS * `ATQ_CLASSES;
  localparam WINDOW = SEQ_WINDOW;
  localparam PREFETCH = 4;
  localparam DISCARD = 4;
  localparam FREE_N = CELL_DEPTH + 1 + PREFETCH;
  localparam USED_N = FLOWS * WINDOW + WINDOW + 3 + DISCARD;
  localparam [ADDR_W-RAM_AW-1:0] HIGH_ZERO = 0;

  wire [          ADDR_W:0] fresh = u_rsq.u_free.fresh_reg;
  wire [        RAM_AW-1:0] ring_rd = u_rsq.u_free.rd_ptr_reg;
  wire [        RAM_AW-1:0] ring_wr = u_rsq.u_free.wr_ptr_reg;
  wire [          RAM_AW:0] ring_count = u_rsq.u_free.ring_count_reg;
  wire                      inflight = u_rsq.u_free.inflight_reg;
  wire [               1:0] queue_head = u_rsq.u_free.u_queue.head_reg;
  wire [               1:0] queue_tail = u_rsq.u_free.u_queue.tail_reg;
  wire [               2:0] queue_count = u_rsq.u_free.u_queue.count_reg;
  wire [               1:0] disc_head = u_rsq.u_discard.head_reg;
  wire [               1:0] disc_tail = u_rsq.u_discard.tail_reg;
  wire [               2:0] disc_count = u_rsq.u_discard.count_reg;
  wire [        WINDOW-1:0] park = u_rsq.u_flow.park_reg;
  wire                      placing = u_rsq.u_flow.place_reg;
  wire [$clog2(WINDOW)-1:0] place_pos = u_rsq.u_flow.place_pos_reg;
  wire                      read_valid = u_rsq.u_out.read_valid_reg;
  wire                      out_valid = u_rsq.u_out.out_valid_reg;

  wire [        FREE_N-1:0] free_valid_at;
  wire [ FREE_N*ADDR_W-1:0] free_at;
  wire [        USED_N-1:0] used_valid_at;
  wire [ USED_N*ADDR_W-1:0] used_at;

  genvar entry;
  genvar flow_index;
  genvar position;
  generate
    // Free list
    for (entry = 0; entry < CELL_DEPTH; entry = entry + 1) begin : g_ring
      wire [RAM_AW-1:0] offset = entry - ring_rd;
      assign free_valid_at[entry]          = {1'b0, offset} < ring_count;
      assign free_at[entry*ADDR_W+:ADDR_W] = u_rsq.u_free.u_ring.memory[entry];
    end
    assign free_valid_at[CELL_DEPTH]          = inflight;
    assign free_at[CELL_DEPTH*ADDR_W+:ADDR_W] = u_rsq.u_free.u_ring.rdata_reg;
    for (entry = 0; entry < PREFETCH; entry = entry + 1) begin : g_queue
      wire [1:0] offset = entry - queue_head;
      assign free_valid_at[CELL_DEPTH+1+entry]            = {1'b0, offset} < queue_count;
      assign free_at[(CELL_DEPTH+1+entry)*ADDR_W+:ADDR_W] = u_rsq.u_free.u_queue.storage[entry];
    end

    // Held and parked cells. A parked cell being placed is counted at the
    // read port of the park table, from which it is copied.
    for (flow_index = 0; flow_index < FLOWS; flow_index = flow_index + 1) begin : g_flow
      for (position = 0; position < WINDOW; position = position + 1) begin : g_position
        localparam E = flow_index * WINDOW + position;
        assign used_valid_at[E]          = u_rsq.u_flow.held_reg[flow_index][position];
        assign used_at[E*ADDR_W+:ADDR_W] = u_rsq.u_out.u_held.memory[E];
      end
    end
    for (position = 0; position < WINDOW; position = position + 1) begin : g_park
      localparam E = FLOWS * WINDOW + position;
      assign used_valid_at[E]          = park[position] && !(placing && place_pos == position);
      assign used_at[E*ADDR_W+:ADDR_W] = u_rsq.u_out.u_park.memory[position];
    end

    // Release pipeline, placement and discard queue
    assign used_valid_at[FLOWS*WINDOW+WINDOW]              = read_valid;
    assign used_at[(FLOWS*WINDOW+WINDOW)*ADDR_W+:ADDR_W]   = u_rsq.u_out.held_addr;
    assign used_valid_at[FLOWS*WINDOW+WINDOW+1]            = out_valid;
    assign used_at[(FLOWS*WINDOW+WINDOW+1)*ADDR_W+:ADDR_W] = u_rsq.u_out.out_addr_reg;
    assign used_valid_at[FLOWS*WINDOW+WINDOW+2]            = placing;
    assign used_at[(FLOWS*WINDOW+WINDOW+2)*ADDR_W+:ADDR_W] = u_rsq.u_out.park_addr;
    for (entry = 0; entry < DISCARD; entry = entry + 1) begin : g_discard
      localparam E = FLOWS * WINDOW + WINDOW + 3 + entry;
      wire [1:0] offset = entry - disc_head;
      assign used_valid_at[E]          = {1'b0, offset} < disc_count;
      assign used_at[E*ADDR_W+:ADDR_W] = u_rsq.u_discard.storage[entry];
    end
  endgenerate

  // Count of every place in each group, and entries above the RAM
  reg     [CELL_DEPTH-1:0] on_list;
  reg     [CELL_DEPTH-1:0] list_twice;
  reg     [CELL_DEPTH-1:0] in_place;
  reg     [CELL_DEPTH-1:0] place_twice;
  reg                      entries_in_range;
  integer                  place;
  integer                  spot;

  always @* begin
    entries_in_range = 1'b1;
    for (place = 0; place < CELL_DEPTH; place = place + 1) begin
      on_list[place]     = fresh <= place;
      list_twice[place]  = 1'b0;
      in_place[place]    = released_reg[place];
      place_twice[place] = 1'b0;
      for (spot = 0; spot < FREE_N; spot = spot + 1) begin
        if (free_valid_at[spot] && free_at[spot*ADDR_W+:ADDR_W] == place) begin
          list_twice[place] = list_twice[place] || on_list[place];
          on_list[place]    = 1'b1;
        end
      end
      for (spot = 0; spot < USED_N; spot = spot + 1) begin
        if (used_valid_at[spot] && used_at[spot*ADDR_W+:ADDR_W] == place) begin
          place_twice[place] = place_twice[place] || in_place[place];
          in_place[place]    = 1'b1;
        end
      end
    end
    for (spot = 0; spot < FREE_N; spot = spot + 1)
    if (free_valid_at[spot] && free_at[spot*ADDR_W+RAM_AW+:ADDR_W-RAM_AW] != HIGH_ZERO)
      entries_in_range = 1'b0;
    for (spot = 0; spot < USED_N; spot = spot + 1)
    if (used_valid_at[spot] && used_at[spot*ADDR_W+RAM_AW+:ADDR_W-RAM_AW] != HIGH_ZERO)
      entries_in_range = 1'b0;
  end

  wire lists_ok = fresh <= CELL_DEPTH && ring_count <= CELL_DEPTH &&
      ring_wr == ring_rd + ring_count[RAM_AW-1:0] &&
      queue_count <= PREFETCH && queue_tail == queue_head + queue_count[1:0] &&
      {1'b0, queue_count} + {3'd0, inflight} <= PREFETCH &&
      disc_count <= DISCARD && disc_tail == disc_head + disc_count[1:0] &&
      u_rsq.u_pick.u_arb.pointer_reg != {FLOWS{1'b0}} &&
      (u_rsq.u_pick.u_arb.pointer_reg & (u_rsq.u_pick.u_arb.pointer_reg - 1'b1)) == {FLOWS{1'b0}} &&
      (!u_rsq.u_pick.pick_valid_reg ||
       u_rsq.u_pick.pick_sel_reg == {{(FLOWS - 1) {1'b0}}, 1'b1} << u_rsq.u_pick.pick_flow_reg);

  wire places_ok = entries_in_range && list_twice == {CELL_DEPTH{1'b0}} &&
      place_twice == {CELL_DEPTH{1'b0}} && (on_list & in_place) == {CELL_DEPTH{1'b0}} &&
      in_use_reg == ~on_list && u_rsq.used_reg == ones(
      in_use_reg
  ) && ones(
      in_use_reg
  ) + CELL_DEPTH - fresh[COUNT_W-1:0] + {1'b0, ring_count} + inflight + {2'd0, queue_count} ==
      CELL_DEPTH && (!u_rsq.idle_reg || in_use_reg == {CELL_DEPTH{1'b0}});

  // A returned place reaches the prefetch queue two cycles after its free
  // unless the queue is nearly full, and a cell waiting for its verdict finds
  // a fresh or prefetched place, the only ones that the room rule leaves it.
  wire [2:0] ahead = queue_count + {2'd0, inflight};
  wire [COUNT_W-1:0] ready_places = CELL_DEPTH - fresh + queue_count;
  wire [1:0] waiting = {1'b0, u_rsq.u_arrive.v0_valid_reg} +
      {1'b0, u_rsq.u_arrive.wait1_valid_reg} + {1'b0, u_rsq.u_arrive.v1_valid_reg};

  // A forced release steps at phases 2 to 4 and places a parked cell in the
  // next cycle, never in a cycle of an arrival, from a position that it has
  // released. The cells it still has to release are held cells of its flow,
  // or parked cells that a move of its target has put below it.
  wire [WINDOW-1:0] force_mask = u_rsq.u_flow.force_mask_reg;
  wire [WINDOW-1:0] force_pend = u_rsq.u_flow.pend_reg;
  wire [WINDOW-1:0] force_held = u_rsq.u_flow.held_reg[u_rsq.u_flow.force_flow_reg];
  wire force_ok = (!u_rsq.u_pick.pick_forced_reg || slot_phase >= 2) &&
      (!placing || ((slot_phase == 0 || slot_phase >= 3) && park[place_pos] &&
                    !force_mask[place_pos])) &&
      (u_rsq.u_flow.force_reg ? (force_mask & ~force_held) == {WINDOW{1'b0}}
                              : (force_mask | force_pend) == {WINDOW{1'b0}}) &&
      (force_pend & ~park) == {WINDOW{1'b0}} &&
      u_rsq.u_flow.force_sel_reg == (u_rsq.u_flow.force_reg ?
                                     {{(FLOWS - 1) {1'b0}}, 1'b1} << u_rsq.u_flow.force_flow_reg
                                     : {FLOWS{1'b0}});

  // Every copy of the restore is registered from the same early form
  wire clear_ok = &u_rsq.u_flow.clear_copy || !(|u_rsq.u_flow.clear_copy);

  // A cell of plane 1 blocks its flow from the pick of its lookup cycle, so a
  // forced release never steps the flow of a cell handled in the same cycle
  wire blocks_ok = (!u_rsq.u_arrive.wait1_valid_reg ||
                    (u_rsq.u_arrive.hard_valid_reg &&
                     u_rsq.u_arrive.hard_flow_reg == u_rsq.lookup_flow)) &&
      (!(u_rsq.u_pick.pick_forced_reg && u_rsq.u_arrive.v1_valid_reg) ||
       u_rsq.u_flow.arr_flow_reg != u_rsq.u_flow.force_flow_reg);

  // The row of an arriving flow is read in its lookup cycle. The lookup and
  // arrival flows are also kept one-hot, and the flow of a cell waiting for
  // its lookup is blocked from the pick that steps in the lookup cycle, so
  // that the row is still that of the flow when its cell is handled.
  localparam [FLOWS-1:0] ONE_FLOW = 1;

  wire [FLOWS-1:0] lookup_one = ONE_FLOW << u_rsq.lookup_flow;
  wire [FLOWS-1:0] arrival_one = ONE_FLOW << u_rsq.u_flow.arr_flow_reg;
  wire [FLOWS-1:0] soft_one = ONE_FLOW << u_rsq.u_arrive.soft_flow_reg;
  wire soft_valid = u_rsq.u_arrive.soft_valid_reg;
  wire lookup_now = (slot_phase == 0 && verdict[0]) || u_rsq.u_arrive.wait1_valid_reg;
  wire picked_lookup = u_rsq.u_pick.pick_valid_reg &&
      (u_rsq.u_pick.pick_flow_reg == u_rsq.lookup_flow);

  wire [`ATQ_CELL_BEATS-1:0] beat_one = {{(`ATQ_CELL_BEATS - 1) {1'b0}}, 1'b1} << slot_phase;

  wire rows_ok = u_rsq.u_arrive.lookup_sel_reg == lookup_one &&
      u_rsq.u_arrive.beat_sel_reg == beat_one &&
      u_rsq.u_flow.arr_sel_reg == arrival_one &&
      (!(u_rsq.u_arrive.v0_valid_reg || u_rsq.u_arrive.v1_valid_reg) ||
       u_rsq.u_flow.arr_row_reg == u_rsq.u_flow.held_reg[u_rsq.u_flow.arr_flow_reg]) &&
      (!lookup_now || !picked_lookup) &&
      (slot_phase != 4 || (soft_valid == link_busy_reg[0] &&
                           (!soft_valid || soft_one == (ONE_FLOW << u_rsq.u_arrive.flow0)))) &&
      (slot_phase != 0 || (soft_valid == verdict_reg[1] &&
                           (!soft_valid || soft_one == (ONE_FLOW << u_rsq.u_arrive.flow1))));

  wire arrivals_ok = (!u_rsq.u_arrive.v0_valid_reg || slot_phase == 1) &&
      (!u_rsq.u_arrive.wait1_valid_reg || slot_phase == 1) &&
      (!u_rsq.u_arrive.v1_valid_reg || slot_phase == 2) &&
      (ahead > 2 || (ring_count <= recent_reg[0] && inflight <= recent_reg[1])) &&
      ready_places >= waiting;

  always @* begin
    if (!rst && PART == 1) begin
      a_phase_range : assert (slot_phase <= LAST_PHASE);
      a_lists : assert (lists_ok);
      a_places : assert (places_ok);
      a_arrivals : assert (arrivals_ok);
      a_blocks : assert (blocks_ok);
      a_rows : assert (rows_ok);
      a_force : assert (force_ok);
      a_clear : assert (clear_ok);
    end
  end

  // --------------------------------------------------------------------------
  // Gap timer rule
  // --------------------------------------------------------------------------
  // The numbers that a step, a window move or the end of a forced release
  // skips come off the known-loss count two cycles after the pick or the
  // arrival that skips them. Outside those cycles the count changes only by
  // one at a loss of the flow's own or a late cell, saturating.
  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_RUN = 2'd1;
  localparam [1:0] T_PEND = 2'd3;
  localparam WIN_W = $clog2(WINDOW);
  localparam FLOW_W = $clog2(FLOWS);

  wire [FLOWS-1:0] gap_pick = u_rsq.u_flow.pick_sel & {FLOWS{u_rsq.u_flow.gap_alone}};
  wire arrival = u_rsq.u_arrive.v0_valid_reg || u_rsq.u_arrive.v1_valid_reg;
  wire              lowest_store = u_rsq.u_flow.store && u_rsq.u_flow.case_hold &&
      !u_rsq.u_flow.arr_on_time && !u_rsq.u_flow.arr_forced_reg;
  wire [WIN_W-1:0] store_pos = u_rsq.u_flow.arr_pos_reg;
  wire [SEQ_W-1:0] force_target = u_rsq.u_flow.force_target_reg;
  reg [SEQ_W-1:0] slot_prev_reg;

  always @(posedge clk) slot_prev_reg <= slot_count;

  // Window positions from the base up to the arriving cell, itself left out
  function [WINDOW-1:0] between;
    input [WIN_W-1:0] base;
    input [WIN_W-1:0] pos;
    integer             index;
    reg     [WIN_W-1:0] offset;
    begin
      for (index = 0; index < WINDOW; index = index + 1) begin
        offset         = index[WIN_W-1:0] - base;
        between[index] = offset < pos - base;
      end
    end
  endfunction

  // Timer scan one-hot
  wire [FLOWS-1:0] scan_sel = u_rsq.u_flow.scan_sel_reg;
  wire scan_ok = scan_sel != {FLOWS{1'b0}} && (scan_sel & (scan_sel - 1'b1)) == {FLOWS{1'b0}};

  // No flow is stepped in the cycle in which its cell is handled. The pick
  // of phase 1 leaves out the flow that plane 0 looks up at phase 0.
  wire hard_ok = !(u_rsq.u_pick.pick_valid_reg && arrival &&
                   u_rsq.u_pick.pick_flow_reg == u_rsq.u_flow.arr_flow_reg) &&
      (slot_phase != 0 || (u_rsq.u_arrive.hard_valid_reg == verdict_reg[0] &&
                           (!verdict_reg[0] || u_rsq.u_arrive.hard_flow_reg == u_rsq.lookup_flow)));

  wire [FLOWS-1:0] alone_ok;
  wire [FLOWS-1:0] bound_ok;
  wire [FLOWS-1:0] events_ok;
  wire [FLOWS-1:0] pend_ok;
  wire [FLOWS-1:0] armed_ok;
  wire [FLOWS-1:0] idle_ok;
  wire [FLOWS-1:0] restart_ok;
  wire [FLOWS-1:0] lowest_ok;

  generate
    for (flow_index = 0; flow_index < FLOWS; flow_index = flow_index + 1) begin : g_gap
      localparam [FLOW_W-1:0] F = flow_index;

      wire [SEQ_W-1:0] known = u_rsq.u_flow.known_reg[flow_index];
      wire [SEQ_W-1:0] lost = u_rsq.u_flow.lost_reg[flow_index];
      wire [1:0] timer = u_rsq.u_flow.timer_reg[flow_index];
      wire [WINDOW-1:0] held = u_rsq.u_flow.held_reg[flow_index];
      wire sent = u_rsq.u_flow.sent_reg[flow_index];
      wire stepped = u_rsq.u_flow.step_valid_reg && u_rsq.u_flow.step_flow_reg == F;
      wire [SEQ_W-1:0] expected = u_rsq.u_flow.exp_reg[flow_index];
      wire [SEQ_W-1:0] exp_view = stepped ? u_rsq.u_flow.step_exp_reg : expected;
      wire [SEQ_W-1:0] base = u_rsq.u_flow.arr_forced_reg ? force_target : exp_view;
      wire forced = u_rsq.u_flow.force_reg && u_rsq.u_flow.force_flow_reg == F;
      wire arrived = u_rsq.u_flow.arr_sel_reg[flow_index];
      wire picked = u_rsq.u_flow.pick_sel[flow_index];
      wire failed = u_rsq.u_flow.fail_arm && u_rsq.u_flow.fail_flow == F;
      wire own_loss = failed || (u_rsq.u_flow.force_lost && arrived);
      wire rise = own_loss || (u_rsq.u_flow.case_late && arrived);
      wire              skip = (u_rsq.u_flow.rel_go && u_rsq.u_flow.rel_skip && picked) ||
          (u_rsq.u_flow.rel_settle && picked) || (u_rsq.u_flow.case_slide && arrived);
      wire none_below = (held & between(base[WIN_W-1:0], store_pos)) == {WINDOW{1'b0}};

      reg [SEQ_W-1:0] known_prev_reg;
      reg [1:0] skip_prev_reg;
      reg rise_prev_reg;
      reg restore_prev_reg;
      reg restart_prev_reg;

      always @(posedge clk) begin
        known_prev_reg <= known;
        skip_prev_reg <= {skip_prev_reg[0], skip};
        rise_prev_reg <= rise;
        restore_prev_reg <= rst || flush_restore;
        restart_prev_reg <= !flush_restore && ((own_loss && held == {WINDOW{1'b0}}) ||
                                               (lowest_store && arrived && none_below));
      end

      wire [SEQ_W:0] known_before = {1'b0, known_prev_reg} +
          {{SEQ_W{1'b0}}, rise_prev_reg && known_prev_reg != {SEQ_W{1'b1}}};

      assign alone_ok[flow_index] = !gap_pick[flow_index] ||
          (known != {SEQ_W{1'b0}} && sent && held == {WINDOW{1'b0}} && timer == T_PEND &&
           !forced && !flush_active);
      assign bound_ok[flow_index] = restore_prev_reg || {1'b0, known} <= known_before;
      assign events_ok[flow_index] = restore_prev_reg || skip_prev_reg[1] ||
          {1'b0, known} == known_before;
      assign pend_ok[flow_index] = timer != T_PEND || held != {WINDOW{1'b0}} || forced || sent;
      assign armed_ok[flow_index] = lost == {SEQ_W{1'b0}} || held == {WINDOW{1'b0}} ||
          u_rsq.u_flow.ready_view[flow_index] || forced || timer == T_RUN || timer == T_PEND;
      assign idle_ok[flow_index] = (lost == {SEQ_W{1'b0}}) == (timer == T_IDLE);
      assign restart_ok[flow_index] = !restart_prev_reg || lost == {SEQ_W{1'b0}} ||
          (timer == T_RUN && u_rsq.u_flow.start_reg[flow_index] == slot_prev_reg);
      assign lowest_ok[flow_index] = !(arrival && arrived) ||
          u_rsq.u_flow.arr_lowest_reg == none_below;
    end
  endgenerate

  // The rule, then the pick, row, block and scan terms that its induction
  // needs
  always @* begin
    if (!rst && PART == 2) begin
      a_gap_alone_known : assert (&alone_ok);
      a_known_bound : assert (&bound_ok);
      a_known_events : assert (&events_ok);
      a_pend_released : assert (&pend_ok);
      a_armed_timer : assert (&armed_ok);
      a_idle_unarmed : assert (&idle_ok);
      a_restart : assert (&restart_ok);
      a_lowest_flag : assert (&lowest_ok);
      a_gap_lists : assert (lists_ok);
      a_gap_rows : assert (rows_ok);
      a_gap_blocks : assert (blocks_ok);
      a_gap_clear : assert (clear_ok);
      a_gap_hard : assert (hard_ok);
      a_gap_scan : assert (scan_ok);
    end
  end

  // --------------------------------------------------------------------------
  // Gap timer expiry
  // --------------------------------------------------------------------------
  // The slot count takes 327,680 cycles to turn, too many for a proof, so in
  // part 3 the resequencer reads a free slot count that is zero in reset, as
  // the slot counter is, and then advances by 0 to SLOT_STEP slots per cycle.
  // The real count advances by 0 or 1, which is among these steps. In
  // atq_rsq only the gap timer reads the slot count, and the phases still
  // come from the slot counter, so every arrival, verdict and step keeps its
  // timing. GAP_AGE is free in every cycle, as software may write it at any
  // time, and never zero.
  //
  // The age of the timer of the watched flow (watch_src, watch_class) is
  // counted here in slots from its last start or restart, in a register that
  // stops at its top value. A restart shows as a new start slot or an entry
  // into T_RUN. A running timer whose age has reached GAP_AGE must leave
  // T_RUN within FLOWS cycles: up to FLOWS - 1 cycles until the scan compares
  // the flow, and one for the timer register.
  //
  // The timer keeps the age modulo 2^17, which stays at or above GAP_AGE for
  // 2^17 - GAP_AGE slot values, at least 65,537. An expiry is missed only if
  // the age passes that window between two compares of the flow, FLOWS
  // cycles apart, so SLOT_STEP is 65,537 / (FLOWS + 1), which at 4 ports
  // gives 17 x 3,855 = 65,535 slots. A 16-bit age, at or above GAP_AGE for
  // 65,536 - GAP_AGE values, can be passed at this step for any GAP_AGE of
  // 3,857 or more.
  //
  // The scan period grows with the build and the window does not. At N
  // ports the rule is (4N + 1) x step <= 65,537, which allows 1,985 slots per
  // cycle at 8 ports and 1,008 at 16, and the real count moves at most one
  // slot per cycle, far inside both. The timer of one flow
  // and the turn of the slot count are the same logic at every port count
  // but for FLOWS, so the result at 4 ports carries to 8 and 16.
  localparam SLOT_STEP = 65537 / (FLOWS + 1);
  localparam AGE_W = `ATQ_SLOT_W + 2;
  localparam LATE_W = $clog2(FLOWS + 1) + 1;
  localparam [AGE_W-1:0] AGE_TOP = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_BELOW_TOP = 65534;

  wire [FLOW_W-1:0] watch_flow = {watch_src[FLOW_W-CLASS_W-1:0], watch_class};
  wire [1:0] run_timer = u_rsq.u_flow.timer_reg[watch_flow];
  wire [SEQ_W:0] run_start = {
    u_rsq.u_flow.start_turn_reg[watch_flow], u_rsq.u_flow.start_reg[watch_flow]
  };

  reg [`ATQ_SLOT_W-1:0] slot_free_prev_reg;
  reg [SEQ_W:0] run_start_prev_reg;
  reg [1:0] run_timer_prev_reg;
  reg [AGE_W-1:0] run_age_reg;
  reg [LATE_W-1:0] overdue_reg;

  wire [`ATQ_SLOT_W-1:0] slot_step = slot_free - slot_free_prev_reg;
  wire restarted = run_start != run_start_prev_reg ||
      (run_timer == T_RUN && run_timer_prev_reg != T_RUN);
  wire [AGE_W:0] age_sum = (restarted ? {(AGE_W + 1) {1'b0}} : {1'b0, run_age_reg}) +
      {{(AGE_W + 1 - `ATQ_SLOT_W) {1'b0}}, slot_step};
  wire [AGE_W-1:0] run_age = age_sum[AGE_W] ? AGE_TOP : age_sum[AGE_W-1:0];
  wire overdue = run_timer == T_RUN && run_age >= {{(AGE_W - `ATQ_SLOT_W) {1'b0}}, gap_age};
  wire [LATE_W-1:0] overdue_cycles = !overdue ? {LATE_W{1'b0}} :
      restarted ? {{(LATE_W - 1) {1'b0}}, 1'b1} : overdue_reg + 1'b1;

  always @(posedge clk) begin
    slot_free_prev_reg <= slot_free;
    if (rst) begin
      run_start_prev_reg <= {(SEQ_W + 1) {1'b0}};
      run_timer_prev_reg <= T_IDLE;
      run_age_reg        <= {AGE_W{1'b0}};
      overdue_reg        <= {LATE_W{1'b0}};
    end else begin
      run_start_prev_reg <= run_start;
      run_timer_prev_reg <= run_timer;
      run_age_reg        <= run_age;
      overdue_reg        <= overdue_cycles;
    end
  end

  // A restart in the slot of the last start leaves the start unchanged and is
  // not seen here, which is harmless only because the age is then zero and
  // GAP_AGE is at least one, as the register rejects a zero
  always @* begin
    if (PART == 3) begin
      assume (slot_step <= SLOT_STEP);
      if (rst) assume (slot_free == {`ATQ_SLOT_W{1'b0}});
      assume (gap_age != {`ATQ_SLOT_W{1'b0}});
    end
  end

  // Cycles since the scan last compared the watched flow, 1 to FLOWS
  reg     [FLOW_W-1:0] scan_flow;
  integer              scan_index;

  always @* begin
    scan_flow = {FLOW_W{1'b0}};
    for (scan_index = 0; scan_index < FLOWS; scan_index = scan_index + 1)
    if (scan_sel[scan_index]) scan_flow = scan_index[FLOW_W-1:0];
  end

  wire    [ FLOW_W:0] since_compare = FLOWS[FLOW_W:0] - {1'b0, watch_flow - scan_flow};
  reg     [AGE_W-1:0] age_limit;
  integer             limit_index;

  // Table of the limit, which keeps a multiplier out of the proof
  always @* begin
    age_limit = AGE_BELOW_TOP;
    for (limit_index = 1; limit_index <= FLOWS; limit_index = limit_index + 1)
    if (since_compare == limit_index) age_limit = AGE_BELOW_TOP + limit_index * SLOT_STEP;
  end

  // Age of the timer as the resequencer keeps it, and the top bit of the
  // last slot count, from which it finds the turn
  wire [SEQ_W:0] rtl_age = {u_rsq.u_flow.slot_turn, slot_rsq} - run_start;
  wire           age_agrees = rtl_age == run_age[SEQ_W:0];
  wire           turn_agrees = u_rsq.u_flow.slot_top_reg == slot_free_prev_reg[`ATQ_SLOT_W-1];

  // The rule, then the age, turn and scan terms that its induction needs
  always @* begin
    if (!rst && PART == 3) begin
      a_expiry_found : assert (overdue_cycles <= FLOWS);
      a_expiry_since_compare : assert (overdue_cycles <= since_compare);
      a_expiry_age_limit : assert (run_timer != T_RUN || run_age <= age_limit);
      a_expiry_age_kept : assert (run_timer != T_RUN || age_agrees);
      a_expiry_turn : assert (turn_agrees);
      a_expiry_scan : assert (scan_ok);
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  // The watched cell is released, a later copy of it meets the outlet after
  // its release, the window is overrun both ways and a gap goes out alone,
  // so the environment is not empty.
  reg answer_after_release_reg;

  always @(posedge clk) begin
    if (rst) answer_after_release_reg <= 1'b0;
    else if (delivered_reg != 2'd0 && answer_watched != 2'b00) answer_after_release_reg <= 1'b1;
  end

  always @* begin
    if (!rst) begin
      c_released : cover (delivered_reg == 2'd1);
      c_copy_after_release : cover (answer_after_release_reg);
      c_forced_gap : cover (u_rsq.u_flow.force_reg);
      c_window_slide : cover (u_rsq.u_flow.case_slide);
      c_gap_alone : cover (u_rsq.gap_valid && !rel_valid);
    end
  end

endmodule
