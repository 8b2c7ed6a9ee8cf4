// ============================================================================
// atq_dc_link.v : plane inlet credits and link beats
// ============================================================================
`include "atq_defs.vh"

module atq_dc_link #(
    parameter BIT_W = 9
) (
    input wire                        clk,
    input wire                        rst,
    input wire [`ATQ_SLOT_CYCLES-1:0] phase_ahead,
    input wire [     `ATQ_PLANES-1:0] planes_in_service,

    // Inlet credits and the plane choice they give
    input  wire                   m_p0_credit,
    input  wire                   m_p1_credit,
    output wire [`ATQ_PLANES-1:0] plane_open,
    output wire                   first_plane,

    // Plan of this slot
    input  wire [               `ATQ_PLANES-1:0] plan_valid,
    input  wire [               `ATQ_PLANES-1:0] plan_behind,
    input  wire [               `ATQ_PLANES-1:0] plan_inject,
    input  wire [                     BIT_W-1:0] inject_bit,
    input  wire [`ATQ_PLANES*`ATQ_PAYLOAD_W-1:0] plan_payload,
    output wire [               `ATQ_PLANES-1:0] commit,

    // Headers of the next slot, loaded at the last phase
    input wire                      head_plane,
    input wire [   `ATQ_BEAT_W-1:0] head_header,
    input wire [`ATQ_SB_CODE_W-1:0] head_sb,
    input wire [   `ATQ_BEAT_W-1:0] behind_header,
    input wire [`ATQ_SB_CODE_W-1:0] behind_sb,

    output wire                      m_p0_valid,
    output wire [   `ATQ_BEAT_W-1:0] m_p0_data,
    output wire [`ATQ_SB_CODE_W-1:0] m_p0_sb,
    output wire                      m_p1_valid,
    output wire [   `ATQ_BEAT_W-1:0] m_p1_data,
    output wire [`ATQ_SB_CODE_W-1:0] m_p1_sb,
    output wire                      inj_done
);

  localparam PLANES = `ATQ_PLANES;
  localparam CREDIT_W = $clog2(`ATQ_SE_QUEUE_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_INIT = `ATQ_SE_QUEUE_DEPTH;
  localparam BEATS = `ATQ_PAYLOAD_BEATS;
  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam LAST_PHASE = SLOT_CYCLES - 1;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;

  genvar plane;

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  // The beat select of each plane loads every bit of the beat, so each plane
  // has its own copy of the phase next to the one for the link control.
  reg [       SLOT_CYCLES-1:0] phase_reg;
  reg [PLANES*SLOT_CYCLES-1:0] beat_phase_reg;

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) begin
        phase_reg      <= PHASE_FIRST;
        beat_phase_reg <= {PLANES{PHASE_FIRST}};
      end else begin
        phase_reg      <= phase_ahead;
        beat_phase_reg <= {PLANES{phase_ahead}};
      end
    end

  reg  [      PLANES*CREDIT_W-1:0] credit_reg;
  reg  [      PLANES*CREDIT_W-1:0] credit_next;
  reg  [               PLANES-1:0] sending_reg;
  reg                              inj_done_reg;
  reg  [   PLANES*`ATQ_BEAT_W-1:0] tx_data_reg;
  reg  [   PLANES*`ATQ_BEAT_W-1:0] tx_data_next;
  reg  [PLANES*`ATQ_SB_CODE_W-1:0] tx_sb_reg;
  reg  [PLANES*`ATQ_SB_CODE_W-1:0] tx_sb_next;

  // --------------------------------------------------------------------------
  // Plane choice
  // --------------------------------------------------------------------------
  // A plane with more credits has fewer cells in its first-stage queue.
  wire [             CREDIT_W-1:0] credit_p0 = credit_reg[0+:CREDIT_W];
  wire [             CREDIT_W-1:0] credit_p1 = credit_reg[CREDIT_W+:CREDIT_W];

  assign plane_open[0] = planes_in_service[0] && (credit_p0 != {CREDIT_W{1'b0}});
  assign plane_open[1] = planes_in_service[1] && (credit_p1 != {CREDIT_W{1'b0}});
  assign first_plane   = plane_open[1] && (!plane_open[0] || credit_p1 > credit_p0);

  // --------------------------------------------------------------------------
  // Send commit
  // --------------------------------------------------------------------------
  // The plan is made at the last phase with the service mask of that slot.
  // A plane that leaves service at the boundary cancels its cell, and a
  // cancelled head cancels the cell behind it so that the buffer frees in
  // order.
  wire [PLANES-1:0] plan_live = plan_valid & planes_in_service;
  wire              head_live = |(plan_live & ~plan_behind);
  wire [PLANES-1:0] plane_go = plan_live & (~plan_behind | {PLANES{head_live}});
  wire [PLANES-1:0] link_valid = phase_reg[0] ? plane_go : sending_reg;

  assign commit = phase_reg[0] ? plane_go : {PLANES{1'b0}};

  // --------------------------------------------------------------------------
  // Link beats
  // --------------------------------------------------------------------------
  // The header is loaded at the last phase of the previous slot, and payload
  // beat k is loaded at phase k-1. The injected bit flips on the wire only.
  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_beat
      wire [`ATQ_PAYLOAD_W-1:0] payload = plan_payload[plane*`ATQ_PAYLOAD_W+:`ATQ_PAYLOAD_W];
      wire [   SLOT_CYCLES-1:0] beat_phase = beat_phase_reg[plane*SLOT_CYCLES+:SLOT_CYCLES];
      reg  [   `ATQ_BEAT_W-1:0] payload_beat;
      reg                       inject_beat;

      always @* begin : select
        integer beat;
        payload_beat = {`ATQ_BEAT_W{1'b0}};
        inject_beat  = 1'b0;
        for (beat = 0; beat < BEATS; beat = beat + 1) begin
          payload_beat = payload_beat |
              ({`ATQ_BEAT_W{beat_phase[beat]}} & payload[beat*`ATQ_BEAT_W+:`ATQ_BEAT_W]);
          inject_beat = inject_beat || (beat_phase[beat] && (inject_bit[BIT_W-1:BIT_W-2] == beat[1:0]));
        end
        inject_beat = inject_beat && plan_inject[plane];
      end

      wire [`ATQ_BEAT_W-1:0] inject_mask = {{(`ATQ_BEAT_W - 1) {1'b0}}, inject_beat} << inject_bit[BIT_W-3:0];
      wire header_plane = (plane == 0) ? (head_plane == 1'b0) : (head_plane == 1'b1);

      always @* begin
        tx_data_next[plane*`ATQ_BEAT_W+:`ATQ_BEAT_W] = payload_beat ^ inject_mask;
        tx_sb_next[plane*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W] = tx_sb_reg[plane*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W];
        if (beat_phase[LAST_PHASE]) begin
          tx_data_next[plane*`ATQ_BEAT_W+:`ATQ_BEAT_W] = header_plane ? head_header : behind_header;
          tx_sb_next[plane*`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W] = header_plane ? head_sb : behind_sb;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @* begin
    credit_next[0+:CREDIT_W]        = credit_p0 - commit[0] + m_p0_credit;
    credit_next[CREDIT_W+:CREDIT_W] = credit_p1 - commit[1] + m_p1_credit;
  end

  always @(posedge clk) begin
    if (rst) begin
      credit_reg   <= {PLANES{CREDIT_INIT}};
      sending_reg  <= {PLANES{1'b0}};
      inj_done_reg <= 1'b0;
    end else begin
      credit_reg   <= credit_next;
      sending_reg  <= phase_reg[LAST_PHASE] ? {PLANES{1'b0}} : link_valid;
      inj_done_reg <= |(commit & plan_inject);
    end
  end

  always @(posedge clk) begin
    tx_data_reg <= tx_data_next;
    tx_sb_reg   <= tx_sb_next;
  end

  assign m_p0_valid = link_valid[0];
  assign m_p0_data  = tx_data_reg[0+:`ATQ_BEAT_W];
  assign m_p0_sb    = tx_sb_reg[0+:`ATQ_SB_CODE_W];
  assign m_p1_valid = link_valid[1];
  assign m_p1_data  = tx_data_reg[`ATQ_BEAT_W+:`ATQ_BEAT_W];
  assign m_p1_sb    = tx_sb_reg[`ATQ_SB_CODE_W+:`ATQ_SB_CODE_W];
  assign inj_done   = inj_done_reg;

endmodule
