// ============================================================================
// tb_twin_smoke.sv : directed twin record testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_twin_smoke;

  localparam int N_PORTS = 4;
  localparam int STAGES = 2;
  localparam int ELEMENTS = N_PORTS / 2;
  localparam int SE_COUNT = STAGES * ELEMENTS;
  localparam int RECORDS = `ATQ_TWIN_RECORDS;
  localparam int BEAT_W = `ATQ_BEAT_W;
  localparam int EV_W = `ATQ_EV_W;
  localparam int LAG = 2;
  localparam int TIMER_SLOTS = 8192;

  localparam int SINGLE = 0;
  localparam int ORIGINAL = 1;
  localparam int REPLICA = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and slot
  // --------------------------------------------------------------------------
  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  logic [`ATQ_PHASE_W-1:0] slot_phase;
  logic                    slot_start;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count()
  );

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic [        N_PORTS-1:0]                     free_valid;
  logic [      N_PORTS*4-1:0]                     free_pair;
  logic [        N_PORTS-1:0]                     take_valid;
  logic [      N_PORTS*4-1:0]                     take_dest;
  logic [     N_PORTS*16-1:0]                     take_seq;
  logic [      2*N_PORTS-1:0]                     sent_valid;
  logic [    2*N_PORTS*4-1:0]                     sent_pair;
  logic [      2*N_PORTS-1:0]                     sent_second;
  logic [        N_PORTS-1:0]                     cancel_valid;
  logic [      N_PORTS*4-1:0]                     cancel_pair;
  logic [      N_PORTS*4-1:0]                     query_pair;
  logic [        N_PORTS-1:0]                     query_passed;
  logic [        N_PORTS-1:0]                     query_failed;
  logic [                1:0][    SE_COUNT*4-1:0] offer_paired;
  logic [                1:0][   SE_COUNT*32-1:0] offer_id;
  logic [                1:0][    SE_COUNT*8-1:0] offer_role;
  logic [                1:0][   SE_COUNT*12-1:0] offer_dist;
  logic [                1:0][    SE_COUNT*4-1:0] offer_lag;
  logic [                1:0][    SE_COUNT*2-1:0] move_valid;
  logic [                1:0][   SE_COUNT*16-1:0] move_id;
  logic [                1:0][    SE_COUNT*4-1:0] drop_valid;
  logic [                1:0][   SE_COUNT*32-1:0] drop_id;
  logic [                1:0][       N_PORTS-1:0] outlet_valid;
  logic [                1:0][N_PORTS*BEAT_W-1:0] outlet_data;
  logic [      2*N_PORTS-1:0]                     chk_valid;
  logic [      2*N_PORTS-1:0]                     chk_crc_ok;
  logic [      2*N_PORTS-1:0]                     chk_sb_ok;
  logic [   2*N_PORTS*16-1:0]                     chk_sb_id;
  logic [      2*N_PORTS-1:0]                     chk_sb_unc;
  logic [      2*N_PORTS-1:0]                     out_valid;
  logic [      2*N_PORTS-1:0]                     out_elim;
  logic [      2*N_PORTS-1:0]                     out_stale;
  logic [      2*N_PORTS-1:0]                     out_sole;
  logic [        N_PORTS-1:0]                     credit_valid;
  logic [      N_PORTS*4-1:0]                     credit_dest;
  logic [        N_PORTS-1:0]                     credit_lag;
  logic [   N_PORTS*EV_W-1:0]                     ev;
  logic [N_PORTS*RECORDS-1:0]                     busy;

  atq_twin #(
      .N_PORTS(N_PORTS)
  ) u_twin (
      .clk               (clk),
      .rst               (rst),
      .slot_phase        (slot_phase),
      .slot_start        (slot_start),
      .cfg_lag           (3'(LAG)),
      .cfg_aging         (8'd1),
      .tw_free_valid     (free_valid),
      .tw_free_pair      (free_pair),
      .tw_take_valid     (take_valid),
      .tw_take_dest      (take_dest),
      .tw_take_seq       (take_seq),
      .tw_sent_valid     (sent_valid),
      .tw_sent_pair      (sent_pair),
      .tw_sent_second    (sent_second),
      .tw_cancel_valid   (cancel_valid),
      .tw_cancel_pair    (cancel_pair),
      .tw_query_pair     (query_pair),
      .tw_query_passed   (query_passed),
      .tw_query_failed   (query_failed),
      .p0_tw_offer_paired(offer_paired[0]),
      .p0_tw_offer_id    (offer_id[0]),
      .p0_tw_offer_role  (offer_role[0]),
      .p0_tw_offer_dist  (offer_dist[0]),
      .p0_tw_offer_lag   (offer_lag[0]),
      .p0_tw_move_valid  (move_valid[0]),
      .p0_tw_move_id     (move_id[0]),
      .p0_tw_drop_valid  (drop_valid[0]),
      .p0_tw_drop_id     (drop_id[0]),
      .p1_tw_offer_paired(offer_paired[1]),
      .p1_tw_offer_id    (offer_id[1]),
      .p1_tw_offer_role  (offer_role[1]),
      .p1_tw_offer_dist  (offer_dist[1]),
      .p1_tw_offer_lag   (offer_lag[1]),
      .p1_tw_move_valid  (move_valid[1]),
      .p1_tw_move_id     (move_id[1]),
      .p1_tw_drop_valid  (drop_valid[1]),
      .p1_tw_drop_id     (drop_id[1]),
      .s_p0_valid        (outlet_valid[0]),
      .s_p0_data         (outlet_data[0]),
      .s_p1_valid        (outlet_valid[1]),
      .s_p1_data         (outlet_data[1]),
      .chk_valid         (chk_valid),
      .chk_crc_ok        (chk_crc_ok),
      .chk_sb_ok         (chk_sb_ok),
      .chk_sb_id         (chk_sb_id),
      .chk_sb_unc        (chk_sb_unc),
      .tw_out_valid      (out_valid),
      .tw_out_elim       (out_elim),
      .tw_out_stale      (out_stale),
      .tw_out_sole       (out_sole),
      .tw_credit_valid   (credit_valid),
      .tw_credit_dest    (credit_dest),
      .tw_credit_lag     (credit_lag),
      .ev                (ev),
      .tw_busy           (busy)
  );

  // --------------------------------------------------------------------------
  // 8-port unit for the record timer
  // --------------------------------------------------------------------------
  localparam int WIDE_PORTS = 8;
  localparam int WIDE_STAGES = 3;
  localparam int WIDE_SE = WIDE_STAGES * WIDE_PORTS / 2;

  logic [                   7:0]                        wide_aging;
  logic [        WIDE_PORTS-1:0]                        wide_free_valid;
  logic [      WIDE_PORTS*4-1:0]                        wide_free_pair;
  logic [        WIDE_PORTS-1:0]                        wide_take_valid;
  logic [      WIDE_PORTS*4-1:0]                        wide_take_dest;
  logic [     WIDE_PORTS*16-1:0]                        wide_take_seq;
  logic [      2*WIDE_PORTS-1:0]                        wide_sent_valid;
  logic [    2*WIDE_PORTS*4-1:0]                        wide_sent_pair;
  logic [      2*WIDE_PORTS-1:0]                        wide_sent_second;
  logic [                   1:0][       WIDE_PORTS-1:0] wide_outlet_valid;
  logic [                   1:0][WIDE_PORTS*BEAT_W-1:0] wide_outlet_data;
  logic [      2*WIDE_PORTS-1:0]                        wide_chk_valid;
  logic [      2*WIDE_PORTS-1:0]                        wide_chk_good;
  logic [      2*WIDE_PORTS-1:0]                        wide_chk_unc;
  logic [   2*WIDE_PORTS*16-1:0]                        wide_chk_sb_id;
  logic [WIDE_PORTS*RECORDS-1:0]                        wide_busy;
  logic [                   1:0][        WIDE_SE*2-1:0] wide_move_valid;
  logic [                   1:0][       WIDE_SE*16-1:0] wide_move_id;

  atq_twin #(
      .N_PORTS(WIDE_PORTS)
  ) u_wide (
      .clk               (clk),
      .rst               (rst),
      .slot_phase        (slot_phase),
      .slot_start        (slot_start),
      .cfg_lag           (3'(LAG)),
      .cfg_aging         (wide_aging),
      .tw_free_valid     (wide_free_valid),
      .tw_free_pair      (wide_free_pair),
      .tw_take_valid     (wide_take_valid),
      .tw_take_dest      (wide_take_dest),
      .tw_take_seq       (wide_take_seq),
      .tw_sent_valid     (wide_sent_valid),
      .tw_sent_pair      (wide_sent_pair),
      .tw_sent_second    (wide_sent_second),
      .tw_cancel_valid   ('0),
      .tw_cancel_pair    ('0),
      .tw_query_pair     ('0),
      .tw_query_passed   (),
      .tw_query_failed   (),
      .p0_tw_offer_paired('0),
      .p0_tw_offer_id    ('0),
      .p0_tw_offer_role  (),
      .p0_tw_offer_dist  (),
      .p0_tw_offer_lag   (),
      .p0_tw_move_valid  (wide_move_valid[0]),
      .p0_tw_move_id     (wide_move_id[0]),
      .p0_tw_drop_valid  ('0),
      .p0_tw_drop_id     ('0),
      .p1_tw_offer_paired('0),
      .p1_tw_offer_id    ('0),
      .p1_tw_offer_role  (),
      .p1_tw_offer_dist  (),
      .p1_tw_offer_lag   (),
      .p1_tw_move_valid  (wide_move_valid[1]),
      .p1_tw_move_id     (wide_move_id[1]),
      .p1_tw_drop_valid  ('0),
      .p1_tw_drop_id     ('0),
      .s_p0_valid        (wide_outlet_valid[0]),
      .s_p0_data         (wide_outlet_data[0]),
      .s_p1_valid        (wide_outlet_valid[1]),
      .s_p1_data         (wide_outlet_data[1]),
      .chk_valid         (wide_chk_valid),
      .chk_crc_ok        (wide_chk_good),
      .chk_sb_ok         (wide_chk_good),
      .chk_sb_id         (wide_chk_sb_id),
      .chk_sb_unc        (wide_chk_unc),
      .tw_out_valid      (),
      .tw_out_elim       (),
      .tw_out_stale      (),
      .tw_out_sole       (),
      .tw_credit_valid   (),
      .tw_credit_dest    (),
      .tw_credit_lag     (),
      .ev                (),
      .tw_busy           (wide_busy)
  );

  // Record timer ticks of the 8-port unit
  int wide_ticks = 0;

  always @(posedge clk) if (!rst && u_wide.timer_tick) wide_ticks++;

  // --------------------------------------------------------------------------
  // Checking
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void expect_eq(string what, int seen, int expected);
    checks++;
    if (seen != expected) begin
      $display("time %0t: %s is %0d, expected %0d", $time, what, seen, expected);
      errors++;
    end
  endfunction

  // Credit returns seen, as {ingress, dest, lag}
  int credits    [$];
  int lag_events;

  always @(posedge clk) begin
    if (!rst) begin
      for (int ingress = 0; ingress < N_PORTS; ingress++) begin
        if (credit_valid[ingress])
          credits.push_back(
              ingress * 100 + int'(credit_dest[ingress*4+:4]) * 10 + int'(credit_lag[ingress]));
        if (ev[ingress*EV_W+`ATQ_EV_LAG_DROP]) lag_events++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot driver
  // --------------------------------------------------------------------------
  // Events queued for the next slot are driven at phase 0, lookups from
  // phase 1 and checked at phase 4, outlet tags checked at phase 1.
  typedef struct {
    int plane;
    int se;
    int offer;
    int src;
    int pair;
    int role;
    int distance;
    int lag;
  } lookup_t;

  typedef struct {
    int link;
    int elim;
    int stale;
    int sole;
  } tag_t;

  lookup_t                                        lookups             [$];
  tag_t                                           tags                [$];

  // The tasks below fill these copies with blocking writes, and run_slot
  // drives them all at once, because nonblocking writes indexed by task
  // arguments are not reliable when a task runs twice at one edge.
  logic    [   2*N_PORTS-1:0]                     n_sent_valid = '0;
  logic    [ 2*N_PORTS*4-1:0]                     n_sent_pair = '0;
  logic    [   2*N_PORTS-1:0]                     n_sent_second = '0;
  logic    [     N_PORTS-1:0]                     n_cancel_valid = '0;
  logic    [   N_PORTS*4-1:0]                     n_cancel_pair = '0;
  logic    [             1:0][    SE_COUNT*2-1:0] n_move_valid = '0;
  logic    [             1:0][   SE_COUNT*16-1:0] n_move_id = '0;
  logic    [             1:0][    SE_COUNT*4-1:0] n_drop_valid = '0;
  logic    [             1:0][   SE_COUNT*32-1:0] n_drop_id = '0;
  logic    [             1:0][       N_PORTS-1:0] n_outlet_valid = '0;
  logic    [             1:0][N_PORTS*BEAT_W-1:0] n_outlet_data = '0;
  logic    [   2*N_PORTS-1:0]                     n_chk_valid = '0;
  logic    [   2*N_PORTS-1:0]                     n_chk_crc_ok = '0;
  logic    [   2*N_PORTS-1:0]                     n_chk_sb_ok = '0;
  logic    [   2*N_PORTS-1:0]                     n_chk_sb_unc = '0;
  logic    [2*N_PORTS*16-1:0]                     n_chk_sb_id = '0;
  logic    [             1:0][    SE_COUNT*4-1:0] n_offer_paired = '0;
  logic    [             1:0][   SE_COUNT*32-1:0] n_offer_id = '0;

  // Wait for the clock edge that ends the given phase
  bit                                             at_slot_end = 1'b0;

  task automatic end_of(int phase);
    do @(posedge clk); while (int'(slot_phase) != phase);
    at_slot_end = phase == 4;
  endtask

  // Events of the next slot are set at the edge that ends phase 4
  task automatic prepare();
    if (!at_slot_end) end_of(4);
    at_slot_end = 1'b0;
  endtask

  task automatic clear_pulses();
    sent_valid   <= '0;
    cancel_valid <= '0;
    move_valid   <= '0;
    drop_valid   <= '0;
    chk_valid    <= '0;
    take_valid   <= '0;
  endtask

  // Run one slot: phase-0 events must already be set up by the caller
  // through the queue_* tasks, which assign at the end of phase 4.
  task automatic run_slot();
    sent_valid   <= n_sent_valid;
    sent_pair    <= n_sent_pair;
    sent_second  <= n_sent_second;
    cancel_valid <= n_cancel_valid;
    cancel_pair  <= n_cancel_pair;
    move_valid   <= n_move_valid;
    move_id      <= n_move_id;
    drop_valid   <= n_drop_valid;
    drop_id      <= n_drop_id;
    outlet_valid <= n_outlet_valid;
    outlet_data  <= n_outlet_data;
    chk_valid    <= n_chk_valid;
    chk_crc_ok   <= n_chk_crc_ok;
    chk_sb_ok    <= n_chk_sb_ok;
    chk_sb_unc   <= n_chk_sb_unc;
    chk_sb_id    <= n_chk_sb_id;
    n_sent_valid   = '0;
    n_cancel_valid = '0;
    n_move_valid   = '0;
    n_drop_valid   = '0;
    n_outlet_valid = '0;
    n_chk_valid    = '0;
    n_offer_paired = '0;
    foreach (lookups[index]) begin
      n_offer_paired[lookups[index].plane][lookups[index].se*4+lookups[index].offer] = 1'b1;
      n_offer_id[lookups[index].plane][(lookups[index].se*4+lookups[index].offer)*8+:8] = {
        4'(lookups[index].src), 4'(lookups[index].pair)
      };
    end
    end_of(0);
    clear_pulses();
    offer_paired <= n_offer_paired;
    offer_id     <= n_offer_id;
    end_of(1);
    foreach (tags[index]) begin
      tag_t item;
      item = tags[index];
      expect_eq($sformatf("tag valid of link %0d", item.link), int'(out_valid[item.link]), 1);
      expect_eq($sformatf("elim of link %0d", item.link), int'(out_elim[item.link]), item.elim);
      expect_eq($sformatf("stale of link %0d", item.link), int'(out_stale[item.link]), item.stale);
      expect_eq($sformatf("sole of link %0d", item.link), int'(out_sole[item.link]), item.sole);
    end
    tags.delete();
    end_of(3);
    outlet_valid <= '0;
    end_of(4);
    foreach (lookups[index]) begin
      lookup_t item;
      int      k;
      string   where;
      item  = lookups[index];
      k     = item.se * 4 + item.offer;
      where = $sformatf("plane %0d element %0d offer %0d", item.plane, item.se, item.offer);
      expect_eq({where, " role"}, int'(offer_role[item.plane][k*2+:2]), item.role);
      expect_eq({where, " dist"}, int'(offer_dist[item.plane][k*3+:3]), item.distance);
      expect_eq({where, " lag"}, int'(offer_lag[item.plane][k]), item.lag);
    end
    lookups.delete();
    offer_paired <= '0;
  endtask

  // Take a record at phase 3 of the current slot; returns its index
  task automatic take(input int ingress, input int dest, input int seq, output int pair);
    end_of(2);
    take_valid[ingress]      <= 1'b1;
    take_dest[ingress*4+:4]  <= 4'(dest);
    take_seq[ingress*16+:16] <= 16'(seq);
    end_of(3);
    pair = int'(free_pair[ingress*4+:4]);
    expect_eq("free record", int'(free_valid[ingress]), 1);
    take_valid <= '0;
  endtask

  // Phase-0 events of the next slot, set at the end of phase 4
  // Each plane has its own report port, at bit ingress * 2 + plane
  task automatic sent(int ingress, int pair, int plane, int second);
    int port = ingress * 2 + plane;
    n_sent_valid[port]     = 1'b1;
    n_sent_pair[port*4+:4] = 4'(pair);
    n_sent_second[port]    = 1'(second);
  endtask

  task automatic cancel(int ingress, int pair);
    n_cancel_valid[ingress]     = 1'b1;
    n_cancel_pair[ingress*4+:4] = 4'(pair);
  endtask

  task automatic move(int plane, int se, int out, int src, int pair);
    n_move_valid[plane][se*2+out]     = 1'b1;
    n_move_id[plane][(se*2+out)*8+:8] = {4'(src), 4'(pair)};
  endtask

  task automatic drop(int plane, int se, int offer, int src, int pair);
    n_drop_valid[plane][se*4+offer]     = 1'b1;
    n_drop_id[plane][(se*4+offer)*8+:8] = {4'(src), 4'(pair)};
  endtask

  task automatic header(int plane, int port, int src, int pair, int seq, bit paired);
    logic [BEAT_W-1:0] beat = '0;
    beat[`ATQ_HDR_DEST]                       = 4'(port);
    beat[`ATQ_HDR_SRC]                        = 4'(src);
    beat[`ATQ_HDR_PAIRED]                     = paired;
    beat[`ATQ_HDR_PAIR]                       = 4'(pair);
    beat[`ATQ_HDR_SEQ]                        = 16'(seq);
    n_outlet_valid[plane][port]               = 1'b1;
    n_outlet_data[plane][port*BEAT_W+:BEAT_W] = beat;
  endtask

  // Verdict of the header given in the slot before; kind 0 good, 1 failed
  // with a decoded sideband, 2 failed with no identity
  task automatic verdict(int plane, int port, int src, int pair, int kind, int elim, int sole,
                         int stale = 0);
    int   link = plane * N_PORTS + port;
    tag_t item;
    n_chk_valid[link]        = 1'b1;
    n_chk_crc_ok[link]       = kind == 0;
    n_chk_sb_ok[link]        = kind == 0;
    n_chk_sb_unc[link]       = kind == 2;
    n_chk_sb_id[link*16+:16] = {1'b1, 4'(pair), 1'b1, 2'd0, 4'(src), 4'(port)};
    item.link                = link;
    item.elim                = elim;
    item.stale               = stale;
    item.sole                = sole;
    tags.push_back(item);
  endtask

  task automatic lookup(int plane, int stage, int element, int offer, int src, int pair, int role,
                        int distance, int lag);
    lookup_t item;
    item.plane    = plane;
    item.se       = stage * ELEMENTS + element;
    item.offer    = offer;
    item.src      = src;
    item.pair     = pair;
    item.role     = role;
    item.distance = distance;
    item.lag      = lag;
    lookups.push_back(item);
  endtask

  function automatic int record_busy(int ingress, int pair);
    return int'(busy[ingress*RECORDS+pair]);
  endfunction

  task automatic expect_credit(int ingress, int dest, int lag);
    repeat (3) @(posedge clk);
    expect_eq($sformatf("credit returns of ingress %0d", ingress), credits.size(), 1);
    if (credits.size() != 0)
      expect_eq("credit return", credits.pop_front(), ingress * 100 + dest * 10 + lag);
  endtask

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------
  int pair_a;
  int pair_b;
  int pair_c;
  int pair_d;
  int held;
  int start_slot;
  int ticks_before;

  // Slots counted from the end of reset
  int slot_count = 0;

  always @(posedge clk) if (!rst && slot_phase == 3'd4) slot_count++;

  task automatic wide_take(input int ingress, input int dest, input int seq, output int pair);
    end_of(2);
    wide_take_valid[ingress]      <= 1'b1;
    wide_take_dest[ingress*4+:4]  <= 4'(dest);
    wide_take_seq[ingress*16+:16] <= 16'(seq);
    end_of(3);
    pair = int'(wide_free_pair[ingress*4+:4]);
    expect_eq("free record of the 8-port unit", int'(wide_free_valid[ingress]), 1);
    wide_take_valid <= '0;
  endtask

  // A copy enters its plane at phase 0 of the next slot
  task automatic wide_sent(input int ingress, input int pair, input int plane, input int second);
    int port = ingress * 2 + plane;
    end_of(4);
    wide_sent_valid[port]     <= 1'b1;
    wide_sent_pair[port*4+:4] <= 4'(pair);
    wide_sent_second[port]    <= 1'(second);
    end_of(0);
    wide_sent_valid <= '0;
  endtask

  // A copy moves through the stages of its plane, one per slot, reported
  // by an element that its ingress reaches
  task automatic wide_cross(input int plane, input int src, input int pair);
    for (int stage = 0; stage < WIDE_STAGES - 1; stage++) begin
      int report = (stage * WIDE_PORTS / 2 + (src >> (stage + 1))) * 2;
      end_of(4);
      wide_move_valid[plane][report]   <= 1'b1;
      wide_move_id[plane][report*8+:8] <= {4'(src), 4'(pair)};
      end_of(0);
      wide_move_valid <= '0;
    end
  endtask

  // A copy leaves its outlet in the next slot and is judged a slot later,
  // good or with no identity
  task automatic wide_outlet(input int plane, input int port, input int src, input int pair,
                             input int seq, input bit good);
    logic [BEAT_W-1:0] beat = '0;
    int                link = plane * WIDE_PORTS + port;
    beat[`ATQ_HDR_DEST]   = 4'(port);
    beat[`ATQ_HDR_SRC]    = 4'(src);
    beat[`ATQ_HDR_PAIRED] = 1'b1;
    beat[`ATQ_HDR_PAIR]   = 4'(pair);
    beat[`ATQ_HDR_SEQ]    = 16'(seq);
    end_of(4);
    wide_outlet_valid[plane][port]               <= 1'b1;
    wide_outlet_data[plane][port*BEAT_W+:BEAT_W] <= beat;
    end_of(0);
    wide_outlet_valid <= '0;
    end_of(4);
    wide_chk_valid[link]        <= 1'b1;
    wide_chk_good[link]         <= good;
    wide_chk_unc[link]          <= !good;
    wide_chk_sb_id[link*16+:16] <= {1'b1, 4'(pair), 1'b1, 2'd0, 4'(src), 4'(port)};
    end_of(0);
    wide_chk_valid <= '0;
  endtask

  // Run slots while a record of the 8-port unit stays busy
  task automatic wide_hold(input int ingress, input int pair, input int slots, output int count);
    count = 0;
    while (count < slots && wide_busy[ingress*RECORDS+pair]) begin
      end_of(4);
      count++;
    end
  endtask

  // Run idle slots while record pair_c of ingress 3 stays busy
  task automatic hold_slots(input int slots, output int count);
    count = 0;
    while (count < slots && record_busy(
        3, pair_c
    ) == 1) begin
      prepare();
      run_slot();
      count++;
    end
  endtask

  initial begin
    rst               = 1'b1;
    take_valid        = '0;
    take_dest         = '0;
    take_seq          = '0;
    sent_valid        = '0;
    sent_pair         = '0;
    sent_second       = '0;
    cancel_valid      = '0;
    cancel_pair       = '0;
    query_pair        = '0;
    offer_paired      = '0;
    offer_id          = '0;
    move_valid        = '0;
    move_id           = '0;
    drop_valid        = '0;
    drop_id           = '0;
    outlet_valid      = '0;
    outlet_data       = '0;
    chk_valid         = '0;
    chk_crc_ok        = '0;
    chk_sb_ok         = '0;
    chk_sb_id         = '0;
    chk_sb_unc        = '0;
    lag_events        = 0;
    wide_aging        = 8'd11;
    wide_take_valid   = '0;
    wide_take_dest    = '0;
    wide_take_seq     = '0;
    wide_sent_valid   = '0;
    wide_sent_pair    = '0;
    wide_sent_second  = '0;
    wide_outlet_valid = '0;
    wide_outlet_data  = '0;
    wide_chk_valid    = '0;
    wide_chk_good     = '0;
    wide_chk_unc      = '0;
    wide_chk_sb_id    = '0;
    wide_move_valid   = '0;
    wide_move_id      = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // Take, replica behind, outlet pass and lag drop of the replica
    take(1, 2, 100, pair_a);
    expect_eq("first free record", pair_a, 0);
    prepare();
    sent(1, pair_a, 0, 0);
    lookup(0, 0, 0, 2, 1, pair_a, ORIGINAL, 1, 0);
    run_slot();
    expect_eq("record busy after take", record_busy(1, pair_a), 1);
    query_pair[4+:4] = 4'(pair_a);
    expect_eq("first copy passed", int'(query_passed[1]), 0);
    prepare();
    move(0, 0, 1, 1, pair_a);
    sent(1, pair_a, 1, 1);
    lookup(1, 0, 0, 2, 1, pair_a, REPLICA, 1, 0);
    lookup(0, 1, 1, 0, 1, pair_a, ORIGINAL, 1, 0);
    run_slot();
    prepare();
    header(0, 2, 1, pair_a, 100, 1'b1);
    lookup(1, 0, 0, 2, 1, pair_a, REPLICA, 1, 0);
    run_slot();
    prepare();
    verdict(0, 2, 1, pair_a, 0, 0, 0);
    lookup(1, 0, 0, 2, 1, pair_a, REPLICA, 2, 1);
    run_slot();
    expect_eq("first copy passed", int'(query_passed[1]), 1);
    prepare();
    drop(1, 0, 2, 1, pair_a);
    run_slot();
    expect_eq("lag credit returns", credits.size(), 1);
    if (credits.size() != 0) expect_eq("lag credit", credits.pop_front(), 100 + 20 + 1);
    expect_eq("lag events", lag_events, 1);
    expect_eq("record released after lag drop", record_busy(1, pair_a), 0);

    // Roles swap when the replica overtakes, then both twins pass in one cycle
    take(0, 3, 7, pair_b);
    prepare();
    sent(0, pair_b, 0, 0);
    run_slot();
    prepare();
    sent(0, pair_b, 1, 1);
    lookup(0, 0, 0, 0, 0, pair_b, ORIGINAL, 0, 0);
    run_slot();
    prepare();
    move(1, 0, 1, 0, pair_b);
    lookup(1, 1, 1, 1, 0, pair_b, ORIGINAL, 1, 0);
    lookup(0, 0, 0, 1, 0, pair_b, REPLICA, 1, 0);
    run_slot();
    prepare();
    move(0, 0, 1, 0, pair_b);
    lookup(1, 1, 1, 1, 0, pair_b, ORIGINAL, 0, 0);
    lookup(0, 1, 1, 0, 0, pair_b, REPLICA, 0, 0);
    run_slot();
    prepare();
    header(0, 3, 0, pair_b, 7, 1'b1);
    header(1, 3, 0, pair_b, 7, 1'b1);
    run_slot();
    prepare();
    verdict(0, 3, 0, pair_b, 0, 0, 0);
    verdict(1, 3, 0, pair_b, 0, 1, 0);
    run_slot();
    expect_eq("record released after both passed", record_busy(0, pair_b), 0);
    expect_eq("no credit for eliminated twins", credits.size(), 0);

    // A copy of a released record is stale
    prepare();
    header(1, 3, 0, pair_b, 7, 1'b1);
    run_slot();
    prepare();
    verdict(1, 3, 0, pair_b, 0, 0, 0, 1);
    run_slot();

    // A copy whose record now holds another sequence number is stale
    take(0, 3, 8, pair_b);
    prepare();
    sent(0, pair_b, 0, 0);
    header(0, 3, 0, pair_b, 7, 1'b1);
    run_slot();
    prepare();
    verdict(0, 3, 0, pair_b, 0, 0, 0, 1);
    move(0, 0, 1, 0, pair_b);
    run_slot();
    expect_eq("record kept after a stale copy", record_busy(0, pair_b), 1);
    prepare();
    header(0, 3, 0, pair_b, 8, 1'b1);
    run_slot();
    prepare();
    verdict(0, 3, 0, pair_b, 0, 0, 0);
    run_slot();
    query_pair[0+:4] = 4'(pair_b);
    expect_eq("first copy passed", int'(query_passed[0]), 1);
    prepare();
    cancel(0, pair_b);
    run_slot();
    expect_eq("cancel credit returns", credits.size(), 1);
    if (credits.size() != 0) expect_eq("cancel credit", credits.pop_front(), 0 + 30 + 0);
    expect_eq("record released after cancel", record_busy(0, pair_b), 0);

    // Failed first copy with its twin in flight, then the twin fails too
    take(2, 1, 55, pair_c);
    prepare();
    sent(2, pair_c, 0, 0);
    run_slot();
    prepare();
    sent(2, pair_c, 1, 1);
    header(0, 1, 2, pair_c, 55, 1'b1);
    run_slot();
    prepare();
    verdict(0, 1, 2, pair_c, 1, 0, 0);
    header(1, 1, 2, pair_c, 55, 1'b1);
    run_slot();
    query_pair[8+:4] = 4'(pair_c);
    expect_eq("first copy failed", int'(query_failed[2]), 1);
    prepare();
    verdict(1, 1, 2, pair_c, 1, 0, 1);
    run_slot();
    expect_eq("record released after both failed", record_busy(2, pair_c), 0);

    // Plane 1 out of service: the first copy fails in the cycle that
    // cancels its second copy, and the failure is the sole copy
    take(1, 2, 70, pair_c);
    prepare();
    sent(1, pair_c, 0, 0);
    run_slot();
    prepare();
    header(0, 2, 1, pair_c, 70, 1'b1);
    run_slot();
    prepare();
    verdict(0, 2, 1, pair_c, 1, 0, 1);
    cancel(1, pair_c);
    run_slot();
    expect_eq("cancel credit returns", credits.size(), 1);
    if (credits.size() != 0) expect_eq("cancel credit", credits.pop_front(), 100 + 20 + 0);
    expect_eq("record released after fail and cancel", record_busy(1, pair_c), 0);

    // Both copies fail in one cycle, one on each plane, with either copy
    // on plane 0. The copy on plane 1 is the sole copy.
    for (int first_plane = 0; first_plane < 2; first_plane++) begin
      take(0, 1, 80 + first_plane, pair_c);
      prepare();
      sent(0, pair_c, first_plane, 0);
      run_slot();
      prepare();
      sent(0, pair_c, 1 - first_plane, 1);
      run_slot();
      prepare();
      header(0, 1, 0, pair_c, 80 + first_plane, 1'b1);
      header(1, 1, 0, pair_c, 80 + first_plane, 1'b1);
      run_slot();
      prepare();
      verdict(0, 1, 0, pair_c, 1, 0, 0);
      verdict(1, 1, 0, pair_c, 1, 0, 1);
      run_slot();
      expect_eq("record released after both failed in one cycle", record_busy(0, pair_c), 0);
    end
    expect_eq("no credit for failed copies", credits.size(), 0);

    // Both copies lost with no identity: the record timer releases the record
    take(3, 0, 9, pair_c);
    prepare();
    sent(3, pair_c, 1, 0);
    header(1, 0, 3, pair_c, 9, 1'b1);
    run_slot();
    prepare();
    sent(3, pair_c, 0, 1);
    verdict(1, 0, 3, pair_c, 2, 0, 1);
    header(0, 0, 3, pair_c, 9, 1'b1);
    run_slot();
    prepare();
    verdict(0, 0, 3, pair_c, 2, 0, 1);
    run_slot();
    hold_slots(TIMER_SLOTS - 2, held);
    expect_eq("slots held while the timer runs", held, TIMER_SLOTS - 2);
    hold_slots(TIMER_SLOTS + 2, held);
    expect_eq("record released by its timer", record_busy(3, pair_c), 0);

    // Two credits owed in one cycle come back lowest record first
    take(0, 1, 20, pair_a);
    prepare();
    sent(0, pair_a, 0, 0);
    run_slot();
    take(0, 2, 21, pair_b);
    prepare();
    sent(0, pair_b, 1, 0);
    move(0, 0, 0, 0, pair_a);
    run_slot();
    prepare();
    header(0, 1, 0, pair_a, 20, 1'b1);
    move(1, 0, 0, 0, pair_b);
    sent(0, pair_a, 1, 1);
    run_slot();
    prepare();
    verdict(0, 1, 0, pair_a, 0, 0, 0);
    header(1, 2, 0, pair_b, 21, 1'b1);
    sent(0, pair_b, 0, 1);
    run_slot();
    prepare();
    verdict(1, 2, 0, pair_b, 0, 0, 0);
    run_slot();
    prepare();
    drop(1, 0, 0, 0, pair_a);
    drop(0, 0, 0, 0, pair_b);
    run_slot();
    expect_eq("credits of two drops", credits.size(), 2);
    if (credits.size() == 2) begin
      expect_eq("lower record first", credits[0], pair_a < pair_b ? 11 : 21);
      expect_eq("higher record second", credits[1], pair_a < pair_b ? 21 : 11);
    end
    credits.delete();

    // A second copy and another record's first copy enter the two planes
    // in one cycle
    take(2, 1, 60, pair_c);
    prepare();
    sent(2, pair_c, 0, 0);
    run_slot();
    take(2, 0, 61, pair_d);
    expect_eq("two records", int'(pair_c != pair_d), 1);
    prepare();
    sent(2, pair_c, 1, 1);
    sent(2, pair_d, 0, 0);
    lookup(1, 0, 1, 0, 2, pair_c, REPLICA, 0, 0);
    lookup(0, 0, 1, 0, 2, pair_d, ORIGINAL, 1, 0);
    run_slot();
    prepare();
    move(0, 1, 0, 2, pair_c);
    move(1, 1, 0, 2, pair_c);
    run_slot();
    prepare();
    move(0, 1, 0, 2, pair_d);
    header(0, 1, 2, pair_c, 60, 1'b1);
    header(1, 1, 2, pair_c, 60, 1'b1);
    run_slot();
    prepare();
    verdict(0, 1, 2, pair_c, 0, 0, 0);
    verdict(1, 1, 2, pair_c, 0, 1, 0);
    header(0, 0, 2, pair_d, 61, 1'b1);
    run_slot();
    expect_eq("record released after both passed", record_busy(2, pair_c), 0);
    prepare();
    verdict(0, 0, 2, pair_d, 0, 0, 0);
    run_slot();
    query_pair[8+:4] = 4'(pair_d);
    #1;
    expect_eq("first copy passed", int'(query_passed[2]), 1);
    prepare();
    cancel(2, pair_d);
    run_slot();
    expect_eq("cancel credit returns", credits.size(), 1);
    if (credits.size() != 0) expect_eq("cancel credit", credits.pop_front(), 200);
    expect_eq("record released after cancel", record_busy(2, pair_d), 0);

    // An old copy with the identifier of a record taken again moves and
    // fails on plane 1 while the record holds only a first copy on plane 0.
    // Neither event may touch the record, and the failed copy is answered
    // as a sole copy because it names no copy in flight on its plane.
    take(3, 1, 400, pair_d);
    prepare();
    sent(3, pair_d, 0, 0);
    run_slot();
    prepare();
    move(1, 1, 0, 3, pair_d);
    lookup(0, 0, 1, 0, 3, pair_d, ORIGINAL, 1, 0);
    run_slot();
    prepare();
    header(1, 1, 3, pair_d, 400, 1'b1);
    lookup(0, 0, 1, 0, 3, pair_d, ORIGINAL, 1, 0);
    run_slot();
    prepare();
    verdict(1, 1, 3, pair_d, 1, 0, 1);
    lookup(0, 0, 1, 0, 3, pair_d, ORIGINAL, 1, 0);
    run_slot();
    expect_eq("no credit from old copies", credits.size(), 0);
    expect_eq("record kept after old copies", record_busy(3, pair_d), 1);

    // first copy delivered, second copy cancelled
    prepare();
    move(0, 1, 0, 3, pair_d);
    run_slot();
    prepare();
    header(0, 1, 3, pair_d, 400, 1'b1);
    run_slot();
    prepare();
    verdict(0, 1, 3, pair_d, 0, 0, 0);
    run_slot();
    query_pair[12+:4] = 4'(pair_d);
    #1;
    expect_eq("first copy passed", int'(query_passed[3]), 1);
    prepare();
    cancel(3, pair_d);
    run_slot();
    expect_eq("cancel credit returns", credits.size(), 1);
    if (credits.size() != 0) expect_eq("cancel credit", credits.pop_front(), 300 + 10 + 0);
    expect_eq("record released after cancel", record_busy(3, pair_d), 0);

    expect_eq("lag events", lag_events, 3);
    expect_eq("records free at the end", int'(busy != '0), 0);

    // 8 ports, AGING 11: both copies lost with no identity are released by
    // the second tick of a 16,384-slot period
    wide_take(2, 6, 500, pair_a);
    wide_sent(2, pair_a, 0, 0);
    wide_sent(2, pair_a, 1, 1);
    start_slot = slot_count;
    wide_outlet(0, 6, 2, pair_a, 500, 1'b0);
    wide_outlet(1, 6, 2, pair_a, 500, 1'b0);
    wide_hold(2, pair_a, 16384 - (slot_count - start_slot), held);
    expect_eq("AGING 11 record held for a period", int'(wide_busy[2*RECORDS+pair_a]), 1);
    wide_hold(2, pair_a, 16384 + 2, held);
    expect_eq("AGING 11 record released by its timer", int'(wide_busy[2*RECORDS+pair_a]), 0);
    expect_eq("AGING 11 release within two periods", int'(slot_count - start_slot <= 2 * 16384 + 1),
              1);

    // 8 ports: AGING written 10 and 11 in turn, faster than a period. Only
    // the raise restarts the period, so ticks go on at the 16,384 slots of
    // AGING 11 and a record lost with no identity is still released.
    wide_take(1, 4, 700, pair_c);
    wide_sent(1, pair_c, 0, 0);
    wide_sent(1, pair_c, 1, 1);
    start_slot   = slot_count;
    ticks_before = wide_ticks;
    wide_outlet(0, 4, 1, pair_c, 700, 1'b0);
    wide_outlet(1, 4, 1, pair_c, 700, 1'b0);
    for (int turn = 0; turn < 40 && wide_busy[1*RECORDS+pair_c]; turn++) begin
      wide_aging <= (turn % 2 == 0) ? 8'd10 : 8'd11;
      wide_hold(1, pair_c, 1000, held);
    end
    expect_eq("record released while AGING alternates", int'(wide_busy[1*RECORDS+pair_c]), 0);
    expect_eq("release within two periods of AGING 11",
              int'(slot_count - start_slot <= 2 * 16384 + 1), 1);
    expect_eq("timer ticks while AGING alternates", int'(wide_ticks - ticks_before >= 2), 1);

    // 8 ports, AGING 20: a copy held in its plane past two 8,192-slot
    // periods keeps its record. AGING is lowered to 1 while the copy waits,
    // which the timer takes only after a whole period of AGING 20.
    wide_aging <= 8'd20;
    wide_take(5, 3, 600, pair_b);
    wide_sent(5, pair_b, 1, 0);
    wide_sent(5, pair_b, 0, 1);
    wide_cross(1, 5, pair_b);
    wide_outlet(1, 3, 5, pair_b, 600, 1'b1);
    @(posedge clk);
    expect_eq("first copy passed", int'(u_wide.g_ingress[5].u_ingress.passed[pair_b]), 1);
    ticks_before = wide_ticks;
    wide_hold(5, pair_b, 64, held);
    wide_aging <= 8'd1;
    wide_hold(5, pair_b, 2 * 8192 + 64, held);
    expect_eq("slots held with a copy in flight", held, 2 * 8192 + 64);
    expect_eq("no timer tick at AGING 20", wide_ticks - ticks_before, 0);
    wide_cross(0, 5, pair_b);
    wide_outlet(0, 3, 5, pair_b, 600, 1'b1);
    repeat (2) @(posedge clk);
    expect_eq("record released after the late copy", int'(wide_busy[5*RECORDS+pair_b]), 0);
    expect_eq("8-port records free at the end", int'(wide_busy != '0), 0);
    expect_eq("longest stay past two 8,192-slot periods",
              int'(u_wide.u_twin_chk.stay_max_reg > 2 * 8192), 1);
    expect_eq("records released by the 8-port timer", u_wide.u_twin_chk.timer_releases_reg, 2);

    repeat (10) @(posedge clk);
    $display("%0d checks", checks);
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #16000000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
