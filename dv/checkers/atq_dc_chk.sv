// ============================================================================
// atq_dc_chk.sv : send path protocol and credit checks
// ============================================================================
`include "atq_defs.vh"

module atq_dc_chk #(
    parameter N_PORTS      = 16,
    parameter BUFFER_CELLS = 8,
    parameter COUNT_W      = 4,
    parameter CREDIT_W     = 3
) (
    input logic                          clk,
    input logic                          rst,
    input logic [    `ATQ_PHASE_W-1:0]   slot_phase,
    input logic                          slot_start,

    input logic                          sched_valid,
    input logic                          sched_pop,
    input logic                          fetch_valid,
    input logic [     `ATQ_PORT_W-1:0]   fetch_egress,
    input logic                          cell_valid,

    input logic                          m_p0_valid,
    input logic [  `ATQ_SB_CODE_W-1:0]   m_p0_sb,
    input logic                          m_p0_credit,
    input logic                          m_p1_valid,
    input logic [  `ATQ_SB_CODE_W-1:0]   m_p1_sb,
    input logic                          m_p1_credit,
    input logic [     `ATQ_PLANES-1:0]   planes_in_service,

    input logic [    BUFFER_CELLS-1:0]   used_reg,
    input logic [    BUFFER_CELLS-1:0]   filled_reg,
    input logic [         COUNT_W-1:0]   used_count_reg,
    input logic [`ATQ_PLANES*CREDIT_W-1:0] credit_reg
);

  localparam                    CREDIT_MAX = `ATQ_SE_QUEUE_DEPTH;

  logic [`ATQ_PLANES-1:0]    link_valid;
  logic [`ATQ_PLANES-1:0]    link_credit;

  assign link_valid  = {m_p1_valid, m_p0_valid};
  assign link_credit = {m_p1_credit, m_p0_credit};

  // --------------------------------------------------------------------------
  // Inlet links
  // --------------------------------------------------------------------------
  for (genvar plane = 0; plane < `ATQ_PLANES; plane++) begin : g_plane
    wire [      CREDIT_W-1:0] credit = credit_reg[plane*CREDIT_W+:CREDIT_W];

    a_cell_starts_at_phase_0 :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_phase != 0 |-> $past(link_valid[plane]));

    a_cell_is_five_beats :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_start |-> ##1 link_valid[plane] [*4]);

    a_credit_in_range :
    assert property (@(posedge clk) disable iff (rst)
        credit <= CREDIT_MAX);

    a_send_with_credit :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_start |-> credit != 0);

    a_send_in_service :
    assert property (@(posedge clk) disable iff (rst)
        link_valid[plane] && slot_start |-> planes_in_service[plane]);

    a_credit_no_overflow :
    assert property (@(posedge clk) disable iff (rst)
        link_credit[plane] && !(link_valid[plane] && slot_start) |-> credit < CREDIT_MAX);
  end

  a_p0_sideband_held :
  assert property (@(posedge clk) disable iff (rst)
      m_p0_valid && slot_phase != 0 |-> $stable(m_p0_sb));

  a_p1_sideband_held :
  assert property (@(posedge clk) disable iff (rst)
      m_p1_valid && slot_phase != 0 |-> $stable(m_p1_sb));

  // --------------------------------------------------------------------------
  // Schedule and fetch handshakes
  // --------------------------------------------------------------------------
  a_pop_when_offered :
  assert property (@(posedge clk) disable iff (rst)
      sched_pop |-> sched_valid);

  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid |=> !fetch_valid);

  a_fetch_egress_in_range :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid |-> int'(fetch_egress) < N_PORTS);

  a_answer_follows_fetch :
  assert property (@(posedge clk) disable iff (rst)
      fetch_valid |-> ##4 cell_valid);

  a_no_unrequested_answer :
  assert property (@(posedge clk) disable iff (rst)
      cell_valid |-> $past(fetch_valid, 4));

  // --------------------------------------------------------------------------
  // Cell buffer
  // --------------------------------------------------------------------------
  a_buffer_count :
  assert property (@(posedge clk) disable iff (rst)
      used_count_reg == $countones(used_reg));

  a_filled_is_used :
  assert property (@(posedge clk) disable iff (rst)
      (filled_reg & ~used_reg) == '0);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (rst)
      used_count_reg <= BUFFER_CELLS);

endmodule

bind atq_dc atq_dc_chk #(
    .N_PORTS     (N_PORTS),
    .BUFFER_CELLS(BUFFER_CELLS),
    .COUNT_W     (COUNT_W),
    .CREDIT_W    (CREDIT_W)
) u_atq_dc_chk (
    .clk              (clk),
    .rst              (rst),
    .slot_phase       (slot_phase),
    .slot_start       (slot_start),
    .sched_valid      (sched_valid),
    .sched_pop        (sched_pop),
    .fetch_valid      (fetch_valid),
    .fetch_egress     (fetch_voq[`ATQ_PORT_W-1:0]),
    .cell_valid       (cell_valid),
    .m_p0_valid       (m_p0_valid),
    .m_p0_sb          (m_p0_sb),
    .m_p0_credit      (m_p0_credit),
    .m_p1_valid       (m_p1_valid),
    .m_p1_sb          (m_p1_sb),
    .m_p1_credit      (m_p1_credit),
    .planes_in_service(planes_in_service),
    .used_reg         (used_reg),
    .filled_reg       (filled_reg),
    .used_count_reg   (used_count_reg),
    .credit_reg       (credit_reg)
);
