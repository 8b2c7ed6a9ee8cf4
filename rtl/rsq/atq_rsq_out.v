// ============================================================================
// atq_rsq_out.v : held cell tables and release pipeline
// ============================================================================
`include "atq_defs.vh"

module atq_rsq_out #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = 1024,
    parameter SEQ_WINDOW = 64,
    parameter FLOWS      = N_PORTS * `ATQ_CLASSES,
    parameter FLOW_W     = $clog2(FLOWS),
    parameter WIN_W      = $clog2(SEQ_WINDOW),
    parameter INFO_W     = 2 + `ATQ_INDEX_W + `ATQ_BYTES_W + `ATQ_LEN_W
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    flush_active,
    input  wire                    store,
    input  wire                    park,
    input  wire [      FLOW_W-1:0] store_flow,
    input  wire [       WIN_W-1:0] store_pos,
    input  wire [ `ATQ_ADDR_W-1:0] store_addr,
    input  wire [      INFO_W-1:0] store_info,
    input  wire                    rel_go,
    input  wire [      FLOW_W-1:0] rel_flow,
    input  wire [       WIN_W-1:0] rel_pos,
    input  wire                    rel_gap,
    input  wire                    gap_alone,
    input  wire                    place_valid,
    input  wire [      FLOW_W-1:0] place_flow,
    input  wire [       WIN_W-1:0] place_pos,
    output wire                    busy,
    output wire [             1:0] in_flight,
    output wire                    rel_valid,
    output wire [ `ATQ_ADDR_W-1:0] rel_addr,
    output wire [ `ATQ_PORT_W-1:0] rel_src,
    output wire [`ATQ_CLASS_W-1:0] rel_class,
    output wire                    rel_first,
    output wire                    rel_last,
    output wire [`ATQ_INDEX_W-1:0] rel_index,
    output wire [`ATQ_BYTES_W-1:0] rel_bytes,
    output wire [  `ATQ_LEN_W-1:0] rel_pkt_len,
    output wire                    gap_valid,
    output wire [ `ATQ_PORT_W-1:0] gap_src,
    output wire [`ATQ_CLASS_W-1:0] gap_class,
    output wire                    disc_push,
    output wire [ `ATQ_ADDR_W-1:0] disc_addr
);

  localparam ADDR_W = `ATQ_ADDR_W;
  localparam SRC_W = $clog2(N_PORTS);
  localparam RAM_AW = $clog2(CELL_DEPTH);

  // ==========================================================================
  // Held cell table and cell fields
  // ==========================================================================
  wire [ADDR_W-1:0] held_addr;
  wire [ADDR_W-1:0] park_addr;
  wire [INFO_W-1:0] info_rdata;
  reg read_valid_reg;

  // A parked cell is copied into the held table in the cycle after the step
  // that frees its position, a cycle in which no arrival writes the table.
  wire held_wen = store || place_valid;
  wire [FLOW_W+WIN_W-1:0] held_waddr = place_valid ? {place_flow, place_pos}
                                                   : {store_flow, store_pos};
  wire [ADDR_W-1:0] held_wdata = place_valid ? park_addr : store_addr;

  atq_ram_2p #(
      .DEPTH(FLOWS * SEQ_WINDOW),
      .WIDTH(ADDR_W)
  ) u_held (
      .clk  (clk),
      .wen  (held_wen),
      .waddr(held_waddr),
      .wdata(held_wdata),
      .ren  (rel_go),
      .raddr({rel_flow, rel_pos}),
      .rdata(held_addr)
  );

  // Arrivals of a forced release whose position is still taken
  atq_ram_2p #(
      .DEPTH(SEQ_WINDOW),
      .WIDTH(ADDR_W)
  ) u_park (
      .clk  (clk),
      .wen  (park),
      .waddr(store_pos),
      .wdata(store_addr),
      .ren  (rel_go),
      .raddr(rel_pos),
      .rdata(park_addr)
  );

  atq_ram_2p #(
      .DEPTH(CELL_DEPTH),
      .WIDTH(INFO_W)
  ) u_info (
      .clk  (clk),
      .wen  (store || park),
      .waddr(store_addr[RAM_AW-1:0]),
      .wdata(store_info),
      .ren  (read_valid_reg),
      .raddr(held_addr[RAM_AW-1:0]),
      .rdata(info_rdata)
  );

  // ==========================================================================
  // Release pipeline
  // ==========================================================================
  // A cell still in the pipeline when a flush starts is discarded at the end
  // of it like the held cells, so nothing is released after the flush rises.
  // A gap alone takes the step of its flow and follows the pipeline
  // without a cell, so that it keeps its place among the releases.
  reg              read_disc_reg;
  reg [FLOW_W-1:0] read_flow_reg;
  reg              read_gap_reg;
  reg              read_alone_reg;
  reg              out_valid_reg;
  reg              out_disc_reg;
  reg [FLOW_W-1:0] out_flow_reg;
  reg              out_gap_reg;
  reg              out_alone_reg;
  reg [ADDR_W-1:0] out_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      read_disc_reg  <= 1'b0;
      read_flow_reg  <= {FLOW_W{1'b0}};
      read_gap_reg   <= 1'b0;
      read_alone_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_disc_reg   <= 1'b0;
      out_flow_reg   <= {FLOW_W{1'b0}};
      out_gap_reg    <= 1'b0;
      out_alone_reg  <= 1'b0;
      out_addr_reg   <= {ADDR_W{1'b0}};
    end else begin
      read_valid_reg <= rel_go;
      read_disc_reg  <= flush_active;
      read_flow_reg  <= rel_flow;
      read_gap_reg   <= rel_gap;
      read_alone_reg <= gap_alone;
      out_valid_reg  <= read_valid_reg;
      out_disc_reg   <= read_disc_reg || flush_active;
      out_flow_reg   <= read_flow_reg;
      out_gap_reg    <= read_gap_reg;
      out_alone_reg  <= read_alone_reg;
      out_addr_reg   <= held_addr;
    end
  end

  wire out_disc = out_disc_reg || flush_active;
  wire out_send = out_valid_reg && !out_disc;

  assign busy      = read_valid_reg || out_valid_reg || read_alone_reg || out_alone_reg;
  assign in_flight = {1'b0, read_valid_reg} + {1'b0, out_valid_reg};
  assign disc_push = out_valid_reg && out_disc;
  assign disc_addr = out_addr_reg;

  wire [`ATQ_PORT_W-1:0] out_src = {{(`ATQ_PORT_W - SRC_W) {1'b0}}, out_flow_reg[FLOW_W-1:2]};

  assign rel_valid   = out_send;
  assign rel_addr    = out_addr_reg;
  assign rel_src     = out_src;
  assign rel_class   = out_flow_reg[1:0];
  assign rel_first   = info_rdata[INFO_W-1];
  assign rel_last    = info_rdata[INFO_W-2];
  assign rel_index   = info_rdata[`ATQ_LEN_W+`ATQ_BYTES_W+:`ATQ_INDEX_W];
  assign rel_bytes   = info_rdata[`ATQ_LEN_W+:`ATQ_BYTES_W];
  assign rel_pkt_len = info_rdata[`ATQ_LEN_W-1:0];
  assign gap_valid   = (out_send && out_gap_reg) || (out_alone_reg && !out_disc);
  assign gap_src     = out_src;
  assign gap_class   = out_flow_reg[1:0];

endmodule
