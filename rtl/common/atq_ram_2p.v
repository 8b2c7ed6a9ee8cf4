// ============================================================================
// atq_ram_2p.v : one-write one-read RAM wrapper
// ============================================================================
`include "atq_defs.vh"

module atq_ram_2p #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [WIDTH-1:0]  wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [WIDTH-1:0]  rdata
);

`ifdef ATQ_SRAM_MACROS
  // Arrays up to 4,096 bits stay in flip-flops, larger ones map to macros
  localparam USE_MACRO = DEPTH * WIDTH > 4096;
  localparam MACRO_W = 32;
  localparam TILES   = (WIDTH + MACRO_W - 1) / MACRO_W;

  // --------------------------------------------------------------------------
  // IHP SG13G2 two-port macros, port A writes and port B reads
  // --------------------------------------------------------------------------
  genvar tile;
  generate
    if (USE_MACRO) begin : g_macro
    wire [TILES*MACRO_W-1:0] wdata_wide = {{(TILES * MACRO_W - WIDTH) {1'b0}}, wdata};
    wire [TILES*MACRO_W-1:0] rdata_wide;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (DEPTH == 1024) begin : g_1024
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (wen),
              .A_WEN      (wen),
              .A_REN      (1'b0),
              .A_ADDR     (waddr),
              .A_DIN      (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({ADDR_W{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}}),
              .B_CLK      (clk),
              .B_MEN      (ren),
              .B_WEN      (1'b0),
              .B_REN      (ren),
              .B_ADDR     (raddr),
              .B_DIN      ({MACRO_W{1'b0}}),
              .B_DLY      (1'b1),
              .B_DOUT     (rdata_wide[tile*MACRO_W+:MACRO_W]),
              .B_BM       ({MACRO_W{1'b0}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR({ADDR_W{1'b0}}),
              .B_BIST_DIN ({MACRO_W{1'b0}}),
              .B_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else begin : g_512
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (wen),
              .A_WEN      (wen),
              .A_REN      (1'b0),
              .A_ADDR     (waddr),
              .A_DIN      (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({ADDR_W{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}}),
              .B_CLK      (clk),
              .B_MEN      (ren),
              .B_WEN      (1'b0),
              .B_REN      (ren),
              .B_ADDR     (raddr),
              .B_DIN      ({MACRO_W{1'b0}}),
              .B_DLY      (1'b1),
              .B_DOUT     (rdata_wide[tile*MACRO_W+:MACRO_W]),
              .B_BM       ({MACRO_W{1'b0}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR({ADDR_W{1'b0}}),
              .B_BIST_DIN ({MACRO_W{1'b0}}),
              .B_BIST_BM  ({MACRO_W{1'b0}})
          );
        end
      end

    assign rdata = rdata_wide[WIDTH-1:0];
    end else begin : g_flop
    reg [WIDTH-1:0] memory [0:DEPTH-1];
    reg [WIDTH-1:0] rdata_reg;

    always @(posedge clk) begin
      if (wen) memory[waddr] <= wdata;
      if (ren) rdata_reg <= memory[raddr];
    end

    assign rdata = rdata_reg;
    end
  endgenerate
`else
  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] memory [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (wen) memory[waddr] <= wdata;
    if (ren) rdata_reg <= memory[raddr];
  end

  assign rdata = rdata_reg;
`endif

endmodule
