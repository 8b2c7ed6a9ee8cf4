// ============================================================================
// atq_tb_probes.sv : fabric probes and link flips bound into the switch
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

// ----------------------------------------------------------------------------
// Outlet probe, on the outlet links that atq_pmon checks
// ----------------------------------------------------------------------------
module atq_tb_outlet_probe #(
    parameter N_PORTS = 16
) (
    input logic                              clk,
    input logic                              slot_start,
    input logic [               N_PORTS-1:0] s_p0_valid,
    input logic [               N_PORTS-1:0] s_p1_valid,
    input logic [   N_PORTS*`ATQ_BEAT_W-1:0] s_p0_data,
    input logic [   N_PORTS*`ATQ_BEAT_W-1:0] s_p1_data,
    input logic [N_PORTS*`ATQ_SB_CODE_W-1:0] s_p0_sb,
    input logic [N_PORTS*`ATQ_SB_CODE_W-1:0] s_p1_sb
);

  import atq_tb_pkg::*;

  localparam int SB_W = `ATQ_SB_CODE_W;
  localparam int BEAT_W = `ATQ_BEAT_W;

  always @(posedge clk) begin
    if (slot_start === 1'b1) begin
      for (int e = 0; e < N_PORTS; e++) begin
        logic [15:0] sb0;
        logic [15:0] sb1;
        sb0 = s_p0_sb[e*SB_W+:16];
        sb1 = s_p1_sb[e*SB_W+:16];

        // Paired copies leaving the planes
        if (s_p0_valid[e] === 1'b1 && sb0[`ATQ_SB_PAIRED] === 1'b1)
          pair_event(int'(sb0[`ATQ_SB_SRC]), int'(sb0[`ATQ_SB_PAIR]),
                     int'(s_p0_data[e*BEAT_W+64+:16]), 1'b0);
        if (s_p1_valid[e] === 1'b1 && sb1[`ATQ_SB_PAIRED] === 1'b1)
          pair_event(int'(sb1[`ATQ_SB_SRC]), int'(sb1[`ATQ_SB_PAIR]),
                     int'(s_p1_data[e*BEAT_W+64+:16]), 1'b0);

        // Twins on both outlets of one egress in one slot
        if (s_p0_valid[e] === 1'b1 && s_p1_valid[e] === 1'b1 && sb0[`ATQ_SB_PAIRED] === 1'b1 &&
            sb0 === sb1) begin
          twin_same_slot++;
          twin_same_slot_egress[e]++;
        end

        if (outlet_log_on) begin
          outlet_event_t event0;
          if (s_p0_valid[e] === 1'b1) begin
            event0.cycle  = now_cycle;
            event0.plane  = 0;
            event0.egress = e;
            event0.sb     = sb0;
            event0.seq    = int'(s_p0_data[e*BEAT_W+64+:16]);
            outlet_log.push_back(event0);
          end
          if (s_p1_valid[e] === 1'b1) begin
            event0.cycle  = now_cycle;
            event0.plane  = 1;
            event0.egress = e;
            event0.sb     = sb1;
            event0.seq    = int'(s_p1_data[e*BEAT_W+64+:16]);
            outlet_log.push_back(event0);
          end
        end
      end
    end
  end

endmodule

bind atq_pmon atq_tb_outlet_probe #(
    .N_PORTS(N_PORTS)
) u_tb_outlet_probe (
    .clk       (clk),
    .slot_start(slot_start),
    .s_p0_valid(s_p0_valid),
    .s_p1_valid(s_p1_valid),
    .s_p0_data (s_p0_data),
    .s_p1_data (s_p1_data),
    .s_p0_sb   (s_p0_sb),
    .s_p1_sb   (s_p1_sb)
);

// ----------------------------------------------------------------------------
// Inlet probe, on the input links of first-stage elements
// ----------------------------------------------------------------------------
module atq_tb_inlet_probe #(
    parameter FIRST = 0
) (
    input logic                      clk,
    input logic                      slot_start,
    input logic                      s0_valid,
    input logic [`ATQ_SB_CODE_W-1:0] s0_sb,
    input logic [   `ATQ_BEAT_W-1:0] s0_data,
    input logic                      s1_valid,
    input logic [`ATQ_SB_CODE_W-1:0] s1_sb,
    input logic [   `ATQ_BEAT_W-1:0] s1_data
);

  import atq_tb_pkg::*;

  if (FIRST != 0) begin : g_first
    always @(posedge clk) begin
      if (pair_track && slot_start === 1'b1) begin
        if (s0_valid === 1'b1 && s0_sb[`ATQ_SB_PAIRED] === 1'b1)
          pair_event(int'(s0_sb[`ATQ_SB_SRC]), int'(s0_sb[`ATQ_SB_PAIR]), int'(s0_data[64+:16]),
                     1'b1);
        if (s1_valid === 1'b1 && s1_sb[`ATQ_SB_PAIRED] === 1'b1)
          pair_event(int'(s1_sb[`ATQ_SB_SRC]), int'(s1_sb[`ATQ_SB_PAIR]), int'(s1_data[64+:16]),
                     1'b1);
      end
    end
  end

endmodule

bind atq_se atq_tb_inlet_probe #(
    .FIRST(STAGE == 0)
) u_tb_inlet_probe (
    .clk       (clk),
    .slot_start(slot_start),
    .s0_valid  (s0_valid),
    .s0_sb     (s0_sb),
    .s0_data   (s0_data),
    .s1_valid  (s1_valid),
    .s1_sb     (s1_sb),
    .s1_data   (s1_data)
);

// ----------------------------------------------------------------------------
// Link flip, on the two input links of every switch element
// ----------------------------------------------------------------------------
// Only elements of the last stage act, so that a flipped sideband is seen
// by exactly one element before the outlet check. The flip is forced on the
// element's own input port through an upward name, at the falling edge so
// that no sampling edge races it, and released after the cell.
module atq_tb_link_flip #(
    parameter LAST = 0
) (
    input logic                      clk,
    input logic                      slot_start,
    input logic                      s0_valid,
    input logic [`ATQ_SB_CODE_W-1:0] s0_sb,
    input logic [   `ATQ_BEAT_W-1:0] s0_data,
    input logic                      s1_valid,
    input logic [`ATQ_SB_CODE_W-1:0] s1_sb,
    input logic [   `ATQ_BEAT_W-1:0] s1_data
);

  import atq_tb_pkg::*;

  int                        beat = -1;
  int                        side;
  logic [`ATQ_SB_CODE_W-1:0] sb_value;
  logic [   `ATQ_BEAT_W-1:0] data_value;

  function automatic bit wanted(logic [`ATQ_SB_CODE_W-1:0] sb, logic [`ATQ_BEAT_W-1:0] header);
    if (int'(sb[`ATQ_SB_SRC]) != flip_src || int'(sb[`ATQ_SB_DEST]) != flip_dest) return 1'b0;
    if (flip_paired && sb[`ATQ_SB_PAIRED] !== 1'b1) return 1'b0;
    if (flip_seq >= 0 && int'(header[64+:16]) != flip_seq) return 1'b0;
    return 1'b1;
  endfunction

  if (LAST != 0) begin : g_last
    always @(negedge clk) begin
      if (beat >= 0) beat++;

      // Payload beat 1 carries the data flip
      if (beat == 1 && flip_data_mask != '0) begin
        data_value = (side == 0 ? s0_data : s1_data) ^ flip_data_mask;
        if (side == 0) force atq_se.s0_data = data_value;
        else force atq_se.s1_data = data_value;
      end else if (beat == 2 && flip_data_mask != '0) begin
        if (side == 0) release atq_se.s0_data;
        else release atq_se.s1_data;
      end

      // Release the sideband in phase 0 of the next slot, before its header
      // is sampled
      if (beat == 5) begin
        if (side == 0) release atq_se.s0_sb;
        else release atq_se.s1_sb;
        beat = -1;
      end

      // Claim the next wanted header
      if (beat < 0 && flip_armed && slot_start === 1'b1) begin
        if (s0_valid === 1'b1 && wanted(s0_sb, s0_data)) side = 0;
        else if (s1_valid === 1'b1 && wanted(s1_sb, s1_data)) side = 1;
        else side = -1;
        if (side >= 0) begin
          flip_armed = 1'b0;
          flip_done++;
          flip_cycle = now_cycle;
          data_value = (side == 0) ? s0_data : s1_data;
          flip_seqs.push_back(int'(data_value[64+:16]));
          sb_value = (side == 0 ? s0_sb : s1_sb) ^ flip_sb_mask;
          if (side == 0) force atq_se.s0_sb = sb_value;
          else force atq_se.s1_sb = sb_value;
          beat = 0;
        end
      end
    end
  end

endmodule

bind atq_se atq_tb_link_flip #(
    .LAST(LAST)
) u_tb_link_flip (
    .clk       (clk),
    .slot_start(slot_start),
    .s0_valid  (s0_valid),
    .s0_sb     (s0_sb),
    .s0_data   (s0_data),
    .s1_valid  (s1_valid),
    .s1_sb     (s1_sb),
    .s1_data   (s1_data)
);
