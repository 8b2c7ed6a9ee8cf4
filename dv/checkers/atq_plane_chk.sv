// ============================================================================
// atq_plane_chk.sv : plane conservation and link checks
// ============================================================================
`include "atq_defs.vh"

module atq_plane_chk #(
    parameter N_PORTS = 16,
    parameter STAGES  = $clog2(N_PORTS)
) (
    input logic                              clk,
    input logic                              rst,
    input logic [          `ATQ_PHASE_W-1:0] slot_phase,
    input logic                              slot_start,
    input logic [   STAGES*`ATQ_PHASE_W-1:0] stage_phase,
    input logic [                STAGES-1:0] stage_start,
    input logic [               N_PORTS-1:0] s_valid,
    input logic [N_PORTS*`ATQ_SB_CODE_W-1:0] s_sb,
    input logic [               N_PORTS-1:0] s_credit,
    input logic [               N_PORTS-1:0] m_valid,
    input logic [N_PORTS*`ATQ_SB_CODE_W-1:0] m_sb,
    input logic                              plane_empty,
    input logic [                       7:0] sb_cor_count,
    input logic [                       7:0] sb_unc_count,
    input logic [      STAGES*N_PORTS*2-1:0] tw_drop_valid
);

  localparam int ELEMENTS = N_PORTS / 2;
  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam int SB_W = `ATQ_SB_CODE_W;

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_phase
    a_stage_phase :
    assert property (@(posedge clk) disable iff (rst)
        stage_phase[stage*`ATQ_PHASE_W+:`ATQ_PHASE_W] == slot_phase &&
        stage_start[stage] == slot_start);
  end

  // --------------------------------------------------------------------------
  // Inlet and outlet links
  // --------------------------------------------------------------------------
  logic [        2:0] inlet_credit_reg                             [N_PORTS];

  wire  [N_PORTS-1:0] in_header = s_valid & {N_PORTS{slot_start}};
  wire  [N_PORTS-1:0] out_header = m_valid & {N_PORTS{slot_start}};

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int port = 0; port < N_PORTS; port++) inlet_credit_reg[port] <= 3'(DEPTH);
    end else begin
      for (int port = 0; port < N_PORTS; port++) begin
        inlet_credit_reg[port] <= inlet_credit_reg[port] - 3'(in_header[port]) + 3'(s_credit[port]);
      end
    end
  end

  for (genvar port = 0; port < N_PORTS; port++) begin : g_port
    a_inlet_valid_whole_slot :
    assert property (@(posedge clk) disable iff (rst) !slot_start |-> s_valid[port] == $past(
        s_valid[port]
    ));

    a_inlet_sb_held :
    assert property (@(posedge clk) disable iff (rst)
        s_valid[port] && !slot_start |-> s_sb[port*SB_W+:SB_W] == $past(
        s_sb[port*SB_W+:SB_W]
    ));

    a_outlet_valid_whole_slot :
    assert property (@(posedge clk) disable iff (rst) !slot_start |-> m_valid[port] == $past(
        m_valid[port]
    ));

    a_outlet_sb_held :
    assert property (@(posedge clk) disable iff (rst)
        m_valid[port] && !slot_start |-> m_sb[port*SB_W+:SB_W] == $past(
        m_sb[port*SB_W+:SB_W]
    ));

    a_inlet_sent_with_credit :
    assert property (@(posedge clk) disable iff (rst)
        in_header[port] |-> inlet_credit_reg[port] != 3'd0);

    a_inlet_credit_not_over :
    assert property (@(posedge clk) disable iff (rst) inlet_credit_reg[port] <= 3'(DEPTH));
  end

  // --------------------------------------------------------------------------
  // No cell lost or duplicated
  // --------------------------------------------------------------------------
  // A lag drop leaves its element at the end of a slot and is reported in
  // the next cycle, so a report still in flight counts as gone.
  logic [31:0] cells_in_reg;
  logic [31:0] cells_out_reg;
  wire  [31:0] drops_now = 32'($countones(tw_drop_valid));

  always_ff @(posedge clk) begin
    if (rst) begin
      cells_in_reg  <= '0;
      cells_out_reg <= '0;
    end else begin
      cells_in_reg  <= cells_in_reg + 32'($countones(in_header));
      cells_out_reg <= cells_out_reg + 32'($countones(out_header)) + drops_now;
    end
  end

  // Cells held in each element, counted as in its own checker. The names
  // resolve upward into the bound plane.
  logic [7:0] held[STAGES*ELEMENTS];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_held
    for (genvar element = 0; element < ELEMENTS; element++) begin : g_element_held
      assign held[stage*ELEMENTS+element] = 8'($countones(
          g_stage[stage].g_element[element].u_se.u_se_chk.q0_held
      )) + 8'($countones(
          g_stage[stage].g_element[element].u_se.u_se_chk.q1_held
      ));
    end
  end

  logic [31:0] occupancy;

  always_comb begin
    occupancy = '0;
    for (int index = 0; index < STAGES * ELEMENTS; index++) occupancy += 32'(held[index]);
  end

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst)
      cells_in_reg - cells_out_reg - drops_now == occupancy);

  a_empty_means_none_inside :
  assert property (@(posedge clk) disable iff (rst)
      plane_empty |-> occupancy == 32'd0 && s_valid == '0);

  a_sb_counts_bounded :
  assert property (@(posedge clk) disable iff (rst)
      32'(sb_cor_count) + 32'(sb_unc_count) <= 32'(N_PORTS * STAGES));

  logic header_reg;

  always_ff @(posedge clk) header_reg <= !rst && slot_start;

  a_sb_counts_after_header :
  assert property (@(posedge clk) disable iff (rst)
      !header_reg |-> sb_cor_count == 8'd0 && sb_unc_count == 8'd0);

endmodule

bind atq_plane atq_plane_chk #(
    .N_PORTS(N_PORTS)
) u_plane_chk (
    .clk          (clk),
    .rst          (rst),
    .slot_phase   (slot_phase),
    .slot_start   (slot_start),
    .stage_phase  (stage_phase),
    .stage_start  (stage_start),
    .s_valid      (s_valid),
    .s_sb         (s_sb),
    .s_credit     (s_credit),
    .m_valid      (m_valid),
    .m_sb         (m_sb),
    .plane_empty  (plane_empty),
    .sb_cor_count (sb_cor_count),
    .sb_unc_count (sb_unc_count),
    .tw_drop_valid(tw_drop_valid)
);
