// ============================================================================
// tb_gate_top_reset.v : switch netlist leaving reset from unknown state
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

`ifndef ATQ_GATE_PORTS
`define ATQ_GATE_PORTS 4
`endif

module tb_gate_top_reset;

  localparam N = `ATQ_GATE_PORTS;
  localparam RESET_CYCLES = 8;
  localparam RELEASE_CYCLES = 4;
  localparam CHECK_CYCLES = 200;
  localparam CONTROL_W = 2 * N + 3;
  localparam DATA_W = N * (`ATQ_BEAT_W + `ATQ_KEEP_W + 1 + `ATQ_TUSER_W) + 32;

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------
  reg     clk = 1'b0;
  reg     rst_n;
  integer cycle = 0;
  integer since_release = -1;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) since_release <= -1;
    else since_release <= since_release + 1;
  end

  // --------------------------------------------------------------------------
  // Switch netlist, idle inputs
  // --------------------------------------------------------------------------
  wire [             N-1:0] s_axis_tready;
  wire [             N-1:0] m_axis_tvalid;
  wire [ N*`ATQ_BEAT_W-1:0] m_axis_tdata;
  wire [ N*`ATQ_KEEP_W-1:0] m_axis_tkeep;
  wire [             N-1:0] m_axis_tlast;
  wire [N*`ATQ_TUSER_W-1:0] m_axis_tuser;
  wire                      s_apb_pready;
  wire [              31:0] s_apb_prdata;
  wire                      s_apb_pslverr;
  wire                      irq;

  atq_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid({N{1'b0}}),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ({N * `ATQ_BEAT_W{1'b0}}),
      .s_axis_tkeep ({N * `ATQ_KEEP_W{1'b0}}),
      .s_axis_tlast ({N{1'b0}}),
      .s_axis_tuser ({N * `ATQ_TUSER_W{1'b0}}),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready({N{1'b1}}),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  ({`ATQ_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata (32'h0),
      .s_apb_pstrb  (4'h0),
      .s_apb_pprot  (3'h0),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // --------------------------------------------------------------------------
  // Output groups
  // --------------------------------------------------------------------------
  wire [CONTROL_W-1:0] control = {s_axis_tready, m_axis_tvalid, s_apb_pready, s_apb_pslverr, irq};
  wire [DATA_W-1:0] data = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser, s_apb_prdata};

  function integer unknown_bits;
    input [DATA_W-1:0] value;
    input integer width;
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown_bits = unknown_bits + 1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks on the falling edge
  // --------------------------------------------------------------------------
  integer errors = 0;
  integer reset_errors = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b0 && cycle > 1 && (s_axis_tready !== {N{1'b0}} || s_apb_pready !== 1'b0)) begin
      reset_errors = reset_errors + 1;
      if (reset_errors <= 10)
        $display(
            "ERROR cycle %0d: tready %b pready %b while rst_n is low",
            cycle,
            s_axis_tready,
            s_apb_pready
        );
    end
    if (since_release > RELEASE_CYCLES && ^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10)
        $display(
            "ERROR cycle %0d: unknown control output, tready %b tvalid %b %b %b %b",
            cycle,
            s_axis_tready,
            m_axis_tvalid,
            s_apb_pready,
            s_apb_pslverr,
            irq
        );
    end
    if (cycle % 20 == 0) begin
      $display("cycle %0d: %0d control and %0d data bits unknown", cycle, unknown_bits(
               control, CONTROL_W), unknown_bits(data, DATA_W));
      $fflush;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    #0.5;
    $display("control outputs unknown at the start: %0d of %0d", unknown_bits(control, CONTROL_W),
             CONTROL_W);
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    $display("control outputs unknown at the end of reset: %0d of %0d", unknown_bits(
             control, CONTROL_W), CONTROL_W);
    rst_n = 1'b1;
    repeat (RELEASE_CYCLES + 1) @(negedge clk);
    $display("control outputs unknown after the internal reset: %0d of %0d", unknown_bits(
             control, CONTROL_W), CONTROL_W);
    $display("data outputs unknown after the internal reset: %0d of %0d", unknown_bits(data, DATA_W
             ), DATA_W);
    repeat (CHECK_CYCLES) @(negedge clk);
    $display("tready %b tvalid %b pready %b pslverr %b irq %b", s_axis_tready, m_axis_tvalid,
             s_apb_pready, s_apb_pslverr, irq);
    if (errors == 0 && reset_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED errors %0d, in reset %0d", errors, reset_errors);
    end
    $finish;
  end

endmodule
