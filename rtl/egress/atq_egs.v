// ============================================================================
// atq_egs.v : egress scheduler, shapers and stream master
// ============================================================================
`include "atq_defs.vh"

module atq_egs #(
    parameter N_PORTS = 16,
    parameter CTXS    = N_PORTS * `ATQ_CLASSES,
    parameter CTX_W   = $clog2(CTXS)
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       slot_start,
    input  wire                       cfg_out_disable,
    input  wire                       flush_active,
    input  wire                       rsq_idle,
    input  wire                       rasm_idle,
    output wire                       egr_flush_idle,
    // Register bits 15:12 of both buckets are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               31:0] cfg_prot_bucket,
    input  wire [               31:0] cfg_shaper,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               23:0] cfg_class_quantum,
    input  wire [      N_PORTS*4-1:0] cfg_in_weight,
    input  wire [           CTXS-1:0] ctx_pkt,
    input  wire [           CTXS-1:0] ctx_head_valid,
    input  wire [CTXS*`ATQ_LEN_W-1:0] ctx_head_len,
    output wire                       sel_valid,
    input  wire                       sel_ready,
    output wire [          CTX_W-1:0] sel_ctx,
    input  wire                       beat_valid,
    output wire                       beat_ready,
    input  wire [    `ATQ_BEAT_W-1:0] beat_data,
    input  wire [    `ATQ_KEEP_W-1:0] beat_keep,
    input  wire                       beat_last,
    input  wire                       beat_cell_end,
    input  wire                       beat_err,
    input  wire [    `ATQ_PORT_W-1:0] beat_src,
    input  wire [   `ATQ_CLASS_W-1:0] beat_class,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [    `ATQ_BEAT_W-1:0] m_axis_tdata,
    output wire [    `ATQ_KEEP_W-1:0] m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire [   `ATQ_TUSER_W-1:0] m_axis_tuser,
    input  wire                       rsq_credit_valid,
    output wire                       rsq_credit_ready,
    input  wire [    `ATQ_PORT_W-1:0] rsq_credit_src,
    input  wire                       rsq_credit_prot,
    input  wire [  `ATQ_CREDIT_W-1:0] rsq_credit_count,
    input  wire                       rasm_credit_valid,
    output wire                       rasm_credit_ready,
    input  wire [    `ATQ_PORT_W-1:0] rasm_credit_src,
    input  wire                       rasm_credit_prot,
    input  wire [  `ATQ_CREDIT_W-1:0] rasm_credit_count,
    output wire                       credit_valid,
    output wire [    `ATQ_PORT_W-1:0] credit_src,
    output wire                       credit_prot,
    output wire [  `ATQ_CREDIT_W-1:0] credit_count,
    output wire [      `ATQ_EV_W-1:0] ev
);

  localparam PORT_W = $clog2(N_PORTS);
  localparam LEN_W = `ATQ_LEN_W;
  localparam CLASSES = `ATQ_CLASSES;
  localparam FLOW_QW = 13;
  localparam CLASS_QW = 14;
  localparam DEF_W = 16;
  localparam CLASS_W = `ATQ_CLASS_W;

  genvar cls;
  genvar port;

  // --------------------------------------------------------------------------
  // Ingress DRR inside each class
  // --------------------------------------------------------------------------
  // Each class offers the registered candidate of its ingress DRR. A queue
  // served in cycle t is offered again from t+2, after its deficit and head
  // have moved.
  wire [N_PORTS*FLOW_QW-1:0] flow_quantum;
  wire [        CLASSES-1:0] flow_valid;
  wire [ CLASSES*PORT_W-1:0] flow_index;
  wire [  CLASSES*LEN_W-1:0] flow_len;
  wire [        CLASSES-1:1] class_active;
  wire [        CLASSES-1:0] flow_serve;

  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_quantum
      assign flow_quantum[port*FLOW_QW+:FLOW_QW] = {cfg_in_weight[port*4+:4], 9'd0};
    end

    for (cls = 1; cls < CLASSES; cls = cls + 1) begin : g_active
      assign class_active[cls] = |ctx_pkt[cls*N_PORTS+:N_PORTS];
    end

    for (cls = 0; cls < CLASSES; cls = cls + 1) begin : g_class
      atq_egs_drr #(
          .WIDTH  (N_PORTS),
          .QUANT_W(FLOW_QW),
          .DEF_W  (DEF_W)
      ) u_flow_drr (
          .clk           (clk),
          .rst           (rst),
          .active        (ctx_pkt[cls*N_PORTS+:N_PORTS]),
          .ready         (ctx_head_valid[cls*N_PORTS+:N_PORTS]),
          .len           (ctx_head_len[cls*N_PORTS*LEN_W+:N_PORTS*LEN_W]),
          .quantum       (flow_quantum),
          .serve         (flow_serve[cls]),
          .fits          (),
          .fits_index    (),
          .fits_len      (),
          .cand_valid_reg(flow_valid[cls]),
          .cand_index_reg(flow_index[cls*PORT_W+:PORT_W]),
          .cand_len_reg  (flow_len[cls*LEN_W+:LEN_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Class DRR over classes 1 to 3
  // --------------------------------------------------------------------------
  wire [3*CLASS_QW-1:0] class_quantum = {
    cfg_class_quantum[23:16], 6'd0, cfg_class_quantum[15:8], 6'd0, cfg_class_quantum[7:0], 6'd0
  };
  wire class_valid;
  wire [1:0] class_index;
  wire [LEN_W-1:0] class_len;
  wire class_serve;

  atq_egs_drr #(
      .WIDTH  (3),
      .QUANT_W(CLASS_QW),
      .DEF_W  (DEF_W)
  ) u_class_drr (
      .clk           (clk),
      .rst           (rst),
      .active        (class_active),
      .ready         (flow_valid[3:1]),
      .len           (flow_len[4*LEN_W-1:LEN_W]),
      .quantum       (class_quantum),
      .serve         (class_serve),
      .fits          (class_valid),
      .fits_index    (class_index),
      .fits_len      (class_len),
      .cand_valid_reg(),
      .cand_index_reg(),
      .cand_len_reg  ()
  );

  reg                sel_valid_reg;
  reg                sel_valid_next;
  reg  [CLASS_W-1:0] sel_class_reg;
  reg  [CLASS_W-1:0] sel_class_next;
  reg  [ PORT_W-1:0] sel_port_reg;
  reg  [ PORT_W-1:0] sel_port_next;
  reg  [  LEN_W-1:0] sel_len_reg;
  reg  [  LEN_W-1:0] sel_len_next;
  wire               start;
  wire               prot_positive;
  wire               shaper_positive;

  wire               charge_prot = start && (sel_class_reg == `ATQ_PROT_CLASS);

  // --------------------------------------------------------------------------
  // Token buckets
  // --------------------------------------------------------------------------
  // The protected bucket is charged also for packets sent below the other
  // classes, so it can run far below zero.
  atq_egs_bucket u_prot_bucket (
      .clk       (clk),
      .rst       (rst),
      .slot_start(slot_start),
      .rate      (cfg_prot_bucket[11:0]),
      .burst     (cfg_prot_bucket[31:16]),
      .charge    (charge_prot),
      .bytes     (sel_len_reg),
      .positive  (prot_positive)
  );

  atq_egs_bucket u_shaper (
      .clk       (clk),
      .rst       (rst),
      .slot_start(slot_start),
      .rate      (cfg_shaper[11:0]),
      .burst     (cfg_shaper[31:16]),
      .charge    (start),
      .bytes     (sel_len_reg),
      .positive  (shaper_positive)
  );

  // --------------------------------------------------------------------------
  // Packet selection
  // --------------------------------------------------------------------------
  wire [CLASS_W-1:0] class_pick = class_index + 1'b1;
  wire               pick_prot = flow_valid[0] && (prot_positive || !(|class_active));
  wire               pick_other = !pick_prot && class_valid;

  // A selection is taken only in the cycle after it was formed, and none is
  // formed in the cycle of a start, so the pointers and deficits it names have
  // not moved when it is taken.
  assign start = sel_valid_reg && sel_ready && shaper_positive && !cfg_out_disable && !flush_active;

  assign sel_valid = sel_valid_reg && shaper_positive && !cfg_out_disable && !flush_active;
  assign sel_ctx = {sel_class_reg, sel_port_reg};
  assign class_serve = start && (sel_class_reg != `ATQ_PROT_CLASS);

  generate
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin : g_serve
      assign flow_serve[cls] = start && (sel_class_reg == cls);
    end
  endgenerate

  always @* begin
    sel_valid_next = !start && (pick_prot || pick_other);
    sel_class_next = pick_prot ? `ATQ_PROT_CLASS : class_pick;
    sel_port_next  = flow_index[sel_class_next*PORT_W+:PORT_W];
    sel_len_next   = pick_prot ? flow_len[LEN_W-1:0] : class_len;
  end

  always @(posedge clk) begin
    if (rst) begin
      sel_valid_reg <= 1'b0;
    end else begin
      sel_valid_reg <= sel_valid_next;
    end
  end

  always @(posedge clk) begin
    sel_class_reg <= sel_class_next;
    sel_port_reg  <= sel_port_next;
    sel_len_reg   <= sel_len_next;
  end

  // --------------------------------------------------------------------------
  // Stream output register
  // --------------------------------------------------------------------------
  // A flush cuts the packet on the wire short. A beat already presented
  // holds until it is accepted, and if the packet is still open after it,
  // the next beat is the cut beat: 16 zero bytes with tlast and the error
  // bit, and the source and class of the packet. It carries no cell end, so
  // it counts as a packet but not as a cell.
  reg                    out_valid_reg;
  reg                    wire_open_reg;
  reg  [`ATQ_BEAT_W-1:0] out_data_reg;
  reg  [`ATQ_KEEP_W-1:0] out_keep_reg;
  reg                    out_last_reg;
  reg                    out_cell_end_reg;
  reg                    out_err_reg;
  reg  [`ATQ_PORT_W-1:0] out_src_reg;
  reg  [    CLASS_W-1:0] out_class_reg;

  wire                   out_accept = out_valid_reg && m_axis_tready;
  wire                   open_after = out_valid_reg ? !out_last_reg : wire_open_reg;
  wire                   cut = flush_active && beat_ready && open_after;
  wire                   load = beat_ready && beat_valid && !flush_active;

  assign beat_ready    = !out_valid_reg || m_axis_tready;
  assign m_axis_tvalid = out_valid_reg;
  assign m_axis_tdata  = out_data_reg;
  assign m_axis_tkeep  = out_keep_reg;
  assign m_axis_tlast  = out_last_reg;
  assign m_axis_tuser  = {1'b0, out_err_reg, out_class_reg, out_src_reg};

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      wire_open_reg <= 1'b0;
    end else begin
      if (beat_ready) begin
        out_valid_reg <= load || cut;
      end
      if (out_accept) begin
        wire_open_reg <= !out_last_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (cut) begin
      out_data_reg     <= {`ATQ_BEAT_W{1'b0}};
      out_keep_reg     <= {`ATQ_KEEP_W{1'b1}};
      out_last_reg     <= 1'b1;
      out_cell_end_reg <= 1'b0;
      out_err_reg      <= 1'b1;
    end else if (load) begin
      out_data_reg     <= beat_data;
      out_keep_reg     <= beat_keep;
      out_last_reg     <= beat_last;
      out_cell_end_reg <= beat_cell_end;
      out_err_reg      <= beat_err;
      out_src_reg      <= beat_src;
      out_class_reg    <= beat_class;
    end
  end

  // --------------------------------------------------------------------------
  // Credit merge
  // --------------------------------------------------------------------------
  // Returns for sent cells are at most one per cycle and go first, so they
  // need no queue. The other two sources alternate. A flush returns nothing.
  // The other two sources hold their returns, and the returns already taken
  // are dropped.
  reg own_valid_reg;
  reg [`ATQ_PORT_W-1:0] own_src_reg;
  reg own_prot_reg;
  reg turn_reg;
  reg credit_valid_reg;
  reg [`ATQ_PORT_W-1:0] credit_src_reg;
  reg credit_prot_reg;
  reg [`ATQ_CREDIT_W-1:0] credit_count_reg;

  wire take_rsq  = !own_valid_reg && rsq_credit_valid && (!rasm_credit_valid || !turn_reg)
                && !flush_active;
  wire take_rasm = !own_valid_reg && rasm_credit_valid && !take_rsq && !flush_active;

  assign rsq_credit_ready  = take_rsq;
  assign rasm_credit_ready = take_rasm;
  assign credit_valid      = credit_valid_reg && !flush_active;
  assign credit_src        = credit_src_reg;
  assign credit_prot       = credit_prot_reg;
  assign credit_count      = credit_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      own_valid_reg    <= 1'b0;
      turn_reg         <= 1'b0;
      credit_valid_reg <= 1'b0;
    end else begin
      own_valid_reg    <= out_accept && out_cell_end_reg && !flush_active;
      credit_valid_reg <= (own_valid_reg && !flush_active) || take_rsq || take_rasm;
      if (take_rsq) begin
        turn_reg <= 1'b1;
      end else if (take_rasm) begin
        turn_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    own_src_reg  <= out_src_reg;
    own_prot_reg <= out_class_reg == `ATQ_PROT_CLASS;
    if (own_valid_reg) begin
      credit_src_reg   <= own_src_reg;
      credit_prot_reg  <= own_prot_reg;
      credit_count_reg <= {{(`ATQ_CREDIT_W - 1) {1'b0}}, 1'b1};
    end else if (take_rsq) begin
      credit_src_reg   <= rsq_credit_src;
      credit_prot_reg  <= rsq_credit_prot;
      credit_count_reg <= rsq_credit_count;
    end else begin
      credit_src_reg   <= rasm_credit_src;
      credit_prot_reg  <= rasm_credit_prot;
      credit_count_reg <= rasm_credit_count;
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  reg [CLASSES-1:0] sent_pkt_reg;
  reg               sent_cell_reg;

  always @(posedge clk) begin
    if (rst) begin
      sent_pkt_reg  <= {CLASSES{1'b0}};
      sent_cell_reg <= 1'b0;
    end else begin
      sent_pkt_reg  <= {CLASSES{out_accept && out_last_reg}} & (4'b0001 << out_class_reg);
      sent_cell_reg <= out_accept && out_cell_end_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Flush idle
  // --------------------------------------------------------------------------
  reg idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= !out_valid_reg && !wire_open_reg && !own_valid_reg && !credit_valid_reg;
    end
  end

  assign egr_flush_idle = idle_reg && rsq_idle && rasm_idle;

  assign ev = ({{(`ATQ_EV_W - CLASSES) {1'b0}}, sent_pkt_reg} << `ATQ_EV_TX_PKT_C0) |
              ({{(`ATQ_EV_W - 1) {1'b0}}, sent_cell_reg} << `ATQ_EV_TX_CELLS);

endmodule
