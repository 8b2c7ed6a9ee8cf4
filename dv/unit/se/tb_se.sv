// ============================================================================
// tb_se.sv : switch element against the contention model
// ============================================================================
`include "atq_defs.vh"

module tb_se;

  import atq_ref_pkg::*;

  localparam int STAGE = 1;
  localparam int STAGES = 4;
  localparam int ROUTE = STAGES - 1 - STAGE;
  localparam int BEAT_W = `ATQ_BEAT_W;
  localparam int SB_W = `ATQ_SB_CODE_W;
  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam int SLOTS = 9000;
  localparam int SEGMENT = 600;
  localparam int DRAIN = 60;
  localparam int WATCHDOG = 60000;
  localparam int MAX_ERR = 12;
  localparam int CASE_LOSSES = 10;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                       rst;
  logic [   `ATQ_PHASE_W-1:0] slot_phase;
  logic                       slot_start;
  logic [                1:0] s_valid;
  logic [         BEAT_W-1:0] s_data       [2];
  logic [           SB_W-1:0] s_sb         [2];
  wire  [                1:0] s_credit;
  wire  [                1:0] m_valid;
  wire  [         BEAT_W-1:0] m_data       [2];
  wire  [           SB_W-1:0] m_sb         [2];
  logic [                1:0] m_credit;
  logic [     `ATQ_AGE_W-1:0] cfg_aging;
  wire  [                3:0] offer_valid;
  wire  [                3:0] offer_paired;
  wire  [4*2*`ATQ_PAIR_W-1:0] offer_pair;
  logic [            4*2-1:0] offer_role;
  logic [   4*`ATQ_LAG_W-1:0] offer_dist;
  logic [                3:0] offer_lag;
  wire  [                1:0] move_valid;
  wire  [ 2*`ATQ_TW_ID_W-1:0] move_id;
  wire  [                3:0] drop_valid;
  wire  [ 4*`ATQ_TW_ID_W-1:0] drop_id;
  wire  [                1:0] sb_cor;
  wire  [                1:0] sb_unc;
  wire                        empty;

  atq_se #(
      .STAGE (STAGE),
      .STAGES(STAGES),
      .LAST  (0)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s0_valid       (s_valid[0]),
      .s0_data        (s_data[0]),
      .s0_sb          (s_sb[0]),
      .s0_credit      (s_credit[0]),
      .s1_valid       (s_valid[1]),
      .s1_data        (s_data[1]),
      .s1_sb          (s_sb[1]),
      .s1_credit      (s_credit[1]),
      .m0_valid       (m_valid[0]),
      .m0_data        (m_data[0]),
      .m0_sb          (m_sb[0]),
      .m0_credit      (m_credit[0]),
      .m1_valid       (m_valid[1]),
      .m1_data        (m_data[1]),
      .m1_sb          (m_sb[1]),
      .m1_credit      (m_credit[1]),
      .cfg_aging      (cfg_aging),
      .offer_valid    (offer_valid),
      .tw_offer_paired(offer_paired),
      .tw_offer_id    (offer_pair),
      .tw_offer_role  (offer_role),
      .tw_offer_dist  (offer_dist),
      .tw_offer_lag   (offer_lag),
      .tw_move_valid  (move_valid),
      .tw_move_id     (move_id),
      .tw_drop_valid  (drop_valid),
      .tw_drop_id     (drop_id),
      .sb_cor         (sb_cor),
      .sb_unc         (sb_unc),
      .empty          (empty)
  );

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  int unsigned        seed = 1;
  logic        [31:0] rng;

  function automatic int draw(int range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return int'(rng % 32'(range));
  endfunction

  // --------------------------------------------------------------------------
  // Cells
  // --------------------------------------------------------------------------
  int lag_dist = 2;
  int paired_pct = 33;
  int swaps_arrival = 0;
  int swaps_waiting = 0;

  typedef struct {
    int           id;
    logic [127:0] beat[5];
    logic [21:0]  sb_in;
    logic [21:0]  sb_out;
    int           dest;
    int flow;
    int           seq;
    int           out;
    int           count;
    int           losses;
    int           waits;
    int           aging_max;
    int           arrival;
    bit           paired;
    int           pair;
    bit           sb_bad;
    int           role;
    int           twin_pos;
    bit           twin_lost;
    bit           held;
  } cell_t;

  // Cell kinds of the AGING case
  localparam int KIND_RANDOM = 0;
  localparam int KIND_SINGLE = 1;
  localparam int KIND_REPLICA = 2;

  int force_kind[2] = '{KIND_RANDOM, KIND_RANDOM};
  int case_send [2] = '{0, 0};

  function automatic void arrive_role(ref cell_t item);
    automatic int role = ref_se_role_next(item.role, STAGE, item.twin_pos);
    if (role != item.role) swaps_arrival++;
    item.role = role;
  endfunction


  function automatic logic [21:0] encode(logic [15:0] data);
    return {6'(ref_secded_check(64'(data), 16)), data};
  endfunction

  // Header and sideband of a new cell, payload tagged with its number
  function automatic cell_t make_cell(int input_port, int id);
    cell_t         item;
    logic  [127:0] header = '0;
    logic  [ 15:0] sb_data;
    int            src = input_port * 8 + draw(8);
    int            cls = draw(4);
    int            dest = draw(16);

    // Cells of the AGING case all go to output 0
    if (force_kind[input_port] != KIND_RANDOM) dest = dest & ~(1 << ROUTE);

    item.id        = id;
    item.dest      = dest;
    item.flow      = (src << 8) | (dest << 4) | cls;
    item.paired    = draw(100) < paired_pct;
    item.pair      = draw(16);
    item.out       = (dest >> ROUTE) & 1;
    item.count     = 0;
    item.losses    = 0;
    item.waits     = 0;
    item.sb_bad    = 1'b0;
    item.twin_lost = 1'b0;
    item.held      = 1'b0;
    item.role      = REF_ROLE_SINGLE;
    item.twin_pos  = 0;
    if (item.paired) begin
      // Twin anywhere from not yet sent to passed, roles as before the move
      // into this stage, so a replica arriving ahead of its twin swaps here
      item.twin_pos = draw(STAGES + 2) - 1;
      item.role     = 1 + draw(2);
      if (draw(4) == 0) item.twin_pos = STAGES;
      arrive_role(item);
    end

    // Forced kinds of the AGING case. The replica's twin stays one stage
    // ahead, so that the replica loses to every single until it is aged.
    if (force_kind[input_port] == KIND_SINGLE) begin
      item.paired = 1'b0;
    end else if (force_kind[input_port] == KIND_REPLICA) begin
      item.paired   = 1'b1;
      item.role     = REF_ROLE_REPLICA;
      item.twin_pos = STAGE + 1;
      item.held     = 1'b1;
    end
    header[`ATQ_HDR_DEST]   = 4'(dest);
    header[`ATQ_HDR_SRC]    = 4'(src);
    header[`ATQ_HDR_CLASS]  = 2'(cls);
    header[`ATQ_HDR_PROT]   = cls == 0;
    header[`ATQ_HDR_PAIRED] = item.paired;
    header[`ATQ_HDR_PAIR]   = item.paired ? 4'(item.pair) : 4'd0;
    header[`ATQ_HDR_SEQ]    = 16'(id);
    header[`ATQ_HDR_CRC]    = 32'(rng);
    if (!item.paired) item.pair = 0;
    item.beat[0] = header;
    for (int b = 1; b < 5; b++) begin
      item.beat[b] = {32'(id), 32'(b), 32'(draw(1 << 30)), 32'(draw(1 << 30))};
    end
    sb_data     = {cls == 0, 4'(item.pair), item.paired, 2'(cls), 4'(src), 4'(dest)};
    item.sb_in  = encode(sb_data);
    item.sb_out = item.sb_in;
    return item;
  endfunction

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  cell_t queue_q            [2]   [$];
  cell_t sending            [2];
  bit    sending_on         [2];
  cell_t expected           [2];
  bit    expected_on        [2];
  cell_t next_out           [2];
  bit    next_on            [2];
  int    up_credits         [2];
  int    down_credits       [2];
  int    down_return        [2]   [$];
  int    tie_winner         [2];
  int    exp_cor            [2];
  int    exp_unc            [2];
  int    seen_cor           [2];
  int    seen_unc           [2];
  int    last_seq           [int];
  int    sent_ids           [int];
  int    role_of            [4];
  int    dist_of            [4];
  bit    offer_exp          [4];
  int    offer_cell         [4];
  bit    lag_of             [4];
  bit    drop_exp           [4];
  int    drop_key           [4];

  int    errors = 0;
  int    cycle = 0;
  int    slot = 0;
  int    phase = 0;
  int    next_id = 0;
  int    delivered = 0;
  int    decisions = 0;
  int    contested = 0;
  int    aged_wins = 0;
  int    ties = 0;
  int    held_back = 0;
  int    paired_pairs = 0;
  int    dist_orders = 0;
  int    dropped = 0;
  int    drop_no_space = 0;
  int    aged_over_role = 0;
  int    moves = 0;
  int    stall_out = -1;
  int    case_losses = 0;
  bit    case_done = 1'b0;
  int    load = 80;
  bit    traffic_on = 1'b0;

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERR) begin
      $display("ERROR seed=%0d cycle=%0d slot=%0d phase=%0d: %s", seed, cycle, slot, phase, text);
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks on the cycle just ended
  // --------------------------------------------------------------------------
  task automatic check_outputs();
    for (int o = 0; o < 2; o++) begin
      if (expected_on[o]) begin
        automatic cell_t item = expected[o];
        if (m_valid[o] !== 1'b1 || m_data[o] !== item.beat[phase] || m_sb[o] !== item.sb_out) begin
          fail($sformatf(
               "output %0d beat %0d expected cell %0d (valid 1, data %h, sb %h) seen valid %b data %h sb %h",
               o,
               phase,
               item.id,
               item.beat[phase],
               item.sb_out,
               m_valid[o],
               m_data[o],
               m_sb[o]
               ));
        end
        if (phase == 4) begin
          if (sent_ids.exists(item.id)) fail($sformatf("cell %0d sent twice", item.id));
          sent_ids[item.id] = 1;
          if (last_seq.exists(item.flow) && last_seq[item.flow] >= item.id) begin
            fail($sformatf(
                 "flow 0x%0h out of order: cell %0d after %0d",
                 item.flow,
                 item.id,
                 last_seq[item.flow]
                 ));
          end
          last_seq[item.flow] = item.id;
          delivered++;
        end
      end else if (m_valid[o] !== 1'b0) begin
        fail($sformatf("output %0d valid with no cell decided", o));
      end

      // Downstream returns a place for every header the element sends
      if (phase == 0 && m_valid[o] === 1'b1) down_return[o].push_back(slot + 1 + draw(6));
    end

    for (int j = 0; j < 2; j++) begin
      if (sb_cor[j] === 1'b1) seen_cor[j]++;
      if (sb_unc[j] === 1'b1) seen_unc[j]++;
      if (s_credit[j] === 1'b1) begin
        up_credits[j]++;
        if (up_credits[j] > DEPTH) fail($sformatf("input %0d credit beyond %0d", j, DEPTH));
      end
    end

    // Moves and lag drops reported at phase 0
    if (phase == 0) begin
      for (int o = 0; o < 2; o++) begin
        automatic bit move_exp = expected_on[o] && expected[o].paired && !expected[o].sb_bad;
        automatic logic [7:0] key = {4'(expected[o].flow >> 8), 4'(expected[o].pair)};
        if (expected_on[o] && expected[o].sb_bad) continue;
        if (move_valid[o] !== move_exp || (move_exp && move_id[o*8+:8] !== key)) begin
          fail($sformatf(
               "output %0d move expected %0b (id %h) seen %b (id %h)",
               o,
               move_exp,
               key,
               move_valid[o],
               move_id[o*8+:8]
               ));
        end
        if (move_exp) moves++;
      end
      for (int k = 0; k < 4; k++) begin
        if (drop_valid[k] !== drop_exp[k] || (drop_exp[k] && drop_id[k*8+:8] !== 8'(drop_key[k]))) begin
          fail($sformatf(
               "offer %0d lag drop expected %0b (id %h) seen %b (id %h)",
               k,
               drop_exp[k],
               drop_key[k],
               drop_valid[k],
               drop_id[k*8+:8]
               ));
        end
        drop_exp[k] = 1'b0;
      end
    end

    if (phase == 4) begin
      for (int k = 0; k < 4; k++) begin
        if (offer_exp[k] && !queue_q[k/2][offer_cell[k]].sb_bad &&
            offer_paired[k] !== queue_q[k/2][offer_cell[k]].paired) begin
          fail($sformatf(
               "offer %0d paired expected %0b seen %b",
               k,
               queue_q[k/2][offer_cell[k]].paired,
               offer_paired[k]
               ));
        end
        if (offer_valid[k] !== offer_exp[k]) begin
          fail($sformatf(
               "offer %0d (queue %0d output %0d) valid expected %0b seen %b",
               k,
               k / 2,
               k % 2,
               offer_exp[k],
               offer_valid[k]
               ));
        end else if (offer_exp[k] && !queue_q[k/2][offer_cell[k]].sb_bad) begin
          // Twin record key of the offer: source ingress, then pair index
          automatic
          logic [7:0]
          key = {
            4'(queue_q[k/2][offer_cell[k]].flow >> 8), 4'(queue_q[k/2][offer_cell[k]].pair)
          };
          if (offer_pair[k*8+:8] !== key) begin
            fail($sformatf("offer %0d record key expected %h seen %h", k, key, offer_pair[k*8+:8]));
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Offers and decision at phase 4
  // --------------------------------------------------------------------------
  task automatic find_offers();
    for (int k = 0; k < 4; k++) begin
      offer_exp[k] = 1'b0;
      for (int n = 0; n < queue_q[k/2].size() && !offer_exp[k]; n++) begin
        if (queue_q[k/2][n].out == k % 2) begin
          offer_exp[k]  = 1'b1;
          offer_cell[k] = n;
        end
      end
    end
  endtask

  task automatic decide();
    int gone[2][$];

    // Largest AGING in force while each cell waits, for its wait bound
    for (int j = 0; j < 2; j++) begin
      foreach (queue_q[j][n]) begin
        if (int'(cfg_aging) > queue_q[j][n].aging_max) queue_q[j][n].aging_max = int'(cfg_aging);
      end
    end

    for (int o = 0; o < 2; o++) begin
      automatic int k0 = o;
      automatic int k1 = 2 + o;
      automatic bit v0 = offer_exp[k0];
      automatic bit v1 = offer_exp[k1];
      automatic int c0 = v0 ? queue_q[0][offer_cell[k0]].count : 0;
      automatic int c1 = v1 ? queue_q[1][offer_cell[k1]].count : 0;
      automatic int result;
      automatic int winner;

      // Lag drops leave whether or not the output has space
      for (int j = 0; j < 2; j++) begin
        automatic int k = j * 2 + o;
        if (offer_exp[k] && lag_of[k]) begin
          drop_exp[k] = 1'b1;
          drop_key[k] = (((queue_q[j][offer_cell[k]].flow >> 8) & 15) << 4) |
              (queue_q[j][offer_cell[k]].pair & 15);
          gone[j].push_back(offer_cell[k]);
          dropped++;
          if (down_credits[o] == 0) drop_no_space++;
        end
      end
      v0         = v0 && !lag_of[k0];
      v1         = v1 && !lag_of[k1];

      next_on[o] = 1'b0;
      if ((v0 || v1) && down_credits[o] == 0) held_back++;
      if (!(v0 || v1) || down_credits[o] == 0) continue;
      result = ref_se_decide_lag(
          int'(offer_exp[k0]),
          role_of[k0],
          dist_of[k0],
          c0,
          int'(lag_of[k0]),
          int'(offer_exp[k1]),
          role_of[k1],
          dist_of[k1],
          c1,
          int'(lag_of[k1]),
          int'(cfg_aging),
          tie_winner[o]
      );
      winner = result % 2;
      decisions++;
      if (v0 && v1) begin
        automatic int lose_k = (winner != 0) ? k0 : k1;
        automatic int win_k = (winner != 0) ? k1 : k0;
        automatic int lose_q = 1 - winner;
        automatic int win_count = (winner != 0) ? c1 : c0;
        automatic int lose_count = (winner != 0) ? c0 : c1;
        automatic int win_rank = (role_of[win_k] == 1 || role_of[win_k] == 2) ? role_of[win_k] : 0;
        automatic
        int
        lose_rank = (role_of[lose_k] == 1 || role_of[lose_k] == 2) ? role_of[lose_k] : 0;
        contested++;
        if (role_of[k0] != 0 && role_of[k0] == role_of[k1]) paired_pairs++;
        if (win_rank != 0 && win_rank == lose_rank && dist_of[k0] != dist_of[k1]) dist_orders++;
        if (win_count >= int'(cfg_aging)) aged_wins++;
        if (win_count >= int'(cfg_aging) && lose_count < int'(cfg_aging) && lose_rank < win_rank)
          aged_over_role++;
        queue_q[lose_q][offer_cell[lose_k]].count =
            ref_se_count_next(queue_q[lose_q][offer_cell[lose_k]].count, 0);
        queue_q[lose_q][offer_cell[lose_k]].losses++;
        if (queue_q[lose_q][offer_cell[lose_k]].losses > int'(cfg_aging)) begin
          fail($sformatf(
               "cell %0d lost %0d decisions with aging %0d",
               queue_q[lose_q][offer_cell[lose_k]].id,
               queue_q[lose_q][offer_cell[lose_k]].losses,
               cfg_aging
               ));
        end
      end
      if (result >= 2) begin
        ties++;
        tie_winner[o] = 1 - winner;
      end
      next_out[o] = queue_q[winner][offer_cell[(winner!=0)?k1 : k0]];
      if (next_out[o].held) begin
        case_losses = next_out[o].losses;
        case_done   = 1'b1;
      end
      next_on[o] = 1'b1;
      down_credits[o]--;
      gone[winner].push_back(offer_cell[(winner!=0)?k1 : k0]);
    end

    // Winners and dropped offers leave their queues, the later index first
    for (int j = 0; j < 2; j++) begin
      gone[j].rsort();
      foreach (gone[j][n]) queue_q[j].delete(gone[j][n]);
    end

    // Wait bound of every queued cell, counted in decisions with space
    for (int j = 0; j < 2; j++) begin
      for (int n = 0; n < queue_q[j].size(); n++) begin
        if (down_credits[queue_q[j][n].out] > 0 || next_on[queue_q[j][n].out]) begin
          queue_q[j][n].waits++;
          if (queue_q[j][n].waits > DEPTH * (queue_q[j][n].aging_max + 1) + 1) begin
            fail($sformatf(
                 "cell %0d waited %0d decisions with space", queue_q[j][n].id, queue_q[j][n].waits
                 ));
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus of the next cycle
  // --------------------------------------------------------------------------
  // Packed inputs are built whole and written once per cycle, because this
  // simulator lost nonblocking writes to single bits made inside a loop.
  task automatic drive_inputs();
    automatic logic [             1:0] valid_next = '0;
    automatic logic [             1:0] credit_next = '0;
    automatic logic [         4*2-1:0] role_next = '0;
    automatic logic [4*`ATQ_LAG_W-1:0] dist_next = '0;
    automatic logic [             3:0] lag_next = '0;
    for (int j = 0; j < 2; j++) begin
      if (phase == 0) begin
        automatic bit send_now = 1'b0;
        if (case_send[j] != 0) send_now = up_credits[j] > 0;
        else if (traffic_on && up_credits[j] > 0) send_now = draw(100) < load;
        sending_on[j] = 1'b0;
        if (send_now) begin
          automatic int flip = draw(100);
          sending[j] = make_cell(j, next_id);
          next_id++;
          sending[j].arrival   = slot;
          sending[j].aging_max = int'(cfg_aging);
          if (case_send[j] != 0) begin
            case_send[j]--;
            flip = 100;
          end
          if (flip < 4) begin
            // One flipped sideband bit is corrected and forwarded clean
            automatic int b0 = draw(SB_W);
            sending[j].sb_in[b0] ^= 1'b1;
            exp_cor[j]++;
          end else if (flip < 6) begin
            // Two flipped bits pass unchanged and routing uses the header
            automatic int b0 = draw(SB_W);
            automatic int b1 = (b0 + 1 + draw(SB_W - 1)) % SB_W;
            sending[j].sb_in[b0] ^= 1'b1;
            sending[j].sb_in[b1] ^= 1'b1;
            sending[j].sb_out = sending[j].sb_in;
            sending[j].sb_bad = 1'b1;
            exp_unc[j]++;
          end
          sending_on[j] = 1'b1;
          up_credits[j]--;
          queue_q[j].push_back(sending[j]);
        end
      end
      valid_next[j] = sending_on[j];
      s_data[j] <= sending_on[j] ? sending[j].beat[phase] : BEAT_W'(draw(1 << 30));
      s_sb[j]   <= sending_on[j] ? sending[j].sb_in : SB_W'(draw(1 << 22));
    end

    // Downstream frees places early in the slot
    for (int o = 0; o < 2; o++) begin
      automatic bit pulse = 1'b0;
      if (phase <= 2 && down_return[o].size() != 0 && down_return[o][0] <= slot && draw(
              2
          ) == 0 && o != stall_out) begin
        void'(down_return[o].pop_front());
        down_credits[o]++;
        pulse = 1'b1;
      end
      credit_next[o] = pulse;
    end
    s_valid  <= valid_next;
    m_credit <= credit_next;

    // Twins in the other plane move at phase 0, and a copy that falls behind
    // its twin becomes the replica
    if (phase == 0) begin
      for (int j = 0; j < 2; j++) begin
        foreach (queue_q[j][n]) begin
          automatic int role;
          if (!queue_q[j][n].paired || queue_q[j][n].twin_lost || queue_q[j][n].held) continue;
          if (queue_q[j][n].twin_pos < STAGES && draw(4) == 0) queue_q[j][n].twin_pos++;
          if (draw(300) == 0) begin
            queue_q[j][n].twin_lost = 1'b1;
            queue_q[j][n].role      = REF_ROLE_SINGLE;
            continue;
          end
          role = ref_se_role_next(queue_q[j][n].role, STAGE, queue_q[j][n].twin_pos);
          if (role != queue_q[j][n].role) swaps_waiting++;
          queue_q[j][n].role = role;
        end
      end
    end

    // Role, distance and lag mark of the offers, from the twin records
    for (int k = 0; k < 4; k++) begin
      role_of[k] = 0;
      dist_of[k] = 0;
      lag_of[k]  = 1'b0;
    end
    if (phase == 4) begin
      find_offers();
      for (int k = 0; k < 4; k++) begin
        if (!offer_exp[k]) continue;
        begin
          automatic cell_t item = queue_q[k/2][offer_cell[k]];
          // Role code 3 is unassigned and reads as a single
          if (!item.paired || item.sb_bad || item.twin_lost) begin
            role_of[k] = draw(4) == 0 ? 3 : 0;
          end else begin
            role_of[k] = item.role;
            dist_of[k] = ref_se_dist(STAGE, item.twin_pos);
            lag_of[k]  = ref_se_lag_drop(1, STAGE, item.twin_pos, STAGES, lag_dist) != 0;
          end
        end
      end
    end
    for (int k = 0; k < 4; k++) begin
      role_next[k*2+:2]                   = 2'(role_of[k]);
      dist_next[k*`ATQ_LAG_W+:`ATQ_LAG_W] = `ATQ_LAG_W'(dist_of[k]);
      lag_next[k]                         = lag_of[k];
    end
    offer_role <= role_next;
    offer_dist <= dist_next;
    offer_lag  <= lag_next;
  endtask

  task automatic cycle_step();
    check_outputs();

    // Decision made at phase 4 takes effect for the next slot
    if (phase == 4) begin
      decide();
      expected_on = next_on;
      expected    = next_out;
    end

    cycle++;
    phase = (phase + 1) % `ATQ_SLOT_CYCLES;
    if (phase == 0) slot++;
    // New load and twin settings only while the element is empty, and one
    // more AGING write halfway through, while cells wait
    if (phase == 1 && slot % SEGMENT == SEGMENT - DRAIN) traffic_on = 1'b0;
    if (phase == 1 && slot % SEGMENT == SEGMENT / 2 && slot < SLOTS)
      cfg_aging <= `ATQ_AGE_W'(1 + draw(6));
    if (phase == 1 && slot % SEGMENT == 0 && slot < SLOTS) begin
      if (queue_q[0].size() + queue_q[1].size() != 0) fail("element not drained");
      cfg_aging <= `ATQ_AGE_W'(2 + draw(4));
      load       = 50 + draw(50);
      lag_dist   = 1 + draw(4);
      paired_pct = (draw(2) == 0) ? 33 : 70;
      traffic_on = 1'b1;
    end

    // Every third segment stalls one output downstream for a while, so that
    // lag drops meet an output with no space
    if (phase == 1 && slot % SEGMENT == 50 && (slot / SEGMENT) % 3 == 2) stall_out = draw(2);
    if (phase == 1 && slot % SEGMENT == 250) stall_out = -1;
    slot_phase <= 3'(phase);
    slot_start <= phase == 0;
    drive_inputs();
  endtask

  // --------------------------------------------------------------------------
  // AGING lowered during a wait
  // --------------------------------------------------------------------------
  // Input 0 keeps output 0 busy with singles while a replica from input 1
  // loses to them under AGING 20. Once the replica has lost CASE_LOSSES
  // decisions, AGING is lowered to 1 to 6, below its count, so it must win
  // the next decision with space at step 1.
  task automatic aging_case();
    automatic int start = slot;
    automatic bit lowered = 1'b0;

    cfg_aging <= `ATQ_AGE_W'(20);
    force_kind   = '{KIND_SINGLE, KIND_REPLICA};
    case_send[0] = 1000;
    while (!case_done && slot < start + 200) begin
      @(posedge clk);
      cycle_step();
      if (slot == start + 3 && phase == 1) case_send[1] = 1;
      if (!lowered && queue_q[1].size() != 0 && queue_q[1][0].losses >= CASE_LOSSES) begin
        automatic int lower = 1 + draw(6);
        cfg_aging <= `ATQ_AGE_W'(lower);
        lowered = 1'b1;
        $display("AGING case: AGING 20 lowered to %0d in slot %0d after %0d losses", lower, slot,
                 queue_q[1][0].losses);
      end
    end

    case_send  = '{0, 0};
    force_kind = '{KIND_RANDOM, KIND_RANDOM};
    while (slot < start + 300) begin
      @(posedge clk);
      cycle_step();
    end
    if (!case_done || case_losses != CASE_LOSSES) begin
      fail($sformatf(
           "AGING case: replica sent %0b after %0d losses, expected after %0d",
           case_done,
           case_losses,
           CASE_LOSSES
           ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    rng = 32'(seed) ^ 32'h5bd1_e995;
    if (rng == 0) rng = 32'h1;
    rst        = 1'b1;
    slot_phase = '0;
    slot_start = 1'b1;
    s_valid    = '0;
    s_data     = '{default: '0};
    s_sb       = '{default: '0};
    m_credit   = '0;
    cfg_aging  = `ATQ_AGE_W'(2 + draw(4));
    offer_role = '0;
    offer_dist = '0;
    offer_lag  = '0;
    drop_exp   = '{default: 1'b0};
    for (int j = 0; j < 2; j++) begin
      up_credits[j]   = DEPTH;
      down_credits[j] = DEPTH;
      tie_winner[j]   = 0;
      expected_on[j]  = 1'b0;
      next_on[j]      = 1'b0;
      sending_on[j]   = 1'b0;
      exp_cor[j]      = 0;
      exp_unc[j]      = 0;
      seen_cor[j]     = 0;
      seen_unc[j]     = 0;
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    traffic_on = 1'b1;

    // First cycle after reset is phase 0
    while (slot < SLOTS) begin
      @(posedge clk);
      cycle_step();
    end
    traffic_on = 1'b0;
    while (slot < SLOTS + 200) begin
      @(posedge clk);
      cycle_step();
    end
    aging_case();

    // Final accounting
    if (queue_q[0].size() + queue_q[1].size() != 0) fail("cells left in the testbench queues");
    if (delivered + dropped != next_id) begin
      fail($sformatf(
           "%0d cells sent, %0d delivered, %0d dropped for lag", next_id, delivered, dropped));
    end
    if (empty !== 1'b1) fail("empty low after drain");
    for (int j = 0; j < 2; j++) begin
      if (up_credits[j] != DEPTH) fail($sformatf("input %0d holds %0d credits", j, up_credits[j]));
      if (seen_cor[j] != exp_cor[j] || seen_unc[j] != exp_unc[j]) begin
        fail($sformatf(
             "input %0d sb_cor %0d expected %0d, sb_unc %0d expected %0d",
             j,
             seen_cor[j],
             exp_cor[j],
             seen_unc[j],
             exp_unc[j]
             ));
      end
    end
    $display(
        "cells %0d, decisions %0d, contested %0d, same-role twins %0d, ordered by distance %0d, aged wins %0d, aged over role %0d, full ties %0d, no space %0d, sb flips %0d/%0d",
        next_id, decisions, contested, paired_pairs, dist_orders, aged_wins, aged_over_role, ties,
        held_back, exp_cor[0] + exp_cor[1], exp_unc[0] + exp_unc[1]);
    $display(
        "twins: moves %0d, role swaps on arrival %0d, while waiting %0d, lag drops %0d, with no space %0d",
        moves, swaps_arrival, swaps_waiting, dropped, drop_no_space);
    if (contested == 0 || paired_pairs == 0 || dist_orders == 0 || aged_wins == 0 ||
        aged_over_role == 0 || ties == 0 || held_back == 0) begin
      fail("contention cases not reached");
    end
    if (moves == 0 || swaps_arrival == 0 || swaps_waiting == 0 || dropped == 0 ||
        drop_no_space == 0) begin
      fail("twin cases not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

endmodule
