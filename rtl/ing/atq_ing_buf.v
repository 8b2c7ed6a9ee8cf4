// ============================================================================
// atq_ing_buf.v : ingress cell RAM with SECDED and fetch answer
// ============================================================================
`include "atq_defs.vh"

module atq_ing_buf #(
    parameter CELL_DEPTH = 1024,
    parameter ADDR_W     = 10
) (
    input wire clk,
    input wire rst,

    // Cell write from segmentation
    input  wire                      write_valid,
    output wire                      write_ready,
    input  wire [        ADDR_W-1:0] write_addr,
    input  wire [`ATQ_PAYLOAD_W-1:0] write_data,

    // Read request
    input wire                    read_valid,
    input wire [      ADDR_W-1:0] read_addr,
    input wire                    read_first,
    input wire                    read_last,
    input wire [`ATQ_INDEX_W-1:0] read_index,
    input wire [`ATQ_BYTES_W-1:0] read_bytes,
    input wire [  `ATQ_LEN_W-1:0] read_len,
    input wire                    read_pair,

    // Fetch answer
    output wire                      cell_valid,
    output wire [`ATQ_PAYLOAD_W-1:0] cell_payload,
    output wire                      cell_first,
    output wire                      cell_last,
    output wire [  `ATQ_INDEX_W-1:0] cell_index,
    output wire [  `ATQ_BYTES_W-1:0] cell_bytes,
    output wire [    `ATQ_LEN_W-1:0] cell_pkt_len,
    output wire                      cell_error,
    output wire                      cell_pair,

    // Events
    output wire ev_corrected,
    output wire ev_uncorrectable
);

  localparam WORDS = `ATQ_PAYLOAD_W / `ATQ_RAM_DATA_W;
  localparam DATA_W = `ATQ_RAM_DATA_W;
  localparam CODE_W = `ATQ_RAM_CODE_W;
  localparam ENTRY_W = ADDR_W + `ATQ_PAYLOAD_W;
  localparam META_W = 3 + `ATQ_INDEX_W + `ATQ_BYTES_W + `ATQ_LEN_W;
  localparam WQ_DEPTH = 3;
  localparam WQ_CNT_W = 2;

  // --------------------------------------------------------------------------
  // Write queue
  // --------------------------------------------------------------------------
  wire                queue_valid;
  wire [ ENTRY_W-1:0] queue_data;
  wire [WQ_CNT_W-1:0] queue_count;

  // Fetch reads own the RAM in their cycle, writes take the others
  wire                queue_drain = queue_valid && !read_valid;

  atq_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(write_valid),
      .s_ready(write_ready),
      .s_data ({write_addr, write_data}),
      .m_valid(queue_valid),
      .m_ready(queue_drain),
      .m_data (queue_data),
      .count  (queue_count)
  );

  // --------------------------------------------------------------------------
  // Cell RAM, SECDED per 64-bit word
  // --------------------------------------------------------------------------
  wire [  WORDS*CODE_W-1:0] ram_wdata;
  wire [  WORDS*CODE_W-1:0] ram_rdata;
  wire [`ATQ_PAYLOAD_W-1:0] decoded;
  wire [         WORDS-1:0] word_corrected;
  wire [         WORDS-1:0] word_uncorrectable;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      atq_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data(queue_data[word*DATA_W+:DATA_W]),
          .code(ram_wdata[word*CODE_W+:CODE_W])
      );

      atq_secded_dec #(
          .DATA_W(DATA_W)
      ) u_dec (
          .code         (ram_rdata[word*CODE_W+:CODE_W]),
          .data         (decoded[word*DATA_W+:DATA_W]),
          .corrected    (word_corrected[word]),
          .uncorrectable(word_uncorrectable[word])
      );
    end
  endgenerate

  atq_ram_sp #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(WORDS * CODE_W)
  ) u_cell_ram (
      .clk  (clk),
      .en   (read_valid || queue_valid),
      .we   (!read_valid),
      .addr (read_valid ? read_addr : queue_data[ENTRY_W-1:`ATQ_PAYLOAD_W]),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Answer pipeline
  // --------------------------------------------------------------------------
  reg                      ram_valid_reg;
  reg [        META_W-1:0] ram_meta_reg;
  reg                      dec_valid_reg;
  reg [        META_W-1:0] dec_meta_reg;
  reg [`ATQ_PAYLOAD_W-1:0] dec_data_reg;
  reg                      dec_cor_reg;
  reg                      dec_unc_reg;
  reg                      out_valid_reg;
  reg [        META_W-1:0] out_meta_reg;
  reg [`ATQ_PAYLOAD_W-1:0] out_data_reg;
  reg                      out_cor_reg;
  reg                      out_unc_reg;

  always @(posedge clk) begin
    if (rst) begin
      ram_valid_reg <= 1'b0;
      dec_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      out_cor_reg   <= 1'b0;
      out_unc_reg   <= 1'b0;
    end else begin
      ram_valid_reg <= read_valid;
      dec_valid_reg <= ram_valid_reg;
      out_valid_reg <= dec_valid_reg;
      out_cor_reg   <= dec_valid_reg && dec_cor_reg;
      out_unc_reg   <= dec_valid_reg && dec_unc_reg;
    end
  end

  // Data stages are qualified by the valid stages
  always @(posedge clk) begin
    ram_meta_reg <= {read_pair, read_first, read_last, read_index, read_bytes, read_len};
    dec_meta_reg <= ram_meta_reg;
    dec_data_reg <= decoded;
    dec_cor_reg  <= |word_corrected;
    dec_unc_reg  <= |word_uncorrectable;
    out_meta_reg <= dec_meta_reg;
    out_data_reg <= dec_data_reg;
  end

  assign cell_valid = out_valid_reg;
  assign cell_payload = out_data_reg;
  assign {cell_pair, cell_first, cell_last, cell_index, cell_bytes, cell_pkt_len} = out_meta_reg;
  assign cell_error = out_unc_reg;
  assign ev_corrected = out_valid_reg && out_cor_reg;
  assign ev_uncorrectable = out_valid_reg && out_unc_reg;

  wire unused_count = &{1'b0, queue_count};

endmodule
