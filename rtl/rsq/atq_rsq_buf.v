// ============================================================================
// atq_rsq_buf.v : egress cell RAM with SECDED and slot schedule
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_buf #(
    parameter CELL_DEPTH = 1024
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ATQ_PHASE_W-1:0] slot_phase,
    input  wire                    wr_valid,
    input  wire [ `ATQ_ADDR_W-1:0] wr_addr,
    input  wire [ `ATQ_CELL_W-1:0] wr_cell,
    input  wire                    rd_req,
    input  wire [ `ATQ_ADDR_W-1:0] rd_addr,
    output wire                    rd_valid,
    output wire [ `ATQ_CELL_W-1:0] rd_cell,
    output wire                    rd_unc,
    output wire                    rd_cor
);

  localparam WORDS = `ATQ_CELL_W / `ATQ_RAM_DATA_W;
  localparam DATA_W = `ATQ_RAM_DATA_W;
  localparam CODE_W = `ATQ_RAM_CODE_W;
  localparam RAM_W = WORDS * CODE_W;
  localparam RAM_AW = $clog2(CELL_DEPTH);

  // --------------------------------------------------------------------------
  // Read slots
  // --------------------------------------------------------------------------
  // Writes own phases 1 and 2, reads take phases 3, 4 and 0. A request that
  // arrives in a write phase waits in the pending register.
  reg                    pending_reg;
  reg                    pending_next;
  reg  [`ATQ_ADDR_W-1:0] pending_addr_reg;
  reg  [`ATQ_ADDR_W-1:0] pending_addr_next;
  reg                    issued_reg;
  reg                    issued_next;
  reg                    out_valid_reg;
  reg                    out_valid_next;

  wire                   read_phase = (slot_phase >= 3'd3) || (slot_phase == 3'd0);
  wire                   want_read = pending_reg || rd_req;
  wire                   issue = want_read && read_phase && !wr_valid;
  wire [`ATQ_ADDR_W-1:0] read_addr = pending_reg ? pending_addr_reg : rd_addr;

  always @* begin
    pending_next      = pending_reg;
    pending_addr_next = pending_addr_reg;
    if (issue) begin
      pending_next = 1'b0;
    end else if (rd_req) begin
      pending_next      = 1'b1;
      pending_addr_next = rd_addr;
    end
    issued_next    = issue;
    out_valid_next = issued_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg      <= 1'b0;
      pending_addr_reg <= {`ATQ_ADDR_W{1'b0}};
      issued_reg       <= 1'b0;
      out_valid_reg    <= 1'b0;
    end else begin
      pending_reg      <= pending_next;
      pending_addr_reg <= pending_addr_next;
      issued_reg       <= issued_next;
      out_valid_reg    <= out_valid_next;
    end
  end

  // --------------------------------------------------------------------------
  // Encode and RAM
  // --------------------------------------------------------------------------
  wire [RAM_W-1:0] wr_code;
  wire [RAM_W-1:0] ram_rdata;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_enc
      atq_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data(wr_cell[word*DATA_W+:DATA_W]),
          .code(wr_code[word*CODE_W+:CODE_W])
      );
    end
  endgenerate

  wire [`ATQ_ADDR_W-1:0] ram_addr = wr_valid ? wr_addr : read_addr;

  atq_ram_sp #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .en   (wr_valid || issue),
      .we   (wr_valid),
      .addr (ram_addr[RAM_AW-1:0]),
      .wdata(wr_code),
      .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Decode and answer
  // --------------------------------------------------------------------------
  wire [`ATQ_CELL_W-1:0] dec_data;
  wire [      WORDS-1:0] dec_cor;
  wire [      WORDS-1:0] dec_unc;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_dec
      atq_secded_dec #(
          .DATA_W(DATA_W)
      ) u_dec (
          .code         (ram_rdata[word*CODE_W+:CODE_W]),
          .data         (dec_data[word*DATA_W+:DATA_W]),
          .corrected    (dec_cor[word]),
          .uncorrectable(dec_unc[word])
      );
    end
  endgenerate

  reg [`ATQ_CELL_W-1:0] cell_reg;
  reg                   unc_reg;
  reg                   cor_reg;

  // Read data carries no control state and is not reset
  always @(posedge clk) begin
    if (issued_reg) begin
      cell_reg <= dec_data;
      unc_reg  <= |dec_unc;
      cor_reg  <= |dec_cor;
    end
  end

  assign rd_valid = out_valid_reg;
  assign rd_cell  = cell_reg;
  assign rd_unc   = out_valid_reg && unc_reg;
  assign rd_cor   = out_valid_reg && cor_reg;

endmodule
