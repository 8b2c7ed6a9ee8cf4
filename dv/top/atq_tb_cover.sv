// ============================================================================
// atq_tb_cover.sv : test plan cover points at the switch ports
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module atq_tb_cover #(
    parameter int N = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic [   N-1:0] s_axis_tvalid,
    input logic [   N-1:0] s_axis_tready,
    input logic [N*16-1:0] s_axis_tkeep,
    input logic [   N-1:0] s_axis_tlast,
    input logic [   N-1:0] m_axis_tvalid,
    input logic [   N-1:0] m_axis_tready,
    input logic [   N-1:0] m_axis_tlast,
    input logic [ N*8-1:0] m_axis_tuser,
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic [    15:0] paddr,
    input logic            pready,
    input logic [    31:0] prdata,
    input logic            pslverr,
    input logic            irq
);

  import atq_tb_pkg::*;

  localparam int SIZES = 7;
  localparam int DROP_REASONS = 9;

  int                 sizes               [SIZES] = '{1, 16, 17, 64, 65, 1536, 1537};

  // --------------------------------------------------------------------------
  // Port events, one flag per cycle
  // --------------------------------------------------------------------------
  int                 in_bytes            [    N];
  logic   [    N-1:0] in_mid_packet;
  logic   [    N-1:0] out_mid_packet;
  logic   [    N-1:0] out_last_taken;
  longint             since_rise;
  logic               ready_seen;
  logic   [SIZES-1:0] size_seen;
  logic               ingress_stall;
  logic               egress_stall;
  logic               back_to_back;
  logic               egress_error;
  logic               reset_mid_packet;
  logic               reset_cut = 1'b0;
  logic               first_cycle_beat;
  logic               first_cycle_apb;
  logic               apb_error;
  logic               twin_same_slot_seen;
  int                 twin_same_slot_last;

  always_ff @(posedge clk) begin
    size_seen           <= '0;
    ingress_stall       <= 1'b0;
    egress_stall        <= 1'b0;
    back_to_back        <= 1'b0;
    egress_error        <= 1'b0;
    reset_mid_packet    <= 1'b0;
    first_cycle_beat    <= 1'b0;
    first_cycle_apb     <= 1'b0;
    apb_error           <= psel && penable && pready && pslverr;

    twin_same_slot_seen <= twin_same_slot > twin_same_slot_last;
    twin_same_slot_last <= twin_same_slot;

    if (!rst_n) begin
      since_rise     <= -1;
      ready_seen     <= 1'b0;
      reset_cut      <= reset_cut | (|in_mid_packet);
      in_mid_packet  <= '0;
      out_mid_packet <= '0;
      out_last_taken <= '0;
      foreach (in_bytes[k]) in_bytes[k] <= 0;
    end else begin
      since_rise       <= since_rise + 1;

      // A packet cut by reset is reported in the first cycle after it, because
      // the cover points are disabled while reset is asserted
      reset_mid_packet <= reset_cut;
      reset_cut        <= 1'b0;

      // First cycle in which the ports may accept
      if (!ready_seen && |s_axis_tready) begin
        ready_seen       <= 1'b1;
        first_cycle_beat <= |(s_axis_tvalid & s_axis_tready);
        first_cycle_apb  <= psel && penable && pready;
      end

      for (int k = 0; k < N; k++) begin
        automatic logic in_beat = s_axis_tvalid[k] && s_axis_tready[k];
        automatic logic out_beat = m_axis_tvalid[k] && m_axis_tready[k];
        automatic int   bytes = 0;

        // Ingress packet sizes and stalls
        if (in_beat) begin
          for (int b = 0; b < 16; b++) bytes += int'(s_axis_tkeep[16*k+b]);
          if (s_axis_tlast[k]) begin
            for (int z = 0; z < SIZES; z++)
            if (in_bytes[k] + bytes == sizes[z]) size_seen[z] <= 1'b1;
            in_bytes[k]      <= 0;
            in_mid_packet[k] <= 1'b0;
          end else begin
            in_bytes[k]      <= in_bytes[k] + bytes;
            in_mid_packet[k] <= 1'b1;
          end
        end
        if (since_rise > 8 && s_axis_tvalid[k] && !s_axis_tready[k]) ingress_stall <= 1'b1;

        // Egress back to back, stalls and the error bit
        if (m_axis_tvalid[k] && !m_axis_tready[k]) egress_stall <= 1'b1;
        if (m_axis_tvalid[k] && !out_mid_packet[k] && out_last_taken[k]) back_to_back <= 1'b1;
        out_last_taken[k] <= out_beat && m_axis_tlast[k];
        if (out_beat) begin
          out_mid_packet[k] <= !m_axis_tlast[k];
          if (m_axis_tlast[k] && m_axis_tuser[8*k+6]) egress_error <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counter reads that found an event
  // --------------------------------------------------------------------------
  // A counter index is taken from an APB read of a low word that returned a
  // nonzero value, on any port.
  logic                    counter_read;
  int                      counter_index;
  logic [DROP_REASONS-1:0] drop_seen;
  logic                    twin_wait_seen;
  logic                    lag_drop_seen;
  logic                    twin_cancel_seen;
  logic                    gap_seen;
  logic                    late_seen;
  logic                    flush_seen;

  always_comb begin
    counter_read  = psel && penable && pready && !pwrite && !pslverr &&
                    paddr >= 16'(`ATQ_CNT_BASE) && paddr[2] == 1'b0 && prdata != 32'h0;
    counter_index = ((int'(paddr) - int'(`ATQ_CNT_BASE)) % int'(`ATQ_CNT_STRIDE)) / 8;
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < DROP_REASONS; r++)
    drop_seen[r] <= counter_read && counter_index == `ATQ_EV_DROP_BASE + r;
    twin_wait_seen <= counter_read && counter_index == `ATQ_EV_TWIN_WAIT;
    lag_drop_seen <= counter_read && counter_index == `ATQ_EV_LAG_DROP;
    twin_cancel_seen <= counter_read && counter_index == `ATQ_EV_TWIN_CANCEL;
    gap_seen <= counter_read && counter_index == `ATQ_EV_RSQ_GAP;
    late_seen <= counter_read && counter_index == `ATQ_EV_RSQ_LATE;
    flush_seen       <= counter_read && counter_index >= `ATQ_EV_ING_FLUSH &&
                        counter_index <= `ATQ_EV_RASM_FLUSH;
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Every point is disabled in reset, because the event flags start from
  // random values and would count once in every run.
  cover_size_1 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[0]);
  cover_size_16 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[1]);
  cover_size_17 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[2]);
  cover_size_64 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[3]);
  cover_size_65 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[4]);
  cover_size_1536 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[5]);
  cover_size_1537 :
  cover property (@(posedge clk) disable iff (!rst_n) size_seen[6]);
  cover_ingress_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_stall);
  cover_egress_stall :
  cover property (@(posedge clk) disable iff (!rst_n) egress_stall);
  cover_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) back_to_back);
  cover_egress_error :
  cover property (@(posedge clk) disable iff (!rst_n) egress_error);
  cover_reset_mid_packet :
  cover property (@(posedge clk) disable iff (!rst_n) reset_mid_packet);
  cover_first_cycle_beat :
  cover property (@(posedge clk) disable iff (!rst_n) first_cycle_beat);
  cover_first_cycle_apb :
  cover property (@(posedge clk) disable iff (!rst_n) first_cycle_apb);
  cover_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_error);
  cover_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  cover_twin_same_slot :
  cover property (@(posedge clk) disable iff (!rst_n) twin_same_slot_seen);
  cover_drop_voq :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_VOQ]);
  cover_drop_class :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_CLASS]);
  cover_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_FULL]);
  cover_drop_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_OVERSIZE]);
  cover_drop_tkeep :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_TKEEP]);
  cover_drop_dest :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_DEST]);
  cover_drop_in_disable :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_IN_DIS]);
  cover_drop_out_disable :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_OUT_DIS]);
  cover_drop_flush :
  cover property (@(posedge clk) disable iff (!rst_n) drop_seen[`ATQ_DROP_FLUSH]);
  cover_twin_wait :
  cover property (@(posedge clk) disable iff (!rst_n) twin_wait_seen);
  cover_lag_drop :
  cover property (@(posedge clk) disable iff (!rst_n) lag_drop_seen);
  cover_twin_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) twin_cancel_seen);
  cover_gap :
  cover property (@(posedge clk) disable iff (!rst_n) gap_seen);
  cover_late_cell :
  cover property (@(posedge clk) disable iff (!rst_n) late_seen);
  cover_flush_discard :
  cover property (@(posedge clk) disable iff (!rst_n) flush_seen);

endmodule
