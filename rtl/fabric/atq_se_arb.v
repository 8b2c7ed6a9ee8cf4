// ============================================================================
// atq_se_arb.v : contention decision for one element output
// ============================================================================
`include "atq_defs.vh"

module atq_se_arb (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    decide,
    input  wire [             1:0] offer_valid,
    input  wire [             3:0] offer_role,
    input  wire [2*`ATQ_LAG_W-1:0] offer_dist,
    input  wire [2*`ATQ_AGE_W-1:0] offer_count,
    input  wire [  `ATQ_AGE_W-1:0] cfg_aging,
    output reg  [             1:0] win,
    output reg  [             1:0] lose
);

  localparam AGE_W = `ATQ_AGE_W;
  localparam LAG_W = `ATQ_LAG_W;

  localparam [1:0] ROLE_SINGLE = 2'd0;
  localparam [1:0] ROLE_ORIGINAL = 2'd1;
  localparam [1:0] ROLE_REPLICA = 2'd2;

  localparam [1:0] RANK_REPLICA = 2'd0;
  localparam [1:0] RANK_ORIGINAL = 2'd1;
  localparam [1:0] RANK_SINGLE = 2'd2;

  wire [      1:0] role_0 = offer_role[1:0];
  wire [      1:0] role_1 = offer_role[3:2];
  wire [LAG_W-1:0] dist_0 = offer_dist[LAG_W-1:0];
  wire [LAG_W-1:0] dist_1 = offer_dist[2*LAG_W-1:LAG_W];
  wire [AGE_W-1:0] count_0 = offer_count[AGE_W-1:0];
  wire [AGE_W-1:0] count_1 = offer_count[2*AGE_W-1:AGE_W];

  // Role code 3 is unused and ranks as a single
  function [1:0] rank;
    input [1:0] role;
    begin
      case (role)
        ROLE_ORIGINAL: rank = RANK_ORIGINAL;
        ROLE_REPLICA:  rank = RANK_REPLICA;
        ROLE_SINGLE:   rank = RANK_SINGLE;
        default:       rank = RANK_SINGLE;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Full-tie memory
  // --------------------------------------------------------------------------
  reg        tie_winner_reg;
  reg        tie_winner_next;

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  wire       aged_0 = count_0 >= cfg_aging;
  wire       aged_1 = count_1 >= cfg_aging;

  wire [1:0] rank_0 = rank(role_0);
  wire [1:0] rank_1 = rank(role_1);

  // Distance only orders two originals or two replicas
  wire       paired_roles = (rank_0 == rank_1) && (rank_0 != RANK_SINGLE);

  reg        pick_1;
  reg        full_tie;

  always @* begin
    full_tie = 1'b0;
    if (aged_0 && aged_1) begin
      full_tie = 1'b1;
      pick_1   = tie_winner_reg;
    end else if (aged_0 || aged_1) begin
      pick_1 = aged_1;
    end else if (rank_0 != rank_1) begin
      pick_1 = rank_1 > rank_0;
    end else if (paired_roles && dist_0 != dist_1) begin
      pick_1 = dist_1 > dist_0;
    end else if (count_0 != count_1) begin
      pick_1 = count_1 > count_0;
    end else begin
      full_tie = 1'b1;
      pick_1   = tie_winner_reg;
    end
  end

  always @* begin
    win             = 2'b00;
    lose            = 2'b00;
    tie_winner_next = tie_winner_reg;
    if (decide) begin
      case (offer_valid)
        2'b01:   win = 2'b01;
        2'b10:   win = 2'b10;
        2'b11: begin
          win  = pick_1 ? 2'b10 : 2'b01;
          lose = pick_1 ? 2'b01 : 2'b10;
          if (full_tie) tie_winner_next = !pick_1;
        end
        default: win = 2'b00;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tie_winner_reg <= 1'b0;
    end else begin
      tie_winner_reg <= tie_winner_next;
    end
  end

endmodule
