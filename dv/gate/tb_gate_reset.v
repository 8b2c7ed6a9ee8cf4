// ============================================================================
// tb_gate_reset.v : unit netlists leaving reset from unknown state
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_gate_reset;

  localparam N = 16;
  localparam PW = `ATQ_PORT_W;
  localparam CTXS = N * `ATQ_CLASSES;
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 200;

  // --------------------------------------------------------------------------
  // Clock, reset and slot start
  // --------------------------------------------------------------------------
  reg     clk = 1'b0;
  reg     rst = 1'b1;
  reg     slot_start = 1'b0;
  integer cycle = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle      <= cycle + 1;
    slot_start <= (cycle % `ATQ_SLOT_CYCLES) == `ATQ_SLOT_CYCLES - 1;
  end

  // --------------------------------------------------------------------------
  // Egress scheduler, idle inputs
  // --------------------------------------------------------------------------
  wire                     egr_flush_idle;
  wire                     sel_valid;
  wire [ $clog2(CTXS)-1:0] sel_ctx;
  wire                     beat_ready;
  wire                     m_axis_tvalid;
  wire [  `ATQ_BEAT_W-1:0] m_axis_tdata;
  wire [  `ATQ_KEEP_W-1:0] m_axis_tkeep;
  wire                     m_axis_tlast;
  wire [ `ATQ_TUSER_W-1:0] m_axis_tuser;
  wire                     rsq_credit_ready;
  wire                     rasm_credit_ready;
  wire                     credit_valid;
  wire [           PW-1:0] credit_src;
  wire                     credit_prot;
  wire [`ATQ_CREDIT_W-1:0] credit_count;
  wire [    `ATQ_EV_W-1:0] egs_ev;

  atq_egs u_egs (
      .clk              (clk),
      .rst              (rst),
      .slot_start       (slot_start),
      .cfg_out_disable  (1'b0),
      .flush_active     (1'b0),
      .rsq_idle         (1'b1),
      .rasm_idle        (1'b1),
      .egr_flush_idle   (egr_flush_idle),
      .cfg_prot_bucket  (32'h0C000280),
      .cfg_shaper       (32'h0C000500),
      .cfg_class_quantum(24'h181818),
      .cfg_in_weight    ({N{4'h1}}),
      .ctx_pkt          ({CTXS{1'b0}}),
      .ctx_head_valid   ({CTXS{1'b0}}),
      .ctx_head_len     ({CTXS * `ATQ_LEN_W{1'b0}}),
      .sel_valid        (sel_valid),
      .sel_ready        (1'b1),
      .sel_ctx          (sel_ctx),
      .beat_valid       (1'b0),
      .beat_ready       (beat_ready),
      .beat_data        ({`ATQ_BEAT_W{1'b0}}),
      .beat_keep        ({`ATQ_KEEP_W{1'b0}}),
      .beat_last        (1'b0),
      .beat_cell_end    (1'b0),
      .beat_err         (1'b0),
      .beat_src         ({PW{1'b0}}),
      .beat_class       ({`ATQ_CLASS_W{1'b0}}),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (1'b1),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .rsq_credit_valid (1'b0),
      .rsq_credit_ready (rsq_credit_ready),
      .rsq_credit_src   ({PW{1'b0}}),
      .rsq_credit_prot  (1'b0),
      .rsq_credit_count ({`ATQ_CREDIT_W{1'b0}}),
      .rasm_credit_valid(1'b0),
      .rasm_credit_ready(rasm_credit_ready),
      .rasm_credit_src  ({PW{1'b0}}),
      .rasm_credit_prot (1'b0),
      .rasm_credit_count({`ATQ_CREDIT_W{1'b0}}),
      .credit_valid     (credit_valid),
      .credit_src       (credit_src),
      .credit_prot      (credit_prot),
      .credit_count     (credit_count),
      .ev               (egs_ev)
  );

  // --------------------------------------------------------------------------
  // Egress flush, idle inputs
  // --------------------------------------------------------------------------
  wire [N-1:0] flush_active;
  wire [N-1:0] flush_restore;
  wire [N-1:0] flush_done;

  atq_flush u_flush (
      .clk            (clk),
      .rst            (rst),
      .slot_start     (slot_start),
      .flush_req      ({N{1'b0}}),
      .flush_active   (flush_active),
      .flush_restore  (flush_restore),
      .flush_done     (flush_done),
      .pick_valid     ({N{1'b0}}),
      .pick_dest      ({N * PW{1'b0}}),
      .void_valid     ({N{1'b0}}),
      .void_dest      ({N * PW{1'b0}}),
      .tw_credit_valid({N{1'b0}}),
      .tw_credit_dest ({N * PW{1'b0}}),
      .chk_valid      ({`ATQ_PLANES * N{1'b0}}),
      .replica_owed   ({N{1'b0}}),
      .ing_flush_busy ({N{1'b0}}),
      .egr_flush_idle ({N{1'b1}})
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  wire [`ATQ_EV_W+3*N+7-1:0] control = {
    egr_flush_idle,
    sel_valid,
    beat_ready,
    m_axis_tvalid,
    rsq_credit_ready,
    rasm_credit_ready,
    credit_valid,
    egs_ev,
    flush_active,
    flush_restore,
    flush_done
  };

  integer errors = 0;
  integer unknown;
  integer bit_index;

  always @(negedge clk) begin
    if (!rst && ^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10) $display("ERROR cycle %0d: control outputs unknown %b", cycle, control);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    unknown = 0;
    for (bit_index = 0; bit_index < $bits(control); bit_index = bit_index + 1)
    if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) unknown = unknown + 1;
    $display("control outputs unknown at the start: %0d of %0d", unknown, $bits(control));
    repeat (RESET_CYCLES) @(negedge clk);
    rst = 1'b0;
    repeat (CHECK_CYCLES) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED errors %0d", errors);
    end
    $finish;
  end

endmodule
