// ============================================================================
// atq_formal_plane_chk.sv : plane outlet destination and occupancy
// ============================================================================
`include "atq_defs.vh"

module atq_formal_plane_chk #(
    parameter N_PORTS = 16
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 slot_start,
    input logic [                  N_PORTS-1:0] s_valid,
    input logic [                  N_PORTS-1:0] m_valid,
    input logic [      N_PORTS*`ATQ_BEAT_W-1:0] m_data,
    input logic [   N_PORTS*`ATQ_SB_CODE_W-1:0] m_sb,
    input logic [$clog2(N_PORTS)*N_PORTS*2-1:0] tw_drop_valid
);

  localparam int STAGES = $clog2(N_PORTS);
  localparam int ELEMENTS = N_PORTS / 2;
  localparam int DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam int SB_W = `ATQ_SB_CODE_W;
  localparam int BEAT_W = `ATQ_BEAT_W;

  wire [N_PORTS-1:0] in_header = s_valid & {N_PORTS{slot_start}};
  wire [N_PORTS-1:0] out_header = m_valid & {N_PORTS{slot_start}};

  // Only the header destination of each outlet is read
  wire               unused_data = &{1'b0, m_data};

  // --------------------------------------------------------------------------
  // Outlet destination
  // --------------------------------------------------------------------------
  // A cell with an uncorrectable sideband is steered by its header, so the
  // header destination is checked instead.
  for (genvar port = 0; port < N_PORTS; port++) begin : g_outlet
    logic [`ATQ_SB_DATA_W-1:0] sb_data;
    logic                      sb_unc;

    atq_secded_dec #(
        .DATA_W(`ATQ_SB_DATA_W)
    ) u_dec (
        .code         (m_sb[port*SB_W+:SB_W]),
        .data         (sb_data),
        .corrected    (),
        .uncorrectable(sb_unc)
    );

    wire [`ATQ_PORT_W-1:0] header_dest = m_data[port*BEAT_W+:`ATQ_PORT_W];
    wire [`ATQ_PORT_W-1:0] dest = sb_unc ? header_dest : sb_data[`ATQ_SB_DEST];
    wire                   unused_sb = &{1'b0, sb_data};

    a_outlet_destination :
    assert property (@(posedge clk) disable iff (rst) out_header[port] |-> int'(dest) == port)
    else $error("cell for egress %0d left on outlet %0d", dest, port);
  end

  // --------------------------------------------------------------------------
  // Occupancy and inlet space
  // --------------------------------------------------------------------------
  logic [31:0] inside_reg;

  always_ff @(posedge clk) begin
    if (rst) inside_reg <= '0;
    else
      inside_reg <= inside_reg + 32'($countones(
          in_header
      )) - 32'($countones(
          out_header
      )) - 32'($countones(
          tw_drop_valid
      ));
  end

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (rst)
      inside_reg <= 32'(2 * STAGES * ELEMENTS * DEPTH))
  else $error("plane holds %0d cells", inside_reg);

  // --------------------------------------------------------------------------
  // Cell count
  // --------------------------------------------------------------------------
  // Counted with the lag drops of the slot end, one cycle ahead of their
  // reports, and matched to the places held in every element.
  logic [STAGES*ELEMENTS-1:0][4:0] se_drops;
  logic [STAGES*ELEMENTS-1:0][4:0] se_held;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_count
    for (genvar element = 0; element < ELEMENTS; element++) begin : g_element_count
      wire [DEPTH-1:0] q0_held = g_stage[stage].g_element[element].u_se.u_queue0.valid_reg &
          ~(g_stage[stage].g_element[element].u_se.u_queue0.sending & {DEPTH{!slot_start}});
      wire [DEPTH-1:0] q1_held = g_stage[stage].g_element[element].u_se.u_queue1.valid_reg &
          ~(g_stage[stage].g_element[element].u_se.u_queue1.sending & {DEPTH{!slot_start}});

      assign se_drops[stage*ELEMENTS+element] = 5'($countones(
          g_stage[stage].g_element[element].u_se.lag_drop
      ));
      assign se_held[stage*ELEMENTS+element] = 5'($countones(q0_held)) + 5'($countones(q1_held));
    end
  end

  logic [31:0] counted_reg;
  logic [31:0] drops;
  logic [31:0] occupancy;

  always_comb begin
    drops     = '0;
    occupancy = '0;
    for (int se = 0; se < STAGES * ELEMENTS; se++) begin
      drops += 32'(se_drops[se]);
      occupancy += 32'(se_held[se]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) counted_reg <= '0;
    else
      counted_reg <= counted_reg + 32'($countones(in_header)) - 32'($countones(out_header)) - drops;
  end

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst) counted_reg == occupancy)
  else $error("plane counts %0d cells and holds %0d", counted_reg, occupancy);

  for (genvar element = 0; element < ELEMENTS; element++) begin : g_inlet
    a_inlet0_has_place :
    assert property (@(posedge clk) disable iff (rst)
        in_header[2*element] |-> g_stage[0].g_element[element].u_se.u_queue0.valid_reg != 4'hf)
    else $error("inlet %0d sent into a full queue", 2 * element);

    a_inlet1_has_place :
    assert property (@(posedge clk) disable iff (rst)
        in_header[2*element+1] |-> g_stage[0].g_element[element].u_se.u_queue1.valid_reg != 4'hf)
    else $error("inlet %0d sent into a full queue", 2 * element + 1);
  end

endmodule

bind atq_plane atq_formal_plane_chk #(
    .N_PORTS(N_PORTS)
) u_formal_plane_chk (
    .clk          (clk),
    .rst          (rst),
    .slot_start   (slot_start),
    .s_valid      (s_valid),
    .m_valid      (m_valid),
    .m_data       (m_data),
    .m_sb         (m_sb),
    .tw_drop_valid(tw_drop_valid)
);
