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
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef ATQ_SRAM_MACROS
  // Arrays up to 4,096 bits stay in flip-flops, larger ones map to macros
  localparam USE_MACRO = DEPTH * WIDTH > 4096;

  // Macro grid: 64-bit tiles across the word, the last one only as wide as
  // it must be, and banks of up to 1,024 words across the depth
  localparam BANK_DEPTH = (DEPTH > 512) ? 1024 : (DEPTH > 256) ? 512 : 256;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam TILE_MAX_W = 64;
  localparam TILES = (WIDTH + TILE_MAX_W - 1) / TILE_MAX_W;
  localparam LAST_W = WIDTH - TILE_MAX_W * (TILES - 1);
  localparam LAST_TILE_W = (LAST_W <= 16) ? 16 : (LAST_W <= 32) ? 32 : 64;
  localparam WIDE_W = TILE_MAX_W * (TILES - 1) + LAST_TILE_W;

  // Every IHP SG13G2 single-port macro has the same pins, BIST held off
  `define ATQ_RAM_SP_MACRO(NAME)                \
  NAME u_macro (                              \
      .A_CLK      (clk),                      \
      .A_MEN      (bank_en),                  \
      .A_WEN      (we),                       \
      .A_REN      (~we),                      \
      .A_ADDR     (bank_addr),                \
      .A_DIN      (tile_wdata),               \
      .A_DLY      (1'b1),                     \
      .A_DOUT     (tile_rdata),               \
      .A_BM       ({TILE_W{1'b1}}),           \
      .A_BIST_CLK (1'b0),                     \
      .A_BIST_EN  (1'b0),                     \
      .A_BIST_MEN (1'b0),                     \
      .A_BIST_WEN (1'b0),                     \
      .A_BIST_REN (1'b0),                     \
      .A_BIST_ADDR({BANK_ADDR_W{1'b0}}),      \
      .A_BIST_DIN ({TILE_W{1'b0}}),           \
      .A_BIST_BM  ({TILE_W{1'b0}})            \
  );

  // --------------------------------------------------------------------------
  // IHP SG13G2 single-port macros
  // --------------------------------------------------------------------------
  genvar bank;
  genvar tile;
  generate
    if (USE_MACRO) begin : g_macro
      wire [BANK_W+BANK_ADDR_W-1:0] addr_wide = addr;
      wire [            BANK_W-1:0] bank_sel = addr_wide[BANK_ADDR_W+:BANK_W];
      wire [       BANK_ADDR_W-1:0] bank_addr = addr_wide[BANK_ADDR_W-1:0];
      wire [            WIDE_W-1:0] wdata_wide = wdata;
      wire [      BANKS*WIDE_W-1:0] rdata_wide;

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_en = en && (bank_sel == bank);

        for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
          localparam TILE_W = (tile == TILES - 1) ? LAST_TILE_W : TILE_MAX_W;
          wire [TILE_W-1:0] tile_wdata = wdata_wide[tile*TILE_MAX_W+:TILE_W];
          wire [TILE_W-1:0] tile_rdata;

          assign rdata_wide[bank*WIDE_W+tile*TILE_MAX_W+:TILE_W] = tile_rdata;

          if (BANK_DEPTH == 1024 && TILE_W == 64) begin : g_1024x64
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          end else if (BANK_DEPTH == 1024 && TILE_W == 32) begin : g_1024x32
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end else if (BANK_DEPTH == 1024) begin : g_1024x16
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end else if (BANK_DEPTH == 512 && TILE_W == 64) begin : g_512x64
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end else if (BANK_DEPTH == 512 && TILE_W == 32) begin : g_512x32
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end else if (BANK_DEPTH == 512) begin : g_512x16
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end else if (TILE_W == 64) begin : g_256x64
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end else if (TILE_W == 32) begin : g_256x32
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end else begin : g_256x16
            `ATQ_RAM_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
          end
        end
      end

      // Output bank select
      if (BANKS > 1) begin : g_banks
        reg [BANK_W-1:0] read_bank_reg;

        always @(posedge clk) begin
          if (en && !we) read_bank_reg <= bank_sel;
        end

        assign rdata = rdata_wide[read_bank_reg*WIDE_W+:WIDTH];
      end else begin : g_one_bank
        assign rdata = rdata_wide[WIDTH-1:0];
      end
    end else begin : g_flop
      reg [WIDTH-1:0] memory    [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) memory[addr] <= wdata;
        if (en && !we) rdata_reg <= memory[addr];
      end

      assign rdata = rdata_reg;
    end
  endgenerate

  `undef ATQ_RAM_SP_MACRO
`else
  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] memory    [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en && we) memory[addr] <= wdata;
    if (en && !we) rdata_reg <= memory[addr];
  end

  assign rdata = rdata_reg;
`endif

endmodule
