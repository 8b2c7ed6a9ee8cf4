// ============================================================================
// plane_smoke_env.sv : random cell traffic through one plane
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module plane_smoke_env #(
    parameter int          N_PORTS = 16,
    parameter int          CELLS   = 200,
    parameter logic [31:0] SEED    = 32'h1234_5678,
    parameter logic [ 7:0] AGING   = 8'd16
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic [`ATQ_PHASE_W-1:0] slot_phase,
    input  logic                    slot_start,
    output logic                    done,
    output int                      errors
);

  localparam int STAGES = $clog2(N_PORTS);
  localparam int BEAT_W = `ATQ_BEAT_W;
  localparam int SB_W = `ATQ_SB_CODE_W;
  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;

  typedef struct {
    logic [BEAT_W-1:0] beat[5];
    logic [SB_W-1:0]   sb;
    logic [SB_W-1:0]   outlet_sb;
  } cell_t;

  // --------------------------------------------------------------------------
  // Plane under test
  // --------------------------------------------------------------------------
  logic [       N_PORTS-1:0] s_valid;
  logic [N_PORTS*BEAT_W-1:0] s_data;
  logic [  N_PORTS*SB_W-1:0] s_sb;
  logic [       N_PORTS-1:0] s_credit;
  logic [       N_PORTS-1:0] m_valid;
  logic [N_PORTS*BEAT_W-1:0] m_data;
  logic [  N_PORTS*SB_W-1:0] m_sb;
  logic                      plane_empty;
  logic [               7:0] sb_cor_count;
  logic [               7:0] sb_unc_count;

  atq_plane #(
      .N_PORTS(N_PORTS),
      .PLANE  (0)
  ) u_plane (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s_valid        (s_valid),
      .s_data         (s_data),
      .s_sb           (s_sb),
      .s_credit       (s_credit),
      .m_valid        (m_valid),
      .m_data         (m_data),
      .m_sb           (m_sb),
      .cfg_aging      (AGING),
      .plane_empty    (plane_empty),
      .sb_cor_count   (sb_cor_count),
      .sb_unc_count   (sb_unc_count),
      .tw_offer_paired(),
      .tw_offer_id    (),
      .tw_offer_role  ('0),
      .tw_offer_dist  ('0),
      .tw_offer_lag   ('0),
      .tw_move_valid  (),
      .tw_move_id     (),
      .tw_drop_valid  (),
      .tw_drop_id     ()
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

  // Extended Hamming over 16 data bits, positions 3, 5, 6, 7, 9, ...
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
  // Inlet drivers
  // --------------------------------------------------------------------------
  cell_t expected     [N_PORTS] [N_PORTS] [$];
  cell_t sending      [N_PORTS];
  int    credit       [N_PORTS];
  int    sent         [N_PORTS];
  int    seq          [N_PORTS] [N_PORTS];
  int    received;
  int    discarded;
  int    cor_expected;
  int    unc_expected;
  int    cor_seen;
  int    unc_seen;
  int    load_percent;
  int    hot_outlet;
  bit    hot_phase;

  initial begin
    s_valid      = '0;
    s_data       = '0;
    s_sb         = '0;
    received     = 0;
    discarded    = 0;
    cor_expected = 0;
    unc_expected = 0;
    cor_seen     = 0;
    unc_seen     = 0;
    errors       = 0;
    done         = 1'b0;
    load_percent = 90;
    hot_phase    = 1'b0;
    hot_outlet   = 0;
    for (int port = 0; port < N_PORTS; port++) begin
      credit[port] = DEPTH;
      sent[port]   = 0;
      for (int dest = 0; dest < N_PORTS; dest++) seq[port][dest] = 0;
    end
  end

  function automatic cell_t make_cell(int src, int dest);
    cell_t        item;
    logic  [15:0] sb_data;
    logic  [31:0] draw;
    int           flip_a;
    int           flip_b;
    for (int beat = 0; beat < 5; beat++) begin
      item.beat[beat] = {next_rand(), next_rand(), next_rand(), next_rand()};
    end
    item.beat[0][`ATQ_HDR_DEST] = 4'(dest);
    item.beat[0][`ATQ_HDR_SRC]  = 4'(src);
    item.beat[0][`ATQ_HDR_SEQ]  = 16'(seq[src][dest]);
    seq[src][dest]++;
    draw           = next_rand();
    sb_data        = {draw[15:8], 4'(src), 4'(dest)};
    item.sb        = sb_encode(sb_data);
    item.outlet_sb = item.sb;
    flip_a         = int'(draw[20:16]) % SB_W;
    flip_b         = (flip_a + 1 + int'(draw[25:21]) % (SB_W - 1)) % SB_W;
    case (draw[31:28])
      4'd0, 4'd1: begin
        item.sb[flip_a] = !item.sb[flip_a];
        cor_expected++;
      end
      4'd2: begin
        item.sb[flip_a] = !item.sb[flip_a];
        item.sb[flip_b] = !item.sb[flip_b];
        item.outlet_sb  = item.sb;
        unc_expected += STAGES;
      end
      default: ;
    endcase
    return item;
  endfunction

  // A reset discards every cell in the plane
  always @(posedge clk) begin
    if (rst) begin
      for (int port = 0; port < N_PORTS; port++) begin
        credit[port] = DEPTH;
        for (int dest = 0; dest < N_PORTS; dest++) begin
          discarded += expected[port][dest].size();
          expected[port][dest].delete();
        end
      end
      cor_expected = cor_seen;
      unc_expected = unc_seen;
    end else begin
      for (int port = 0; port < N_PORTS; port++) credit[port] += int'(s_credit[port]);
    end
  end

  always @(negedge clk) begin
    if (rst) begin
      s_valid <= '0;
    end else begin
      for (int port = 0; port < N_PORTS; port++) begin
        if (slot_start) begin
          s_valid[port] <= 1'b0;
          if (credit[port] > 0 && sent[port] < CELLS && int'(next_rand() % 100) < load_percent) begin
            int dest;
            dest          = hot_phase ? hot_outlet : int'(next_rand() % N_PORTS);
            sending[port] = make_cell(port, dest);
            expected[port][dest].push_back(sending[port]);
            credit[port]--;
            sent[port]++;
            s_valid[port] <= 1'b1;
          end
        end
        s_data[port*BEAT_W+:BEAT_W] <= sending[port].beat[slot_phase];
        s_sb[port*SB_W+:SB_W]       <= sending[port].sb;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outlet monitors
  // --------------------------------------------------------------------------
  cell_t arriving[N_PORTS];

  always @(posedge clk) begin
    if (!rst) begin
      cor_seen += int'(sb_cor_count);
      unc_seen += int'(sb_unc_count);
      for (int outlet = 0; outlet < N_PORTS; outlet++) begin
        if (m_valid[outlet]) begin
          arriving[outlet].beat[slot_phase] = m_data[outlet*BEAT_W+:BEAT_W];
          arriving[outlet].sb               = m_sb[outlet*SB_W+:SB_W];
          if (slot_phase == 3'd4) check_cell(outlet, arriving[outlet]);
        end
      end
    end
  end

  task automatic check_cell(int outlet, cell_t item);
    int    src = int'(item.beat[0][`ATQ_HDR_SRC]);
    int    dest = int'(item.beat[0][`ATQ_HDR_DEST]);
    cell_t want;
    received++;
    if (dest != outlet || src >= N_PORTS) begin
      $display("N=%0d outlet %0d: item for %0d from %0d", N_PORTS, outlet, dest, src);
      errors++;
    end else if (expected[src][dest].size() == 0) begin
      $display("N=%0d outlet %0d: unexpected item from %0d", N_PORTS, outlet, src);
      errors++;
    end else begin
      want = expected[src][dest].pop_front();
      for (int beat = 0; beat < 5; beat++) begin
        if (item.beat[beat] !== want.beat[beat]) begin
          $display("N=%0d outlet %0d src %0d seq %0d: beat %0d differs (expected seq %0d)", N_PORTS,
                   outlet, src, item.beat[0][`ATQ_HDR_SEQ], beat, want.beat[0][`ATQ_HDR_SEQ]);
          errors++;
          break;
        end
      end
      if (item.sb !== want.outlet_sb) begin
        $display("N=%0d outlet %0d src %0d: sideband %h, expected %h", N_PORTS, outlet, src,
                 item.sb, want.outlet_sb);
        errors++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int total_sent;

  initial begin
    @(negedge rst);
    wait (sent.sum() >= N_PORTS * CELLS / 2);
    hot_phase  = 1'b1;
    hot_outlet = N_PORTS - 1;
    wait (sent.sum() >= N_PORTS * CELLS * 3 / 4);
    hot_phase    = 1'b0;
    load_percent = 100;
    wait (sent.sum() == N_PORTS * CELLS);
    total_sent = sent.sum();
    wait (received + discarded == total_sent);
    repeat (10) @(posedge clk);
    if (!plane_empty) begin
      $display("N=%0d: plane not empty after drain", N_PORTS);
      errors++;
    end
    for (int port = 0; port < N_PORTS; port++) begin
      if (credit[port] != DEPTH) begin
        $display("N=%0d inlet %0d: %0d credits back, expected %0d", N_PORTS, port, credit[port],
                 DEPTH);
        errors++;
      end
      for (int dest = 0; dest < N_PORTS; dest++) begin
        if (expected[port][dest].size() != 0) begin
          $display("N=%0d flow %0d->%0d: %0d cells lost", N_PORTS, port, dest,
                   expected[port][dest].size());
          errors++;
        end
      end
    end
    if (cor_seen != cor_expected || unc_seen != unc_expected) begin
      $display("N=%0d: sideband events cor %0d/%0d unc %0d/%0d", N_PORTS, cor_seen, cor_expected,
               unc_seen, unc_expected);
      errors++;
    end
    $display("N=%0d: %0d cells delivered, %0d discarded by reset, %0d corrected, %0d uncorrectable",
             N_PORTS, received, discarded, cor_seen, unc_seen);
    done = 1'b1;
  end

endmodule
