// ============================================================================
// atq_csr_port.v : per-port register bank
// ============================================================================
`include "atq_defs.vh"

module atq_csr_port #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = `ATQ_CELL_DEPTH
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               wr_en,
    input  wire [                        5:0] word,
    input  wire [                       31:0] wdata,
    output reg  [                       31:0] rd_data,
    output reg                                rd_hit,
    output reg                                wr_reject,
    output wire [          `ATQ_CREDIT_W+5:0] quota_sum,
    input  wire [          `ATQ_CREDIT_W+5:0] new_quota_sum,
    output wire [          `ATQ_CREDIT_W-1:0] cfg_voq_thresh,
    output wire [        4*`ATQ_CREDIT_W-1:0] cfg_class_thresh,
    output wire [                       31:0] cfg_prot_bucket,
    output wire [                       31:0] cfg_shaper,
    output wire [                       23:0] cfg_class_quantum,
    output wire [              N_PORTS*4-1:0] cfg_in_weight,
    output wire [N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer CW = `ATQ_CREDIT_W;
  localparam integer QW = 2 * CW;
  localparam integer SUM_W = CW + 6;
  localparam integer PORTS = N_PORTS;
  localparam integer SEQ_WINDOW = CELL_DEPTH / N_PORTS;
  localparam integer MIN_PROT = `ATQ_MAX_PKT_CELLS + 1;
  localparam integer MIN_OTHER = `ATQ_MAX_PKT_CELLS;

  // Reset quotas are 28 and 36 for 16 ports and 48 and 80 for 8 ports. A
  // 4-port formal build with a small CELL_DEPTH cannot meet the write limits
  // and splits its share in half instead, below those limits.
  localparam integer SPLIT_PROT = (N_PORTS == 16) ? (SEQ_WINDOW * 7) / 16 : (SEQ_WINDOW * 3) / 8;
  localparam integer FIT_PROT = (SPLIT_PROT < MIN_PROT) ? MIN_PROT : SPLIT_PROT;
  localparam integer RST_PROT   = (SEQ_WINDOW >= MIN_PROT + MIN_OTHER) ? FIT_PROT :
                                  (SEQ_WINDOW + 1) / 2;
  localparam integer RST_OTHER = SEQ_WINDOW - RST_PROT;
  localparam integer RST_SUM = N_PORTS * SEQ_WINDOW;

  localparam [11:0] RST_BUCKET_RATE = 12'h280;
  localparam [15:0] RST_BUCKET_BURST = 16'h0C00;
  localparam [11:0] RST_SHAPER_RATE = 12'h500;
  localparam [15:0] RST_SHAPER_BURST = 16'h0C00;
  localparam [23:0] RST_QUANTUM = 24'h181818;
  localparam [3:0] RST_WEIGHT = 4'h1;

  localparam [CW-1:0] RST_PROT_W = RST_PROT[CW-1:0];
  localparam [CW-1:0] RST_OTHER_W = RST_OTHER[CW-1:0];
  localparam [SUM_W-1:0] RST_SUM_W = RST_SUM[SUM_W-1:0];
  localparam [CW-1:0] QUOTA_MAX = SEQ_WINDOW[CW-1:0];
  localparam [CW-1:0] MIN_PROT_W = MIN_PROT[CW-1:0];
  localparam [CW-1:0] MIN_OTHER_W = MIN_OTHER[CW-1:0];
  localparam [4:0] PORTS_W = PORTS[4:0];

  // Word offsets inside the port block
  localparam [7:0] O_VOQ_THRESH = `ATQ_P_VOQ_THRESH;
  localparam [7:0] O_CLASS_THRESH = `ATQ_P_CLASS_THRESH;
  localparam [7:0] O_PROT_BUCKET = `ATQ_P_PROT_BUCKET;
  localparam [7:0] O_SHAPER = `ATQ_P_SHAPER;
  localparam [7:0] O_CLASS_QUANTUM = `ATQ_P_CLASS_QUANTUM;
  localparam [7:0] O_IN_WEIGHT_LO = `ATQ_P_IN_WEIGHT_LO;
  localparam [7:0] O_IN_WEIGHT_HI = `ATQ_P_IN_WEIGHT_HI;
  localparam [7:0] O_QUOTA = `ATQ_P_QUOTA;
  localparam [5:0] W_VOQ_THRESH = O_VOQ_THRESH[7:2];
  localparam [5:0] W_CLASS_THRESH = O_CLASS_THRESH[7:2];
  localparam [5:0] W_PROT_BUCKET = O_PROT_BUCKET[7:2];
  localparam [5:0] W_SHAPER = O_SHAPER[7:2];
  localparam [5:0] W_CLASS_QUANTUM = O_CLASS_QUANTUM[7:2];
  localparam [5:0] W_IN_WEIGHT_LO = O_IN_WEIGHT_LO[7:2];
  localparam [5:0] W_IN_WEIGHT_HI = O_IN_WEIGHT_HI[7:2];
  localparam [5:0] W_QUOTA = O_QUOTA[7:2];

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [CW-1:0] voq_thresh_reg;
  reg [CW-1:0] voq_thresh_next;
  reg [4*CW-1:0] class_thresh_reg;
  reg [4*CW-1:0] class_thresh_next;
  reg [11:0] bucket_rate_reg;
  reg [11:0] bucket_rate_next;
  reg [15:0] bucket_burst_reg;
  reg [15:0] bucket_burst_next;
  reg [11:0] shaper_rate_reg;
  reg [11:0] shaper_rate_next;
  reg [15:0] shaper_burst_reg;
  reg [15:0] shaper_burst_next;
  reg [23:0] quantum_reg;
  reg [23:0] quantum_next;
  reg [N_PORTS*4-1:0] weight_reg;
  reg [N_PORTS*4-1:0] weight_next;
  reg [N_PORTS*QW-1:0] quota_reg;
  reg [N_PORTS*QW-1:0] quota_next;
  reg [SUM_W-1:0] quota_sum_reg;
  reg [SUM_W-1:0] quota_sum_next;

  // --------------------------------------------------------------------------
  // Offset decode
  // --------------------------------------------------------------------------
  wire [3:0] quota_index = word[3:0];
  wire [1:0] class_index = word[1:0] - W_CLASS_THRESH[1:0];
  wire quota_hit = (word[5:4] == W_QUOTA[5:4]) && ({1'b0, quota_index} < PORTS_W);

  wire [CW-1:0] new_prot = wdata[CW-1:0];
  wire [CW-1:0] new_other = wdata[16+:CW];

  reg [16*QW-1:0] quota_wide;
  reg [QW-1:0] old_quota;
  reg [63:0] weight_wide;
  reg [N_PORTS*4-1:0] weight_lo_written;
  reg [N_PORTS*4-1:0] weight_hi_written;
  reg weight_lo_zero;
  reg weight_hi_zero;
  integer i;

  always @* begin
    quota_wide                 = {(16 * QW) {1'b0}};
    quota_wide[N_PORTS*QW-1:0] = quota_reg;
    old_quota                  = quota_wide[quota_index*QW+:QW];

    weight_wide                = 64'd0;
    weight_wide[N_PORTS*4-1:0] = weight_reg;
    weight_lo_written          = weight_reg;
    weight_hi_written          = weight_reg;
    weight_lo_zero             = 1'b0;
    weight_hi_zero             = 1'b0;
    for (i = 0; i < N_PORTS; i = i + 1) begin
      if (i < 8) begin
        weight_lo_written[i*4+:4] = wdata[(i%8)*4+:4];
        if (wdata[(i%8)*4+:4] == 4'd0) weight_lo_zero = 1'b1;
      end else begin
        weight_hi_written[i*4+:4] = wdata[(i%8)*4+:4];
        if (wdata[(i%8)*4+:4] == 4'd0) weight_hi_zero = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data and value checks
  // --------------------------------------------------------------------------
  always @* begin
    rd_data   = 32'd0;
    rd_hit    = 1'b1;
    wr_reject = 1'b0;

    case (word)
      W_VOQ_THRESH: begin
        rd_data[CW-1:0] = voq_thresh_reg;
      end
      W_CLASS_THRESH, W_CLASS_THRESH + 6'd1, W_CLASS_THRESH + 6'd2, W_CLASS_THRESH + 6'd3: begin
        rd_data[CW-1:0] = class_thresh_reg[class_index*CW+:CW];
      end
      W_PROT_BUCKET: begin
        rd_data = {bucket_burst_reg, 4'd0, bucket_rate_reg};
      end
      W_SHAPER: begin
        rd_data = {shaper_burst_reg, 4'd0, shaper_rate_reg};
      end
      W_CLASS_QUANTUM: begin
        rd_data[23:0] = quantum_reg;
        wr_reject     = (wdata[7:0] == 8'd0) || (wdata[15:8] == 8'd0) || (wdata[23:16] == 8'd0);
      end
      W_IN_WEIGHT_LO: begin
        rd_data   = weight_wide[31:0];
        wr_reject = weight_lo_zero;
      end
      W_IN_WEIGHT_HI: begin
        rd_data   = weight_wide[63:32];
        wr_reject = weight_hi_zero;
      end
      default: begin
        if (quota_hit) begin
          rd_data[CW-1:0] = old_quota[CW-1:0];
          rd_data[16+:CW] = old_quota[CW+:CW];
          wr_reject = (new_prot < MIN_PROT_W) || (new_other < MIN_OTHER_W) ||
                      (new_prot > QUOTA_MAX) || (new_other > QUOTA_MAX);
        end else begin
          rd_hit = 1'b0;
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  // The sum of the quotas is checked once for the addressed bank, by the
  // caller, which also supplies the new sum with the write.
  always @* begin
    voq_thresh_next   = voq_thresh_reg;
    class_thresh_next = class_thresh_reg;
    bucket_rate_next  = bucket_rate_reg;
    bucket_burst_next = bucket_burst_reg;
    shaper_rate_next  = shaper_rate_reg;
    shaper_burst_next = shaper_burst_reg;
    quantum_next      = quantum_reg;
    weight_next       = weight_reg;
    quota_next        = quota_reg;
    quota_sum_next    = quota_sum_reg;

    if (wr_en) begin
      case (word)
        W_VOQ_THRESH: begin
          voq_thresh_next = wdata[CW-1:0];
        end
        W_CLASS_THRESH, W_CLASS_THRESH + 6'd1, W_CLASS_THRESH + 6'd2, W_CLASS_THRESH + 6'd3: begin
          class_thresh_next[class_index*CW+:CW] = wdata[CW-1:0];
        end
        W_PROT_BUCKET: begin
          bucket_rate_next  = wdata[11:0];
          bucket_burst_next = wdata[31:16];
        end
        W_SHAPER: begin
          shaper_rate_next  = wdata[11:0];
          shaper_burst_next = wdata[31:16];
        end
        W_CLASS_QUANTUM: begin
          quantum_next = wdata[23:0];
        end
        W_IN_WEIGHT_LO: begin
          weight_next = weight_lo_written;
        end
        W_IN_WEIGHT_HI: begin
          weight_next = weight_hi_written;
        end
        default: begin
          if (quota_hit) begin
            quota_next[quota_index*QW+:QW] = {new_other, new_prot};
            quota_sum_next                 = new_quota_sum;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      voq_thresh_reg   <= `ATQ_RST_VOQ_THRESH;
      class_thresh_reg <= {4{`ATQ_RST_CLASS_THRESH}};
      bucket_rate_reg  <= RST_BUCKET_RATE;
      bucket_burst_reg <= RST_BUCKET_BURST;
      shaper_rate_reg  <= RST_SHAPER_RATE;
      shaper_burst_reg <= RST_SHAPER_BURST;
      quantum_reg      <= RST_QUANTUM;
      weight_reg       <= {N_PORTS{RST_WEIGHT}};
      quota_reg        <= {N_PORTS{RST_OTHER_W, RST_PROT_W}};
      quota_sum_reg    <= RST_SUM_W;
    end else begin
      voq_thresh_reg   <= voq_thresh_next;
      class_thresh_reg <= class_thresh_next;
      bucket_rate_reg  <= bucket_rate_next;
      bucket_burst_reg <= bucket_burst_next;
      shaper_rate_reg  <= shaper_rate_next;
      shaper_burst_reg <= shaper_burst_next;
      quantum_reg      <= quantum_next;
      weight_reg       <= weight_next;
      quota_reg        <= quota_next;
      quota_sum_reg    <= quota_sum_next;
    end
  end

  // --------------------------------------------------------------------------
  // Configuration outputs
  // --------------------------------------------------------------------------
  assign cfg_voq_thresh    = voq_thresh_reg;
  assign cfg_class_thresh  = class_thresh_reg;
  assign cfg_prot_bucket   = {bucket_burst_reg, 4'd0, bucket_rate_reg};
  assign cfg_shaper        = {shaper_burst_reg, 4'd0, shaper_rate_reg};
  assign cfg_class_quantum = quantum_reg;
  assign cfg_in_weight     = weight_reg;
  assign cfg_quota         = quota_reg;
  assign quota_sum         = quota_sum_reg;

endmodule
