// ============================================================================
// atq_pmon.v : outlet checks, plane error windows and quarantine
// ============================================================================
`include "atq_defs.vh"

module atq_pmon #(
    parameter N_PORTS = 16
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`ATQ_PHASE_W-1:0] slot_phase,
    input wire                    slot_start,
    input wire [ `ATQ_SLOT_W-1:0] slot_count,

    input wire [               N_PORTS-1:0] s_p0_valid,
    input wire [   N_PORTS*`ATQ_BEAT_W-1:0] s_p0_data,
    input wire [N_PORTS*`ATQ_SB_CODE_W-1:0] s_p0_sb,
    input wire [               N_PORTS-1:0] s_p1_valid,
    input wire [   N_PORTS*`ATQ_BEAT_W-1:0] s_p1_data,
    input wire [N_PORTS*`ATQ_SB_CODE_W-1:0] s_p1_sb,

    output wire [               2*N_PORTS-1:0] chk_valid,
    output wire [               2*N_PORTS-1:0] chk_crc_ok,
    output wire [               2*N_PORTS-1:0] chk_sb_ok,
    output wire [2*N_PORTS*`ATQ_SB_DATA_W-1:0] chk_sb_id,
    output wire [               2*N_PORTS-1:0] chk_sb_unc,

    input wire [`ATQ_PLANES-1:0] plane_empty,
    input wire [`ATQ_PLANES-1:0] cfg_plane_enable,
    input wire                   plane_ctrl_write,
    input wire [           15:0] cfg_pmon_window,
    input wire [            7:0] cfg_pmon_thresh,

    output wire [`ATQ_PLANES-1:0] planes_in_service,
    output wire [`ATQ_PLANES-1:0] plane_quarantined,
    output wire [`ATQ_PLANES-1:0] irq_plane_err,
    output wire [`ATQ_PLANES-1:0] irq_plane_drained,
    output wire [    N_PORTS-1:0] unid_fail,

    output wire [N_PORTS*`ATQ_EV_W-1:0] ev
);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam PLANES = `ATQ_PLANES;
  localparam LINKS = PLANES * N_PORTS;
  localparam FAIL_W = $clog2(N_PORTS + 1);
  localparam ERR_W = 8;
  localparam WINDOW_W = 16;

  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam LAST_PHASE = SLOT_CYCLES - 1;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;
  localparam [`ATQ_PHASE_W-1:0] LAST_CODE = SLOT_CYCLES - 1;
  localparam [ERR_W-1:0] ERR_MAX = {ERR_W{1'b1}};

  genvar link;
  genvar port;
  integer                          plane_index;
  integer                          port_index;

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  // The phase of the next cycle is decoded from the inputs into a copy for
  // the plane state and one per plane. Each outlet checker registers its own
  // copy from the copy of its plane, turned one phase on, so that every copy
  // equals slot_phase in every cycle.
  reg     [       SLOT_CYCLES-1:0] phase_ahead;
  reg     [       SLOT_CYCLES-1:0] phase_reg;
  reg     [PLANES*SLOT_CYCLES-1:0] plane_phase_reg;
  integer                          phase_index;

  always @* begin
    phase_ahead[0] = slot_phase == LAST_CODE;
    phase_ahead[1] = slot_start;
    for (phase_index = 2; phase_index < SLOT_CYCLES; phase_index = phase_index + 1) begin
      phase_ahead[phase_index] = slot_phase == phase_index[`ATQ_PHASE_W-1:0] - 1'b1;
    end
  end

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) begin
        phase_reg       <= PHASE_FIRST;
        plane_phase_reg <= {PLANES{PHASE_FIRST}};
      end else begin
        phase_reg       <= phase_ahead;
        plane_phase_reg <= {PLANES{phase_ahead}};
      end
    end

  wire                            phase_start = phase_reg[0];
  wire                            phase_last = phase_reg[LAST_PHASE];

  // --------------------------------------------------------------------------
  // Outlet checkers
  // --------------------------------------------------------------------------
  wire [               LINKS-1:0] link_valid = {s_p1_valid, s_p0_valid};
  wire [   LINKS*`ATQ_BEAT_W-1:0] link_data = {s_p1_data, s_p0_data};
  wire [LINKS*`ATQ_SB_CODE_W-1:0] link_sb = {s_p1_sb, s_p0_sb};

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      wire [SLOT_CYCLES-1:0] link_plane_phase = plane_phase_reg[(link/N_PORTS)*SLOT_CYCLES+:SLOT_CYCLES];

      atq_pmon_link u_link (
          .clk        (clk),
          .rst        (rst),
          .phase_ahead({link_plane_phase[SLOT_CYCLES-2:0], link_plane_phase[SLOT_CYCLES-1]}),
          .s_valid    (link_valid[link]),
          .s_data     (link_data[link*`ATQ_BEAT_W+:`ATQ_BEAT_W]),
          .s_sb       (link_sb[link*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W]),
          .chk_valid  (chk_valid[link]),
          .chk_crc_ok (chk_crc_ok[link]),
          .chk_sb_ok  (chk_sb_ok[link]),
          .chk_sb_id  (chk_sb_id[link*`ATQ_SB_DATA_W+:`ATQ_SB_DATA_W]),
          .chk_sb_unc (chk_sb_unc[link])
      );
    end
  endgenerate

  wire [        LINKS-1:0] link_fail = chk_valid & ~(chk_crc_ok & chk_sb_ok);
  wire [        LINKS-1:0] link_unid = chk_valid & ~chk_crc_ok & chk_sb_unc;

  // Slot count comes with the slot bus and is not needed here
  wire                     unused_slot_count = &{1'b0, slot_count};

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg  [PLANES*FAIL_W-1:0] fail_count_reg;
  reg  [PLANES*FAIL_W-1:0] fail_count_next;
  reg  [ PLANES*ERR_W-1:0] error_count_reg;
  reg  [ PLANES*ERR_W-1:0] error_count_next;
  reg  [       PLANES-1:0] reached_reg;
  reg  [       PLANES-1:0] reached_next;
  reg  [     WINDOW_W-1:0] window_slot_reg;
  reg  [     WINDOW_W-1:0] window_slot_next;
  reg  [       PLANES-1:0] quarantined_reg;
  reg  [       PLANES-1:0] quarantined_next;
  reg  [       PLANES-1:0] in_service_reg;
  reg  [       PLANES-1:0] in_service_next;
  reg                      readmit_pending_reg;
  reg  [       PLANES-1:0] irq_err_reg;
  reg  [       PLANES-1:0] drained_reg;
  reg  [       PLANES-1:0] drained_next;
  reg  [       PLANES-1:0] irq_drained_reg;
  reg  [       PLANES-1:0] irq_drained_next;

  // --------------------------------------------------------------------------
  // Failures per plane
  // --------------------------------------------------------------------------
  always @* begin
    fail_count_next = {(PLANES * FAIL_W) {1'b0}};
    for (plane_index = 0; plane_index < PLANES; plane_index = plane_index + 1) begin
      for (port_index = 0; port_index < N_PORTS; port_index = port_index + 1) begin
        fail_count_next[plane_index*FAIL_W+:FAIL_W] = fail_count_next[plane_index*FAIL_W+:FAIL_W]
            + {{(FAIL_W - 1) {1'b0}}, link_fail[plane_index*N_PORTS+port_index]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error windows
  // --------------------------------------------------------------------------
  // A window of zero slots behaves as one slot.
  wire                  window_end = ({1'b0, window_slot_reg} + 1'b1) >= {1'b0, cfg_pmon_window};
  wire                  window_roll = phase_start && window_end;
  wire [    PLANES-1:0] readmit = readmit_pending_reg ? cfg_plane_enable : {PLANES{1'b0}};
  reg  [    PLANES-1:0] crossing;
  reg  [ERR_W+FAIL_W:0] error_sum;

  always @* begin
    window_slot_next = window_slot_reg;
    if (phase_start) window_slot_next = window_end ? {WINDOW_W{1'b0}} : window_slot_reg + 1'b1;

    for (plane_index = 0; plane_index < PLANES; plane_index = plane_index + 1) begin
      crossing[plane_index] = (error_count_reg[plane_index*ERR_W+:ERR_W] >= cfg_pmon_thresh)
          && (error_count_reg[plane_index*ERR_W+:ERR_W] != {ERR_W{1'b0}})
          && !reached_reg[plane_index] && !readmit[plane_index];

      error_sum = {{(FAIL_W + 1) {1'b0}}, error_count_reg[plane_index*ERR_W+:ERR_W]}
          + {{(ERR_W + 1) {1'b0}}, fail_count_reg[plane_index*FAIL_W+:FAIL_W]};
      if (window_roll || readmit[plane_index]) begin
        error_count_next[plane_index*ERR_W+:ERR_W] = {
          {(ERR_W - FAIL_W) {1'b0}}, fail_count_reg[plane_index*FAIL_W+:FAIL_W]
        };
        reached_next[plane_index] = 1'b0;
      end else begin
        error_count_next[plane_index*ERR_W+:ERR_W] =
            (error_sum > {{(FAIL_W + 1) {1'b0}}, ERR_MAX}) ? ERR_MAX : error_sum[ERR_W-1:0];
        reached_next[plane_index] = reached_reg[plane_index] || crossing[plane_index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Quarantine and service
  // --------------------------------------------------------------------------
  // Plane 0 is decided first and plane 1 sees the result, so a crossing on
  // both planes in one cycle takes only plane 0 out of service.
  reg [PLANES-1:0] service_after_0;
  reg [PLANES-1:0] service_candidate;

  always @* begin
    quarantined_next = quarantined_reg & ~readmit;

    service_after_0  = cfg_plane_enable & ~quarantined_next;
    if (crossing[0] && service_after_0[1]) quarantined_next[0] = 1'b1;

    service_after_0 = cfg_plane_enable & ~quarantined_next;
    if (crossing[1] && service_after_0[0]) quarantined_next[1] = 1'b1;

    // A write that re-admits one plane and disables the other leaves the mask
    // at zero for the cycle before the re-admission lands. The current planes
    // are then kept for one more slot.
    service_candidate = cfg_plane_enable & ~quarantined_reg;
    in_service_next   = in_service_reg;
    if (phase_last && service_candidate != {PLANES{1'b0}}) begin
      in_service_next = service_candidate;
    end

    drained_next     = plane_empty & ~in_service_reg;
    irq_drained_next = drained_next & ~drained_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      fail_count_reg      <= {(PLANES * FAIL_W) {1'b0}};
      error_count_reg     <= {(PLANES * ERR_W) {1'b0}};
      reached_reg         <= {PLANES{1'b0}};
      window_slot_reg     <= {WINDOW_W{1'b0}};
      quarantined_reg     <= {PLANES{1'b0}};
      in_service_reg      <= {PLANES{1'b1}};
      readmit_pending_reg <= 1'b0;
      irq_err_reg         <= {PLANES{1'b0}};
      drained_reg         <= {PLANES{1'b0}};
      irq_drained_reg     <= {PLANES{1'b0}};
    end else begin
      fail_count_reg      <= fail_count_next;
      error_count_reg     <= error_count_next;
      reached_reg         <= reached_next;
      window_slot_reg     <= window_slot_next;
      quarantined_reg     <= quarantined_next;
      in_service_reg      <= in_service_next;
      readmit_pending_reg <= plane_ctrl_write;
      irq_err_reg         <= crossing;
      drained_reg         <= drained_next;
      irq_drained_reg     <= irq_drained_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign planes_in_service = in_service_reg;
  assign plane_quarantined = quarantined_reg;
  assign irq_plane_err     = irq_err_reg;
  assign irq_plane_drained = irq_drained_reg;

  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_event
      wire [`ATQ_EV_W-1:0] port_ev;

      assign port_ev = ({{(`ATQ_EV_W - 1) {1'b0}}, link_fail[port]} << `ATQ_EV_OUT_ERR_P0) |
                       ({{(`ATQ_EV_W - 1) {1'b0}}, link_fail[N_PORTS+port]} << `ATQ_EV_OUT_ERR_P1);
      assign ev[port*`ATQ_EV_W+:`ATQ_EV_W] = port_ev;
      assign unid_fail[port] = link_unid[port] | link_unid[N_PORTS+port];
    end
  endgenerate

endmodule
