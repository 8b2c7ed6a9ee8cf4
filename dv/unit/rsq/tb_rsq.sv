// ============================================================================
// tb_rsq.sv : resequencer unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_rsq;

`ifdef ATQ_TB_PORTS
  localparam int N_PORTS = `ATQ_TB_PORTS;
`else
  localparam int N_PORTS = 16;
`endif
  localparam int PORT_INDEX = 5;
  localparam int CELL_DEPTH = 1024;
  localparam int SEQ_WINDOW = CELL_DEPTH / N_PORTS;
  localparam int FLOWS = N_PORTS * `ATQ_CLASSES;
  localparam int GAP_AGE = 24;
  localparam int WATCHDOG = 3000000;

  // GAP_AGE of the unit, changed only by the cases that time other values
  int gap_age = GAP_AGE;

  // A gap is declared within this many slots after its age is reached: the
  // scan visits every flow in FLOWS cycles and the release engine serves a
  // pending flow within FLOWS more.
  localparam int GAP_SLACK = (2 * FLOWS + 10) / `ATQ_SLOT_CYCLES + 2;

  localparam logic [`ATQ_EV_W-1:0] OWN_EVENTS =
      (`ATQ_EV_W'(1) << `ATQ_EV_RSQ_FAILED) | (`ATQ_EV_W'(1) << `ATQ_EV_RSQ_LATE)
      | (`ATQ_EV_W'(1) << `ATQ_EV_RSQ_GAP) | (`ATQ_EV_W'(1) << `ATQ_EV_RSQ_ELIM)
      | (`ATQ_EV_W'(1) << `ATQ_EV_RSQ_FLUSH);

  localparam int V_GOOD = 0;
  localparam int V_CRC = 1;
  localparam int V_SB = 2;
  localparam int V_BLIND = 3;

  // ==========================================================================
  // Clock, reset, slot
  // ==========================================================================
  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  logic                    rst;
  wire  [`ATQ_PHASE_W-1:0] slot_phase;
  wire                     slot_start;
  wire  [ `ATQ_SLOT_W-1:0] slot_count;
  int                      cycle = 0;
  int                      errors = 0;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                      s_valid             [2];
  logic [   `ATQ_BEAT_W-1:0] s_data              [2];
  logic                      chk_valid           [2];
  logic                      chk_crc_ok          [2];
  logic                      chk_sb_ok           [2];
  logic [`ATQ_SB_DATA_W-1:0] chk_sb_id           [2];
  logic                      chk_sb_unc          [2];
  logic                      arm_in_extra;
  logic                      tw_valid            [2];
  logic                      tw_elim             [2];
  logic                      tw_stale            [2];
  logic                      tw_sole             [2];
  logic                      flush_active;
  logic                      flush_restore;
  logic                      flush_restore_early;
  wire                       rsq_idle;
  wire                       rsq_force_idle;
  wire                       gap_arm_all_out;
  wire                       rel_valid;
  wire  [   `ATQ_ADDR_W-1:0] rel_addr;
  wire  [   `ATQ_PORT_W-1:0] rel_src;
  wire  [  `ATQ_CLASS_W-1:0] rel_class;
  wire                       rel_first;
  wire                       rel_last;
  wire  [  `ATQ_INDEX_W-1:0] rel_index;
  wire  [  `ATQ_BYTES_W-1:0] rel_bytes;
  wire  [    `ATQ_LEN_W-1:0] rel_pkt_len;
  wire                       gap_valid;
  wire  [   `ATQ_PORT_W-1:0] gap_src;
  wire  [  `ATQ_CLASS_W-1:0] gap_class;
  logic                      rd_req;
  logic [   `ATQ_ADDR_W-1:0] rd_addr;
  wire                       rd_valid;
  wire  [   `ATQ_CELL_W-1:0] rd_cell;
  wire                       rd_unc;
  logic                      free_valid;
  logic [   `ATQ_ADDR_W-1:0] free_addr;
  wire                       rsq_credit_valid;
  logic                      rsq_credit_ready;
  wire  [   `ATQ_PORT_W-1:0] rsq_credit_src;
  wire                       rsq_credit_prot;
  wire  [ `ATQ_CREDIT_W-1:0] rsq_credit_count;
  wire  [     `ATQ_EV_W-1:0] ev;

  atq_rsq #(
      .N_PORTS   (N_PORTS),
      .PORT_INDEX(PORT_INDEX),
      .CELL_DEPTH(CELL_DEPTH),
      .SEQ_WINDOW(SEQ_WINDOW)
  ) u_dut (
      .clk                (clk),
      .rst                (rst),
      .slot_phase         (slot_phase),
      .slot_start         (slot_start),
      .slot_count         (slot_count),
      .s_p0_valid         (s_valid[0]),
      .s_p0_data          (s_data[0]),
      .s_p0_sb            ({`ATQ_SB_CODE_W{1'b0}}),
      .s_p1_valid         (s_valid[1]),
      .s_p1_data          (s_data[1]),
      .s_p1_sb            ({`ATQ_SB_CODE_W{1'b0}}),
      .chk_p0_valid       (chk_valid[0]),
      .chk_p0_crc_ok      (chk_crc_ok[0]),
      .chk_p0_sb_ok       (chk_sb_ok[0]),
      .chk_p0_sb_id       (chk_sb_id[0]),
      .chk_p0_sb_unc      (chk_sb_unc[0]),
      .chk_p1_valid       (chk_valid[1]),
      .chk_p1_crc_ok      (chk_crc_ok[1]),
      .chk_p1_sb_ok       (chk_sb_ok[1]),
      .chk_p1_sb_id       (chk_sb_id[1]),
      .chk_p1_sb_unc      (chk_sb_unc[1]),
      .tw_p0_out_valid    (tw_valid[0]),
      .tw_p0_out_elim     (tw_elim[0]),
      .tw_p0_out_stale    (tw_stale[0]),
      .tw_p0_out_sole     (tw_sole[0]),
      .tw_p1_out_valid    (tw_valid[1]),
      .tw_p1_out_elim     (tw_elim[1]),
      .tw_p1_out_stale    (tw_stale[1]),
      .tw_p1_out_sole     (tw_sole[1]),
      .gap_arm_all_in     (gap_arm_all_out || arm_in_extra),
      .gap_arm_all_out    (gap_arm_all_out),
      .rel_valid          (rel_valid),
      .rel_addr           (rel_addr),
      .rel_src            (rel_src),
      .rel_class          (rel_class),
      .rel_first          (rel_first),
      .rel_last           (rel_last),
      .rel_index          (rel_index),
      .rel_bytes          (rel_bytes),
      .rel_pkt_len        (rel_pkt_len),
      .gap_valid          (gap_valid),
      .gap_src            (gap_src),
      .gap_class          (gap_class),
      .rd_req             (rd_req),
      .rd_addr            (rd_addr),
      .rd_valid           (rd_valid),
      .rd_cell            (rd_cell),
      .rd_unc             (rd_unc),
      .free_valid         (free_valid),
      .free_addr          (free_addr),
      .rsq_credit_valid   (rsq_credit_valid),
      .rsq_credit_ready   (rsq_credit_ready),
      .rsq_credit_src     (rsq_credit_src),
      .rsq_credit_prot    (rsq_credit_prot),
      .rsq_credit_count   (rsq_credit_count),
      .cfg_gap_age        (gap_age[`ATQ_SLOT_W-1:0]),
      .flush_active       (flush_active),
      .flush_restore_early(flush_restore_early),
      .rsq_idle           (rsq_idle),
      .rsq_force_idle     (rsq_force_idle),
      .ev                 (ev)
  );

  // ==========================================================================
  // Cells
  // ==========================================================================
  typedef struct {
    int                     src;
    int                     cls;
    int                     seq;
    int                     verdict;
    bit                     elim;
    bit                     stale;
    bit                     sole;
    logic [`ATQ_CELL_W-1:0] bits;
  } cell_t;

  // Sources of the cases are taken modulo the port count, so that the
  // bench also runs at 8 ports
  function automatic int flow_of(int src, int cls);
    return (src % N_PORTS) * `ATQ_CLASSES + cls;
  endfunction

  function automatic int key_of(int flow, int seq);
    return flow * 65536 + seq;
  endfunction

  function automatic cell_t make_cell(int src, int cls, int seq, int verdict);
    cell_t                   c;
    logic  [`ATQ_BEAT_W-1:0] hdr;
    int                      index;
    c.src                   = src % N_PORTS;
    c.cls                   = cls;
    c.seq                   = seq & 16'hFFFF;
    c.verdict               = verdict;
    c.elim                  = 0;
    c.stale                 = 0;
    c.sole                  = 1;
    index                   = c.seq % 24;
    hdr                     = '0;
    hdr[`ATQ_HDR_DEST]      = PORT_INDEX[3:0];
    hdr[`ATQ_HDR_SRC]       = c.src[3:0];
    hdr[`ATQ_HDR_CLASS]     = cls[1:0];
    hdr[`ATQ_HDR_FIRST]     = (index == 0);
    hdr[`ATQ_HDR_LAST]      = (index == 23);
    hdr[`ATQ_HDR_PROT]      = (cls == 0);
    hdr[`ATQ_HDR_INDEX]     = index[4:0];
    hdr[`ATQ_HDR_BYTES]     = 7'd64;
    hdr[`ATQ_HDR_LEN]       = 11'd1536;
    hdr[`ATQ_HDR_SEQ]       = c.seq[15:0];
    hdr[`ATQ_HDR_TS]        = 16'(seq * 7);
    hdr[`ATQ_HDR_CRC]       = $urandom;
    c.bits[`ATQ_BEAT_W-1:0] = hdr;
    for (int word = 4; word < 20; word++) c.bits[word*32+:32] = $urandom;
    return c;
  endfunction

  // ==========================================================================
  // Reference model of the resequencing rules
  // ==========================================================================
  typedef enum int {
    T_IDLE,
    T_RUN
  } timer_e;

  typedef struct {
    int seq;
    bit gap;
  } rel_t;

  int     ref_exp       [FLOWS];
  int     ref_lost      [FLOWS];
  int     ref_known     [FLOWS];
  int     ref_known_cut [FLOWS];
  timer_e ref_timer     [FLOWS];
  int     ref_start_min [FLOWS];
  int     ref_start_max [FLOWS];
  int     ref_start_prev[FLOWS];
  int     ref_restarted [FLOWS];
  bit     ref_gap_next  [FLOWS];
  bit     ref_held      [FLOWS] [int];
  rel_t   ref_queue     [FLOWS] [$];
  cell_t  sent_cells    [int];

  // Cells that a case sends beyond the window while the park store is taken
  bit     ref_store_drop[int];

  // A forced release ends within this many slots of its last forcing cell,
  // so the gap timer of its flow may start that much later
  localparam int FORCE_SLOTS = 3 * SEQ_WINDOW / 4 + 2;
  int ref_force_until       [  FLOWS];

  int exp_failed;
  int exp_late;
  int exp_gaps;
  int exp_elim;
  int exp_flush;
  int got_elim;
  int got_flush;
  bit ref_flushing = 0;
  bit ref_flush_moved = 0;
  bit credit_flush_seen = 0;
  int exp_credit            [N_PORTS] [2];
  int got_failed;
  int got_late;
  int got_gaps;
  int got_credit            [N_PORTS] [2];
  int got_released;
  int released              [  FLOWS];
  int got_alone             [  FLOWS];
  int first_hold_cycle      [  FLOWS];
  int freed                 [  FLOWS];
  int failed                [  FLOWS];
  int got_read;
  int total_alone;
  int now_slot;

  function automatic int seq_dist(int a, int b);
    return (a - b) & 16'hFFFF;
  endfunction

  function automatic bit any_held(int flow);
    return ref_held[flow].size() != 0;
  endfunction

  function automatic int lowest_offset(int flow);
    int best = 65536;
    foreach (ref_held[flow][seq]) begin
      if (seq_dist(seq, ref_exp[flow]) < best) best = seq_dist(seq, ref_exp[flow]);
    end
    return best;
  endfunction

  // The reference sees an arrival at its verdict, a few cycles before the
  // unit holds it or moves its window, and a gap leaves two cycles after
  // its step, so the reference allows the state of the last cycles before.
  localparam int HOLD_LEAD = 8;

  function automatic void restart(int flow);
    if (cycle - ref_restarted[flow] > HOLD_LEAD) ref_start_prev[flow] = ref_start_min[flow];
    ref_restarted[flow] = cycle;
    ref_start_min[flow] = now_slot;
    ref_start_max[flow] = (ref_force_until[flow] > now_slot) ? ref_force_until[flow] : now_slot;
  endfunction

  function automatic void drain(int flow);
    bit moved = 0;
    while (ref_held[flow].exists(
        ref_exp[flow]
    )) begin
      rel_t r;
      r.seq = ref_exp[flow];
      r.gap = ref_gap_next[flow];
      ref_queue[flow].push_back(r);
      ref_held[flow].delete(ref_exp[flow]);
      ref_gap_next[flow] = 0;
      ref_exp[flow]      = (ref_exp[flow] + 1) & 16'hFFFF;
      moved              = 1;
    end
    if (moved && ref_lost[flow] != 0) begin
      ref_timer[flow] = T_RUN;
      restart(flow);
    end
  endfunction

  // A failure of the flow's own known flow, or a good cell dropped as lost,
  // also counts as a known loss and restarts the timer while nothing is held
  function automatic void arm(int flow, bit own = 1);
    ref_lost[flow]++;
    if (own) ref_known[flow]++;
    if (ref_timer[flow] != T_RUN || (own && !any_held(flow))) begin
      ref_timer[flow] = T_RUN;
      restart(flow);
    end else if (now_slot - ref_start_max[flow] >= gap_age) begin
      // the timer may already have expired with nothing held
      ref_start_max[flow] = now_slot;
    end
  endfunction

  // Numbers skipped without release come off the known-loss count. The
  // cycle is kept, because the unit takes them off a few cycles later.
  function automatic void known_drop(int flow, int skipped);
    if (skipped == 0) return;
    ref_known[flow]     = (ref_known[flow] > skipped) ? ref_known[flow] - skipped : 0;
    ref_known_cut[flow] = cycle;
  endfunction

  function automatic void credit(int src, int cls);
    exp_credit[src][cls==0]++;
  endfunction

  // Every held cell and every release not yet seen is discarded by a flush
  function automatic void ref_flush_start();
    for (int f = 0; f < FLOWS; f++) begin
      exp_flush += ref_held[f].size() + ref_queue[f].size();
      ref_held[f].delete();
      ref_queue[f].delete();
    end
  endfunction

  function automatic void ref_restore();
    for (int f = 0; f < FLOWS; f++) begin
      ref_exp[f]         = 0;
      ref_lost[f]        = 0;
      ref_known[f]       = 0;
      ref_timer[f]       = T_IDLE;
      ref_gap_next[f]    = 0;
      ref_force_until[f] = 0;
      ref_held[f].delete();
      ref_queue[f].delete();
    end
  endfunction

  // Outlet verdict as the DUT sees it, plane 0 before plane 1
  function automatic void ref_arrival(cell_t c);
    int flow = flow_of(c.src, c.cls);
    int d;
    if (ref_flushing) begin
      exp_flush++;
      failed[flow] += (c.verdict != V_GOOD);
      if (c.verdict == V_BLIND) begin
        for (int f = 0; f < FLOWS; f++) arm(f, 0);
      end
      return;
    end
    if (c.verdict != V_GOOD) begin
      exp_failed++;
      failed[flow]++;
      if (c.verdict == V_BLIND) begin
        for (int f = 0; f < FLOWS; f++) arm(f, 0);
      end else begin
        credit(c.src, c.cls);
        if (c.sole) arm(flow);
      end
      return;
    end
    if (c.elim) begin
      exp_elim++;
      failed[flow]++;
      exp_credit[c.src][1]++;
      return;
    end
    // A stale copy is eliminated behind the expected number or when its
    // number is already held, and is otherwise a good cell
    if (c.stale) begin
      d = seq_dist(c.seq, ref_exp[flow]);
      if (d >= 32768 || (d < SEQ_WINDOW && ref_held[flow].exists(c.seq))) begin
        exp_elim++;
        failed[flow]++;
        exp_credit[c.src][1]++;
        return;
      end
    end
    if (ref_store_drop.exists(key_of(flow, c.seq))) begin
      ref_store_drop.delete(key_of(flow, c.seq));
      exp_late++;
      credit(c.src, c.cls);
      arm(flow);
      return;
    end
    d = seq_dist(c.seq, ref_exp[flow]);
    if (d >= 32768) begin
      // a late cell gives back the number that a skip took off
      exp_late++;
      credit(c.src, c.cls);
      ref_known[flow]++;
    end else if (d < SEQ_WINDOW) begin
      bit lowest = lowest_offset(flow) > d;
      if (ref_held[flow].exists(c.seq)) begin
        $display("TB ERROR: stimulus holds flow %0d seq %0d twice", flow, c.seq);
        errors++;
      end
      if (!any_held(flow)) first_hold_cycle[flow] = cycle;
      ref_held[flow][c.seq] = 1;
      if (d != 0 && ref_lost[flow] != 0 && ref_timer[flow] != T_IDLE) begin
        // The lowest held cell restarts the timer. An expired timer with
        // nothing held may or may not have been seen.
        if (lowest) begin
          restart(flow);
        end else if (now_slot - ref_start_max[flow] >= gap_age) begin
          ref_start_max[flow] = now_slot;
        end
        ref_timer[flow] = T_RUN;
      end
      drain(flow);
    end else if (!any_held(flow)) begin
      // the window moves up to the cell, and the lost count stays
      known_drop(flow, seq_dist(c.seq - SEQ_WINDOW + 1, ref_exp[flow]));
      ref_exp[flow]         = (c.seq - SEQ_WINDOW + 1) & 16'hFFFF;
      ref_gap_next[flow]    = 1;
      ref_held[flow][c.seq] = 1;
      if (ref_lost[flow] != 0) begin
        ref_timer[flow] = T_RUN;
        restart(flow);
      end
    end else begin
      // the window moves up to the cell: the held cells below the new
      // expected number go in order, with a gap where numbers are skipped,
      // and the cells at or above it stay held
      int target = (c.seq - SEQ_WINDOW + 1) & 16'hFFFF;
      ref_force_until[flow] = now_slot + FORCE_SLOTS;
      forever begin
        int o = lowest_offset(flow);
        if (o >= seq_dist(target, ref_exp[flow])) break;
        if (o != 0) ref_gap_next[flow] = 1;
        known_drop(flow, o);
        ref_exp[flow] = (ref_exp[flow] + o) & 16'hFFFF;
        begin
          rel_t r;
          r.seq = ref_exp[flow];
          r.gap = ref_gap_next[flow];
          ref_queue[flow].push_back(r);
        end
        ref_held[flow].delete(ref_exp[flow]);
        ref_gap_next[flow] = 0;
        ref_exp[flow]      = (ref_exp[flow] + 1) & 16'hFFFF;
      end
      if (ref_exp[flow] != target) ref_gap_next[flow] = 1;
      known_drop(flow, seq_dist(target, ref_exp[flow]));
      ref_exp[flow]         = target;
      ref_held[flow][c.seq] = 1;
      if (ref_lost[flow] != 0) begin
        ref_timer[flow] = T_RUN;
        restart(flow);
      end
      drain(flow);
    end
  endfunction

  // A timer restarted in those cycles is measured from the start before
  function automatic int start_seen(int flow);
    return (cycle - ref_restarted[flow] <= HOLD_LEAD) ? ref_start_prev[flow] : ref_start_min[flow];
  endfunction

  // A gap found by the DUT timer must be allowed by the reference
  function automatic void ref_timer_gap(int flow);
    int o;
    if (ref_lost[flow] == 0 || !any_held(flow)) begin
      $display("ERROR: gap in flow %0d that is not armed or holds nothing", flow);
      errors++;
      return;
    end
    if (now_slot - start_seen(flow) < gap_age) begin
      $display("ERROR: cycle %0d gap in flow %0d after %0d slots, age %0d", cycle, flow,
               now_slot - start_seen(flow), gap_age);
      errors++;
    end
    o                  = lowest_offset(flow);
    ref_lost[flow]     = (ref_lost[flow] > o) ? ref_lost[flow] - o : 0;
    ref_exp[flow]      = (ref_exp[flow] + o) & 16'hFFFF;
    ref_gap_next[flow] = 1;
    known_drop(flow, o);
    drain(flow);
    if (ref_lost[flow] == 0) ref_timer[flow] = T_IDLE;
    else begin
      ref_timer[flow] = T_RUN;
      restart(flow);
    end
  endfunction


  // A gap alone is allowed for an armed flow with a known loss whose timer
  // has run out with no cell held and no release due
  function automatic void ref_gap_alone(int flow);
    got_alone[flow]++;
    total_alone++;
    if (ref_lost[flow] == 0 || ref_queue[flow].size() != 0 || (any_held(
            flow
        ) && cycle - first_hold_cycle[flow] > HOLD_LEAD)) begin
      $display("ERROR: cycle %0d gap alone in flow %0d, lost %0d, held %0d, releases due %0d",
               cycle, flow, ref_lost[flow], ref_held[flow].size(), ref_queue[flow].size());
      errors++;
    end
    if (ref_known[flow] == 0 && cycle - ref_known_cut[flow] > HOLD_LEAD) begin
      $display("ERROR: cycle %0d gap alone in flow %0d without a known loss", cycle, flow);
      errors++;
    end
    if (now_slot - start_seen(flow) < gap_age) begin
      $display("ERROR: cycle %0d gap alone in flow %0d after %0d slots, age %0d", cycle, flow,
               now_slot - start_seen(flow), gap_age);
      errors++;
    end
  endfunction

  // A hole that waits too long for its gap
  always @(posedge clk) begin
    if (!rst && slot_phase == 3'd0) begin
      for (int f = 0; f < FLOWS; f++) begin
        if (ref_lost[f] != 0 && any_held(
                f
            ) && ref_queue[f].size() == 0 &&
                now_slot - ref_start_max[f] > gap_age + GAP_SLACK) begin
          $display("ERROR: flow %0d holds cells %0d slots after its timer started", f,
                   now_slot - ref_start_max[f]);
          errors++;
          restart(f);
        end
      end
    end
  end

  // ==========================================================================
  // Outlet drivers
  // ==========================================================================
  cell_t plane_queue     [2]   [$];
  cell_t on_link         [2];
  bit    on_link_valid   [2];
  bit    idle_slot       [2];
  bit    preload = 0;
  cell_t answer_cell     [2];
  bit    answer_due      [2];
  bit    flush_req = 0;
  bit    restore_req = 0;
  bit    auto_tags = 0;
  int    twin_seen       [int];

  // Twin answers as the twin records give them: the later good copy is
  // eliminated, plane 1 after plane 0 in one cycle, and a failed copy is the
  // sole copy only when its twin has failed too
  function automatic void tag_copy(ref cell_t c);
    int key = key_of(flow_of(c.src, c.cls), c.seq);
    int seen = twin_seen.exists(key) ? twin_seen[key] : 0;
    if (!auto_tags || !c.bits[`ATQ_HDR_PAIRED]) return;
    if (c.verdict == V_GOOD) begin
      c.elim  = seen[0];
      seen[0] = 1'b1;
    end else begin
      c.sole  = seen[1];
      seen[1] = 1'b1;
    end
    seen = seen + 4;
    if (seen >= 8) twin_seen.delete(key);
    else twin_seen[key] = seen;
  endfunction

  wire [`ATQ_PHASE_W-1:0] next_phase = (slot_phase == 3'd4) ? 3'd0 : slot_phase + 3'd1;

  always @(posedge clk) begin
    if (rst) begin
      flush_active        <= 1'b0;
      flush_restore       <= 1'b0;
      flush_restore_early <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        s_valid[p]   <= 1'b0;
        chk_valid[p] <= 1'b0;
        tw_valid[p]  <= 1'b0;
        answer_due[p]    = 0;
        on_link_valid[p] = 0;
        // a cell whose header meets the first cycle after reset
        if (preload && plane_queue[p].size() != 0) begin
          on_link[p] = plane_queue[p].pop_front();
          on_link_valid[p] = 1;
          sent_cells[key_of(flow_of(on_link[p].src, on_link[p].cls), on_link[p].seq)] = on_link[p];
          s_valid[p] <= 1'b1;
          s_data[p]  <= on_link[p].bits[`ATQ_BEAT_W-1:0];
        end
      end
    end else begin
      if (next_phase == 3'd0) begin
        now_slot = now_slot + 1;
        for (int p = 0; p < 2; p++) begin
          chk_valid[p] <= on_link_valid[p];
          if (on_link_valid[p]) begin
            automatic cell_t c = on_link[p];
            tag_copy(c);
            on_link[p] = c;
            chk_crc_ok[p] <= (c.verdict == V_GOOD) || (c.verdict == V_SB);
            chk_sb_ok[p]  <= (c.verdict == V_GOOD);
            chk_sb_unc[p] <= (c.verdict == V_BLIND);
            chk_sb_id[p]  <= {1'b0, 5'd0, c.cls[1:0], c.src[3:0], PORT_INDEX[3:0]};
            ref_arrival(c);
          end
          answer_due[p]    = on_link_valid[p];
          answer_cell[p]   = on_link[p];
          on_link_valid[p] = 0;
          if (plane_queue[p].size() != 0 && !idle_slot[p]) begin
            on_link[p]       = plane_queue[p].pop_front();
            on_link_valid[p] = 1;
            if (on_link[p].verdict == V_GOOD && !on_link[p].elim && !ref_flushing) begin
              sent_cells[key_of(flow_of(on_link[p].src, on_link[p].cls), on_link[p].seq)] =
                  on_link[p];
            end
          end
        end
      end else begin
        chk_valid[0] <= 1'b0;
        chk_valid[1] <= 1'b0;
      end

      // Twin answers one cycle after the verdicts
      for (int p = 0; p < 2; p++) begin
        tw_valid[p] <= (next_phase == 3'd1) && answer_due[p];
        tw_elim[p]  <= answer_cell[p].elim;
        tw_stale[p] <= answer_cell[p].stale;
        tw_sole[p]  <= answer_cell[p].sole;
        if (next_phase == 3'd1) answer_due[p] = 0;
      end

      // Flush start and restore, aligned so that no verdict is in flight
      // The unit takes the restore one cycle early, as from the flush control
      flush_restore       <= 1'b0;
      flush_restore_early <= 1'b0;
      if (next_phase == 3'd3 && flush_req && !flush_active) begin
        flush_active <= 1'b1;
        ref_flushing    = 1;
        ref_flush_moved = 0;
        flush_req       = 0;
      end
      if (next_phase == 3'd2 && restore_req && flush_active && !flush_restore && rsq_force_idle)
      begin
        flush_restore_early <= 1'b1;
      end
      if (flush_restore_early) begin
        flush_restore <= 1'b1;
        ref_restore();
        ref_flushing = 0;
        restore_req  = 0;
      end
      if (flush_restore) flush_active <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        s_valid[p] <= on_link_valid[p];
        if (on_link_valid[p]) s_data[p] <= on_link[p].bits[next_phase*`ATQ_BEAT_W+:`ATQ_BEAT_W];
        else s_data[p] <= $urandom;
      end
    end
  end

  // ==========================================================================
  // Release, read and free
  // ==========================================================================
  int read_queue       [$];
  int read_key         [int];
  int read_wait = 0;
  int read_issue_key   [$];
  bit backpressure = 0;

  always @(posedge clk) begin
    if (rst) begin
      rd_req     <= 1'b0;
      free_valid <= 1'b0;
      read_queue.delete();
      read_issue_key.delete();
      read_wait = 0;
    end else begin
      // releases against the reference
      if (rel_valid && flush_active) begin
        $display("ERROR: cycle %0d release while the egress is flushed", cycle);
        errors++;
      end
      if (rel_valid) begin
        automatic int flow = flow_of(rel_src, rel_class);
        got_released++;
        if (gap_valid && (gap_src != rel_src || gap_class != rel_class)) begin
          $display("ERROR: gap flow differs from release flow");
          errors++;
        end
        if (ref_queue[flow].size() == 0 && gap_valid) ref_timer_gap(flow);
        if (ref_queue[flow].size() == 0) begin
          $display("ERROR: cycle %0d unexpected release in flow %0d", cycle, flow);
          errors++;
        end else begin
          automatic rel_t r = ref_queue[flow].pop_front();
          automatic int   key = key_of(flow, r.seq);
          if (r.gap) exp_gaps++;
          released[flow]++;
          if (r.gap != gap_valid) begin
            $display("ERROR: cycle %0d flow %0d seq %0d gap flag %0d, expected %0d", cycle, flow,
                     r.seq, gap_valid, r.gap);
            errors++;
          end
          if (!sent_cells.exists(key)) begin
            $display("ERROR: flow %0d seq %0d released but never sent", flow, r.seq);
            errors++;
          end else begin
            automatic logic [`ATQ_BEAT_W-1:0] hdr = sent_cells[key].bits[`ATQ_BEAT_W-1:0];
            if (rel_first != hdr[`ATQ_HDR_FIRST] || rel_last != hdr[`ATQ_HDR_LAST]
                || rel_index != hdr[`ATQ_HDR_INDEX] || rel_bytes != hdr[`ATQ_HDR_BYTES]
                || rel_pkt_len != hdr[`ATQ_HDR_LEN]) begin
              $display("ERROR: flow %0d seq %0d released with wrong fields", flow, r.seq);
              errors++;
            end
          end
          if (read_key.exists(int'(rel_addr))) begin
            $display("ERROR: address %0d released twice", rel_addr);
            errors++;
          end
          read_key[int'(rel_addr)] = key;
          read_queue.push_back(int'(rel_addr));
        end
      end else if (gap_valid) begin
        ref_gap_alone(flow_of(gap_src, gap_class));
      end

      // the first cycle of a flush, after the releases of the cycle before
      if (flush_active && !ref_flush_moved) begin
        ref_flush_start();
        ref_flush_moved = 1;
      end

      // one read per four cycles, then free the place
      rd_req     <= 1'b0;
      free_valid <= 1'b0;
      if (read_wait != 0) read_wait--;
      if (read_wait == 0 && read_queue.size() != 0 && !backpressure) begin
        automatic int addr = read_queue.pop_front();
        rd_req  <= 1'b1;
        rd_addr <= addr[`ATQ_ADDR_W-1:0];
        read_issue_key.push_back(addr);
        read_wait = 4;
      end
      if (rd_valid) begin
        automatic int addr = read_issue_key.pop_front();
        automatic int key = read_key[addr];
        got_read++;
        if (rd_unc) begin
          $display("ERROR: uncorrectable read at %0d", addr);
          errors++;
        end
        if (sent_cells.exists(key) && rd_cell != sent_cells[key].bits) begin
          $display("ERROR: cell at %0d read back wrong", addr);
          errors++;
        end
        sent_cells.delete(key);
        read_key.delete(addr);
        freed[key/65536]++;
        free_valid <= 1'b1;
        free_addr  <= addr[`ATQ_ADDR_W-1:0];
      end
    end
  end

  // Credit sink and event counters
  always @(posedge clk) begin
    if (rst) begin
      rsq_credit_ready <= 1'b0;
    end else begin
      rsq_credit_ready <= ($urandom % 4) != 0;
      // credits still queued in the unit when a flush starts are never returned
      if (flush_active && !credit_flush_seen) begin
        for (int src = 0; src < N_PORTS; src++) begin
          exp_credit[src][0] = got_credit[src][0];
          exp_credit[src][1] = got_credit[src][1];
        end
      end
      credit_flush_seen = flush_active;
      if (rsq_credit_valid && flush_active) begin
        $display("ERROR: cycle %0d credit offered while the egress is flushed", cycle);
        errors++;
      end
      if (rsq_credit_valid && rsq_credit_ready) begin
        got_credit[rsq_credit_src][rsq_credit_prot]++;
        if (rsq_credit_count != 1) begin
          $display("ERROR: credit count %0d", rsq_credit_count);
          errors++;
        end
      end
      got_failed += ev[`ATQ_EV_RSQ_FAILED];
      got_late += ev[`ATQ_EV_RSQ_LATE];
      got_gaps += ev[`ATQ_EV_RSQ_GAP];
      got_elim += ev[`ATQ_EV_RSQ_ELIM];
      got_flush += ev[`ATQ_EV_RSQ_FLUSH];
      if (ev[`ATQ_EV_EGR_ECC_UNC] || ev[`ATQ_EV_EGR_ECC_COR]) begin
        $display("ERROR: unexpected event %h", ev);
        errors++;
      end
      if ((ev & ~OWN_EVENTS) != 0) begin
        $display("ERROR: event bit outside the unit's own set %h", ev);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Probes
  // ==========================================================================
  // Stimulus checks only: they show that a case reached the state it aims at,
  // and give the figures of the release rate. Expected values come from the
  // reference above.
  int parked_count = 0;
  int probe_flow = 0;
  int probe_held;

  int placed_count = 0;
  int force_count = 0;
  int extend_count = 0;
  int force_cycles = 0;
  int force_longest = 0;

  always @(posedge clk) begin
    if (!rst && u_dut.u_flow.park) parked_count++;
    if (!rst && u_dut.u_flow.place_reg) placed_count++;
    if (!rst && u_dut.u_flow.force_start) force_count++;
    if (!rst && u_dut.u_flow.force_extend) extend_count++;
    if (!rst && u_dut.u_flow.force_reg) begin
      force_cycles++;
      if (force_cycles > force_longest) force_longest = force_cycles;
    end else begin
      force_cycles = 0;
    end
  end

  always_comb probe_held = $countones(u_dut.u_flow.held_reg[probe_flow]);

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic clear_reference();
    for (int f = 0; f < FLOWS; f++) begin
      ref_exp[f]         = 0;
      ref_lost[f]        = 0;
      ref_known[f]       = 0;
      ref_known_cut[f]   = 0;
      ref_timer[f]       = T_IDLE;
      ref_start_min[f]   = 0;
      ref_start_max[f]   = 0;
      ref_start_prev[f]  = 0;
      ref_restarted[f]   = 0;
      ref_gap_next[f]    = 0;
      ref_force_until[f] = 0;
      ref_held[f].delete();
      ref_queue[f].delete();
    end
    sent_cells.delete();
    ref_store_drop.delete();
    read_key.delete();
    for (int f = 0; f < FLOWS; f++) begin
      released[f]         = 0;
      freed[f]            = 0;
      failed[f]           = 0;
      got_alone[f]        = 0;
      first_hold_cycle[f] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      plane_queue[p].delete();
      idle_slot[p] = 0;
    end
  endtask

  // Credits and events still queued in the DUT are lost with a reset
  task automatic do_reset(int cycles, bit with_cell = 0);
    rst          = 1'b1;
    arm_in_extra = 1'b0;
    repeat (cycles - 1) @(posedge clk);
    clear_reference();
    if (with_cell) begin
      send(0, 14, 1, 0);
      preload = 1;
    end
    @(posedge clk);
    #1 rst = 1'b0;
    preload = 0;
    for (int s = 0; s < N_PORTS; s++) begin
      exp_credit[s][0] = got_credit[s][0];
      exp_credit[s][1] = got_credit[s][1];
    end
    exp_failed   = got_failed;
    exp_late     = got_late;
    exp_gaps     = got_gaps;
    exp_elim     = got_elim;
    exp_flush    = got_flush;
    ref_flushing = 0;
    flush_req    = 0;
    restore_req  = 0;
  endtask

  task automatic send(int plane, int src, int cls, int seq, int verdict = V_GOOD, bit elim = 0,
                      bit sole = 1);
    cell_t c = make_cell(src, cls, seq, verdict);
    c.elim = elim;
    c.sole = sole;
    plane_queue[plane].push_back(c);
  endtask

  // Both copies of a replicated cell, the same bits on each plane
  task automatic send_pair(int src, int seq, int verdict0, int verdict1, bit elim0, bit elim1,
                           bit sole0 = 1, bit sole1 = 1, bit stale0 = 0, bit stale1 = 0);
    cell_t c = make_cell(src, 0, seq, V_GOOD);
    c.bits[`ATQ_HDR_PAIRED] = 1'b1;
    c.verdict               = verdict0;
    c.elim                  = elim0;
    c.stale                 = stale0;
    c.sole                  = sole0;
    plane_queue[0].push_back(c);
    c.verdict = verdict1;
    c.elim    = elim1;
    c.stale   = stale1;
    c.sole    = sole1;
    plane_queue[1].push_back(c);
  endtask

  // Good copies of a pair whose twin record is gone, on both planes
  task automatic send_stale_pair(int src, int seq, bit stale0, bit stale1, bit elim0 = 0,
                                 bit elim1 = 0);
    send_pair(src, seq, V_GOOD, V_GOOD, elim0, elim1, 1, 1, stale0, stale1);
  endtask

  // The flush starts at a phase with no verdict in flight
  task automatic flush_begin();
    flush_req = 1;
    while (!flush_active) @(posedge clk);
  endtask

  task automatic flush_wait_idle(int limit = 20000);
    int waited = 0;
    wait_slots(2);
    while (waited < limit && !(rsq_idle && read_queue.size() == 0
                               && read_issue_key.size() == 0 && !on_link_valid[0]
                               && !on_link_valid[1] && plane_queue[0].size() == 0
                               && plane_queue[1].size() == 0)) begin
      @(posedge clk);
      waited++;
    end
    if (waited == limit) begin
      $display("ERROR: flush did not reach idle");
      errors++;
    end
  endtask

  task automatic restore_egress();
    restore_req = 1;
    while (restore_req || flush_active) @(posedge clk);
    wait_slots(1);
  endtask

  task automatic wait_slots(int slots);
    repeat (slots * `ATQ_SLOT_CYCLES) @(posedge clk);
  endtask

  task automatic wait_idle(int limit = 4000, bit held_wait = 1);
    int waited = 0;
    while (waited < limit) begin
      bit busy = plane_queue[0].size() != 0 || plane_queue[1].size() != 0
              || on_link_valid[0] || on_link_valid[1] || read_queue.size() != 0
              || read_issue_key.size() != 0;
      for (int f = 0; f < FLOWS; f++) begin
        if (ref_queue[f].size() != 0 || (held_wait && any_held(f))) busy = 1;
      end
      for (int s = 0; s < N_PORTS; s++) begin
        if (got_credit[s][0] != exp_credit[s][0] || got_credit[s][1] != exp_credit[s][1]) busy = 1;
      end
      if (!busy) break;
      @(posedge clk);
      waited++;
    end
    wait_slots(4);
  endtask

  task automatic expect_quiet(string name);
    for (int f = 0; f < FLOWS; f++) begin
      if (ref_queue[f].size() != 0) begin
        $display("ERROR: %s: flow %0d still expects %0d releases, next seq %0d", name, f,
                 ref_queue[f].size(), ref_queue[f][0].seq);
        errors++;
      end
    end
  endtask

  task automatic check_counts(string name);
    if (got_failed != exp_failed || got_late != exp_late || got_gaps != exp_gaps) begin
      $display("ERROR: %s: events failed %0d/%0d late %0d/%0d gaps %0d/%0d", name, got_failed,
               exp_failed, got_late, exp_late, got_gaps, exp_gaps);
      errors++;
    end
    if (got_elim != exp_elim || got_flush != exp_flush) begin
      $display("ERROR: %s: events eliminated %0d/%0d flushed %0d/%0d", name, got_elim, exp_elim,
               got_flush, exp_flush);
      errors++;
    end
    for (int s = 0; s < N_PORTS; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (got_credit[s][p] != exp_credit[s][p]) begin
          $display("ERROR: %s: credits src %0d prot %0d got %0d expected %0d", name, s, p,
                   got_credit[s][p], exp_credit[s][p]);
          errors++;
        end
      end
    end
  endtask

  task automatic settle_case(string name, int limit = 4000);
    wait_idle(limit);
    expect_quiet(name);
    check_counts(name);
  endtask

  task automatic case_result(string name, int errors_before);
    $display("case %-28s %s", name, (errors == errors_before) ? "ok" : "FAILED");
  endtask

  task automatic finish_case(string name, int limit = 4000);
    int errors_before = errors;
    settle_case(name, limit);
    case_result(name, errors_before);
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  `include "rsq_cases.svh"

  initial begin
    void'($urandom(32'd11));
    for (int s = 0; s < N_PORTS; s++) begin
      exp_credit[s][0] = 0;
      exp_credit[s][1] = 0;
      got_credit[s][0] = 0;
      got_credit[s][1] = 0;
    end
    exp_failed   = 0;
    exp_late     = 0;
    exp_gaps     = 0;
    got_failed   = 0;
    got_late     = 0;
    got_gaps     = 0;
    exp_elim     = 0;
    exp_flush    = 0;
    got_elim     = 0;
    got_flush    = 0;
    got_released = 0;
    got_read     = 0;
    total_alone  = 0;
    now_slot     = 0;
    s_valid[0]   = 0;
    s_valid[1]   = 0;
    do_reset(8);

    run_cases();
    $display("released %0d, late %0d, gaps %0d, gaps alone %0d, eliminated %0d, flushed %0d",
             got_released, got_late, got_gaps, total_alone, got_elim, got_flush);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
