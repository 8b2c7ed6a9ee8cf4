// ============================================================================
// atq_egs_chk.sv : egress stream, shaper and credit checks
// ============================================================================
`include "atq_defs.vh"

module atq_egs_chk #(
    parameter int N_PORTS = 16,
    parameter int CTXS    = N_PORTS * `ATQ_CLASSES,
    parameter int CTX_W   = $clog2(CTXS)
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     cfg_out_disable,
    input logic                     flush_active,
    input logic                     rsq_idle,
    input logic                     rasm_idle,
    input logic                     egr_flush_idle,
    input logic                     sel_valid,
    input logic                     sel_ready,
    input logic [        CTX_W-1:0] sel_ctx,
    input logic                     beat_valid,
    input logic                     beat_ready,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic [  `ATQ_BEAT_W-1:0] m_axis_tdata,
    input logic [  `ATQ_KEEP_W-1:0] m_axis_tkeep,
    input logic                     m_axis_tlast,
    input logic [ `ATQ_TUSER_W-1:0] m_axis_tuser,
    input logic                     rsq_credit_valid,
    input logic                     rsq_credit_ready,
    input logic                     rasm_credit_valid,
    input logic                     rasm_credit_ready,
    input logic                     credit_valid,
    input logic [  `ATQ_PORT_W-1:0] credit_src,
    input logic                     credit_prot,
    input logic [`ATQ_CREDIT_W-1:0] credit_count,
    // internal state
    input logic                     start,
    input logic                     shaper_positive,
    input logic                     own_valid,
    input logic                     out_cell_end
);

  localparam int PORT_W = $clog2(N_PORTS);

  wire accept = m_axis_tvalid && m_axis_tready;

  // --------------------------------------------------------------------------
  // AXI4-Stream master
  // --------------------------------------------------------------------------
  a_hold_stalled :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == {`ATQ_KEEP_W{1'b1}});

  a_keep_last :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && m_axis_tlast |->
          m_axis_tkeep != '0 && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0));

  a_err_on_last :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tlast |-> !m_axis_tuser[`ATQ_TUSER_ERR]);

  a_user_spare :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> !m_axis_tuser[7]);

  a_no_x :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> !$isunknown(
      {m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  // Data waiting inside the egress is on the port in the next cycle
  a_no_bubble :
  assert property (@(posedge clk) disable iff (rst) beat_valid && beat_ready |=> m_axis_tvalid);

  // --------------------------------------------------------------------------
  // Packet framing and order
  // --------------------------------------------------------------------------
  // Every packet on the port follows the selection order, with one source and
  // class on all its beats.
  logic [CTX_W-1:0] started     [$];
  logic             in_packet;
  logic [      5:0] packet_user;
  logic             order_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      started.delete();
      in_packet   <= 1'b0;
      packet_user <= '0;
      order_error <= 1'b0;
    end else begin
      order_error <= 1'b0;
      if (start) started.push_back(sel_ctx);
      if (flush_active) begin
        // packets taken for readout and not yet on the wire are discarded
        if (accept) begin
          in_packet <= !m_axis_tlast;
          if (m_axis_tlast) started.delete();
        end else if (!in_packet && !m_axis_tvalid) begin
          started.delete();
        end
      end else if (accept) begin
        if (in_packet) begin
          if (m_axis_tuser[5:0] != packet_user) order_error <= 1'b1;
        end else if (started.size() == 0 ||
                     m_axis_tuser[5:0] != {started[0][CTX_W-1-:2],
                                            4'(started[0][PORT_W-1:0])}) begin
          order_error <= 1'b1;
        end
        packet_user <= m_axis_tuser[5:0];
        in_packet   <= !m_axis_tlast;
        if (m_axis_tlast && started.size() != 0) void'(started.pop_front());
      end
    end
  end

  a_packet_order :
  assert property (@(posedge clk) disable iff (rst) !order_error);

  // --------------------------------------------------------------------------
  // Scheduling rules
  // --------------------------------------------------------------------------
  a_start_shaped :
  assert property (@(posedge clk) disable iff (rst) start |-> shaper_positive);

  a_start_enabled :
  assert property (@(posedge clk) disable iff (rst) start |-> !cfg_out_disable);

  a_start_handshake :
  assert property (@(posedge clk) disable iff (rst) start |-> sel_valid && sel_ready);

  a_start_spacing :
  assert property (@(posedge clk) disable iff (rst) start |=> !start);

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  a_credit_count :
  assert property (@(posedge clk) disable iff (rst) credit_valid |-> credit_count != '0);

  a_credit_known :
  assert property (@(posedge clk) disable iff (rst) credit_valid |-> !$isunknown(
      {credit_src, credit_prot, credit_count}
  ));

  a_one_source :
  assert property (@(posedge clk) disable iff (rst) !(rsq_credit_ready && rasm_credit_ready));

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst)
      (rsq_credit_ready |-> rsq_credit_valid) and (rasm_credit_ready |-> rasm_credit_valid));

  // Every sent cell returns exactly one credit two cycles after its last beat
  a_cell_credit :
  assert property (@(posedge clk) disable iff (rst || flush_active)
      accept && out_cell_end |-> ##1 own_valid ##1 credit_valid && credit_count == 1);

  // Sources are not starved for longer than a burst of sent cells
  a_rsq_served :
  assert property (@(posedge clk) disable iff (rst || flush_active)
      rsq_credit_valid |-> ##[0:16] rsq_credit_ready);

  a_rasm_served :
  assert property (@(posedge clk) disable iff (rst || flush_active)
      rasm_credit_valid |-> ##[0:16] rasm_credit_ready);

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------
  // A beat first presented after a flush has started is the cut beat: 16
  // zero bytes with tlast and the error bit. After it the port is silent.
  logic new_beat;
  logic stalled;
  logic cut_taken;
  logic flush_before;
  logic open_before;

  assign new_beat = m_axis_tvalid && !stalled;

  always_ff @(posedge clk) begin
    if (rst) begin
      stalled      <= 1'b0;
      flush_before <= 1'b0;
      open_before  <= 1'b0;
    end else begin
      stalled      <= m_axis_tvalid && !m_axis_tready;
      flush_before <= flush_active;
      open_before  <= accept && !m_axis_tlast;
    end
    if (rst || !flush_active) cut_taken <= 1'b0;
    else if (accept && m_axis_tlast) cut_taken <= 1'b1;
  end

  a_cut_beat :
  assert property (@(posedge clk) disable iff (rst)
      flush_active && flush_before && new_beat |->
          m_axis_tlast && m_axis_tuser[`ATQ_TUSER_ERR] && m_axis_tkeep == '1 && m_axis_tdata == '0);

  a_cut_after_open :
  assert property (@(posedge clk) disable iff (rst)
      flush_active && flush_before && new_beat |-> in_packet || open_before);

  a_flush_silent :
  assert property (@(posedge clk) disable iff (rst) flush_active && cut_taken |-> !m_axis_tvalid);

  a_flush_no_start :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !start);

  a_flush_no_credit :
  assert property (@(posedge clk) disable iff (rst) flush_active |-> !credit_valid);

  a_flush_no_take :
  assert property (@(posedge clk) disable iff (rst)
      flush_active |-> !rsq_credit_ready && !rasm_credit_ready);

  // Idle means nothing on the port, no packet open and no credit pending
  a_idle_empty :
  assert property (@(posedge clk) disable iff (rst)
      egr_flush_idle |-> !m_axis_tvalid && !in_packet && !credit_valid && !own_valid
                         && rsq_idle && rasm_idle);

endmodule

bind atq_egs atq_egs_chk #(
    .N_PORTS(N_PORTS),
    .CTXS   (CTXS),
    .CTX_W  (CTX_W)
) u_egs_chk (
    .clk              (clk),
    .rst              (rst),
    .cfg_out_disable  (cfg_out_disable),
    .flush_active     (flush_active),
    .rsq_idle         (rsq_idle),
    .rasm_idle        (rasm_idle),
    .egr_flush_idle   (egr_flush_idle),
    .sel_valid        (sel_valid),
    .sel_ready        (sel_ready),
    .sel_ctx          (sel_ctx),
    .beat_valid       (beat_valid),
    .beat_ready       (beat_ready),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tkeep     (m_axis_tkeep),
    .m_axis_tlast     (m_axis_tlast),
    .m_axis_tuser     (m_axis_tuser),
    .rsq_credit_valid (rsq_credit_valid),
    .rsq_credit_ready (rsq_credit_ready),
    .rasm_credit_valid(rasm_credit_valid),
    .rasm_credit_ready(rasm_credit_ready),
    .credit_valid     (credit_valid),
    .credit_src       (credit_src),
    .credit_prot      (credit_prot),
    .credit_count     (credit_count),
    .start            (start),
    .shaper_positive  (shaper_positive),
    .own_valid        (own_valid_reg),
    .out_cell_end     (out_cell_end_reg)
);
