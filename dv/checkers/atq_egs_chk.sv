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
    input logic                     sel_valid,
    input logic                     sel_ready,
    input logic [CTX_W-1:0]         sel_ctx,
    input logic                     beat_valid,
    input logic                     beat_ready,
    input logic                     m_axis_tvalid,
    input logic                     m_axis_tready,
    input logic [`ATQ_BEAT_W-1:0]   m_axis_tdata,
    input logic [`ATQ_KEEP_W-1:0]   m_axis_tkeep,
    input logic                     m_axis_tlast,
    input logic [`ATQ_TUSER_W-1:0]  m_axis_tuser,
    input logic                     rsq_credit_valid,
    input logic                     rsq_credit_ready,
    input logic                     rasm_credit_valid,
    input logic                     rasm_credit_ready,
    input logic                     credit_valid,
    input logic [`ATQ_PORT_W-1:0]   credit_src,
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
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
          $stable(m_axis_tkeep) && $stable(m_axis_tlast) && $stable(m_axis_tuser));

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
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid |-> !$isunknown({m_axis_tkeep, m_axis_tlast, m_axis_tuser}));

  // Data waiting inside the egress is on the port in the next cycle
  a_no_bubble :
  assert property (@(posedge clk) disable iff (rst) beat_valid && beat_ready |=> m_axis_tvalid);

  // --------------------------------------------------------------------------
  // Packet framing and order
  // --------------------------------------------------------------------------
  // Every packet on the port follows the selection order, with one source and
  // class on all its beats.
  logic [CTX_W-1:0] started[$];
  logic             in_packet;
  logic [5:0]       packet_user;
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
      if (accept) begin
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
  assert property (@(posedge clk) disable iff (rst)
      credit_valid |-> !$isunknown({credit_src, credit_prot, credit_count}));

  a_one_source :
  assert property (@(posedge clk) disable iff (rst) !(rsq_credit_ready && rasm_credit_ready));

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst)
      (rsq_credit_ready |-> rsq_credit_valid) and (rasm_credit_ready |-> rasm_credit_valid));

  // Every sent cell returns exactly one credit two cycles after its last beat
  a_cell_credit :
  assert property (@(posedge clk) disable iff (rst)
      accept && out_cell_end |-> ##1 own_valid ##1 credit_valid && credit_count == 1);

  // Sources are not starved for longer than a burst of sent cells
  a_rsq_served :
  assert property (@(posedge clk) disable iff (rst)
      rsq_credit_valid |-> ##[0:16] rsq_credit_ready);

  a_rasm_served :
  assert property (@(posedge clk) disable iff (rst)
      rasm_credit_valid |-> ##[0:16] rasm_credit_ready);

endmodule

bind atq_egs atq_egs_chk #(
    .N_PORTS(N_PORTS),
    .CTXS   (CTXS),
    .CTX_W  (CTX_W)
) u_egs_chk (
    .clk              (clk),
    .rst              (rst),
    .cfg_out_disable  (cfg_out_disable),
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
