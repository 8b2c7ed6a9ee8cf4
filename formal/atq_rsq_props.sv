// ============================================================================
// atq_rsq_props.sv : formal harness for one resequencer
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_props #(
    parameter N_PORTS    = 4,
    parameter CELL_DEPTH = 8,
    parameter SEQ_WINDOW = 4,
    parameter SPAN       = 8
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
    input wire [               1:0] answer_sole,
    input wire                      arm_all,
    input wire                      free_valid,
    input wire [   `ATQ_ADDR_W-1:0] free_addr,
    input wire                      credit_ready,
    input wire [   `ATQ_SLOT_W-1:0] gap_age,
    input wire                      flush_active,
    input wire                      flush_restore,
    input wire                      issue,
    input wire [   `ATQ_PORT_W-1:0] watch_src,
    input wire [  `ATQ_CLASS_W-1:0] watch_class,
    input wire [    `ATQ_SEQ_W-1:0] watch_seq
);

  localparam BEAT_W   = `ATQ_BEAT_W;
  localparam SEQ_W    = `ATQ_SEQ_W;
  localparam ADDR_W   = `ATQ_ADDR_W;
  localparam PORT_W   = `ATQ_PORT_W;
  localparam CLASS_W  = `ATQ_CLASS_W;
  localparam COUNT_W  = $clog2(CELL_DEPTH + 1) + 1;
  localparam RAM_AW   = $clog2(CELL_DEPTH);
  localparam RECENT   = `ATQ_SLOT_CYCLES;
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
  reg  [     1:0] link_busy_reg;
  reg  [     1:0] verdict_reg;
  reg  [     1:0] answer_reg;
  reg  [BEAT_W-1:0] head_reg       [0:1];
  reg  [BEAT_W-1:0] verdict_head_reg [0:1];
  reg  [     1:0] good_reg;
  wire [     1:0] link_valid = slot_start ? link_request : link_busy_reg;
  wire [     1:0] verdict = verdict_reg & {2{slot_start}};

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
  wire                    rel_valid;
  wire [      ADDR_W-1:0] rel_addr;
  wire [      PORT_W-1:0] rel_src;
  wire [     CLASS_W-1:0] rel_class;
  wire                    rsq_idle;

  atq_rsq #(
      .N_PORTS   (N_PORTS),
      .PORT_INDEX(0),
      .CELL_DEPTH(CELL_DEPTH),
      .SEQ_WINDOW(SEQ_WINDOW)
  ) u_rsq (
      .clk             (clk),
      .rst             (rst),
      .slot_phase      (slot_phase),
      .slot_start      (slot_start),
      .slot_count      (slot_count),
      .s_p0_valid      (link_valid[0]),
      .s_p0_data       (link_data0),
      .s_p0_sb         ({`ATQ_SB_CODE_W{1'b0}}),
      .s_p1_valid      (link_valid[1]),
      .s_p1_data       (link_data1),
      .s_p1_sb         ({`ATQ_SB_CODE_W{1'b0}}),
      .chk_p0_valid    (verdict[0]),
      .chk_p0_crc_ok   (verdict_crc_ok[0]),
      .chk_p0_sb_ok    (verdict_sb_ok[0]),
      .chk_p0_sb_id    (verdict_sb_id0),
      .chk_p0_sb_unc   (verdict_sb_unc[0]),
      .chk_p1_valid    (verdict[1]),
      .chk_p1_crc_ok   (verdict_crc_ok[1]),
      .chk_p1_sb_ok    (verdict_sb_ok[1]),
      .chk_p1_sb_id    (verdict_sb_id1),
      .chk_p1_sb_unc   (verdict_sb_unc[1]),
      .tw_p0_out_valid (answer_reg[0]),
      .tw_p0_out_elim  (answer_elim[0]),
      .tw_p0_out_sole  (answer_sole[0]),
      .tw_p1_out_valid (answer_reg[1]),
      .tw_p1_out_elim  (answer_elim[1]),
      .tw_p1_out_sole  (answer_sole[1]),
      .gap_arm_all_in  (arm_all),
      .gap_arm_all_out (),
      .rel_valid       (rel_valid),
      .rel_addr        (rel_addr),
      .rel_src         (rel_src),
      .rel_class       (rel_class),
      .rel_first       (),
      .rel_last        (),
      .rel_index       (),
      .rel_bytes       (),
      .rel_pkt_len     (),
      .gap_valid       (),
      .gap_src         (),
      .gap_class       (),
      .rd_req          (1'b0),
      .rd_addr         ({ADDR_W{1'b0}}),
      .rd_valid        (),
      .rd_cell         (),
      .rd_unc          (),
      .free_valid      (free_valid),
      .free_addr       (free_addr),
      .rsq_credit_valid(),
      .rsq_credit_ready(credit_ready),
      .rsq_credit_src  (),
      .rsq_credit_prot (),
      .rsq_credit_count(),
      .cfg_gap_age     (gap_age),
      .flush_active    (flush_active),
      .flush_restore   (flush_restore),
      .rsq_idle        (rsq_idle),
      .ev              ()
  );

  // --------------------------------------------------------------------------
  // Places of the cell RAM
  // --------------------------------------------------------------------------
  // Observed at the ports of the RAM wrapper and of the free list. A place is
  // in use from its write until the free list takes it back, and released
  // from its release until the reassembly frees it.
  wire                write_valid = u_rsq.u_buf.wr_valid;
  wire [  RAM_AW-1:0] write_addr = u_rsq.u_buf.wr_addr[RAM_AW-1:0];
  wire [BEAT_W-1:0]   write_head = u_rsq.u_buf.wr_cell[BEAT_W-1:0];
  wire                list_valid = u_rsq.u_free.free_valid;
  wire [  RAM_AW-1:0] list_addr = u_rsq.u_free.free_addr[RAM_AW-1:0];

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
      if (write_valid) watched_reg[write_addr] <= write_head[`ATQ_HDR_SRC] == watch_src &&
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
  reg  [SEQ_W-1:0] issued_reg;
  reg  [      1:0] delivered_reg;
  reg              passed_reg;
  reg  [PORT_W-1:0] src_reg;
  reg  [CLASS_W-1:0] class_reg;
  reg  [SEQ_W-1:0] seq_reg;

  wire watch_issue = issue && issued_reg == watch_seq;
  wire watch_release = rel_valid && watched_reg[rel_addr[RAM_AW-1:0]];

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

  wire [1:0] answer_watched = answer_reg & good_reg & {
    is_watched(verdict_head_reg[1]), is_watched(verdict_head_reg[0])
  };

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
  // and the plane 1 copy when both pass in one cycle. A cell arrives only
  // with a place for it in the egress RAM, counting places freed in the last
  // slot as taken, because the free list reads them ahead.
  reg flush_restore_reg;
  reg flush_active_reg;

  always @(posedge clk) begin
    flush_restore_reg <= flush_restore;
    flush_active_reg  <= flush_active;
  end

  wire [COUNT_W-1:0] places_taken = ones(in_use_reg) + recent_ones(recent_reg) +
      {{(COUNT_W - 1) {1'b0}}, verdict[0]} + {{(COUNT_W - 1) {1'b0}}, verdict[1]};

  always @* begin
    assume (rst == !started_reg);
    if (started_reg) begin
      assume (watch_src == src_reg);
      assume (watch_class == class_reg);
      assume (watch_seq == seq_reg);
    end
    assume (watch_src < N_PORTS);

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
    if (answer_watched[0]) assume (answer_elim[0] == passed_reg);
    if (answer_watched[1]) assume (answer_elim[1] == (passed_reg || answer_watched[0]));

    // Room in the egress RAM
    if (verdict != 2'b00) assume (places_taken <= CELL_DEPTH);

    // Frees of released places only
    if (free_valid) assume (free_addr < CELL_DEPTH && released_reg[free_addr[RAM_AW-1:0]]);

    // Flush sequence of the flush control
    if (flush_restore) assume (flush_active && rsq_idle);
    if (flush_restore_reg) assume (!flush_active);
    if (flush_active_reg && !flush_restore_reg) assume (flush_active);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @* begin
    if (!rst) begin
      a_no_repeat : assert (delivered_reg <= 2'd1);
      a_place_free : assert (!write_valid || !in_use_reg[write_addr]);
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  // The watched cell is released, a later copy of it meets the outlet after
  // its release, and the window is overrun both ways, so the environment is
  // not empty.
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
    end
  end

endmodule
