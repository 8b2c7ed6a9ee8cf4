// ============================================================================
// atq_se_chk.sv : switch-element link, credit and wait checks
// ============================================================================
`include "atq_defs.vh"

module atq_se_chk #(
    parameter LAST         = 0,
    parameter PHASE_COPIES = 11
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [                 `ATQ_PHASE_W-1:0] slot_phase,
    input logic                                     slot_start,
    input logic                                     s0_valid,
    input logic [               `ATQ_SB_CODE_W-1:0] s0_sb,
    input logic                                     s0_credit,
    input logic                                     s1_valid,
    input logic [               `ATQ_SB_CODE_W-1:0] s1_sb,
    input logic                                     s1_credit,
    input logic                                     m0_valid,
    input logic [               `ATQ_SB_CODE_W-1:0] m0_sb,
    input logic                                     m0_credit,
    input logic                                     m1_valid,
    input logic [               `ATQ_SB_CODE_W-1:0] m1_sb,
    input logic                                     m1_credit,
    input logic [                              3:0] offer_valid,
    input logic                                     empty,
    // internal state
    input logic [                              3:0] q0_place_valid,
    input logic [                              3:0] q1_place_valid,
    input logic [                              3:0] q0_sending,
    input logic [                              3:0] q1_sending,
    input logic [                              1:0] q0_send,
    input logic [                              1:0] q1_send,
    input logic [                              1:0] has_space,
    input logic [                              3:0] offer_paired,
    input logic [                              3:0] lag_drop,
    input logic [                              1:0] move_valid,
    input logic [                              3:0] drop_valid,
    input logic [                              3:0] q0_drop_place,
    input logic [                              3:0] q1_drop_place,
    input logic [PHASE_COPIES*`ATQ_SLOT_CYCLES-1:0] phase_copies,
    input logic [                             15:0] read_select,
    input logic [                              7:0] send_place
);

  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam logic [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  wire slot_end = slot_phase == LAST_PHASE;

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  for (genvar copy = 0; copy < PHASE_COPIES; copy++) begin : g_phase_copy
    a_phase_copy :
    assert property (@(posedge clk) disable iff (rst)
        phase_copies[copy*`ATQ_SLOT_CYCLES+:`ATQ_SLOT_CYCLES] == `ATQ_SLOT_CYCLES'(1 << slot_phase));
  end

  // The read select of each queue output follows its send place
  for (genvar read = 0; read < 4; read++) begin : g_read_select
    a_read_select :
    assert property (@(posedge clk) disable iff (rst)
        read_select[read*4+:4] == 4'(1 << send_place[read*2+:2]));
  end

  // --------------------------------------------------------------------------
  // Link protocol
  // --------------------------------------------------------------------------
  wire [3:0]                     link_valid = {m1_valid, m0_valid, s1_valid, s0_valid};
  wire [3:0][`ATQ_SB_CODE_W-1:0] link_sb = {m1_sb, m0_sb, s1_sb, s0_sb};

  for (genvar link = 0; link < 4; link++) begin : g_link
    a_valid_whole_slot :
    assert property (@(posedge clk) disable iff (rst) !slot_start |-> link_valid[link] == $past(
        link_valid[link]
    ));

    a_sb_held :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[link] && !slot_start |-> link_sb[link] == $past(
        link_sb[link]
    ));
  end

  // --------------------------------------------------------------------------
  // Credit accounting
  // --------------------------------------------------------------------------
  // Sender counters are rebuilt from the link: the upstream one for each
  // input and this element's own one for each output.
  logic [2:0] upstream_reg                                        [2];
  logic [2:0] downstream_reg                                      [2];

  wire  [1:0] in_header = {s1_valid, s0_valid} & {2{slot_start}};
  wire  [1:0] out_header = {m1_valid, m0_valid} & {2{slot_start}};
  wire  [1:0] in_credit = {s1_credit, s0_credit};
  wire  [1:0] out_credit = {m1_credit, m0_credit};

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int side = 0; side < 2; side++) begin
        upstream_reg[side]   <= 3'(DEPTH);
        downstream_reg[side] <= 3'(DEPTH);
      end
    end else begin
      for (int side = 0; side < 2; side++) begin
        upstream_reg[side]   <= upstream_reg[side] - 3'(in_header[side]) + 3'(in_credit[side]);
        downstream_reg[side] <= downstream_reg[side] - 3'(out_header[side]) + 3'(out_credit[side]);
      end
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_credit
    a_input_queue_not_over :
    assert property (@(posedge clk) disable iff (rst)
        in_header[side] |-> upstream_reg[side] != 3'd0);

    a_input_credit_not_over :
    assert property (@(posedge clk) disable iff (rst) upstream_reg[side] <= 3'(DEPTH));

    if (LAST == 0) begin : g_inner
      a_send_with_credit :
      assert property (@(posedge clk) disable iff (rst)
          out_header[side] |-> downstream_reg[side] != 3'd0);

      a_output_credit_not_over :
      assert property (@(posedge clk) disable iff (rst) downstream_reg[side] <= 3'(DEPTH));
    end
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  // A cell counts from the cycle after its header enters until the cycle
  // after its header leaves.
  // A lag drop leaves at the end of its slot.
  logic [15:0] cells_in_reg;
  logic [15:0] cells_out_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      cells_in_reg  <= '0;
      cells_out_reg <= '0;
    end else begin
      cells_in_reg  <= cells_in_reg + 16'($countones(in_header));
      cells_out_reg <= cells_out_reg + 16'($countones(out_header)) + 16'($countones(lag_drop));
    end
  end

  wire [ 3:0] q0_held = q0_place_valid & ~(q0_sending &{4{!slot_start}});
  wire [ 3:0] q1_held = q1_place_valid & ~(q1_sending &{4{!slot_start}});
  wire [15:0] occupancy = 16'($countones(q0_held)) + 16'($countones(q1_held));

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) cells_in_reg - cells_out_reg == occupancy);

  a_queue_depth :
  assert property (@(posedge clk) disable iff (rst) $countones(
      q0_place_valid
  ) <= DEPTH && $countones(
      q1_place_valid
  ) <= DEPTH);

  a_empty :
  assert property (@(posedge clk) disable iff (rst)
      empty == (q0_place_valid == 4'd0 && q1_place_valid == 4'd0 && !s0_valid && !s1_valid));

  // --------------------------------------------------------------------------
  // Decisions
  // --------------------------------------------------------------------------
  wire [3:0] taken = {q1_send[1], q1_send[0], q0_send[1], q0_send[0]};

  for (genvar offer = 0; offer < 4; offer++) begin : g_offer
    a_taken_was_offered :
    assert property (@(posedge clk) disable iff (rst) taken[offer] |-> offer_valid[offer]);

    a_taken_with_space :
    assert property (@(posedge clk) disable iff (rst) taken[offer] |-> has_space[offer%2]);
  end

  a_one_queue_per_output :
  assert property (@(posedge clk) disable iff (rst)
      !(q0_send[0] && q1_send[0]) && !(q0_send[1] && q1_send[1]));

  a_send_at_slot_end :
  assert property (@(posedge clk) disable iff (rst)
      (q0_send != 2'b00 || q1_send != 2'b00) |-> slot_end);

  // --------------------------------------------------------------------------
  // Lag drops and twin reports
  // --------------------------------------------------------------------------
  for (genvar offer = 0; offer < 4; offer++) begin : g_lag
    a_drop_is_paired_offer :
    assert property (@(posedge clk) disable iff (rst)
        lag_drop[offer] |-> offer_valid[offer] && offer_paired[offer] && slot_end);

    a_dropped_not_sent :
    assert property (@(posedge clk) disable iff (rst) lag_drop[offer] |-> !taken[offer]);

    a_drop_reported :
    assert property (@(posedge clk) disable iff (rst) lag_drop[offer] |=> drop_valid[offer]);

    a_drop_report_at_phase0 :
    assert property (@(posedge clk) disable iff (rst) drop_valid[offer] |-> slot_start);
  end

  // A lag-dropped cell frees exactly one place of its own queue
  a_drop_frees_one_place0 :
  assert property (@(posedge clk) disable iff (rst) $countones(
      q0_drop_place
  ) == $countones(
      lag_drop[1:0]
  ) && (q0_drop_place & q0_sending & {4{slot_end}}) == 4'd0 &&
      (q0_drop_place & ~q0_place_valid) == 4'd0);

  a_drop_frees_one_place1 :
  assert property (@(posedge clk) disable iff (rst) $countones(
      q1_drop_place
  ) == $countones(
      lag_drop[3:2]
  ) && (q1_drop_place & q1_sending & {4{slot_end}}) == 4'd0 &&
      (q1_drop_place & ~q1_place_valid) == 4'd0);

  a_drop_place_freed0 :
  assert property (@(posedge clk) disable iff (rst)
      q0_drop_place != 4'd0 |=> (q0_place_valid & $past(
      q0_drop_place
  )) == 4'd0);

  a_drop_place_freed1 :
  assert property (@(posedge clk) disable iff (rst)
      q1_drop_place != 4'd0 |=> (q1_place_valid & $past(
      q1_drop_place
  )) == 4'd0);

  for (genvar out = 0; out < 2; out++) begin : g_move
    a_move_at_phase0 :
    assert property (@(posedge clk) disable iff (rst) move_valid[out] |-> slot_start);

    a_move_with_departure :
    assert property (@(posedge clk) disable iff (rst)
        move_valid[out] |-> out_header[out] && LAST == 0);
  end

endmodule

bind atq_se atq_se_chk #(
    .LAST(LAST)
) u_se_chk (
    .clk(clk),
    .rst(rst),
    .slot_phase(slot_phase),
    .slot_start(slot_start),
    .s0_valid(s0_valid),
    .s0_sb(s0_sb),
    .s0_credit(s0_credit),
    .s1_valid(s1_valid),
    .s1_sb(s1_sb),
    .s1_credit(s1_credit),
    .m0_valid(m0_valid),
    .m0_sb(m0_sb),
    .m0_credit(m0_credit),
    .m1_valid(m1_valid),
    .m1_sb(m1_sb),
    .m1_credit(m1_credit),
    .offer_valid(offer_valid),
    .empty(empty),
    .q0_place_valid(u_queue0.valid_reg),
    .q1_place_valid(u_queue1.valid_reg),
    .q0_sending(u_queue0.sending),
    .q1_sending(u_queue1.sending),
    .q0_send(queue_send[0]),
    .q1_send(queue_send[1]),
    .has_space(has_space),
    .offer_paired(tw_offer_paired),
    .lag_drop(lag_drop),
    .move_valid(tw_move_valid),
    .drop_valid(tw_drop_valid),
    .q0_drop_place(u_queue0.drop_place),
    .q1_drop_place(u_queue1.drop_place),
    .phase_copies({
      u_queue1.read_phase_reg,
      u_queue1.phase_reg,
      u_queue0.read_phase_reg,
      u_queue0.phase_reg,
      phase_reg
    }),
    .read_select({u_queue1.read_select_reg, u_queue0.read_select_reg}),
    .send_place({u_queue1.send_place_reg, u_queue0.send_place_reg})
);
