// ============================================================================
// atq_ram_sp.v : single-port RAM wrapper
// ============================================================================
`include "atq_defs.vh"

module atq_ram_sp #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output wire [WIDTH-1:0]  rdata
);

`ifdef ATQ_SRAM_MACROS
  // Arrays up to 4,096 bits stay in flip-flops, larger ones map to macros
  localparam USE_MACRO = DEPTH * WIDTH > 4096;
  localparam MACRO_W = 64;
  localparam TILES   = (WIDTH + MACRO_W - 1) / MACRO_W;

  // --------------------------------------------------------------------------
  // IHP SG13G2 macros, one column of 64-bit tiles
  // --------------------------------------------------------------------------
  genvar tile;
  generate
    if (USE_MACRO) begin : g_macro
    wire [TILES*MACRO_W-1:0] wdata_wide = {{(TILES * MACRO_W - WIDTH) {1'b0}}, wdata};
    wire [TILES*MACRO_W-1:0] rdata_wide;

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (DEPTH == 1024) begin : g_1024
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (addr),
              .A_DIN      (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({ADDR_W{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else if (DEPTH == 512) begin : g_512
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (addr),
              .A_DIN      (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({ADDR_W{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else begin : g_256
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (we),
              .A_REN      (~we),
              .A_ADDR     (addr),
              .A_DIN      (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (rdata_wide[tile*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({ADDR_W{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}})
          );
        end
      end

    assign rdata = rdata_wide[WIDTH-1:0];
    end else begin : g_flop
    reg [WIDTH-1:0] memory [0:DEPTH-1];
    reg [WIDTH-1:0] rdata_reg;

    always @(posedge clk) begin
      if (en && we) memory[addr] <= wdata;
      if (en && !we) rdata_reg <= memory[addr];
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
    if (en && we) memory[addr] <= wdata;
    if (en && !we) rdata_reg <= memory[addr];
  end

  assign rdata = rdata_reg;
`endif

endmodule
