// ============================================================================
// se_stress_env.sv : one element under random roles and credit
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module se_stress_env #(
    parameter int          CELLS = 400,
    parameter logic [31:0] SEED  = 32'h2468_ace1,
    parameter logic [ 7:0] AGING = 8'd3
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic [`ATQ_PHASE_W-1:0] slot_phase,
    input  logic                    slot_start,
    output logic                    done,
    output int                      errors
);

  localparam int BEAT_W = `ATQ_BEAT_W;
  localparam int SB_W = `ATQ_SB_CODE_W;
  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;

  typedef struct {logic [BEAT_W-1:0] beat[5];} cell_t;

  // --------------------------------------------------------------------------
  // Element under test
  // --------------------------------------------------------------------------
  logic [       1:0] s_valid;
  logic [BEAT_W-1:0] s_data      [2];
  logic [  SB_W-1:0] s_sb        [2];
  logic [       1:0] s_credit;
  logic [       1:0] m_valid;
  logic [BEAT_W-1:0] m_data      [2];
  logic [  SB_W-1:0] m_sb        [2];
  logic [       1:0] m_credit;
  logic [       3:0] offer_valid;
  logic [      31:0] offer_pair;
  logic [       7:0] offer_role;
  logic [      11:0] offer_dist;
  logic [       1:0] sb_cor;
  logic [       1:0] sb_unc;
  logic              empty;

  atq_se #(
      .STAGE (0),
      .STAGES(4),
      .LAST  (0)
  ) u_se (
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
      .cfg_aging      (AGING),
      .offer_valid    (offer_valid),
      .tw_offer_paired(),
      .tw_offer_id    (offer_pair),
      .tw_offer_role  (offer_role),
      .tw_offer_dist  (offer_dist),
      .tw_offer_lag   (4'b0000),
      .tw_move_valid  (),
      .tw_move_id     (),
      .tw_drop_valid  (),
      .tw_drop_id     (),
      .sb_cor         (sb_cor),
      .sb_unc         (sb_unc),
      .empty          (empty)
  );

  // --------------------------------------------------------------------------
  // Reference helpers
  // --------------------------------------------------------------------------
  logic [31:0] rand_state = SEED;

  function automatic logic [31:0] next_rand();
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return rand_state;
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

  // --------------------------------------------------------------------------
  // Senders, roles and receivers
  // --------------------------------------------------------------------------
  cell_t        expected  [2] [2][$];
  cell_t        sending   [2];
  cell_t        arriving  [2];
  int           credit    [2];
  int           sent      [2];
  int           held      [2];
  int           received;
  int           discarded;
  logic  [31:0] role_draw;

  initial begin
    s_valid    = '0;
    m_credit   = '0;
    offer_role = '0;
    offer_dist = '0;
    received   = 0;
    discarded  = 0;
    errors     = 0;
    done       = 1'b0;
    for (int side = 0; side < 2; side++) begin
      credit[side] = DEPTH;
      sent[side]   = 0;
      held[side]   = 0;
      s_data[side] = '0;
      s_sb[side]   = '0;
    end
  end

  // A reset discards every cell in the element and in the receivers
  always @(posedge clk) begin
    if (rst) begin
      for (int side = 0; side < 2; side++) begin
        credit[side] = DEPTH;
        held[side]   = 0;
        for (int out = 0; out < 2; out++) begin
          discarded += expected[side][out].size();
          expected[side][out].delete();
        end
      end
    end else begin
      for (int side = 0; side < 2; side++) credit[side] += int'(s_credit[side]);
    end
  end

  // Receivers drain a held cell at random and return its credit
  always @(negedge clk) begin
    if (rst) begin
      s_valid  <= '0;
      m_credit <= '0;
    end else begin
      role_draw = next_rand();
      offer_role <= role_draw[7:0];
      offer_dist <= role_draw[27:16];
      for (int side = 0; side < 2; side++) begin
        m_credit[side] <= 1'b0;
        if (held[side] > 0 && next_rand() % 4 < 2) begin
          held[side]--;
          m_credit[side] <= 1'b1;
        end
        if (slot_start) begin
          s_valid[side] <= 1'b0;
          if (credit[side] > 0 && sent[side] < CELLS && next_rand() % 16 < 13) begin
            logic [31:0] draw;
            int          out;
            draw = next_rand();
            out  = int'(draw[0]) | int'(draw[1] & draw[2]);
            for (int beat = 0; beat < 5; beat++) begin
              sending[side].beat[beat] = {next_rand(), next_rand(), next_rand(), next_rand()};
            end
            sending[side].beat[0][`ATQ_HDR_DEST] = {out[0], draw[5:3]};
            sending[side].beat[0][`ATQ_HDR_SRC]  = 4'(side);
            s_sb[side] <= sb_encode({draw[15:8], 4'(side), out[0], draw[5:3]});
            expected[side][out].push_back(sending[side]);
            credit[side]--;
            sent[side]++;
            s_valid[side] <= 1'b1;
          end
        end
        s_data[side] <= sending[side].beat[slot_phase];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      for (int out = 0; out < 2; out++) begin
        if (m_valid[out]) begin
          arriving[out].beat[slot_phase] = m_data[out];
          if (slot_phase == 3'd4) check_cell(out, arriving[out]);
        end
      end
    end
  end

  task automatic check_cell(int out, cell_t item);
    int    side = int'(item.beat[0][`ATQ_HDR_SRC]);
    cell_t want;
    received++;
    held[out]++;
    if (held[out] > DEPTH) begin
      $display("element: output %0d overran its receiver", out);
      errors++;
    end
    if (side > 1 || int'(item.beat[0][3]) != out || expected[side][out].size() == 0) begin
      $display("element: output %0d got an unexpected cell from input %0d", out, side);
      errors++;
    end else begin
      want = expected[side][out].pop_front();
      for (int beat = 0; beat < 5; beat++) begin
        if (item.beat[beat] !== want.beat[beat]) begin
          $display("element: output %0d input %0d beat %0d out of order or corrupt", out, side,
                   beat);
          errors++;
          break;
        end
      end
    end
  endtask

  initial begin
    @(negedge rst);
    wait (sent[0] == CELLS && sent[1] == CELLS);
    wait (received + discarded == 2 * CELLS);
    repeat (10) @(posedge clk);
    if (!empty) begin
      $display("element: not empty after drain");
      errors++;
    end
    $display("element AGING=%0d: %0d cells delivered, %0d discarded by reset", AGING, received,
             discarded);
    done = 1'b1;
  end

endmodule
