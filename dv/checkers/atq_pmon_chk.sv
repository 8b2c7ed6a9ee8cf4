// ============================================================================
// atq_pmon_chk.sv : outlet protocol and plane service checks
// ============================================================================
`include "atq_defs.vh"

module atq_pmon_chk #(
    parameter N_PORTS = 16
) (
    input logic                    clk,
    input logic                    rst,
    input logic [`ATQ_PHASE_W-1:0] slot_phase,
    input logic                    slot_start,

    input logic [  N_PORTS-1:0] s_p0_valid,
    input logic [  N_PORTS-1:0] s_p1_valid,
    input logic [2*N_PORTS-1:0] chk_valid,
    input logic [2*N_PORTS-1:0] chk_crc_ok,
    input logic [2*N_PORTS-1:0] chk_sb_unc,
    input logic [  N_PORTS-1:0] unid_fail,

    input logic [`ATQ_PLANES-1:0] cfg_plane_enable,
    input logic [`ATQ_PLANES-1:0] planes_in_service,
    input logic [`ATQ_PLANES-1:0] plane_quarantined,
    input logic [`ATQ_PLANES-1:0] irq_plane_err
);

  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  logic [2*N_PORTS-1:0] outlet_valid;

  assign outlet_valid = {s_p1_valid, s_p0_valid};

  // --------------------------------------------------------------------------
  // Outlet links and verdicts
  // --------------------------------------------------------------------------
  for (genvar link = 0; link < 2 * N_PORTS; link++) begin : g_link
    a_cell_starts_at_phase_0 :
    assert property (@(posedge clk) disable iff (rst)
        outlet_valid[link] && slot_phase != 0 |-> $past(
        outlet_valid[link]
    ));

    a_cell_is_five_beats :
    assert property (@(posedge clk) disable iff (rst)
        outlet_valid[link] && slot_start |-> ##1 outlet_valid[link] [*4]);

    a_verdict_after_last_beat :
    assert property (@(posedge clk) disable iff (rst) chk_valid[link] |-> slot_start && $past(
        outlet_valid[link]
    ));

    a_every_cell_judged :
    assert property (@(posedge clk) disable iff (rst)
        outlet_valid[link] && slot_phase == LAST_PHASE |=> chk_valid[link]);
  end

  // --------------------------------------------------------------------------
  // Cells of no identity
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < N_PORTS; port++) begin : g_unid
    a_unid_from_verdicts :
    assert property (@(posedge clk) disable iff (rst)
        unid_fail[port] == ((chk_valid[port] && !chk_crc_ok[port] && chk_sb_unc[port]) ||
                            (chk_valid[N_PORTS+port] && !chk_crc_ok[N_PORTS+port] &&
                             chk_sb_unc[N_PORTS+port])));

    a_unid_one_cycle :
    assert property (@(posedge clk) disable iff (rst)
        unid_fail[port] |-> slot_start ##1 !unid_fail[port]);
  end

  // --------------------------------------------------------------------------
  // Plane service
  // --------------------------------------------------------------------------
  a_service_never_empty :
  assert property (@(posedge clk) disable iff (rst) planes_in_service != '0);

  a_service_changes_at_slot_start :
  assert property (@(posedge clk) disable iff (rst) !$stable(planes_in_service) |-> slot_start);

  a_service_within_enable :
  assert property (@(posedge clk) disable iff (rst) slot_start && $changed(
      planes_in_service
  ) |-> (planes_in_service & ~$past(
      cfg_plane_enable
  )) == '0);

  a_one_plane_quarantined :
  assert property (@(posedge clk) disable iff (rst) !(&plane_quarantined));

  for (genvar plane = 0; plane < `ATQ_PLANES; plane++) begin : g_plane
    a_quarantine_with_interrupt :
    assert property (@(posedge clk) disable iff (rst) $rose(
        plane_quarantined[plane]
    ) |-> irq_plane_err[plane]);
  end

endmodule

bind atq_pmon atq_pmon_chk #(
    .N_PORTS(N_PORTS)
) u_atq_pmon_chk (
    .clk              (clk),
    .rst              (rst),
    .slot_phase       (slot_phase),
    .slot_start       (slot_start),
    .s_p0_valid       (s_p0_valid),
    .s_p1_valid       (s_p1_valid),
    .chk_valid        (chk_valid),
    .chk_crc_ok       (chk_crc_ok),
    .chk_sb_unc       (chk_sb_unc),
    .unid_fail        (unid_fail),
    .cfg_plane_enable (cfg_plane_enable),
    .planes_in_service(planes_in_service),
    .plane_quarantined(plane_quarantined),
    .irq_plane_err    (irq_plane_err)
);
