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
    input  wire [ WIDTH-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

`ifdef ATQ_SRAM_MACROS
  // Arrays up to 4,096 bits stay in flip-flops, larger ones map to macros
  localparam USE_MACRO = DEPTH * WIDTH > 4096;

  // Macro grid: 32-bit tiles across the word, the last one only as wide as
  // it must be, and banks of up to 1,024 words across the depth
  localparam BANK_DEPTH = (DEPTH > 512) ? 1024 : (DEPTH > 256) ? 512 : 256;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam TILE_MAX_W = 32;
  localparam TILES = (WIDTH + TILE_MAX_W - 1) / TILE_MAX_W;
  localparam LAST_W = WIDTH - TILE_MAX_W * (TILES - 1);
  localparam LAST_TILE_W = (LAST_W <= 16) ? 16 : 32;
  localparam WIDE_W = TILE_MAX_W * (TILES - 1) + LAST_TILE_W;

  // Port A writes and port B reads. The macro has no collision logic, so a
  // read of the word being written in the same cycle returns undefined data
  // where the behavioural model returns the old word.
  `define ATQ_RAM_2P_MACRO(NAME)                \
  NAME u_macro (                              \
      .A_CLK      (clk),                      \
      .A_MEN      (bank_wen),                 \
      .A_WEN      (bank_wen),                 \
      .A_REN      (1'b0),                     \
      .A_ADDR     (bank_waddr),               \
      .A_DIN      (tile_wdata),               \
      .A_DLY      (1'b1),                     \
      .A_DOUT     (),                         \
      .A_BM       ({TILE_W{1'b1}}),           \
      .A_BIST_CLK (1'b0),                     \
      .A_BIST_EN  (1'b0),                     \
      .A_BIST_MEN (1'b0),                     \
      .A_BIST_WEN (1'b0),                     \
      .A_BIST_REN (1'b0),                     \
      .A_BIST_ADDR({BANK_ADDR_W{1'b0}}),      \
      .A_BIST_DIN ({TILE_W{1'b0}}),           \
      .A_BIST_BM  ({TILE_W{1'b0}}),           \
      .B_CLK      (clk),                      \
      .B_MEN      (bank_ren),                 \
      .B_WEN      (1'b0),                     \
      .B_REN      (bank_ren),                 \
      .B_ADDR     (bank_raddr),               \
      .B_DIN      ({TILE_W{1'b0}}),           \
      .B_DLY      (1'b1),                     \
      .B_DOUT     (tile_rdata),               \
      .B_BM       ({TILE_W{1'b0}}),           \
      .B_BIST_CLK (1'b0),                     \
      .B_BIST_EN  (1'b0),                     \
      .B_BIST_MEN (1'b0),                     \
      .B_BIST_WEN (1'b0),                     \
      .B_BIST_REN (1'b0),                     \
      .B_BIST_ADDR({BANK_ADDR_W{1'b0}}),      \
      .B_BIST_DIN ({TILE_W{1'b0}}),           \
      .B_BIST_BM  ({TILE_W{1'b0}})            \
  );

  // --------------------------------------------------------------------------
  // IHP SG13G2 two-port macros
  // --------------------------------------------------------------------------
  genvar bank;
  genvar tile;
  generate
    if (USE_MACRO) begin : g_macro
      wire [BANK_W+BANK_ADDR_W-1:0] waddr_wide = waddr;
      wire [BANK_W+BANK_ADDR_W-1:0] raddr_wide = raddr;
      wire [            BANK_W-1:0] wbank_sel = waddr_wide[BANK_ADDR_W+:BANK_W];
      wire [            BANK_W-1:0] rbank_sel = raddr_wide[BANK_ADDR_W+:BANK_W];
      wire [       BANK_ADDR_W-1:0] bank_waddr = waddr_wide[BANK_ADDR_W-1:0];
      wire [       BANK_ADDR_W-1:0] bank_raddr = raddr_wide[BANK_ADDR_W-1:0];
      wire [            WIDE_W-1:0] wdata_wide = wdata;
      wire [      BANKS*WIDE_W-1:0] rdata_wide;

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_wen = wen && (wbank_sel == bank);
        wire bank_ren = ren && (rbank_sel == bank);

        for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
          localparam TILE_W = (tile == TILES - 1) ? LAST_TILE_W : TILE_MAX_W;
          wire [TILE_W-1:0] tile_wdata = wdata_wide[tile*TILE_MAX_W+:TILE_W];
          wire [TILE_W-1:0] tile_rdata;

          assign rdata_wide[bank*WIDE_W+tile*TILE_MAX_W+:TILE_W] = tile_rdata;

          if (BANK_DEPTH == 1024 && TILE_W == 32) begin : g_1024x32
            `ATQ_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end else if (BANK_DEPTH == 1024) begin : g_1024x16
            `ATQ_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end else if (BANK_DEPTH == 512 && TILE_W == 32) begin : g_512x32
            `ATQ_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end else if (BANK_DEPTH == 512) begin : g_512x16
            `ATQ_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end else if (TILE_W == 32) begin : g_256x32
            `ATQ_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end else begin : g_256x16
            `ATQ_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end
        end
      end

      // Output bank select
      if (BANKS > 1) begin : g_banks
        reg [BANK_W-1:0] read_bank_reg;

        always @(posedge clk) begin
          if (ren) read_bank_reg <= rbank_sel;
        end

        assign rdata = rdata_wide[read_bank_reg*WIDE_W+:WIDTH];
      end else begin : g_one_bank
        assign rdata = rdata_wide[WIDTH-1:0];
      end
    end else begin : g_flop
      reg [WIDTH-1:0] memory    [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (wen) memory[waddr] <= wdata;
        if (ren) rdata_reg <= memory[raddr];
      end

      assign rdata = rdata_reg;
    end
  endgenerate

  `undef ATQ_RAM_2P_MACRO
`else
  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] memory    [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (wen) memory[waddr] <= wdata;
    if (ren) rdata_reg <= memory[raddr];
  end

  assign rdata = rdata_reg;
`endif

endmodule
