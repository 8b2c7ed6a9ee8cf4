// ============================================================================
// atq_egs_drr.v : deficit round robin over a set of queues
// ============================================================================
`include "atq_defs.vh"

module atq_egs_drr #(
    parameter WIDTH   = 16,
    parameter QUANT_W = 13,
    parameter DEF_W   = 16,
    parameter INDEX_W = $clog2(WIDTH)
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [           WIDTH-1:0] active,
    input  wire [           WIDTH-1:0] ready,
    input  wire [WIDTH*`ATQ_LEN_W-1:0] len,
    input  wire [   WIDTH*QUANT_W-1:0] quantum,
    input  wire                        serve,
    output wire                        fits,
    output wire [         INDEX_W-1:0] fits_index,
    output wire [      `ATQ_LEN_W-1:0] fits_len,
    output reg                         cand_valid_reg,
    output reg  [         INDEX_W-1:0] cand_index_reg,
    output reg  [      `ATQ_LEN_W-1:0] cand_len_reg
);

  localparam LEN_W = `ATQ_LEN_W;

  integer k;

  reg [DEF_W-1:0] deficit_reg[0:WIDTH-1];
  reg [INDEX_W-1:0] ptr_reg;
  reg [INDEX_W-1:0] ptr_next;
  reg [INDEX_W-1:0] hop_reg;
  reg hop_valid_reg;

  // --------------------------------------------------------------------------
  // Queue under the pointer
  // --------------------------------------------------------------------------
  wire [LEN_W-1:0] cur_len = len[ptr_reg*LEN_W+:LEN_W];
  wire [DEF_W-1:0] cur_len_ext = {{(DEF_W - LEN_W) {1'b0}}, cur_len};
  wire [DEF_W-1:0] cur_deficit = deficit_reg[ptr_reg];
  wire cur_active = active[ptr_reg];
  wire cur_fits = cur_active && ready[ptr_reg] && (cur_deficit >= cur_len_ext);

  // A queue whose head descriptor is being reloaded is waited for, not passed
  wire cur_wait = cur_active && !ready[ptr_reg];
  wire leave = !serve && !cur_fits && !cur_wait;

  assign fits       = cur_fits;
  assign fits_index = ptr_reg;
  assign fits_len   = cur_len;

  // --------------------------------------------------------------------------
  // Next active queue after the pointer
  // --------------------------------------------------------------------------
  // The search result is registered and used one cycle later, which is why a
  // move also checks that the queue found is still active.
  reg               found;
  reg [INDEX_W-1:0] next_index;
  reg [INDEX_W-1:0] probe;

  always @* begin
    found      = 1'b0;
    next_index = ptr_reg;
    probe      = ptr_reg;
    for (k = 1; k <= WIDTH; k = k + 1) begin
      probe = (probe == WIDTH[INDEX_W-1:0] - 1'b1) ? {INDEX_W{1'b0}} : probe + 1'b1;
      if (!found && active[probe]) begin
        found      = 1'b1;
        next_index = probe;
      end
    end
  end

  wire             hop = leave && hop_valid_reg && active[hop_reg];
  wire [DEF_W-1:0] hop_quantum = {{(DEF_W - QUANT_W) {1'b0}}, quantum[hop_reg*QUANT_W+:QUANT_W]};

  always @* begin
    ptr_next = hop ? hop_reg : ptr_reg;
  end

  // --------------------------------------------------------------------------
  // Deficits
  // --------------------------------------------------------------------------
  // A queue left while empty loses its deficit. The quantum is added when the
  // pointer arrives, so a lone queue that does not fit earns one every other
  // cycle.
  always @(posedge clk) begin
    if (rst) begin
      ptr_reg        <= {INDEX_W{1'b0}};
      hop_valid_reg  <= 1'b0;
      cand_valid_reg <= 1'b0;
      for (k = 0; k < WIDTH; k = k + 1) begin
        deficit_reg[k] <= {DEF_W{1'b0}};
      end
    end else begin
      ptr_reg        <= ptr_next;
      hop_valid_reg  <= found && !hop && !serve;
      cand_valid_reg <= cur_fits && !serve;
      if (serve) begin
        deficit_reg[ptr_reg] <= cur_deficit - cur_len_ext;
      end else if (leave && !cur_active) begin
        deficit_reg[ptr_reg] <= {DEF_W{1'b0}};
      end
      if (hop) begin
        deficit_reg[hop_reg] <= deficit_reg[hop_reg] + hop_quantum;
      end
    end
  end

  always @(posedge clk) begin
    hop_reg        <= next_index;
    cand_index_reg <= ptr_reg;
    cand_len_reg   <= cur_len;
  end

endmodule
