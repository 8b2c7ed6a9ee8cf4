// ============================================================================
// atq_ing_chk.sv : ingress handshake, ownership and timing checker
// ============================================================================
`include "atq_defs.vh"

module atq_ing_chk #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = 1024,
    parameter ADDR_W     = 10,
    parameter KEPT_CELLS = 24
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               s_axis_tvalid,
    input logic                               s_axis_tready,
    input logic [            `ATQ_BEAT_W-1:0] s_axis_tdata,
    input logic [            `ATQ_KEEP_W-1:0] s_axis_tkeep,
    input logic                               s_axis_tlast,
    input logic [           `ATQ_TUSER_W-1:0] s_axis_tuser,
    input logic [              `ATQ_VOQS-1:0] voq_pending,
    input logic [              `ATQ_VOQS-1:0] voq_head_last,
    input logic                               grant_valid,
    input logic [             `ATQ_VOQ_W-1:0] grant_voq,
    input logic                               grant_pair,
    input logic                               fetch_valid,
    input logic [             `ATQ_VOQ_W-1:0] fetch_voq,
    input logic                               fetch_mode,
    input logic                               fetch_flush,
    input logic                               keep_now,
    input logic                               kept_hit,
    input logic [             KEPT_CELLS-1:0] kept_valid,
    input logic                               cell_pair,
    input logic [                N_PORTS-1:0] cfg_out_flush,
    input logic                               ing_flush_busy,
    input logic                               cell_valid,
    input logic [              `ATQ_EV_W-1:0] ev,
    input logic                               alloc_take,
    input logic [                 ADDR_W-1:0] alloc_addr,
    input logic                               admit,
    input logic                               pkt_valid,
    input logic [             `ATQ_VOQ_W-1:0] pkt_voq,
    input logic [             `ATQ_INDEX_W:0] pkt_cells,
    input logic                               flush_cut,
    input logic [             `ATQ_VOQ_W-1:0] flush_voq,
    input logic [                   ADDR_W:0] chain_cells,
    input logic                               cell_free_valid,
    input logic [                 ADDR_W-1:0] cell_free_addr,
    input logic                               freed_room,
    input logic                               cell_write_valid,
    input logic                               write_ready,
    input logic                               seg_link_we,
    input logic                               voq_link_we,
    input logic                               free_link_we,
    input logic [                   ADDR_W:0] free_cells,
    input logic                               ram_write,
    input logic [                 ADDR_W-1:0] ram_write_addr,
    input logic                               ram_read,
    input logic [                 ADDR_W-1:0] ram_read_addr,
    input logic [   `ATQ_VOQS*(ADDR_W+1)-1:0] queued_flat,
    input logic [   `ATQ_VOQS*(ADDR_W+1)-1:0] ungranted_flat,
    input logic [`ATQ_CLASSES*(ADDR_W+1)-1:0] class_flat,
    input logic [              `ATQ_VOQS-1:0] pending
);

  localparam COUNT_W = ADDR_W + 1;
  localparam VOQS = `ATQ_VOQS;
  localparam CLASSES = `ATQ_CLASSES;
  localparam PORTS = `ATQ_MAX_PORTS;

  // --------------------------------------------------------------------------
  // Stream handshake
  // --------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_axis_tready);

  a_stream_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  // --------------------------------------------------------------------------
  // Scheduler and fetch contracts
  // --------------------------------------------------------------------------
  // atq_rsv registers its grants, so a grant names a VOQ that was pending at
  // its pick, one cycle earlier
  logic [`ATQ_VOQS-1:0] pending_last;
  always_ff @(posedge clk) pending_last <= voq_pending;

  a_grant_pending :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> pending_last[grant_voq]);

  a_grant_spacing :
  assert property (@(posedge clk) disable iff (rst) grant_valid |=> !grant_valid);

  // The last-cell flag carries no flush mask, so it follows the ungranted
  // cells alone
  a_head_last_pending :
  assert property (@(posedge clk) disable iff (rst) (voq_head_last & ~pending) == '0);

  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |=> !fetch_valid);

  a_fetch_granted :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid && fetch_mode == `ATQ_FETCH_NEW |-> queued_flat[fetch_voq*COUNT_W+:COUNT_W] >
                      ungranted_flat[fetch_voq*COUNT_W+:COUNT_W]);

  a_fetch_kept_found :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid && fetch_mode == `ATQ_FETCH_KEPT |=> kept_hit);

  a_kept_protected :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid && fetch_mode == `ATQ_FETCH_KEPT |-> fetch_voq[`ATQ_VOQ_W-1:`ATQ_PORT_W] == 0);

  a_kept_room :
  assert property (@(posedge clk) disable iff (rst) keep_now |-> !(&kept_valid));

  a_kept_answer_paired :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid && fetch_mode == `ATQ_FETCH_KEPT |-> ##4 cell_pair);

  a_pair_protected :
  assert property (@(posedge clk) disable iff (rst)
      grant_valid && grant_pair |-> grant_voq[`ATQ_VOQ_W-1:`ATQ_PORT_W] == 0);

  a_answer_latency :
  assert property (@(posedge clk) disable iff (rst) fetch_valid |-> ##4 cell_valid);

  a_answer_requested :
  assert property (@(posedge clk) disable iff (rst) cell_valid |-> $past(fetch_valid, 4));

  // --------------------------------------------------------------------------
  // Internal queues and ports
  // --------------------------------------------------------------------------
  a_write_queue_room :
  assert property (@(posedge clk) disable iff (rst) cell_write_valid |-> write_ready);

  a_freed_queue_room :
  assert property (@(posedge clk) disable iff (rst) cell_free_valid |-> freed_room);

  a_link_port_seg_voq :
  assert property (@(posedge clk) disable iff (rst) !(seg_link_we && voq_link_we));

  a_link_port_free :
  assert property (@(posedge clk) disable iff (rst) free_link_we |-> !seg_link_we && !voq_link_we);

  a_event_owner :
  assert property (@(posedge clk) disable iff (rst)
      ev[30:15] == '0 && ev[33:32] == '0 && ev[`ATQ_EV_W-1:35] == '0);

  a_event_verdict :
  assert property (@(posedge clk) disable iff (rst) ev[31] ? $onehot(ev[12:0]) : (ev[12:0] == '0));

  a_event_ecc :
  assert property (@(posedge clk) disable iff (rst) (ev[14:13] != 2'b00) |-> cell_valid);

  // --------------------------------------------------------------------------
  // No VOQ of a port beyond N_PORTS
  // --------------------------------------------------------------------------
  logic [VOQS-1:0] absent_voqs;
  always_comb begin
    for (int voq = 0; voq < VOQS; voq++) absent_voqs[voq] = (voq % `ATQ_MAX_PORTS) >= N_PORTS;
  end

  a_absent_voq :
  assert property (@(posedge clk) disable iff (rst) (voq_pending & absent_voqs) == '0);

  // --------------------------------------------------------------------------
  // Pending flags against the delayed counts
  // --------------------------------------------------------------------------
  logic [VOQS-1:0] ungranted_any;
  always_comb begin
    for (int voq = 0; voq < VOQS; voq++) begin
      ungranted_any[voq] = ungranted_flat[voq*COUNT_W+:COUNT_W] != 0;
    end
  end

  a_pending_count :
  assert property (@(posedge clk) disable iff (rst) pending == ungranted_any);

  // --------------------------------------------------------------------------
  // Egress flush
  // --------------------------------------------------------------------------
  logic [N_PORTS-1:0] ungranted_egress;
  logic [N_PORTS-1:0] out_flush_last;
  always_comb begin
    ungranted_egress = '0;
    for (int voq = 0; voq < VOQS; voq++) begin
      if ((voq % `ATQ_MAX_PORTS) < N_PORTS && ungranted_flat[voq*COUNT_W+:COUNT_W] != 0)
        ungranted_egress[voq%`ATQ_MAX_PORTS] = 1'b1;
    end
  end

  // The pending flags carry no flush mask, so the scheduler hides the VOQs
  // of a flushed egress itself, from the first cycle of the flush input
  always_ff @(posedge clk) out_flush_last <= cfg_out_flush;

  a_flushed_no_grant :
  assert property (@(posedge clk) disable iff (rst)
      grant_valid && (grant_voq[`ATQ_PORT_W-1:0] < N_PORTS) |->
      !out_flush_last[grant_voq[`ATQ_PORT_W-1:0]]);

  // A grant arriving for the last ungranted cell of a VOQ already counts
  logic [N_PORTS-1:0] ungranted_egress_seen;
  always_comb begin
    ungranted_egress_seen = '0;
    for (int voq = 0; voq < VOQS; voq++) begin
      if ((voq % `ATQ_MAX_PORTS) < N_PORTS && ungranted_flat[voq*COUNT_W+:COUNT_W] != 0 &&
          !(grant_valid && int'(grant_voq) == voq && ungranted_flat[voq*COUNT_W+:COUNT_W] == 1))
        ungranted_egress_seen[voq%`ATQ_MAX_PORTS] = 1'b1;
    end
  end

  a_flush_busy_level :
  assert property (@(posedge clk) disable iff (rst) ##1 ing_flush_busy == $past(
      |(ungranted_egress_seen & cfg_out_flush)
  ));

  // --------------------------------------------------------------------------
  // Cell ownership shadow
  // --------------------------------------------------------------------------
  // The shadow is a testbench model updated in order within the cycle, so it
  // uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  bit          owned          [CELL_DEPTH];
  bit          written        [CELL_DEPTH];
  int          owned_count;
  int unsigned open_cells     [         $];
  int unsigned staged         [         $];
  int unsigned voq_cells      [      VOQS] [$];
  bit          voq_last       [      VOQS] [$];
  int unsigned kept_cells     [      VOQS] [$];
  int          granted        [      VOQS];
  bit          pair_flag      [CELL_DEPTH];
  int unsigned place;
  bit          pend_valid;
  bit          pend_new;
  bit          pend_flag;
  bit          pend_flush;
  int unsigned pend_voq;
  int unsigned pend_place;
  int          listed_cells   [      VOQS];
  int          ungranted_cells[      VOQS];
  int          kept_total;

  always @(posedge clk) begin
    if (rst) begin
      foreach (owned[index]) owned[index] = 1'b0;
      foreach (written[index]) written[index] = 1'b0;
      owned_count = 0;
      open_cells.delete();
      staged.delete();
      foreach (voq_cells[index]) voq_cells[index].delete();
      foreach (voq_last[index]) voq_last[index].delete();
      foreach (kept_cells[index]) kept_cells[index].delete();
      foreach (granted[index]) granted[index] = 0;
      foreach (listed_cells[index]) listed_cells[index] = 0;
      foreach (ungranted_cells[index]) ungranted_cells[index] = 0;
      kept_total = 0;
      pend_valid = 1'b0;
    end else begin
      // A fetch reads only a cell written since its allocation
      if (ram_read) begin
        a_read_after_write :
        assert (written[ram_read_addr])
        else $error("ing_chk: cell %0d read before its write", ram_read_addr);
      end
      if (ram_write) written[ram_write_addr] = 1'b1;

      // Packet decided one cycle after tlast
      if (pkt_valid) begin
        a_staged_cells :
        assert (staged.size() == int'(pkt_cells))
        else
          $error(
              "ing_chk: descriptor holds %0d cells, %0d were allocated", pkt_cells, staged.size()
          );
        if (admit) begin
          foreach (staged[index]) begin
            voq_cells[pkt_voq].push_back(staged[index]);
            voq_last[pkt_voq].push_back(index == staged.size() - 1);
          end
        end else begin
          foreach (staged[index]) begin
            owned[staged[index]] = 1'b0;
            owned_count--;
          end
        end
        staged.delete();
      end

      // Flush removes the ungranted tail of one VOQ
      if (flush_cut) begin
        repeat (int'(chain_cells)) begin
          place = voq_cells[flush_voq].pop_back();
          void'(voq_last[flush_voq].pop_back());
          owned[place] = 1'b0;
          owned_count--;
        end
      end

      // A fetch decided in the last cycle frees its cell exactly once or keeps it
      if (pend_valid) begin
        a_keep_rule :
        assert (keep_now == (pend_new && pend_flag && !pend_flush))
        else
          $error(
              "ing_chk: VOQ %0d cell %0d kept %b, flag %b",
              pend_voq,
              pend_place,
              keep_now,
              pend_flag
          );
        if (keep_now) begin
          kept_cells[pend_voq].push_back(pend_place);
          a_keep_no_free :
          assert (!cell_free_valid)
          else $error("ing_chk: kept cell %0d freed", pend_place);
        end else begin
          a_fetch_free :
          assert (cell_free_valid && int'(cell_free_addr) == pend_place)
          else
            $error(
                "ing_chk: VOQ %0d frees cell %0d valid %b, expected %0d",
                pend_voq,
                cell_free_addr,
                cell_free_valid,
                pend_place
            );
          owned[pend_place] = 1'b0;
          owned_count--;
        end
      end else begin
        a_free_only_after_fetch :
        assert (!cell_free_valid)
        else $error("ing_chk: cell %0d freed with no fetch", cell_free_addr);
      end
      pend_valid = 1'b0;

      // New fetch takes the oldest unsent cell, kept fetch the oldest kept cell
      if (fetch_valid) begin
        pend_valid = 1'b1;
        pend_voq   = fetch_voq;
        pend_new   = fetch_mode == `ATQ_FETCH_NEW;
        pend_flush = fetch_flush;
        if (pend_new) begin
          a_fetch_nonempty :
          assert (voq_cells[fetch_voq].size() != 0 && granted[fetch_voq] != 0)
          else $error("ing_chk: fetch from VOQ %0d with no granted cell", fetch_voq);
          if (voq_cells[fetch_voq].size() != 0) begin
            pend_place = voq_cells[fetch_voq].pop_front();
            void'(voq_last[fetch_voq].pop_front());
            pend_flag = pair_flag[pend_place];
            granted[fetch_voq]--;
          end
        end else begin
          a_kept_nonempty :
          assert (kept_cells[fetch_voq].size() != 0)
          else $error("ing_chk: kept fetch from VOQ %0d with no kept cell", fetch_voq);
          if (kept_cells[fetch_voq].size() != 0) pend_place = kept_cells[fetch_voq].pop_front();
          pend_flag = 1'b1;
        end
      end

      // Grant marks the oldest ungranted cell with its pair flag. The
      // scheduler reads the last-cell flag in the cycle of the grant, and a
      // flush that hides the VOQ in that cycle must not clear it.
      if (grant_valid && granted[grant_voq] < voq_cells[grant_voq].size()) begin
        a_grant_last_flag :
        assert (voq_head_last[grant_voq] == voq_last[grant_voq][granted[grant_voq]])
        else
          $error(
              "ing_chk: grant of VOQ %0d shows last-cell flag %b for a cell with flag %b",
              grant_voq,
              voq_head_last[grant_voq],
              voq_last[grant_voq][granted[grant_voq]]
          );
        pair_flag[voq_cells[grant_voq][granted[grant_voq]]] = grant_pair;
        granted[grant_voq]++;
      end

      // Allocation takes a free place
      if (alloc_take) begin
        a_alloc_free :
        assert (!owned[alloc_addr])
        else $error("ing_chk: cell %0d allocated twice", alloc_addr);
        owned[alloc_addr]   = 1'b1;
        written[alloc_addr] = 1'b0;
        owned_count++;
        open_cells.push_back(int'(alloc_addr));
      end

      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) begin
        staged = open_cells;
        open_cells.delete();
      end

      // Shadow counts for the invariants below
      kept_total = 0;
      for (int voq = 0; voq < VOQS; voq++) begin
        listed_cells[voq]    = voq_cells[voq].size();
        ungranted_cells[voq] = voq_cells[voq].size() - granted[voq];
        kept_total += kept_cells[voq].size();
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) int'(free_cells) + owned_count == CELL_DEPTH);

  // --------------------------------------------------------------------------
  // Admission counts
  // --------------------------------------------------------------------------
  // A count that drifts from the cells it stands for fails here on the first
  // cycle, long before the drift could turn into drops.
  logic [   VOQS-1:0] queued_agree;
  logic [   VOQS-1:0] ungranted_agree;
  logic [   VOQS-1:0] voq_empty;
  logic [CLASSES-1:0] class_agree;
  logic [CLASSES-1:0] class_empty;
  int                 class_total     [CLASSES];

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) class_total[cls] = 0;
    for (int voq = 0; voq < VOQS; voq++) begin
      queued_agree[voq] = int'(queued_flat[voq*COUNT_W+:COUNT_W]) == listed_cells[voq];
      ungranted_agree[voq] = int'(ungranted_flat[voq*COUNT_W+:COUNT_W]) == ungranted_cells[voq];
      voq_empty[voq] = queued_flat[voq*COUNT_W+:COUNT_W] == '0 &&
                       ungranted_flat[voq*COUNT_W+:COUNT_W] == '0;
      class_total[voq/PORTS] += int'(queued_flat[voq*COUNT_W+:COUNT_W]);
    end
    for (int cls = 0; cls < CLASSES; cls++) begin
      class_agree[cls] = int'(class_flat[cls*COUNT_W+:COUNT_W]) == class_total[cls];
      class_empty[cls] = class_flat[cls*COUNT_W+:COUNT_W] == '0;
    end
  end

  a_queued_listed :
  assert property (@(posedge clk) disable iff (rst) &queued_agree);

  a_ungranted_listed :
  assert property (@(posedge clk) disable iff (rst) &ungranted_agree);

  a_class_sum :
  assert property (@(posedge clk) disable iff (rst) &class_agree);

  a_kept_listed :
  assert property (@(posedge clk) disable iff (rst) $countones(kept_valid) == kept_total);

  // An ingress that holds no cell has every count at zero
  a_idle_counts_zero :
  assert property (@(posedge clk) disable iff (rst)
      int'(free_cells) == CELL_DEPTH |-> &voq_empty && &class_empty && kept_valid == '0);

endmodule

bind atq_ing atq_ing_chk #(
    .N_PORTS   (N_PORTS),
    .CELL_DEPTH(CELL_DEPTH),
    .ADDR_W    (ADDR_W),
    .KEPT_CELLS(KEPT_CELLS)
) u_atq_ing_chk (
    .clk             (clk),
    .rst             (rst),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tkeep    (s_axis_tkeep),
    .s_axis_tlast    (s_axis_tlast),
    .s_axis_tuser    (s_axis_tuser),
    .voq_pending     (voq_pending),
    .voq_head_last   (voq_head_last),
    .grant_valid     (grant_valid),
    .grant_voq       (grant_voq),
    .grant_pair      (grant_pair),
    .fetch_valid     (fetch_valid),
    .fetch_voq       (fetch_voq),
    .fetch_mode      (fetch_mode),
    .fetch_flush     (fetch_flush),
    .keep_now        (keep_now),
    .kept_hit        (kept_hit),
    .kept_valid      (kept_valid),
    .cell_pair       (cell_pair),
    .cfg_out_flush   (cfg_out_flush),
    .ing_flush_busy  (ing_flush_busy),
    .cell_valid      (cell_valid),
    .ev              (ev),
    .alloc_take      (alloc_take),
    .alloc_addr      (alloc_addr),
    .admit           (u_voq.admit),
    .pkt_valid       (pkt_valid),
    .pkt_voq         (pkt_voq),
    .pkt_cells       (pkt_cells),
    .flush_cut       (u_voq.flush_cut),
    .flush_voq       (u_voq.flush_voq_reg),
    .chain_cells     (chain_cells),
    .cell_free_valid (cell_free_valid),
    .cell_free_addr  (cell_free_addr),
    .freed_room      (u_free.freed_s_ready),
    .cell_write_valid(cell_write_valid),
    .write_ready     (write_ready),
    .seg_link_we     (seg_link_we),
    .voq_link_we     (voq_link_we),
    .free_link_we    (free_link_we),
    .free_cells      (free_cells),
    .ram_write       (u_buf.queue_drain),
    .ram_write_addr  (u_buf.queue_data[`ATQ_PAYLOAD_W+:ADDR_W]),
    .ram_read        (read_valid),
    .ram_read_addr   (read_addr),
    .queued_flat     (queued_flat),
    .ungranted_flat  (ungranted_flat),
    .class_flat      (class_flat),
    .pending         (u_voq.pending_reg)
);
