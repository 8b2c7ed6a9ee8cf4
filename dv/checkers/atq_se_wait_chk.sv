// ============================================================================
// atq_se_wait_chk.sv : switch-element wait bound
// ============================================================================
`include "atq_defs.vh"

module atq_se_wait_chk (
    input logic                    clk,
    input logic                    rst,
    input logic [`ATQ_PHASE_W-1:0] slot_phase,
    input logic [  `ATQ_AGE_W-1:0] cfg_aging,
    input logic [             3:0] offer_valid,
    input logic [             1:0] q0_send,
    input logic [             1:0] q1_send,
    input logic [             1:0] has_space,
    input logic [2*`ATQ_AGE_W-1:0] q0_count,
    input logic [2*`ATQ_AGE_W-1:0] q1_count,
    input logic [             3:0] lag_drop
);

  localparam int AGE_W = `ATQ_AGE_W;

  localparam logic [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  // An offer stays on one cell until that cell is sent. Each decision with
  // space that passes it over counts one. The winner leaves and the next
  // offer of its queue starts at zero, so two offers for one output never
  // both hold a loss. A cell whose losses have reached cfg_aging of a
  // decision is therefore aged while its rival is not, and wins it. With
  // cfg_aging at zero every pair is a full tie, and the tie memory
  // alternates. A lag drop takes no part in the decision and leaves the
  // rival's counter as it was.
  //
  // AGING can be written during a wait, so the losses are held to the limit
  // of the decision that made the last of them. A count reached under a
  // larger limit stays legal after a lowering, and the offer then wins its
  // next decision with space. A change to or from zero is not covered,
  // because the AGING register rejects zero.
  logic [8:0] wait_reg                                                 [4];
  logic [8:0] limit_reg                                                [4];

  wire  [3:0] taken = {q1_send[1], q1_send[0], q0_send[1], q0_send[0]};

  wire  [8:0] limit = (cfg_aging == '0) ? 9'd1 : {1'b0, cfg_aging};

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int offer = 0; offer < 4; offer++) begin
        wait_reg[offer]  <= '0;
        limit_reg[offer] <= 9'd1;
      end
    end else if (slot_phase == LAST_PHASE) begin
      for (int offer = 0; offer < 4; offer++) begin
        if (!offer_valid[offer] || taken[offer] || lag_drop[offer]) begin
          wait_reg[offer]  <= '0;
          limit_reg[offer] <= 9'd1;
        end else if (has_space[offer%2]) begin
          wait_reg[offer]  <= wait_reg[offer] + 9'd1;
          limit_reg[offer] <= limit;
        end
      end
    end
  end

  for (genvar out = 0; out < 2; out++) begin : g_rival
    wire fresh_ok = rst || !(offer_valid[out] && offer_valid[2+out]) ||
        q0_count[out*AGE_W+:AGE_W] == '0 || q1_count[out*AGE_W+:AGE_W] == '0;

    a_one_offer_fresh :
    assert property (@(posedge clk) fresh_ok);

    always @(posedge clk) begin
      a_one_offer_fresh_imm : assert (fresh_ok);
    end
  end

  for (genvar offer = 0; offer < 4; offer++) begin : g_wait
    wire wait_ok = rst || wait_reg[offer] <= limit_reg[offer];

    // Single-expression forms, for simulation and for the formal flow
    a_wait_bound :
    assert property (@(posedge clk) wait_ok);

    always @(posedge clk) begin
      a_wait_bound_imm : assert (wait_ok);
    end
  end

endmodule

bind atq_se atq_se_wait_chk u_se_wait_chk (
    .clk        (clk),
    .rst        (rst),
    .slot_phase (slot_phase),
    .cfg_aging  (cfg_aging),
    .offer_valid(offer_valid),
    .q0_send    (queue_send[0]),
    .q1_send    (queue_send[1]),
    .has_space  (has_space),
    .q0_count   (queue_offer_count[0]),
    .q1_count   (queue_offer_count[1]),
    .lag_drop   (lag_drop)
);
