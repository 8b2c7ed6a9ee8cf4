// ============================================================================
// atq_rsq.v : egress resequencer and buffer control
// ============================================================================
`include "atq_defs.vh"

module atq_rsq #(
    parameter N_PORTS    = 16,
    parameter PORT_INDEX = 0,
    parameter CELL_DEPTH = 1024,
    parameter SEQ_WINDOW = 64
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire [`ATQ_PHASE_W-1:0]   slot_phase,
    // The slot start is implied by the phase, and the outlet sideband reaches
    // this unit already decoded by the plane monitor on chk_sb_id.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      slot_start,
    input  wire [`ATQ_SLOT_W-1:0]    slot_count,
    input  wire                      s_p0_valid,
    input  wire [`ATQ_BEAT_W-1:0]    s_p0_data,
    input  wire [`ATQ_SB_CODE_W-1:0] s_p0_sb,
    input  wire                      s_p1_valid,
    input  wire [`ATQ_BEAT_W-1:0]    s_p1_data,
    input  wire [`ATQ_SB_CODE_W-1:0] s_p1_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    // A failed cell is identified by the destination, source and class of
    // its sideband, and the upper identity bits are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      chk_p0_valid,
    input  wire                      chk_p0_crc_ok,
    input  wire                      chk_p0_sb_ok,
    input  wire [`ATQ_SB_DATA_W-1:0] chk_p0_sb_id,
    input  wire                      chk_p0_sb_unc,
    input  wire                      chk_p1_valid,
    input  wire                      chk_p1_crc_ok,
    input  wire                      chk_p1_sb_ok,
    input  wire [`ATQ_SB_DATA_W-1:0] chk_p1_sb_id,
    input  wire                      chk_p1_sb_unc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      tw_p0_out_valid,
    input  wire                      tw_p0_out_elim,
    input  wire                      tw_p0_out_sole,
    input  wire                      tw_p1_out_valid,
    input  wire                      tw_p1_out_elim,
    input  wire                      tw_p1_out_sole,
    input  wire                      gap_arm_all_in,
    output wire                      gap_arm_all_out,
    output wire                      rel_valid,
    output wire [`ATQ_ADDR_W-1:0]    rel_addr,
    output wire [`ATQ_PORT_W-1:0]    rel_src,
    output wire [`ATQ_CLASS_W-1:0]   rel_class,
    output wire                      rel_first,
    output wire                      rel_last,
    output wire [`ATQ_INDEX_W-1:0]   rel_index,
    output wire [`ATQ_BYTES_W-1:0]   rel_bytes,
    output wire [`ATQ_LEN_W-1:0]     rel_pkt_len,
    output wire                      gap_valid,
    output wire [`ATQ_PORT_W-1:0]    gap_src,
    output wire [`ATQ_CLASS_W-1:0]   gap_class,
    input  wire                      rd_req,
    input  wire [`ATQ_ADDR_W-1:0]    rd_addr,
    output wire                      rd_valid,
    output wire [`ATQ_CELL_W-1:0]    rd_cell,
    output wire                      rd_unc,
    input  wire                      free_valid,
    input  wire [`ATQ_ADDR_W-1:0]    free_addr,
    output wire                      rsq_credit_valid,
    input  wire                      rsq_credit_ready,
    output wire [`ATQ_PORT_W-1:0]    rsq_credit_src,
    output wire                      rsq_credit_prot,
    output wire [`ATQ_CREDIT_W-1:0]  rsq_credit_count,
    input  wire [`ATQ_SLOT_W-1:0]    cfg_gap_age,
    input  wire                      flush_active,
    input  wire                      flush_restore,
    output wire                      rsq_idle,
    output wire [`ATQ_EV_W-1:0]      ev
);

  localparam BEAT_W     = `ATQ_BEAT_W;
  localparam CELL_W     = `ATQ_CELL_W;
  localparam SEQ_W      = `ATQ_SEQ_W;
  localparam ADDR_W     = `ATQ_ADDR_W;
  localparam SRC_W      = $clog2(N_PORTS);
  localparam FLOWS      = N_PORTS * `ATQ_CLASSES;
  localparam FLOW_W     = $clog2(FLOWS);
  localparam WIN_W      = $clog2(SEQ_WINDOW);
  localparam LOST_W     = SEQ_W;
  localparam INFO_W     = 2 + `ATQ_INDEX_W + `ATQ_BYTES_W + `ATQ_LEN_W;
  localparam ID_W       = 10;
  localparam USED_W     = $clog2(CELL_DEPTH + 1);
  localparam DISC_DEPTH = 4;
  localparam DISC_CW    = $clog2(DISC_DEPTH + 1);

  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_RUN  = 2'd1;
  localparam [1:0] T_WAIT = 2'd2;
  localparam [1:0] T_PEND = 2'd3;

  // ==========================================================================
  // Outlet staging
  // ==========================================================================
  wire                    staged;
  wire                    next_valid;
  wire [`ATQ_PORT_W-1:0]  next_src;
  wire [`ATQ_CLASS_W-1:0] next_class;
  wire                    arr_valid;
  wire [CELL_W-1:0]       arr_cell;
  wire                    arr_crc_ok;
  wire                    arr_sb_ok;
  wire [ID_W-1:0]         arr_sb_id;
  wire                    arr_sb_unc;
  wire                    arr_tw_valid;
  wire                    arr_tw_elim;
  wire                    arr_tw_sole;

  atq_rsq_arrive #(
      .ID_W(ID_W)
  ) u_arrive (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .s_p0_valid     (s_p0_valid),
      .s_p0_data      (s_p0_data),
      .s_p1_valid     (s_p1_valid),
      .s_p1_data      (s_p1_data),
      .chk_p0_valid   (chk_p0_valid),
      .chk_p0_crc_ok  (chk_p0_crc_ok),
      .chk_p0_sb_ok   (chk_p0_sb_ok),
      .chk_p0_sb_id   (chk_p0_sb_id[ID_W-1:0]),
      .chk_p0_sb_unc  (chk_p0_sb_unc),
      .chk_p1_valid   (chk_p1_valid),
      .chk_p1_crc_ok  (chk_p1_crc_ok),
      .chk_p1_sb_ok   (chk_p1_sb_ok),
      .chk_p1_sb_id   (chk_p1_sb_id[ID_W-1:0]),
      .chk_p1_sb_unc  (chk_p1_sb_unc),
      .tw_p0_out_valid(tw_p0_out_valid),
      .tw_p0_out_elim (tw_p0_out_elim),
      .tw_p0_out_sole (tw_p0_out_sole),
      .tw_p1_out_valid(tw_p1_out_valid),
      .tw_p1_out_elim (tw_p1_out_elim),
      .tw_p1_out_sole (tw_p1_out_sole),
      .staged         (staged),
      .next_valid     (next_valid),
      .next_src       (next_src),
      .next_class     (next_class),
      .arr_valid      (arr_valid),
      .arr_cell       (arr_cell),
      .arr_crc_ok     (arr_crc_ok),
      .arr_sb_ok      (arr_sb_ok),
      .arr_sb_id      (arr_sb_id),
      .arr_sb_unc     (arr_sb_unc),
      .arr_tw_valid   (arr_tw_valid),
      .arr_tw_elim    (arr_tw_elim),
      .arr_tw_sole    (arr_tw_sole)
  );

  // ==========================================================================
  // Arrival decode
  // ==========================================================================
  // A flushed egress takes every cell in and discards it. A good copy that
  // its twin record eliminates never reaches the flow rules. An answer that
  // is missing counts as that of an unpaired cell.
  wire                      arr_intact = arr_valid && arr_crc_ok && arr_sb_ok;
  wire                      arr_flush  = arr_valid && flush_active;
  wire                      arr_elim   = arr_intact && !flush_active && arr_tw_valid && arr_tw_elim;
  wire                      arr_good   = arr_intact && !flush_active && !arr_elim;
  wire                      arr_bad    = arr_valid && !(arr_crc_ok && arr_sb_ok);
  wire                      arr_failed = arr_bad && !flush_active;
  wire                      arr_sole   = !arr_tw_valid || arr_tw_sole;

  wire [`ATQ_PORT_W-1:0]    hdr_src    = arr_cell[`ATQ_HDR_SRC];
  wire [`ATQ_CLASS_W-1:0]   hdr_class  = arr_cell[`ATQ_HDR_CLASS];
  wire [SEQ_W-1:0]          hdr_seq    = arr_cell[`ATQ_HDR_SEQ];
  wire [FLOW_W-1:0]         arr_flow   = {hdr_src[SRC_W-1:0], hdr_class};
  wire [INFO_W-1:0]         arr_info   = {arr_cell[`ATQ_HDR_FIRST],
                                          arr_cell[`ATQ_HDR_LAST],
                                          arr_cell[`ATQ_HDR_INDEX],
                                          arr_cell[`ATQ_HDR_BYTES],
                                          arr_cell[`ATQ_HDR_LEN]};

  // Identity of a failed cell: header when its CRC held, else the sideband
  wire [`ATQ_PORT_W-1:0]    id_dest    = arr_crc_ok ? arr_cell[`ATQ_HDR_DEST] : arr_sb_id[`ATQ_SB_DEST];
  wire [`ATQ_PORT_W-1:0]    id_src     = arr_crc_ok ? hdr_src : arr_sb_id[`ATQ_SB_SRC];
  wire [`ATQ_CLASS_W-1:0]   id_class   = arr_crc_ok ? hdr_class : arr_sb_id[`ATQ_SB_CLASS];
  wire                      id_known   = (arr_crc_ok || !arr_sb_unc)
                                      && (id_dest == PORT_INDEX[`ATQ_PORT_W-1:0])
                                      && ({1'b0, id_src} < N_PORTS[`ATQ_PORT_W:0]);
  wire [FLOW_W-1:0]         fail_flow  = {id_src[SRC_W-1:0], id_class};
  wire                      fail_known = arr_failed && id_known;
  wire                      fail_arm   = fail_known && arr_sole;
  wire                      fail_blind = arr_bad && !id_known;

  // ==========================================================================
  // Flow tables
  // ==========================================================================
  reg [SEQ_W-1:0]      exp_reg      [0:FLOWS-1];
  reg [SEQ_W-1:0]      exp_next     [0:FLOWS-1];
  reg [SEQ_WINDOW-1:0] held_reg     [0:FLOWS-1];
  reg [SEQ_WINDOW-1:0] held_next    [0:FLOWS-1];
  reg [LOST_W-1:0]     lost_reg     [0:FLOWS-1];
  reg [LOST_W-1:0]     lost_next    [0:FLOWS-1];
  reg [1:0]            timer_reg    [0:FLOWS-1];
  reg [1:0]            timer_next   [0:FLOWS-1];
  reg [SEQ_W-1:0]      start_reg    [0:FLOWS-1];
  reg [SEQ_W-1:0]      start_next   [0:FLOWS-1];
  reg [FLOWS-1:0]      ready_reg;
  reg [FLOWS-1:0]      ready_next;
  reg [FLOWS-1:0]      gap_next_reg;
  reg [FLOWS-1:0]      gap_next_next;

  // One forced gap at a time, for a cell that lands beyond the held window
  reg                  force_reg;
  reg                  force_next;
  reg [FLOW_W-1:0]     force_flow_reg;
  reg [FLOW_W-1:0]     force_flow_next;
  reg [SEQ_W-1:0]      force_target_reg;
  reg [SEQ_W-1:0]      force_target_next;

  reg [FLOW_W-1:0]     scan_reg;
  reg [FLOW_W-1:0]     scan_next;

  reg [FLOWS-1:0]      held_any;
  integer              any_index;

  always @* begin
    for (any_index = 0; any_index < FLOWS; any_index = any_index + 1) begin
      held_any[any_index] = |held_reg[any_index];
    end
  end

  // ==========================================================================
  // Arrival classification
  // ==========================================================================
  // A flow that owns the forced gap measures from its target, and once it
  // has nothing left to release it settles on the target here.
  wire [SEQ_W-1:0] arr_exp      = exp_reg[arr_flow];
  wire             arr_held_any = held_any[arr_flow];
  wire             arr_forced   = force_reg && (force_flow_reg == arr_flow);
  wire [SEQ_W-1:0] arr_base     = arr_forced ? force_target_reg : arr_exp;
  wire [SEQ_W-1:0] arr_dist     = hdr_seq - arr_base;
  wire             arr_behind   = arr_dist[SEQ_W-1];
  wire             arr_in_win   = !arr_behind && (arr_dist < SEQ_WINDOW[SEQ_W-1:0]);
  wire             arr_beyond   = !arr_behind && !arr_in_win;

  // Cases of a good cell
  wire             case_late    = arr_good && arr_behind;
  wire             case_extend  = arr_good && arr_forced && arr_held_any && !arr_behind;
  wire             case_hold    = arr_good && !case_extend && arr_in_win;
  wire             case_slide   = arr_good && !arr_held_any && arr_beyond;
  wire             case_force   = arr_good && !arr_forced && arr_held_any && arr_beyond;
  wire             case_settle  = arr_forced && (case_hold || case_slide);
  wire             force_start  = case_force && !force_reg;
  wire             force_lost   = case_force && force_reg;

  wire             store        = case_hold || case_slide;
  wire [WIN_W-1:0] store_pos    = hdr_seq[WIN_W-1:0];
  wire             dropped      = case_late || case_extend || case_force;

  // ==========================================================================
  // Release engine, flow pick
  // ==========================================================================
  // A flow is a candidate when its expected cell is held, its gap timer has
  // expired, or it owns the forced gap. During a flush every flow that holds
  // a cell is a candidate. The pick is registered, and the flow state is read
  // in the next cycle, which keeps the arbiter off the release path. The flow
  // that arrives in that cycle is not picked, so that an arrival and a
  // release never update one flow in the same cycle.
  wire [`ATQ_PORT_W+1:0] next_key = {next_src, next_class};
  wire [FLOWS-1:0]       candidate;
  wire [FLOWS-1:0]       grant;
  wire                   grant_valid;
  reg  [FLOW_W-1:0]      grant_flow;
  reg                    pick_valid_reg;
  reg  [FLOW_W-1:0]      pick_flow_reg;
  wire [DISC_CW-1:0]     disc_count;
  reg                    look_valid_reg;
  reg                    out_valid_reg;

  genvar cand_index;
  generate
    for (cand_index = 0; cand_index < FLOWS; cand_index = cand_index + 1) begin : g_candidate
      localparam [FLOW_W-1:0]      FLOW_ID  = cand_index;
      localparam [`ATQ_PORT_W+1:0] FLOW_KEY = cand_index;

      assign candidate[cand_index] = !(next_valid && (next_key == FLOW_KEY))
                                   && (flush_active ? held_any[cand_index]
                                       : (ready_reg[cand_index] || (timer_reg[cand_index] == T_PEND)
                                          || (force_reg && (force_flow_reg == FLOW_ID))));
    end
  endgenerate

  atq_rr_arb #(
      .WIDTH(FLOWS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (candidate),
      .advance    (1'b1),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  integer grant_index;

  always @* begin
    grant_flow = {FLOW_W{1'b0}};
    for (grant_index = 0; grant_index < FLOWS; grant_index = grant_index + 1) begin
      if (grant[grant_index]) begin
        grant_flow = grant_flow | grant_index[FLOW_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
      pick_flow_reg  <= {FLOW_W{1'b0}};
    end else begin
      pick_valid_reg <= grant_valid;
      pick_flow_reg  <= grant_flow;
    end
  end

  // ==========================================================================
  // Release engine, flow step
  // ==========================================================================
  // The picked flow is evaluated from its state of this cycle
  wire [FLOW_W-1:0]       rel_flow   = pick_flow_reg;
  wire                    rel_pick   = pick_valid_reg;
  wire [SEQ_WINDOW-1:0]   rel_held   = held_reg[rel_flow];
  wire [SEQ_W-1:0]        rel_exp    = exp_reg[rel_flow];
  wire [WIN_W:0]          rel_shift  = {1'b0, rel_exp[WIN_W-1:0]};
  wire [SEQ_WINDOW-1:0]   rel_rot    = (rel_held >> rel_shift)
                                     | (rel_held << (SEQ_WINDOW[WIN_W:0] - rel_shift));
  wire                    rel_any    = held_any[rel_flow];
  wire                    rel_forced = force_reg && (force_flow_reg == rel_flow);
  wire                    rel_pend   = timer_reg[rel_flow] == T_PEND;

  // Lowest held cell from the expected number on
  reg [WIN_W-1:0] rel_offset;
  integer         bit_index;

  always @* begin
    rel_offset = {WIN_W{1'b0}};
    for (bit_index = SEQ_WINDOW - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (rel_rot[bit_index]) begin
        rel_offset = bit_index[WIN_W-1:0];
      end
    end
  end

  // A flush discards held cells in phases 1 to 3 only, so that their events
  // two cycles later never meet the arrival discards of phases 1 and 2, and
  // only while the discard queue has room for every cell in the pipeline.
  wire                flush_step    = (slot_phase >= 3'd1) && (slot_phase <= 3'd3)
                                   && ({1'b0, disc_count} + {2'b00, look_valid_reg}
                                       + {2'b00, out_valid_reg} < DISC_DEPTH[DISC_CW:0]);
  wire                rel_go        = rel_pick && rel_any
                                   && (flush_active ? flush_step
                                                    : (rel_rot[0] || rel_pend || rel_forced));
  wire                rel_skip      = rel_offset != {WIN_W{1'b0}};
  wire [SEQ_W-1:0]    rel_seq       = rel_exp + {{(SEQ_W - WIN_W) {1'b0}}, rel_offset};
  wire [WIN_W-1:0]    rel_pos       = rel_seq[WIN_W-1:0];
  wire                rel_gap       = gap_next_reg[rel_flow] || rel_skip;
  wire [WIN_W-1:0]    rel_next_bit  = rel_offset + 1'b1;
  wire                rel_after     = rel_rot[rel_next_bit];
  wire                rel_settle    = rel_pick && !rel_any && rel_forced && !flush_active;
  wire                rel_idle_pend = rel_pick && !rel_any && rel_pend && !rel_forced
                                   && !flush_active;
  wire [LOST_W-1:0]   rel_covered   = (rel_go && rel_skip && rel_pend && !rel_forced)
                                    ? {{(LOST_W - WIN_W) {1'b0}}, rel_offset} : {LOST_W{1'b0}};

  // ==========================================================================
  // Timer scan
  // ==========================================================================
  // One flow is compared per cycle, so an expiry is seen at most FLOWS
  // cycles after the gap age is reached.
  wire [SEQ_W-1:0] scan_age     = slot_count - start_reg[scan_reg];
  wire             scan_expired = (timer_reg[scan_reg] == T_RUN) && (scan_age >= cfg_gap_age);

  // ==========================================================================
  // Flow state update
  // ==========================================================================
  reg [LOST_W-1:0] lost_sum;
  integer          flow;

  always @* begin
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      exp_next[flow]   = exp_reg[flow];
      held_next[flow]  = held_reg[flow];
      lost_next[flow]  = lost_reg[flow];
      timer_next[flow] = timer_reg[flow];
      start_next[flow] = start_reg[flow];
    end
    ready_next        = ready_reg;
    gap_next_next     = gap_next_reg;
    force_next        = force_reg;
    force_flow_next   = force_flow_reg;
    force_target_next = force_target_reg;
    scan_next         = scan_reg + 1'b1;
    lost_sum          = {LOST_W{1'b0}};

    // Expiry found by the scan
    if (scan_expired) begin
      timer_next[scan_reg] = held_any[scan_reg] ? T_PEND : T_WAIT;
    end

    // Lost cells: a sole-copy failure of known flow, every flow on a blind
    // failure, and a cell beyond the window while the forced gap is taken
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (gap_arm_all_in
          || (fail_arm && (fail_flow == flow[FLOW_W-1:0]))
          || (force_lost && (arr_flow == flow[FLOW_W-1:0]))) begin
        lost_sum = lost_reg[flow]
                 + {{(LOST_W - 1) {1'b0}}, gap_arm_all_in}
                 + {{(LOST_W - 1) {1'b0}}, fail_arm && (fail_flow == flow[FLOW_W-1:0])}
                 + {{(LOST_W - 1) {1'b0}}, force_lost && (arr_flow == flow[FLOW_W-1:0])};
        lost_next[flow] = (lost_sum < lost_reg[flow]) ? {LOST_W{1'b1}} : lost_sum;
        if (timer_reg[flow] == T_IDLE || timer_reg[flow] == T_WAIT) begin
          timer_next[flow] = T_RUN;
          start_next[flow] = slot_count;
        end
      end
    end

    // Arrival
    if (store) begin
      held_next[arr_flow][store_pos] = 1'b1;
      if (case_hold && (arr_dist == {SEQ_W{1'b0}})) begin
        ready_next[arr_flow] = 1'b1;
      end
      if (case_settle) begin
        exp_next[arr_flow]      = force_target_reg;
        gap_next_next[arr_flow] = 1'b1;
        force_next              = 1'b0;
      end
      if (case_slide) begin
        exp_next[arr_flow]      = hdr_seq - SEQ_WINDOW[SEQ_W-1:0] + 1'b1;
        gap_next_next[arr_flow] = 1'b1;
      end
      if ((case_slide || case_settle) && (lost_reg[arr_flow] != {LOST_W{1'b0}})) begin
        timer_next[arr_flow] = T_RUN;
        start_next[arr_flow] = slot_count;
      end else if (arr_dist != {SEQ_W{1'b0}} && timer_reg[arr_flow] == T_WAIT) begin
        timer_next[arr_flow] = T_RUN;
        start_next[arr_flow] = slot_count;
      end
    end
    if (force_start) begin
      force_next        = 1'b1;
      force_flow_next   = arr_flow;
      force_target_next = hdr_seq + 1'b1;
    end
    if (case_extend) begin
      force_target_next = hdr_seq + 1'b1;
    end

    // Release
    if (rel_go) begin
      held_next[rel_flow][rel_pos] = 1'b0;
      exp_next[rel_flow]           = rel_seq + 1'b1;
      gap_next_next[rel_flow]      = 1'b0;
      ready_next[rel_flow]         = rel_after;
      lost_next[rel_flow]          = (lost_next[rel_flow] > rel_covered)
                                   ? lost_next[rel_flow] - rel_covered : {LOST_W{1'b0}};
      timer_next[rel_flow]         = T_RUN;
      start_next[rel_flow]         = slot_count;
    end
    if (rel_settle) begin
      exp_next[rel_flow]      = force_target_reg;
      gap_next_next[rel_flow] = 1'b1;
      ready_next[rel_flow]    = 1'b0;
      force_next              = 1'b0;
    end
    if (rel_idle_pend) begin
      timer_next[rel_flow] = T_WAIT;
    end

    // A flow with no lost cell has no timer
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (lost_next[flow] == {LOST_W{1'b0}}) begin
        timer_next[flow] = T_IDLE;
      end
    end

    // Restore at the end of an egress flush
    if (flush_restore) begin
      for (flow = 0; flow < FLOWS; flow = flow + 1) begin
        exp_next[flow]   = {SEQ_W{1'b0}};
        held_next[flow]  = {SEQ_WINDOW{1'b0}};
        lost_next[flow]  = {LOST_W{1'b0}};
        timer_next[flow] = T_IDLE;
        start_next[flow] = {SEQ_W{1'b0}};
      end
      ready_next    = {FLOWS{1'b0}};
      gap_next_next = {FLOWS{1'b0}};
      force_next    = 1'b0;
    end
  end

  integer reg_index;

  always @(posedge clk) begin
    if (rst) begin
      for (reg_index = 0; reg_index < FLOWS; reg_index = reg_index + 1) begin
        exp_reg[reg_index]   <= {SEQ_W{1'b0}};
        held_reg[reg_index]  <= {SEQ_WINDOW{1'b0}};
        lost_reg[reg_index]  <= {LOST_W{1'b0}};
        timer_reg[reg_index] <= T_IDLE;
        start_reg[reg_index] <= {SEQ_W{1'b0}};
      end
      ready_reg        <= {FLOWS{1'b0}};
      gap_next_reg     <= {FLOWS{1'b0}};
      force_reg        <= 1'b0;
      force_flow_reg   <= {FLOW_W{1'b0}};
      force_target_reg <= {SEQ_W{1'b0}};
      scan_reg         <= {FLOW_W{1'b0}};
    end else begin
      for (reg_index = 0; reg_index < FLOWS; reg_index = reg_index + 1) begin
        exp_reg[reg_index]   <= exp_next[reg_index];
        held_reg[reg_index]  <= held_next[reg_index];
        lost_reg[reg_index]  <= lost_next[reg_index];
        timer_reg[reg_index] <= timer_next[reg_index];
        start_reg[reg_index] <= start_next[reg_index];
      end
      ready_reg        <= ready_next;
      gap_next_reg     <= gap_next_next;
      force_reg        <= force_next;
      force_flow_reg   <= force_flow_next;
      force_target_reg <= force_target_next;
      scan_reg         <= scan_next;
    end
  end

  // ==========================================================================
  // Free list and cell RAM
  // ==========================================================================
  // Places of held cells discarded by a flush return through a short queue
  // that yields to the frees of the reassembly.

  wire [ADDR_W-1:0]  alloc_addr;
  wire               rd_cor;
  wire               disc_push;
  wire [ADDR_W-1:0]  disc_addr;
  wire               disc_valid;
  wire [ADDR_W-1:0]  disc_head;
  wire               disc_pop   = disc_valid && !free_valid;
  wire               list_free  = free_valid || disc_pop;
  wire [ADDR_W-1:0]  list_addr  = free_valid ? free_addr : disc_head;

  atq_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(DISC_DEPTH)
  ) u_discard (
      .clk    (clk),
      .rst    (rst),
      .s_valid(disc_push),
      .s_ready(),
      .s_data (disc_addr),
      .m_valid(disc_valid),
      .m_ready(disc_pop),
      .m_data (disc_head),
      .count  (disc_count)
  );

  atq_rsq_free #(
      .CELL_DEPTH(CELL_DEPTH)
  ) u_free (
      .clk          (clk),
      .rst          (rst),
      .alloc        (store),
      .alloc_ready  (),
      .alloc_addr   (alloc_addr),
      .free_valid   (list_free),
      .free_addr    (list_addr),
      .free_overflow()
  );

  atq_rsq_buf #(
      .CELL_DEPTH(CELL_DEPTH)
  ) u_buf (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .wr_valid  (store),
      .wr_addr   (alloc_addr),
      .wr_cell   (arr_cell),
      .rd_req    (rd_req),
      .rd_addr   (rd_addr),
      .rd_valid  (rd_valid),
      .rd_cell   (rd_cell),
      .rd_unc    (rd_unc),
      .rd_cor    (rd_cor)
  );

  // Places in use, for the flush idle state
  reg [USED_W-1:0] used_reg;

  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {USED_W{1'b0}};
    end else if (store && !list_free) begin
      used_reg <= used_reg + 1'b1;
    end else if (list_free && !store) begin
      used_reg <= used_reg - 1'b1;
    end
  end

  // ==========================================================================
  // Held cell table and cell fields
  // ==========================================================================
  wire [ADDR_W-1:0] held_addr;
  wire [INFO_W-1:0] info_rdata;
  reg               look_disc_reg;
  reg [FLOW_W-1:0]  look_flow_reg;
  reg               look_gap_reg;
  reg               out_disc_reg;
  reg [FLOW_W-1:0]  out_flow_reg;
  reg               out_gap_reg;
  reg [ADDR_W-1:0]  out_addr_reg;

  atq_ram_2p #(
      .DEPTH(FLOWS * SEQ_WINDOW),
      .WIDTH(ADDR_W)
  ) u_held (
      .clk  (clk),
      .wen  (store),
      .waddr({arr_flow, store_pos}),
      .wdata(alloc_addr),
      .ren  (rel_go),
      .raddr({rel_flow, rel_pos}),
      .rdata(held_addr)
  );

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(INFO_W)
  ) u_info (
      .clk  (clk),
      .wen  (store),
      .waddr(alloc_addr[$clog2(CELL_DEPTH)-1:0]),
      .wdata(arr_info),
      .ren  (look_valid_reg),
      .raddr(held_addr[$clog2(CELL_DEPTH)-1:0]),
      .rdata(info_rdata)
  );

  // ==========================================================================
  // Release pipeline
  // ==========================================================================
  // A cell still in the pipeline when a flush starts is discarded at the end
  // of it like the held cells, so nothing is released after the flush rises.
  always @(posedge clk) begin
    if (rst) begin
      look_valid_reg <= 1'b0;
      look_disc_reg  <= 1'b0;
      look_flow_reg  <= {FLOW_W{1'b0}};
      look_gap_reg   <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_disc_reg   <= 1'b0;
      out_flow_reg   <= {FLOW_W{1'b0}};
      out_gap_reg    <= 1'b0;
      out_addr_reg   <= {ADDR_W{1'b0}};
    end else begin
      look_valid_reg <= rel_go;
      look_disc_reg  <= flush_active;
      look_flow_reg  <= rel_flow;
      look_gap_reg   <= rel_gap;
      out_valid_reg  <= look_valid_reg;
      out_disc_reg   <= look_disc_reg || flush_active;
      out_flow_reg   <= look_flow_reg;
      out_gap_reg    <= look_gap_reg;
      out_addr_reg   <= held_addr;
    end
  end

  wire out_disc = out_disc_reg || flush_active;
  wire out_send = out_valid_reg && !out_disc;

  assign disc_push = out_valid_reg && out_disc;
  assign disc_addr = out_addr_reg;

  wire [`ATQ_PORT_W-1:0] out_src = {{(`ATQ_PORT_W - SRC_W) {1'b0}}, out_flow_reg[FLOW_W-1:2]};

  assign rel_valid   = out_send;
  assign rel_addr    = out_addr_reg;
  assign rel_src     = out_src;
  assign rel_class   = out_flow_reg[1:0];
  assign rel_first   = info_rdata[INFO_W-1];
  assign rel_last    = info_rdata[INFO_W-2];
  assign rel_index   = info_rdata[`ATQ_LEN_W+`ATQ_BYTES_W+:`ATQ_INDEX_W];
  assign rel_bytes   = info_rdata[`ATQ_LEN_W+:`ATQ_BYTES_W];
  assign rel_pkt_len = info_rdata[`ATQ_LEN_W-1:0];
  assign gap_valid   = out_send && out_gap_reg;
  assign gap_src     = out_src;
  assign gap_class   = out_flow_reg[1:0];

  // ==========================================================================
  // Credit returns
  // ==========================================================================
  // Failed cells of known flow, dropped cells and eliminated copies give back
  // one credit each, at most one per cycle. An eliminated copy is always of
  // the protected group. A flush returns nothing and empties the queue,
  // because the scheduler restores the counters when the flush ends.
  localparam CREDIT_DEPTH = 4;

  wire                   credit_push  = fail_known || dropped || arr_elim;
  wire [`ATQ_PORT_W-1:0] credit_src   = fail_known ? id_src : hdr_src;
  wire                   credit_prot  = arr_elim
                                     || ((fail_known ? id_class : hdr_class) == `ATQ_PROT_CLASS);
  wire                   credit_valid;
  wire [`ATQ_PORT_W:0]   credit_head;

  atq_fifo #(
      .WIDTH(`ATQ_PORT_W + 1),
      .DEPTH(CREDIT_DEPTH)
  ) u_credit (
      .clk    (clk),
      .rst    (rst),
      .s_valid(credit_push),
      .s_ready(),
      .s_data ({credit_src, credit_prot}),
      .m_valid(credit_valid),
      .m_ready(rsq_credit_ready || flush_active),
      .m_data (credit_head),
      .count  ()
  );

  assign rsq_credit_valid = credit_valid && !flush_active;
  assign rsq_credit_src   = credit_head[`ATQ_PORT_W:1];
  assign rsq_credit_prot  = credit_head[0];
  assign rsq_credit_count = {{(`ATQ_CREDIT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Flush idle
  // ==========================================================================
  reg idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= (used_reg == {USED_W{1'b0}}) && !store && !staged && !pick_valid_reg
               && !look_valid_reg && !out_valid_reg && !disc_valid && !credit_valid;
    end
  end

  assign rsq_idle = idle_reg;

  // ==========================================================================
  // Events
  // ==========================================================================
  // Arrival discards and pipeline discards of a flush can meet in one cycle
  // only when the flush starts, so their count waits in a small backlog.
  localparam FLUSH_PEND_W = 3;

  reg [`ATQ_EV_W-1:0]    ev_reg;
  reg [`ATQ_EV_W-1:0]    ev_next;
  reg                    arm_out_reg;
  reg [FLUSH_PEND_W-1:0] flush_pend_reg;

  wire                    flush_event = (flush_pend_reg != {FLUSH_PEND_W{1'b0}});
  wire [FLUSH_PEND_W-1:0] flush_pend_next = flush_pend_reg
                                          + {{(FLUSH_PEND_W - 1) {1'b0}}, arr_flush}
                                          + {{(FLUSH_PEND_W - 1) {1'b0}}, disc_push}
                                          - {{(FLUSH_PEND_W - 1) {1'b0}}, flush_event};

  always @* begin
    ev_next                        = {`ATQ_EV_W{1'b0}};
    ev_next[`ATQ_EV_RSQ_FAILED]    = arr_failed;
    ev_next[`ATQ_EV_RSQ_LATE]      = dropped;
    ev_next[`ATQ_EV_RSQ_GAP]       = gap_valid;
    ev_next[`ATQ_EV_RSQ_ELIM]      = arr_elim;
    ev_next[`ATQ_EV_EGR_ECC_COR]   = rd_cor;
    ev_next[`ATQ_EV_EGR_ECC_UNC]   = rd_unc;
    ev_next[`ATQ_EV_RSQ_FLUSH]     = flush_event;
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_reg         <= {`ATQ_EV_W{1'b0}};
      arm_out_reg    <= 1'b0;
      flush_pend_reg <= {FLUSH_PEND_W{1'b0}};
    end else begin
      ev_reg         <= ev_next;
      arm_out_reg    <= fail_blind;
      flush_pend_reg <= flush_pend_next;
    end
  end

  assign ev              = ev_reg;
  assign gap_arm_all_out = arm_out_reg;

endmodule
