// ============================================================================
// atq_slot.v : slot phase and slot counter
// ============================================================================
`include "atq_defs.vh"

module atq_slot (
    input  wire                    clk,
    input  wire                    rst,
    output wire [`ATQ_PHASE_W-1:0] slot_phase,
    output wire                    slot_start,
    output wire [ `ATQ_SLOT_W-1:0] slot_count
);

  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  reg [`ATQ_PHASE_W-1:0] phase_reg;
  reg [`ATQ_PHASE_W-1:0] phase_next;
  reg [ `ATQ_SLOT_W-1:0] count_reg;
  reg [ `ATQ_SLOT_W-1:0] count_next;

  always @* begin
    phase_next = (phase_reg == LAST_PHASE) ? {`ATQ_PHASE_W{1'b0}} : phase_reg + 1'b1;
    count_next = (phase_reg == LAST_PHASE) ? count_reg + 1'b1 : count_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {`ATQ_PHASE_W{1'b0}};
      count_reg <= {`ATQ_SLOT_W{1'b0}};
    end else begin
      phase_reg <= phase_next;
      count_reg <= count_next;
    end
  end

  assign slot_phase = phase_reg;
  assign slot_start = phase_reg == {`ATQ_PHASE_W{1'b0}};
  assign slot_count = count_reg;

endmodule
