// ============================================================================
// atq_rsq_arrive.v : outlet staging and twin answer alignment
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_arrive #(
    parameter N_PORTS = 16,
    parameter FLOWS   = N_PORTS * `ATQ_CLASSES,
    parameter FLOW_W  = $clog2(FLOWS),
    parameter ID_W    = 10
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ATQ_PHASE_W-1:0] slot_phase,
    input  wire                    s_p0_valid,
    input  wire [ `ATQ_BEAT_W-1:0] s_p0_data,
    input  wire                    s_p1_valid,
    input  wire [ `ATQ_BEAT_W-1:0] s_p1_data,
    input  wire                    chk_p0_valid,
    input  wire                    chk_p0_crc_ok,
    input  wire                    chk_p0_sb_ok,
    input  wire [        ID_W-1:0] chk_p0_sb_id,
    input  wire                    chk_p0_sb_unc,
    input  wire                    chk_p1_valid,
    input  wire                    chk_p1_crc_ok,
    input  wire                    chk_p1_sb_ok,
    input  wire [        ID_W-1:0] chk_p1_sb_id,
    input  wire                    chk_p1_sb_unc,
    input  wire                    tw_p0_out_valid,
    input  wire                    tw_p0_out_elim,
    input  wire                    tw_p0_out_stale,
    input  wire                    tw_p0_out_sole,
    input  wire                    tw_p1_out_valid,
    input  wire                    tw_p1_out_elim,
    input  wire                    tw_p1_out_stale,
    input  wire                    tw_p1_out_sole,
    output wire                    staged,
    output wire [      FLOW_W-1:0] lookup_flow,
    output wire [       FLOWS-1:0] lookup_sel,
    output wire [  `ATQ_SEQ_W-1:0] lookup_seq,
    output wire                    hard_valid,
    output wire [      FLOW_W-1:0] hard_flow,
    output wire                    soft_valid,
    output wire [      FLOW_W-1:0] soft_flow,
    output wire                    arr_valid,
    output wire [ `ATQ_CELL_W-1:0] arr_cell,
    output wire                    arr_crc_ok,
    output wire                    arr_sb_ok,
    output wire [        ID_W-1:0] arr_sb_id,
    output wire                    arr_sb_unc,
    output wire                    arr_tw_valid,
    output wire                    arr_tw_elim,
    output wire                    arr_tw_stale,
    output wire                    arr_tw_sole
);

  localparam BEAT_W = `ATQ_BEAT_W;
  localparam CELL_W = `ATQ_CELL_W;
  localparam SRC_W = $clog2(N_PORTS);
  localparam SEQ_W = `ATQ_SEQ_W;
  localparam KEY_W = FLOW_W + SEQ_W;

  // ==========================================================================
  // Verdict stages
  // ==========================================================================
  // Plane 0 is handled with its twin answer in the cycle after its verdict.
  // Plane 1 waits one more cycle with its answer registered, so plane 0
  // always goes first.
  reg [CELL_W-1:0] cell0_reg;
  reg [CELL_W-1:0] cell1_reg;
  reg [BEAT_W-1:0] head0_reg;
  reg [BEAT_W-1:0] head1_reg;
  reg [BEAT_W-1:0] body1_reg;

  reg              v0_valid_reg;
  reg              v0_crc_ok_reg;
  reg              v0_sb_ok_reg;
  reg [  ID_W-1:0] v0_sb_id_reg;
  reg              v0_sb_unc_reg;
  reg              wait1_valid_reg;
  reg              wait1_crc_ok_reg;
  reg              wait1_sb_ok_reg;
  reg [  ID_W-1:0] wait1_sb_id_reg;
  reg              wait1_sb_unc_reg;
  reg              v1_valid_reg;
  reg              v1_crc_ok_reg;
  reg              v1_sb_ok_reg;
  reg [  ID_W-1:0] v1_sb_id_reg;
  reg              v1_sb_unc_reg;
  reg              v1_tw_valid_reg;
  reg              v1_tw_elim_reg;
  reg              v1_tw_stale_reg;
  reg              v1_tw_sole_reg;

  always @(posedge clk) begin
    if (rst) begin
      v0_valid_reg    <= 1'b0;
      wait1_valid_reg <= 1'b0;
      v1_valid_reg    <= 1'b0;
      v1_tw_valid_reg <= 1'b0;
    end else begin
      v0_valid_reg    <= chk_p0_valid;
      wait1_valid_reg <= chk_p1_valid;
      v1_valid_reg    <= wait1_valid_reg;
      v1_tw_valid_reg <= tw_p1_out_valid;
    end
  end

  always @(posedge clk) begin
    v0_crc_ok_reg    <= chk_p0_crc_ok;
    v0_sb_ok_reg     <= chk_p0_sb_ok;
    v0_sb_id_reg     <= chk_p0_sb_id;
    v0_sb_unc_reg    <= chk_p0_sb_unc;
    wait1_crc_ok_reg <= chk_p1_crc_ok;
    wait1_sb_ok_reg  <= chk_p1_sb_ok;
    wait1_sb_id_reg  <= chk_p1_sb_id;
    wait1_sb_unc_reg <= chk_p1_sb_unc;
    v1_crc_ok_reg    <= wait1_crc_ok_reg;
    v1_sb_ok_reg     <= wait1_sb_ok_reg;
    v1_sb_id_reg     <= wait1_sb_id_reg;
    v1_sb_unc_reg    <= wait1_sb_unc_reg;
    v1_tw_elim_reg   <= tw_p1_out_elim;
    v1_tw_stale_reg  <= tw_p1_out_stale;
    v1_tw_sole_reg   <= tw_p1_out_sole;
    if (wait1_valid_reg) begin
      body1_reg <= cell1_reg[2*BEAT_W-1:BEAT_W];
    end
  end

  // ==========================================================================
  // Outlet cell registers
  // ==========================================================================
  // The next header overwrites beat 0 at the end of the verdict cycle, and
  // beat k at the end of phase k. Plane 0 is handled at phase 1 with a copy
  // of its header, plane 1 at phase 2 with copies of beats 0 and 1.

  // The beat of each phase is decoded a cycle early and registered, because
  // each decoded line enables a whole beat of both planes.
  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  wire [`ATQ_PHASE_W-1:0]    phase_next = (slot_phase == LAST_PHASE) ? {`ATQ_PHASE_W{1'b0}}
                                                                      : slot_phase + 1'b1;
  reg [`ATQ_CELL_BEATS-1:0] beat_sel_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_sel_reg <= {{(`ATQ_CELL_BEATS - 1) {1'b0}}, 1'b1};
    end else begin
      beat_sel_reg <= {{(`ATQ_CELL_BEATS - 1) {1'b0}}, 1'b1} << phase_next;
    end
  end

  genvar beat;
  generate
    for (beat = 0; beat < `ATQ_CELL_BEATS; beat = beat + 1) begin : g_beat
      always @(posedge clk) begin
        if (s_p0_valid && beat_sel_reg[beat]) begin
          cell0_reg[beat*BEAT_W+:BEAT_W] <= s_p0_data;
        end
        if (s_p1_valid && beat_sel_reg[beat]) begin
          cell1_reg[beat*BEAT_W+:BEAT_W] <= s_p1_data;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (chk_p0_valid) begin
      head0_reg <= cell0_reg[BEAT_W-1:0];
    end
    if (chk_p1_valid) begin
      head1_reg <= cell1_reg[BEAT_W-1:0];
    end
  end

  // ==========================================================================
  // Lookup key
  // ==========================================================================
  // The flow state of a cell is read in the cycle after its verdict:
  // phase 0 for plane 0 and phase 1 for plane 1.

  // The upper source bit is unused in the 8-port build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ATQ_PORT_W-1:0] src0 = cell0_reg[`ATQ_HDR_SRC];
  wire [`ATQ_PORT_W-1:0] src1 = cell1_reg[`ATQ_HDR_SRC];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [     FLOW_W-1:0] flow0 = {src0[SRC_W-1:0], cell0_reg[`ATQ_HDR_CLASS]};
  wire [     FLOW_W-1:0] flow1 = {src1[SRC_W-1:0], cell1_reg[`ATQ_HDR_CLASS]};
  reg  [      KEY_W-1:0] lookup_reg;

  // The flow is also kept one-hot, so that its row is read without a flow
  // index driving every table
  reg  [      FLOWS-1:0] lookup_sel_reg;
  wire [      FLOWS-1:0] flow0_sel = {{(FLOWS - 1) {1'b0}}, 1'b1} << flow0;
  wire [      FLOWS-1:0] flow1_sel = {{(FLOWS - 1) {1'b0}}, 1'b1} << flow1;

  always @(posedge clk) begin
    if (rst) begin
      lookup_reg     <= {KEY_W{1'b0}};
      lookup_sel_reg <= {{(FLOWS - 1) {1'b0}}, 1'b1};
    end else if (slot_phase == 3'd4) begin
      lookup_reg     <= {flow0, cell0_reg[`ATQ_HDR_SEQ]};
      lookup_sel_reg <= flow0_sel;
    end else if (slot_phase == 3'd0) begin
      lookup_reg     <= {flow1, cell1_reg[`ATQ_HDR_SEQ]};
      lookup_sel_reg <= flow1_sel;
    end
  end

  assign lookup_flow = lookup_reg[KEY_W-1:SEQ_W];
  assign lookup_seq  = lookup_reg[SEQ_W-1:0];
  assign lookup_sel  = lookup_sel_reg;

  // ==========================================================================
  // Release blocks
  // ==========================================================================
  // The flows that the release step must leave alone in the next cycle are
  // registered one cycle ahead of the pick. A hard block covers the cycle in
  // which a cell is handled, a soft block the lookup cycle before it.
  reg              hard_valid_reg;
  reg [FLOW_W-1:0] hard_flow_reg;
  reg              soft_valid_reg;
  reg [FLOW_W-1:0] soft_flow_reg;

  always @(posedge clk) begin
    if (rst) begin
      hard_valid_reg <= 1'b0;
      hard_flow_reg  <= {FLOW_W{1'b0}};
      soft_valid_reg <= 1'b0;
      soft_flow_reg  <= {FLOW_W{1'b0}};
    end else begin
      hard_valid_reg <= 1'b0;
      soft_valid_reg <= 1'b0;
      case (slot_phase)
        3'd3: begin
          soft_valid_reg <= s_p0_valid;
          soft_flow_reg  <= flow0;
        end
        3'd4: begin
          hard_valid_reg <= s_p0_valid;
          hard_flow_reg  <= flow0;
          soft_valid_reg <= s_p1_valid;
          soft_flow_reg  <= flow1;
        end
        3'd0: begin
          hard_valid_reg <= chk_p1_valid;
          hard_flow_reg  <= flow1;
        end
        default: begin
        end
      endcase
    end
  end

  assign hard_valid = hard_valid_reg;
  assign hard_flow  = hard_flow_reg;
  assign soft_valid = soft_valid_reg;
  assign soft_flow  = soft_flow_reg;

  // ==========================================================================
  // Arrival of this cycle
  // ==========================================================================
  // The two planes never meet here, because plane 0 arrives at phase 1 and
  // plane 1 at phase 2.
  wire arr_plane1 = !v0_valid_reg;

  assign staged = chk_p0_valid || chk_p1_valid || v0_valid_reg || wait1_valid_reg || v1_valid_reg;
  assign arr_valid = v0_valid_reg || v1_valid_reg;

  assign arr_cell     = arr_plane1 ? {cell1_reg[CELL_W-1:2*BEAT_W], body1_reg, head1_reg}
                                   : {cell0_reg[CELL_W-1:BEAT_W], head0_reg};
  assign arr_crc_ok = arr_plane1 ? v1_crc_ok_reg : v0_crc_ok_reg;
  assign arr_sb_ok = arr_plane1 ? v1_sb_ok_reg : v0_sb_ok_reg;
  assign arr_sb_id = arr_plane1 ? v1_sb_id_reg : v0_sb_id_reg;
  assign arr_sb_unc = arr_plane1 ? v1_sb_unc_reg : v0_sb_unc_reg;
  assign arr_tw_valid = arr_plane1 ? v1_tw_valid_reg : tw_p0_out_valid;
  assign arr_tw_elim = arr_plane1 ? v1_tw_elim_reg : tw_p0_out_elim;
  assign arr_tw_stale = arr_plane1 ? v1_tw_stale_reg : tw_p0_out_stale;
  assign arr_tw_sole = arr_plane1 ? v1_tw_sole_reg : tw_p0_out_sole;

endmodule
