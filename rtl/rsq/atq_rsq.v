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
    output wire [`ATQ_EV_W-1:0]      ev
);

  localparam BEAT_W  = `ATQ_BEAT_W;
  localparam CELL_W  = `ATQ_CELL_W;
  localparam SEQ_W   = `ATQ_SEQ_W;
  localparam ADDR_W  = `ATQ_ADDR_W;
  localparam SRC_W   = $clog2(N_PORTS);
  localparam FLOWS   = N_PORTS * `ATQ_CLASSES;
  localparam FLOW_W  = $clog2(FLOWS);
  localparam WIN_W   = $clog2(SEQ_WINDOW);
  localparam LOST_W  = SEQ_W;
  localparam INFO_W  = 2 + `ATQ_INDEX_W + `ATQ_BYTES_W + `ATQ_LEN_W;
  localparam ID_W    = 10;

  localparam [1:0] T_IDLE = 2'd0;
  localparam [1:0] T_RUN  = 2'd1;
  localparam [1:0] T_WAIT = 2'd2;
  localparam [1:0] T_PEND = 2'd3;

  // ==========================================================================
  // Outlet staging
  // ==========================================================================
  // Each outlet fills its own five-beat register. The verdict comes at phase
  // 0 of the next slot, when the next header overwrites beat 0 at the clock
  // edge. Plane 0 is taken in the verdict cycle, and plane 1 one cycle
  // later from a copy of its header, while beats 1 to 4 are still intact.
  reg [CELL_W-1:0] cell0_reg;
  reg [CELL_W-1:0] cell1_reg;
  reg [BEAT_W-1:0] hold1_hdr_reg;

  always @(posedge clk) begin
    if (s_p0_valid && slot_phase < `ATQ_CELL_BEATS) begin
      cell0_reg[slot_phase*BEAT_W+:BEAT_W] <= s_p0_data;
    end
    if (s_p1_valid && slot_phase < `ATQ_CELL_BEATS) begin
      cell1_reg[slot_phase*BEAT_W+:BEAT_W] <= s_p1_data;
    end
    if (chk_p1_valid) begin
      hold1_hdr_reg <= cell1_reg[BEAT_W-1:0];
    end
  end

  reg                      v1_valid_reg;
  reg                      v1_crc_ok_reg;
  reg                      v1_sb_ok_reg;
  reg [ID_W-1:0]           v1_sb_id_reg;
  reg                      v1_sb_unc_reg;

  always @(posedge clk) begin
    if (rst) begin
      v1_valid_reg  <= 1'b0;
      v1_crc_ok_reg <= 1'b0;
      v1_sb_ok_reg  <= 1'b0;
      v1_sb_id_reg  <= {ID_W{1'b0}};
      v1_sb_unc_reg <= 1'b0;
    end else begin
      v1_valid_reg  <= chk_p1_valid;
      v1_crc_ok_reg <= chk_p1_crc_ok;
      v1_sb_ok_reg  <= chk_p1_sb_ok;
      v1_sb_id_reg  <= chk_p1_sb_id[ID_W-1:0];
      v1_sb_unc_reg <= chk_p1_sb_unc;
    end
  end

  // ==========================================================================
  // Arrival decode
  // ==========================================================================
  wire                      arr_valid  = chk_p0_valid || v1_valid_reg;
  wire                      arr_plane1 = !chk_p0_valid;
  wire [CELL_W-1:0]         arr_cell   = arr_plane1 ? {cell1_reg[CELL_W-1:BEAT_W], hold1_hdr_reg}
                                                    : cell0_reg;
  wire                      arr_crc_ok = arr_plane1 ? v1_crc_ok_reg : chk_p0_crc_ok;
  wire                      arr_sb_ok  = arr_plane1 ? v1_sb_ok_reg : chk_p0_sb_ok;
  wire [ID_W-1:0]           arr_sb_id  = arr_plane1 ? v1_sb_id_reg : chk_p0_sb_id[ID_W-1:0];
  wire                      arr_sb_unc = arr_plane1 ? v1_sb_unc_reg : chk_p0_sb_unc;

  wire                      arr_good   = arr_valid && arr_crc_ok && arr_sb_ok;
  wire                      arr_failed = arr_valid && !(arr_crc_ok && arr_sb_ok);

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
  wire                      fail_blind = arr_failed && !id_known;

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
  wire             case_flush   = arr_good && !arr_forced && arr_held_any && arr_beyond;
  wire             case_settle  = arr_forced && (case_hold || case_slide);
  wire             flush_start  = case_flush && !force_reg;
  wire             flush_lost   = case_flush && force_reg;

  wire             store        = case_hold || case_slide;
  wire [WIN_W-1:0] store_pos    = hdr_seq[WIN_W-1:0];
  wire             dropped      = case_late || case_extend || case_flush;

  // ==========================================================================
  // Release engine
  // ==========================================================================
  // A flow is a candidate when its expected cell is held, its gap timer has
  // expired, or it owns the forced gap. The flow of this cycle's arrival is
  // skipped so that the two never update one flow in the same cycle.
  reg  [FLOWS-1:0] candidate;
  wire [FLOWS-1:0] grant;
  wire             grant_valid;
  reg  [FLOW_W-1:0] rel_flow;

  integer           cand_index;
  integer           grant_index;

  always @* begin
    for (cand_index = 0; cand_index < FLOWS; cand_index = cand_index + 1) begin
      candidate[cand_index] = ready_reg[cand_index] || (timer_reg[cand_index] == T_PEND)
                           || (force_reg && (force_flow_reg == cand_index[FLOW_W-1:0]));
    end
    if (arr_good) begin
      candidate[arr_flow] = 1'b0;
    end
  end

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

  always @* begin
    rel_flow = {FLOW_W{1'b0}};
    for (grant_index = 0; grant_index < FLOWS; grant_index = grant_index + 1) begin
      if (grant[grant_index]) begin
        rel_flow = rel_flow | grant_index[FLOW_W-1:0];
      end
    end
  end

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

  wire                rel_go        = grant_valid && rel_any && (rel_rot[0] || rel_pend || rel_forced);
  wire                rel_skip      = rel_offset != {WIN_W{1'b0}};
  wire [SEQ_W-1:0]    rel_seq       = rel_exp + {{(SEQ_W - WIN_W) {1'b0}}, rel_offset};
  wire [WIN_W-1:0]    rel_pos       = rel_seq[WIN_W-1:0];
  wire                rel_gap       = gap_next_reg[rel_flow] || rel_skip;
  wire [WIN_W-1:0]    rel_next_bit  = rel_offset + 1'b1;
  wire                rel_after     = rel_rot[rel_next_bit];
  wire                rel_settle    = grant_valid && !rel_any && rel_forced;
  wire                rel_idle_pend = grant_valid && !rel_any && rel_pend && !rel_forced;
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

    // Lost cells: a failed cell of known flow, every flow on a blind failure,
    // and a cell beyond the window while the forced gap is taken
    for (flow = 0; flow < FLOWS; flow = flow + 1) begin
      if (gap_arm_all_in
          || (fail_known && (fail_flow == flow[FLOW_W-1:0]))
          || (flush_lost && (arr_flow == flow[FLOW_W-1:0]))) begin
        lost_sum = lost_reg[flow]
                 + {{(LOST_W - 1) {1'b0}}, gap_arm_all_in}
                 + {{(LOST_W - 1) {1'b0}}, fail_known && (fail_flow == flow[FLOW_W-1:0])}
                 + {{(LOST_W - 1) {1'b0}}, flush_lost && (arr_flow == flow[FLOW_W-1:0])};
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
    if (flush_start) begin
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
  wire [ADDR_W-1:0] alloc_addr;
  wire              rd_cor;

  atq_rsq_free #(
      .CELL_DEPTH(CELL_DEPTH)
  ) u_free (
      .clk          (clk),
      .rst          (rst),
      .alloc        (store),
      .alloc_ready  (),
      .alloc_addr   (alloc_addr),
      .free_valid   (free_valid),
      .free_addr    (free_addr),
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

  // ==========================================================================
  // Held cell table and cell fields
  // ==========================================================================
  wire [ADDR_W-1:0] held_addr;
  wire [INFO_W-1:0] info_rdata;
  reg               look_valid_reg;
  reg [FLOW_W-1:0]  look_flow_reg;
  reg               look_gap_reg;
  reg               out_valid_reg;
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
  always @(posedge clk) begin
    if (rst) begin
      look_valid_reg <= 1'b0;
      look_flow_reg  <= {FLOW_W{1'b0}};
      look_gap_reg   <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_flow_reg   <= {FLOW_W{1'b0}};
      out_gap_reg    <= 1'b0;
      out_addr_reg   <= {ADDR_W{1'b0}};
    end else begin
      look_valid_reg <= rel_go;
      look_flow_reg  <= rel_flow;
      look_gap_reg   <= rel_gap;
      out_valid_reg  <= look_valid_reg;
      out_flow_reg   <= look_flow_reg;
      out_gap_reg    <= look_gap_reg;
      out_addr_reg   <= held_addr;
    end
  end

  wire [`ATQ_PORT_W-1:0] out_src = {{(`ATQ_PORT_W - SRC_W) {1'b0}}, out_flow_reg[FLOW_W-1:2]};

  assign rel_valid   = out_valid_reg;
  assign rel_addr    = out_addr_reg;
  assign rel_src     = out_src;
  assign rel_class   = out_flow_reg[1:0];
  assign rel_first   = info_rdata[INFO_W-1];
  assign rel_last    = info_rdata[INFO_W-2];
  assign rel_index   = info_rdata[`ATQ_LEN_W+`ATQ_BYTES_W+:`ATQ_INDEX_W];
  assign rel_bytes   = info_rdata[`ATQ_LEN_W+:`ATQ_BYTES_W];
  assign rel_pkt_len = info_rdata[`ATQ_LEN_W-1:0];
  assign gap_valid   = out_valid_reg && out_gap_reg;
  assign gap_src     = out_src;
  assign gap_class   = out_flow_reg[1:0];

  // ==========================================================================
  // Credit returns
  // ==========================================================================
  // Failed cells of known flow and dropped cells give back one credit each,
  // at most one per cycle. The queue covers the wait for the egress merge.
  localparam CREDIT_DEPTH = 4;

  wire                   credit_push = fail_known || dropped;
  wire [`ATQ_PORT_W-1:0] credit_src  = fail_known ? id_src : hdr_src;
  wire                   credit_prot = (fail_known ? id_class : hdr_class) == `ATQ_PROT_CLASS;
  wire [`ATQ_PORT_W:0]   credit_head;

  /* verilator lint_off PINCONNECTEMPTY */
  atq_fifo #(
      .WIDTH(`ATQ_PORT_W + 1),
      .DEPTH(CREDIT_DEPTH)
  ) u_credit (
      .clk    (clk),
      .rst    (rst),
      .s_valid(credit_push),
      .s_ready(),
      .s_data ({credit_src, credit_prot}),
      .m_valid(rsq_credit_valid),
      .m_ready(rsq_credit_ready),
      .m_data (credit_head),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsq_credit_src   = credit_head[`ATQ_PORT_W:1];
  assign rsq_credit_prot  = credit_head[0];
  assign rsq_credit_count = {{(`ATQ_CREDIT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Events
  // ==========================================================================
  reg [`ATQ_EV_W-1:0] ev_reg;
  reg [`ATQ_EV_W-1:0] ev_next;
  reg                 arm_out_reg;

  always @* begin
    ev_next                        = {`ATQ_EV_W{1'b0}};
    ev_next[`ATQ_EV_RSQ_FAILED]    = arr_failed;
    ev_next[`ATQ_EV_RSQ_LATE]      = dropped;
    ev_next[`ATQ_EV_RSQ_GAP]       = look_valid_reg && look_gap_reg;
    ev_next[`ATQ_EV_EGR_ECC_COR]   = rd_cor;
    ev_next[`ATQ_EV_EGR_ECC_UNC]   = rd_unc;
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_reg      <= {`ATQ_EV_W{1'b0}};
      arm_out_reg <= 1'b0;
    end else begin
      ev_reg      <= ev_next;
      arm_out_reg <= fail_blind;
    end
  end

  assign ev              = ev_reg;
  assign gap_arm_all_out = arm_out_reg;

endmodule
