// ============================================================================
// atq_formal_rsq_chk.sv : released sequence numbers per flow
// ============================================================================
`include "atq_defs.vh"

module atq_formal_rsq_chk #(
    parameter int N_PORTS = 16
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    write_valid,
    input logic [ `ATQ_ADDR_W-1:0] write_addr,
    input logic [ `ATQ_BEAT_W-1:0] write_head,
    input logic                    rel_valid,
    input logic [ `ATQ_ADDR_W-1:0] rel_addr,
    input logic [ `ATQ_PORT_W-1:0] rel_src,
    input logic [`ATQ_CLASS_W-1:0] rel_class,
    input logic                    list_free,
    input logic [ `ATQ_ADDR_W-1:0] list_addr,
    input logic                    flush_restore
);

  localparam int FLOWS = N_PORTS * `ATQ_CLASSES;
  localparam int PLACES = 1 << `ATQ_ADDR_W;
  localparam int SEQ_W = `ATQ_SEQ_W;

  // Only the sequence field of the written header is kept
  wire unused_head = &{1'b0, write_head[`ATQ_BEAT_W-1:`ATQ_SEQ_W+64], write_head[63:0]};

  // --------------------------------------------------------------------------
  // Sequence number of every written place
  // --------------------------------------------------------------------------
  logic [SEQ_W-1:0] place_seq[PLACES];

  always_ff @(posedge clk) begin
    if (write_valid) place_seq[write_addr] <= write_head[`ATQ_HDR_SEQ];
  end

  // --------------------------------------------------------------------------
  // Places in use
  // --------------------------------------------------------------------------
  // A place is in use from its write until the free list takes it back
  logic [PLACES-1:0] in_use_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_use_reg <= '0;
    end else begin
      if (list_free) in_use_reg[list_addr] <= 1'b0;
      if (write_valid) in_use_reg[write_addr] <= 1'b1;
    end
  end

  a_place_free :
  assert property (@(posedge clk) disable iff (rst) write_valid |-> !in_use_reg[write_addr])
  else $error("cell written to place %0d, which is still in use", write_addr);

  // --------------------------------------------------------------------------
  // Last release of every flow
  // --------------------------------------------------------------------------
  // A flush clears the sequence state at both ends, so the next release of a
  // flow may carry any number.
  logic [SEQ_W-1:0] last_seq                                                [FLOWS];
  logic [FLOWS-1:0] released_reg;

  wire  [     31:0] rel_flow = 32'(rel_src) * `ATQ_CLASSES + 32'(rel_class);
  wire  [SEQ_W-1:0] rel_seq = place_seq[rel_addr];
  wire  [SEQ_W-1:0] rel_step = rel_seq - last_seq[rel_flow] - 1'b1;

  always_ff @(posedge clk) begin
    if (rst || flush_restore) begin
      released_reg <= '0;
    end else if (rel_valid) begin
      released_reg[rel_flow] <= 1'b1;
      last_seq[rel_flow]     <= rel_seq;
    end
  end

  // A number released again lies at or behind the last one, which shows as
  // a step in the upper half of the sequence space
  a_no_repeat :
  assert property (@(posedge clk) disable iff (rst)
      rel_valid && released_reg[rel_flow] |-> !rel_step[SEQ_W-1])
  else
    $error(
        "flow %0d released sequence number %0d after %0d", rel_flow, rel_seq, last_seq[rel_flow]
    );

endmodule

bind atq_rsq atq_formal_rsq_chk #(
    .N_PORTS(N_PORTS)
) u_formal_rsq_chk (
    .clk          (clk),
    .rst          (rst),
    .write_valid  (alloc),
    .write_addr   (alloc_addr),
    .write_head   (arr_cell[`ATQ_BEAT_W-1:0]),
    .rel_valid    (rel_valid),
    .rel_addr     (rel_addr),
    .rel_src      (rel_src),
    .rel_class    (rel_class),
    .list_free    (list_free),
    .list_addr    (list_addr),
    .flush_restore(u_flow.flush_restore)
);
