// ============================================================================
// atq_egs_bucket.v : byte token bucket with slot refill
// ============================================================================
`include "atq_defs.vh"

module atq_egs_bucket (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  slot_start,
    input  wire [          11:0] rate,
    input  wire [          15:0] burst,
    input  wire                  charge,
    input  wire [`ATQ_LEN_W-1:0] bytes,
    output wire                  positive
);

  localparam TOKEN_W = 24;
  localparam LEN_W = `ATQ_LEN_W;

  localparam [TOKEN_W-1:0] TOKEN_FLOOR = {1'b1, {(TOKEN_W - 1) {1'b0}}};

  // Counts are kept in sixteenths of a byte so that RATE adds exactly
  reg  [TOKEN_W-1:0] tokens_reg;
  reg  [TOKEN_W-1:0] tokens_next;

  // --------------------------------------------------------------------------
  // Refill, capped at BURST
  // --------------------------------------------------------------------------
  wire [  TOKEN_W:0] sum = {tokens_reg[TOKEN_W-1], tokens_reg} + {{(TOKEN_W - 11) {1'b0}}, rate};
  wire [  TOKEN_W:0] cap = {{(TOKEN_W - 19) {1'b0}}, burst, 4'd0};
  wire [TOKEN_W-1:0] refill = (!sum[TOKEN_W] && (sum > cap)) ? cap[TOKEN_W-1:0] : sum[TOKEN_W-1:0];
  wire [TOKEN_W-1:0] base = slot_start ? refill : tokens_reg;

  // --------------------------------------------------------------------------
  // Charge at packet start
  // --------------------------------------------------------------------------
  // A bucket charged while it is already negative saturates at the most
  // negative count instead of wrapping.
  wire [  TOKEN_W:0] diff = {base[TOKEN_W-1], base} - {{(TOKEN_W - LEN_W - 3) {1'b0}}, bytes, 4'd0};
  wire               under = diff[TOKEN_W] != diff[TOKEN_W-1];
  wire [TOKEN_W-1:0] charged = under ? TOKEN_FLOOR : diff[TOKEN_W-1:0];

  always @* begin
    tokens_next = charge ? charged : base;
  end

  always @(posedge clk) begin
    if (rst) begin
      tokens_reg <= {TOKEN_W{1'b0}};
    end else begin
      tokens_reg <= tokens_next;
    end
  end

  assign positive = !tokens_reg[TOKEN_W-1] && (tokens_reg != {TOKEN_W{1'b0}});

endmodule
