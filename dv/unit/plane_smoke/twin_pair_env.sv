// ============================================================================
// twin_pair_env.sv : paired cells through both planes and the twin unit
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module twin_pair_env #(
    parameter int          N_PORTS = 4,
    parameter int          CELLS   = 300,
    parameter logic [31:0] SEED    = 32'h7a11_0001,
    parameter logic [ 7:0] AGING   = 8'd4,
    parameter logic [ 2:0] LAG     = 3'd1,
    parameter int          PAIRED  = 50,
    parameter int          FAIL    = 3,
    parameter int          HOT     = 30
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic [`ATQ_PHASE_W-1:0] slot_phase,
    input  logic                    slot_start,
    output logic                    done,
    output int                      errors
);

  localparam int STAGES = $clog2(N_PORTS);
  localparam int ELEMENTS = N_PORTS / 2;
  localparam int SE_COUNT = STAGES * ELEMENTS;
  localparam int BEAT_W = `ATQ_BEAT_W;
  localparam int SB_W = `ATQ_SB_CODE_W;
  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam int RECORDS = `ATQ_TWIN_RECORDS;
  localparam int ID_W = `ATQ_TW_ID_W;
  localparam int EV_W = `ATQ_EV_W;

  // Copy states of the testbench's own twin model
  typedef enum int {
    UNSENT,
    FLIGHT,
    PASSED,
    FAILED,
    DROPPED,
    CANCELLED
  } copy_state_t;

  typedef struct {
    bit          busy;
    int          dest;
    int          seq;
    int          plane[2];
    int          pos[2];
    copy_state_t state[2];
    int          original;
    int          owed;
    int          delivered;
    int          delivered_slot;
  } record_t;

  // --------------------------------------------------------------------------
  // Planes and twin unit
  // --------------------------------------------------------------------------
  logic [1:0][        N_PORTS-1:0] in_valid;
  logic [1:0][ N_PORTS*BEAT_W-1:0] in_data;
  logic [1:0][   N_PORTS*SB_W-1:0] in_sb;
  logic [1:0][        N_PORTS-1:0] in_credit;
  logic [1:0][        N_PORTS-1:0] out_valid;
  logic [1:0][ N_PORTS*BEAT_W-1:0] out_data;
  logic [1:0][   N_PORTS*SB_W-1:0] out_sb;
  logic [1:0]                      plane_empty;
  logic [1:0][     SE_COUNT*4-1:0] offer_paired;
  logic [1:0][SE_COUNT*4*ID_W-1:0] offer_id;
  logic [1:0][   SE_COUNT*4*2-1:0] offer_role;
  logic [1:0][   SE_COUNT*4*3-1:0] offer_dist;
  logic [1:0][     SE_COUNT*4-1:0] offer_lag;
  logic [1:0][     SE_COUNT*2-1:0] move_valid;
  logic [1:0][SE_COUNT*2*ID_W-1:0] move_id;
  logic [1:0][     SE_COUNT*4-1:0] drop_valid;
  logic [1:0][SE_COUNT*4*ID_W-1:0] drop_id;

  for (genvar plane = 0; plane < 2; plane++) begin : g_plane
    atq_plane #(
        .N_PORTS(N_PORTS),
        .PLANE  (plane)
    ) u_plane (
        .clk            (clk),
        .rst            (rst),
        .slot_phase     (slot_phase),
        .slot_start     (slot_start),
        .s_valid        (in_valid[plane]),
        .s_data         (in_data[plane]),
        .s_sb           (in_sb[plane]),
        .s_credit       (in_credit[plane]),
        .m_valid        (out_valid[plane]),
        .m_data         (out_data[plane]),
        .m_sb           (out_sb[plane]),
        .cfg_aging      (AGING),
        .plane_empty    (plane_empty[plane]),
        .sb_cor_count   (),
        .sb_unc_count   (),
        .tw_offer_paired(offer_paired[plane]),
        .tw_offer_id    (offer_id[plane]),
        .tw_offer_role  (offer_role[plane]),
        .tw_offer_dist  (offer_dist[plane]),
        .tw_offer_lag   (offer_lag[plane]),
        .tw_move_valid  (move_valid[plane]),
        .tw_move_id     (move_id[plane]),
        .tw_drop_valid  (drop_valid[plane]),
        .tw_drop_id     (drop_id[plane])
    );
  end

  logic [        N_PORTS-1:0] free_valid;
  logic [      N_PORTS*4-1:0] free_pair;
  logic [        N_PORTS-1:0] take_valid;
  logic [      N_PORTS*4-1:0] take_dest;
  logic [     N_PORTS*16-1:0] take_seq;
  logic [      2*N_PORTS-1:0] sent_valid;
  logic [    2*N_PORTS*4-1:0] sent_pair;
  logic [      2*N_PORTS-1:0] sent_second;
  logic [        N_PORTS-1:0] cancel_valid;
  logic [      N_PORTS*4-1:0] cancel_pair;
  logic [      N_PORTS*4-1:0] query_pair;
  logic [        N_PORTS-1:0] query_passed;
  logic [        N_PORTS-1:0] query_failed;
  logic [      2*N_PORTS-1:0] chk_valid;
  logic [      2*N_PORTS-1:0] chk_crc_ok;
  logic [      2*N_PORTS-1:0] chk_sb_ok;
  logic [   2*N_PORTS*16-1:0] chk_sb_id;
  logic [      2*N_PORTS-1:0] chk_sb_unc;
  logic [      2*N_PORTS-1:0] out_tag_valid;
  logic [      2*N_PORTS-1:0] out_elim;
  logic [      2*N_PORTS-1:0] out_sole;
  logic [        N_PORTS-1:0] credit_valid;
  logic [      N_PORTS*4-1:0] credit_dest;
  logic [        N_PORTS-1:0] credit_lag;
  logic [   N_PORTS*EV_W-1:0] ev;
  logic [N_PORTS*RECORDS-1:0] busy;

  atq_twin #(
      .N_PORTS(N_PORTS)
  ) u_twin (
      .clk               (clk),
      .rst               (rst),
      .slot_phase        (slot_phase),
      .slot_start        (slot_start),
      .cfg_lag           (LAG),
      .cfg_aging         (AGING),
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
      .s_p0_valid        (out_valid[0]),
      .s_p0_data         (out_data[0]),
      .s_p1_valid        (out_valid[1]),
      .s_p1_data         (out_data[1]),
      .chk_valid         (chk_valid),
      .chk_crc_ok        (chk_crc_ok),
      .chk_sb_ok         (chk_sb_ok),
      .chk_sb_id         (chk_sb_id),
      .chk_sb_unc        (chk_sb_unc),
      .tw_out_valid      (out_tag_valid),
      .tw_out_elim       (out_elim),
      .tw_out_sole       (out_sole),
      .tw_credit_valid   (credit_valid),
      .tw_credit_dest    (credit_dest),
      .tw_credit_lag     (credit_lag),
      .ev                (ev),
      .tw_busy           (busy)
  );

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  logic [31:0] rand_state = SEED;

  function automatic int draw(int range);
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return int'(rand_state % 32'(range));
  endfunction

  function automatic logic [SB_W-1:0] sb_encode(logic [15:0] data);
    logic [4:0] check = '0;
    int         position = 2;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int check_index = 0; check_index < 5; check_index++) begin
        if (position[check_index]) check[check_index] ^= data[bit_index];
      end
    end
    return {^{check, data}, check, data};
  endfunction

  function automatic bit lost(copy_state_t state);
    return state == FAILED || state == DROPPED || state == CANCELLED;
  endfunction

  // --------------------------------------------------------------------------
  // Twin model
  // --------------------------------------------------------------------------
  record_t model       [N_PORTS][RECORDS];
  int      errors_seen;
  int      swaps;
  int      lag_drops;
  int      same_cycle;
  int      cancels;
  int      eliminated;
  int      failures;
  int      lookups;
  int      credits_owed[N_PORTS][N_PORTS];
  int      credits_back[N_PORTS][N_PORTS];
  int      lag_events;

  function automatic void error(string text);
    $display("N=%0d twin pairs, time %0t: %s", N_PORTS, $time, text);
    errors_seen++;
  endfunction

  // The copy of a record that sits in a plane
  function automatic int copy_on(int src, int pair, int plane);
    for (int copy = 0; copy < 2; copy++) begin
      if (model[src][pair].state[copy] == FLIGHT && model[src][pair].plane[copy] == plane)
        return copy;
    end
    return -1;
  endfunction

  function automatic void update_roles(int src, int pair);
    int original = model[src][pair].original;
    if (!lost(
            model[src][pair].state[0]
        ) && !lost(
            model[src][pair].state[1]
        ) && model[src][pair].pos[1-original] > model[src][pair].pos[original]) begin
      model[src][pair].original = 1 - original;
      swaps++;
    end
  endfunction

  // A finished pair has delivered its cell once, or never when no copy passed
  function automatic void release_check(int src, int pair);
    bit done_0 = model[src][pair].state[0] != UNSENT && model[src][pair].state[0] != FLIGHT;
    bit done_1 = model[src][pair].state[1] != UNSENT && model[src][pair].state[1] != FLIGHT;
    bit passed = model[src][pair].state[0] == PASSED || model[src][pair].state[1] == PASSED;
    if (done_0 && done_1) begin
      model[src][pair].busy = 1'b0;
      if (model[src][pair].delivered != int'(passed))
        error($sformatf("pair %0d/%0d delivered %0d times", src, pair, model[src][pair].delivered));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sources, acting as the data path
  // --------------------------------------------------------------------------
  // Sends are planned at the end of phase 2 with the credits of that cycle,
  // a record is taken at phase 3, and the cells start at phase 0.
  int credit      [      2][N_PORTS];
  int sent_cells;
  int seq         [N_PORTS][N_PORTS];
  int second_wait [N_PORTS][      $];
  int singles_out;
  int singles_in;
  int pairs_made;

  typedef enum int {
    NONE,
    SINGLE,
    FIRST,
    SECOND
  } plan_t;

  plan_t plan            [      2] [N_PORTS];
  int    plan_dest       [      2] [N_PORTS];
  int    plan_seq        [      2] [N_PORTS];
  int    plan_pair       [      2] [N_PORTS];
  bit    plan_cancel     [N_PORTS];
  int    plan_cancel_pair[N_PORTS];

  function automatic logic [BEAT_W-1:0] make_header(int src, int dest, int number, bit paired,
                                                    int pair);
    logic [BEAT_W-1:0] header = '0;
    header[`ATQ_HDR_DEST]   = 4'(dest);
    header[`ATQ_HDR_SRC]    = 4'(src);
    header[`ATQ_HDR_PROT]   = paired;
    header[`ATQ_HDR_PAIRED] = paired;
    header[`ATQ_HDR_PAIR]   = 4'(pair);
    header[`ATQ_HDR_SEQ]    = 16'(number);
    return header;
  endfunction

  function automatic logic [15:0] sb_data(int src, int dest, bit paired, int pair);
    return {paired, 4'(pair), paired, 2'd0, 4'(src), 4'(dest)};
  endfunction

  function automatic int waiting();
    int total = 0;
    for (int src = 0; src < N_PORTS; src++) total += second_wait[src].size();
    return total;
  endfunction

  initial begin
    done         = 1'b0;
    errors       = 0;
    errors_seen  = 0;
    swaps        = 0;
    lag_drops    = 0;
    same_cycle   = 0;
    cancels      = 0;
    eliminated   = 0;
    failures     = 0;
    lookups      = 0;
    lag_events   = 0;
    sent_cells   = 0;
    singles_out  = 0;
    singles_in   = 0;
    pairs_made   = 0;
    in_valid     = '0;
    in_data      = '0;
    in_sb        = '0;
    take_valid   = '0;
    take_dest    = '0;
    take_seq     = '0;
    sent_valid   = '0;
    sent_pair    = '0;
    sent_second  = '0;
    cancel_valid = '0;
    cancel_pair  = '0;
    query_pair   = '0;
    chk_valid    = '0;
    chk_crc_ok   = '0;
    chk_sb_ok    = '0;
    chk_sb_id    = '0;
    chk_sb_unc   = '0;
  end

  // Reset clears the model
  always @(posedge clk) begin
    if (rst) begin
      for (int src = 0; src < N_PORTS; src++) begin
        credit[0][src]   = DEPTH;
        credit[1][src]   = DEPTH;
        plan[0][src]     = NONE;
        plan[1][src]     = NONE;
        plan_cancel[src] = 1'b0;
        second_wait[src].delete();
        for (int pair = 0; pair < RECORDS; pair++) model[src][pair].busy = 1'b0;
        for (int dest = 0; dest < N_PORTS; dest++) begin
          seq[src][dest]          = 0;
          credits_owed[src][dest] = 0;
          credits_back[src][dest] = 0;
        end
      end
    end else begin
      for (int plane = 0; plane < 2; plane++)
      for (int src = 0; src < N_PORTS; src++) credit[plane][src] += int'(in_credit[plane][src]);
    end
  end

  always @(posedge clk) begin
    take_valid   <= '0;
    sent_valid   <= '0;
    cancel_valid <= '0;
    if (rst) begin
      in_valid <= '0;
    end else begin
      for (int src = 0; src < N_PORTS; src++) begin
        if (slot_phase == 3'd2) begin
          plan_slot(src);
          for (int plane = 0; plane < 2; plane++) begin
            if (plan[plane][src] == FIRST) begin
              take_valid[src]      <= 1'b1;
              take_dest[src*4+:4]  <= 4'(plan_dest[plane][src]);
              take_seq[src*16+:16] <= 16'(plan_seq[plane][src]);
            end
          end
        end
        if (slot_phase == 3'd3) begin
          for (int plane = 0; plane < 2; plane++) begin
            if (plan[plane][src] == FIRST) begin
              automatic int pair = int'(free_pair[src*4+:4]);
              if (!free_valid[src]) error("record taken with none free");
              plan_pair[plane][src]      = pair;
              model[src][pair].busy      = 1'b1;
              model[src][pair].dest      = plan_dest[plane][src];
              model[src][pair].seq       = plan_seq[plane][src];
              model[src][pair].state[0]  = UNSENT;
              model[src][pair].state[1]  = UNSENT;
              model[src][pair].pos[0]    = -1;
              model[src][pair].pos[1]    = -1;
              model[src][pair].original  = 0;
              model[src][pair].delivered = 0;
              second_wait[src].push_back(pair);
            end
          end
        end
        for (int plane = 0; plane < 2; plane++) begin
          if (slot_phase != 3'd4) in_data[plane][src*BEAT_W+:BEAT_W] <= {4{32'(draw(1 << 30))}};
          else start_cell(src, plane);
        end
        if (slot_phase == 3'd4 && plan_cancel[src]) begin
          cancel_valid[src]     <= 1'b1;
          cancel_pair[src*4+:4] <= 4'(plan_cancel_pair[src]);
        end
      end
    end
  end

  task automatic plan_slot(int src);
    bit reported = 1'b0;
    plan[0][src]     = NONE;
    plan[1][src]     = NONE;
    plan_cancel[src] = 1'b0;

    // second copies first
    if (second_wait[src].size() != 0) begin
      int pair = second_wait[src][0];
      int plane = 1 - model[src][pair].plane[0];
      if (model[src][pair].state[0] == PASSED) begin
        void'(second_wait[src].pop_front());
        plan_cancel[src]      = 1'b1;
        plan_cancel_pair[src] = pair;
        reported              = 1'b1;
      end else if (model[src][pair].state[0] == FAILED && credit[1-plane][src] > 0 && draw(
              2
          ) == 0) begin
        // after a failed first copy the second may share its plane
        void'(second_wait[src].pop_front());
        plan[1-plane][src]      = SECOND;
        plan_pair[1-plane][src] = pair;
        credit[1-plane][src]--;
        reported = 1'b1;
      end else if (credit[plane][src] > 0 && model[src][pair].state[0] != UNSENT) begin
        void'(second_wait[src].pop_front());
        plan[plane][src]      = SECOND;
        plan_pair[plane][src] = pair;
        credit[plane][src]--;
        reported = 1'b1;
      end
    end

    // new cells on the planes still free
    for (int plane = 0; plane < 2; plane++) begin
      if (plan[plane][src] == NONE && credit[plane][src] > 0 && sent_cells < CELLS && draw(
              100
          ) < 60) begin
        int dest = (draw(100) < HOT) ? 0 : draw(N_PORTS);
        credit[plane][src]--;
        sent_cells++;
        plan_dest[plane][src] = dest;
        plan_seq[plane][src]  = seq[src][dest];
        seq[src][dest]++;
        if (!reported && draw(100) < PAIRED && free_valid[src]) begin
          plan[plane][src] = FIRST;
          pairs_made++;
          reported = 1'b1;
        end else begin
          plan[plane][src] = SINGLE;
          singles_out++;
        end
      end
    end
  endtask

  task automatic start_cell(int src, int plane);
    in_valid[plane][src] <= plan[plane][src] != NONE;
    case (plan[plane][src])
      SINGLE: begin
        in_data[plane][src*BEAT_W+:BEAT_W] <= make_header(
            src, plan_dest[plane][src], plan_seq[plane][src], 1'b0, 0
        );
        in_sb[plane][src*SB_W+:SB_W] <= sb_encode(sb_data(src, plan_dest[plane][src], 1'b0, 0));
      end
      FIRST, SECOND: begin
        int pair = plan_pair[plane][src];
        int dest = model[src][pair].dest;
        in_data[plane][src*BEAT_W+:BEAT_W] <= make_header(
            src, dest, model[src][pair].seq, 1'b1, pair
        );
        in_sb[plane][src*SB_W+:SB_W] <= sb_encode(sb_data(src, dest, 1'b1, pair));
        sent_valid[src*2+plane] <= 1'b1;
        sent_pair[(src*2+plane)*4+:4] <= 4'(pair);
        sent_second[src*2+plane] <= plan[plane][src] == SECOND;
      end
      default: ;
    endcase
  endtask

  // Model updates at phase 0: sends and cancels, then moves and drops, then
  // outlet verdicts in plane order.
  task automatic model_sends();
    for (int src = 0; src < N_PORTS; src++) begin
      for (int plane = 0; plane < 2; plane++) begin
        if (plan[plane][src] == FIRST || plan[plane][src] == SECOND) begin
          int pair = plan_pair[plane][src];
          int second = (plan[plane][src] == SECOND) ? 1 : 0;
          model[src][pair].plane[second] = plane;
          model[src][pair].pos[second]   = 0;
          model[src][pair].state[second] = FLIGHT;
        end
        plan[plane][src] = NONE;
      end
      if (plan_cancel[src]) begin
        int pair = plan_cancel_pair[src];
        model[src][pair].state[1] = CANCELLED;
        credits_owed[src][model[src][pair].dest]++;
        cancels++;
        release_check(src, pair);
        plan_cancel[src] = 1'b0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Moves and drops reported by the planes
  // --------------------------------------------------------------------------
  task automatic model_moves();
    for (int plane = 0; plane < 2; plane++) begin
      for (int se = 0; se < SE_COUNT; se++) begin
        for (int out = 0; out < 2; out++) begin
          if (move_valid[plane][se*2+out]) begin
            logic [7:0] id = move_id[plane][(se*2+out)*8+:8];
            int         copy = copy_on(int'(id[7:4]), int'(id[3:0]), plane);
            if (copy < 0)
              error($sformatf("plane %0d move of %h with no copy in flight", plane, id));
            else begin
              model[int'(id[7:4])][int'(id[3:0])].pos[copy] = se / ELEMENTS + 1;
            end
          end
        end
        for (int offer = 0; offer < 4; offer++) begin
          if (drop_valid[plane][se*4+offer]) begin
            logic [7:0] id = drop_id[plane][(se*4+offer)*8+:8];
            int         src = int'(id[7:4]);
            int         pair = int'(id[3:0]);
            int         copy = copy_on(src, pair, plane);
            if (copy < 0)
              error($sformatf("plane %0d drop of %h with no copy in flight", plane, id));
            else begin
              if (model[src][pair].state[1-copy] != PASSED)
                error($sformatf("lag drop of %h while its twin is not through", id));
              model[src][pair].state[copy] = DROPPED;
              credits_owed[src][model[src][pair].dest]++;
              lag_drops++;
              release_check(src, pair);
            end
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Lookups checked at phase 4
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst && slot_phase == 3'd4) begin
      for (int plane = 0; plane < 2; plane++) begin
        for (int se = 0; se < SE_COUNT; se++) begin
          for (int offer = 0; offer < 4; offer++) begin
            automatic int k = se * 4 + offer;
            automatic int stage = se / ELEMENTS;
            automatic int want_role = 0;
            automatic int want_dist = 0;
            automatic bit want_lag = 1'b0;
            if (offer_paired[plane][k]) begin
              automatic logic [7:0] id = offer_id[plane][k*8+:8];
              automatic int         src = int'(id[7:4]);
              automatic int         pair = int'(id[3:0]);
              automatic int         copy = copy_on(src, pair, plane);
              lookups++;
              if (copy >= 0 && !lost(model[src][pair].state[1-copy])) begin
                automatic int twin = model[src][pair].pos[1-copy];
                want_role = (model[src][pair].original == copy) ? 1 : 2;
                want_dist = (stage > twin) ? stage - twin : twin - stage;
                want_lag  = model[src][pair].state[1-copy] == PASSED && STAGES - stage >= int'(LAG);
              end
            end
            if (int'(offer_role[plane][k*2+:2]) != want_role ||
                int'(offer_dist[plane][k*3+:3]) != want_dist || offer_lag[plane][k] != want_lag) begin
              error($sformatf(
                    "plane %0d element %0d offer %0d: role/dist/lag %0d/%0d/%0d, expected %0d/%0d/%0d",
                    plane,
                    se,
                    offer,
                    offer_role[plane][k*2+:2],
                    offer_dist[plane][k*3+:3],
                    offer_lag[plane][k],
                    want_role,
                    want_dist,
                    want_lag
                    ));
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outlets, acting as the plane monitor
  // --------------------------------------------------------------------------
  int slot_count_seen;

  always @(posedge clk) begin
    if (rst) slot_count_seen <= 0;
    else if (slot_start) slot_count_seen <= slot_count_seen + 1;
  end

  logic [BEAT_W-1:0] outlet_header[        2] [N_PORTS];
  bit                outlet_full  [        2] [N_PORTS];
  bit                verdict_fail [        2] [N_PORTS];
  bit                want_elim    [2*N_PORTS];
  bit                want_sole    [2*N_PORTS];
  bit                want_tag     [2*N_PORTS];

  always @(posedge clk) begin
    chk_valid <= '0;
    if (!rst && slot_phase == 3'd4) begin
      for (int plane = 0; plane < 2; plane++) begin
        for (int port = 0; port < N_PORTS; port++) begin
          automatic int link = plane * N_PORTS + port;
          if (outlet_full[plane][port]) begin
            automatic logic [BEAT_W-1:0] header = outlet_header[plane][port];
            automatic bit                fail = draw(100) < FAIL;
            verdict_fail[plane][port] = fail;
            chk_valid[link] <= 1'b1;
            chk_crc_ok[link] <= !fail;
            chk_sb_ok[link] <= !fail;
            chk_sb_unc[link] <= 1'b0;
            chk_sb_id[link*16+:16] <= sb_data(
                int'(header[`ATQ_HDR_SRC]),
                port,
                header[`ATQ_HDR_PAIRED],
                int'(header[`ATQ_HDR_PAIR])
            );
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (int plane = 0; plane < 2; plane++)
      for (int port = 0; port < N_PORTS; port++) outlet_full[plane][port] = 1'b0;
    end else if (slot_start) begin
      model_sends();
      model_moves();

      // verdicts of the cells that ended in the last slot, plane 0 first
      for (int plane = 0; plane < 2; plane++) begin
        for (int port = 0; port < N_PORTS; port++) begin
          automatic int link = plane * N_PORTS + port;
          want_tag[link]  = outlet_full[plane][port];
          want_elim[link] = 1'b0;
          want_sole[link] = 1'b0;
          if (outlet_full[plane][port]) verdict(plane, port, link);
        end
      end

      // Every event of the slot is in before the roles are compared
      for (int src = 0; src < N_PORTS; src++)
      for (int pair = 0; pair < RECORDS; pair++) if (model[src][pair].busy) update_roles(src, pair);
      for (int plane = 0; plane < 2; plane++) begin
        for (int port = 0; port < N_PORTS; port++) begin
          outlet_full[plane][port]   = out_valid[plane][port];
          outlet_header[plane][port] = out_data[plane][port*BEAT_W+:BEAT_W];
        end
      end
    end
  end

  task automatic verdict(int plane, int port, int link);
    logic [BEAT_W-1:0] header = outlet_header[plane][port];
    int                src = int'(header[`ATQ_HDR_SRC]);
    int                pair = int'(header[`ATQ_HDR_PAIR]);
    bit                fail = verdict_fail[plane][port];
    if (int'(header[`ATQ_HDR_DEST]) != port)
      error($sformatf("cell for %0d on outlet %0d", header[`ATQ_HDR_DEST], port));
    if (!header[`ATQ_HDR_PAIRED]) begin
      singles_in++;
      want_sole[link] = fail;
      if (fail) failures++;
    end else begin
      int copy = copy_on(src, pair, plane);
      if (copy < 0 || model[src][pair].seq != int'(header[`ATQ_HDR_SEQ])) begin
        error($sformatf("paired cell %0d/%0d with no copy in flight on plane %0d", src, pair, plane
              ));
      end else begin
        copy_state_t twin = model[src][pair].state[1-copy];
        if (fail) begin
          failures++;
          want_sole[link]              = lost(twin);
          model[src][pair].state[copy] = FAILED;
        end else begin
          if (twin == PASSED) begin
            want_elim[link] = 1'b1;
            eliminated++;
            if (plane == 1 && model[src][pair].plane[1-copy] == 0 &&
                model[src][pair].delivered_slot == slot_count_seen)
              same_cycle++;
          end else begin
            model[src][pair].delivered++;
          end
          model[src][pair].state[copy]    = PASSED;
          model[src][pair].pos[copy]      = STAGES;
          model[src][pair].delivered_slot = slot_count_seen;
        end
        release_check(src, pair);
      end
    end
  endtask

  // Tags one cycle after the verdicts
  always @(posedge clk) begin
    if (!rst && slot_phase == 3'd1) begin
      for (int link = 0; link < 2 * N_PORTS; link++) begin
        if (out_tag_valid[link] != want_tag[link] ||
            (want_tag[link] && (out_elim[link] != want_elim[link] || out_sole[link] != want_sole[link])))
          error($sformatf(
                "outlet link %0d: tag %0d elim %0d sole %0d, expected %0d %0d %0d",
                link,
                out_tag_valid[link],
                out_elim[link],
                out_sole[link],
                want_tag[link],
                want_elim[link],
                want_sole[link]
                ));
      end
    end
  end

  // Credit returns and lag-drop events
  always @(posedge clk) begin
    if (!rst) begin
      for (int src = 0; src < N_PORTS; src++) begin
        if (credit_valid[src]) credits_back[src][int'(credit_dest[src*4+:4])]++;
        if (ev[src*EV_W+`ATQ_EV_LAG_DROP]) lag_events++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence and final checks
  // --------------------------------------------------------------------------
  initial begin
    @(negedge rst);
    while (sent_cells < CELLS || waiting() != 0) @(posedge clk);
    repeat (400) @(posedge clk);
    if (plane_empty != 2'b11) error("planes not empty after drain");
    if (busy != '0) error($sformatf("records still busy: %h", busy));
    for (int src = 0; src < N_PORTS; src++) begin
      for (int pair = 0; pair < RECORDS; pair++) begin
        if (model[src][pair].busy) error($sformatf("model record %0d/%0d still busy", src, pair));
      end
      for (int dest = 0; dest < N_PORTS; dest++) begin
        if (credits_back[src][dest] != credits_owed[src][dest])
          error($sformatf(
                "credits %0d->%0d: %0d returned, %0d owed",
                src,
                dest,
                credits_back[src][dest],
                credits_owed[src][dest]
                ));
      end
    end
    if (lag_events != lag_drops)
      error($sformatf("%0d lag events for %0d drops", lag_events, lag_drops));
    if (singles_in != singles_out)
      error($sformatf("%0d singles out of %0d", singles_in, singles_out));
    $display(
        "N=%0d twin pairs: %0d pairs, %0d lookups, %0d swaps, %0d lag drops, %0d cancels, %0d eliminated (%0d same cycle), %0d failed",
        N_PORTS, pairs_made, lookups, swaps, lag_drops, cancels, eliminated, same_cycle, failures);
    if (swaps == 0 || lag_drops == 0 || eliminated == 0 || same_cycle == 0 || cancels == 0)
      error("a replication case was not reached");
    errors = errors_seen;
    done   = 1'b1;
  end

endmodule
