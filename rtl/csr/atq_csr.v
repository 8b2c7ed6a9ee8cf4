// ============================================================================
// atq_csr.v : APB4 registers, counters and interrupts
// ============================================================================
`include "atq_defs.vh"

module atq_csr #(
    parameter N_PORTS    = 16,
    parameter CELL_DEPTH = `ATQ_CELL_DEPTH
) (
    input wire clk,
    input wire rst,
    input wire rst_last,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ATQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pslverr,
    output wire                       irq,

    // Events and status
    input wire [N_PORTS*`ATQ_EV_W-1:0] ev,
    input wire [      `ATQ_PLANES-1:0] planes_in_service,
    input wire [      `ATQ_PLANES-1:0] plane_empty,
    input wire [    `ATQ_PLANES*8-1:0] sb_cor_count,
    input wire [    `ATQ_PLANES*8-1:0] sb_unc_count,
    input wire [      `ATQ_PLANES-1:0] irq_plane_err,
    input wire [      `ATQ_PLANES-1:0] irq_plane_drained,
    input wire [          N_PORTS-1:0] inj_done,
    input wire [          N_PORTS-1:0] in_flush_done,
    input wire                         sched_idle,
    input wire [      `ATQ_PLANES-1:0] plane_quarantined,
    input wire [          N_PORTS-1:0] unid_fail,

    // Egress flush
    output wire [N_PORTS-1:0] flush_req,
    input  wire [N_PORTS-1:0] flush_done,

    // Global configuration
    output wire                   cfg_sched_en,
    output wire [            3:0] cfg_tau,
    output wire [            4:0] cfg_depth,
    output wire [           15:0] cfg_class_wt,
    output wire [`ATQ_PLANES-1:0] cfg_plane_enable,
    output wire                   plane_ctrl_write,
    output wire [ `ATQ_AGE_W-1:0] cfg_aging,
    output wire [ `ATQ_LAG_W-1:0] cfg_lag,
    output wire [           15:0] cfg_gap_age,
    output wire                   cfg_inj_enable,
    output wire                   cfg_inj_plane,
    output wire [`ATQ_PORT_W-1:0] cfg_inj_ingress,
    output wire                   cfg_inj_all,
    output wire [            8:0] cfg_inj_bit,
    output wire [    N_PORTS-1:0] cfg_in_disable,
    output wire [    N_PORTS-1:0] cfg_out_disable,
    output wire [    N_PORTS-1:0] cfg_in_flush,
    output wire [           15:0] cfg_pmon_window,
    output wire [            7:0] cfg_pmon_thresh,

    // Per-port configuration
    output wire [          N_PORTS*`ATQ_CREDIT_W-1:0] cfg_voq_thresh,
    output wire [        N_PORTS*4*`ATQ_CREDIT_W-1:0] cfg_class_thresh,
    output wire [                     N_PORTS*32-1:0] cfg_prot_bucket,
    output wire [                     N_PORTS*32-1:0] cfg_shaper,
    output wire [                     N_PORTS*24-1:0] cfg_class_quantum,
    output wire [              N_PORTS*N_PORTS*4-1:0] cfg_in_weight,
    output wire [N_PORTS*N_PORTS*2*`ATQ_CREDIT_W-1:0] cfg_quota
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam EVW = `ATQ_EV_W;
  localparam CNT_IDX_W = $clog2(N_PORTS * `ATQ_CNT_PER_PORT);
  localparam CNT_J_W = $clog2(`ATQ_CNT_PER_PORT);
  localparam SAT_W = 32;

  localparam integer PORTS = N_PORTS;
  localparam integer PORT_IDX_W = $clog2(N_PORTS);
  localparam [4:0] PORTS_5 = PORTS[4:0];
  localparam [31:0] CONFIG = {16'd0, `ATQ_VERSION, 3'd0, PORTS_5};
  localparam [15:0] PORT_BASE = `ATQ_PORT_BASE;
  localparam [15:0] CNT_BASE = `ATQ_CNT_BASE;
  localparam [15:0] CNT_STRIDE = `ATQ_CNT_STRIDE;
  localparam integer CNT_PORT_LSB = $clog2(CNT_STRIDE);
  localparam integer CNT_SPACE_LSB = CNT_PORT_LSB + `ATQ_PORT_W;
  localparam [CNT_J_W-1:0] CNT_USED = EVW;
  localparam integer CW = `ATQ_CREDIT_W;
  localparam integer QSW = CW + 6;
  localparam integer QUOTA_LIMIT = N_PORTS * (CELL_DEPTH / N_PORTS);
  localparam [QSW-1:0] QUOTA_LIMIT_W = QUOTA_LIMIT[QSW-1:0];
  localparam [7:0] P_QUOTA = `ATQ_P_QUOTA;

  // --------------------------------------------------------------------------
  // APB transfer tracking
  // --------------------------------------------------------------------------
  // The setup phase is also taken in the last reset cycle, so that an access
  // held over reset completes in the first cycle after it, with tready.
  reg                    setup_seen_reg;
  reg                    setup_seen_next;
  reg  [           31:0] rd_data_reg;
  reg  [           31:0] rd_data_next;
  reg                    error_reg;
  reg                    error_next;
  reg                    cnt_wait_reg;
  reg                    cnt_wait_next;
  reg  [           31:0] cnt_hi_latch_reg;
  reg  [           31:0] cnt_hi_latch_next;
  reg                    quota_check_reg;
  reg                    quota_check_next;
  reg  [        QSW-1:0] quota_total_reg;
  reg  [        QSW-1:0] quota_total_next;
  reg  [        QSW-1:0] quota_old_reg;
  reg  [        QSW-1:0] quota_old_next;
  reg  [        QSW-1:0] quota_new_reg;
  reg  [        QSW-1:0] quota_new_next;

  wire                   capture = s_apb_psel && !setup_seen_reg;
  wire                   complete = s_apb_psel && s_apb_penable && setup_seen_reg && !cnt_wait_reg;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  wire [           15:0] word_addr = {s_apb_paddr[15:2], 2'b00};
  wire [`ATQ_PORT_W-1:0] port_sel = s_apb_paddr[11:8];
  wire                   port_valid = ({1'b0, port_sel} < PORTS_5);
  wire                   port_space = (s_apb_paddr[15:12] == PORT_BASE[15:12]) && port_valid;
  wire [`ATQ_PORT_W-1:0] cnt_port_sel = s_apb_paddr[CNT_PORT_LSB+:`ATQ_PORT_W];
  wire [    CNT_J_W-1:0] cnt_j = s_apb_paddr[3+:CNT_J_W];
  wire                   cnt_block = (s_apb_paddr[15:CNT_SPACE_LSB] == CNT_BASE[15:CNT_SPACE_LSB]);
  wire                   cnt_space = cnt_block && ({1'b0, cnt_port_sel} < PORTS_5);
  wire                   cnt_used = cnt_j < CNT_USED;
  wire                   cnt_high = s_apb_paddr[2];
  wire [ PORT_IDX_W-1:0] port_index = port_sel[PORT_IDX_W-1:0];
  wire [  CNT_IDX_W-1:0] cnt_index = {cnt_port_sel[PORT_IDX_W-1:0], cnt_j};
  wire                   strobe_ok = &s_apb_pstrb;
  wire                   quota_word = port_space && (s_apb_paddr[7:6] == P_QUOTA[7:6]);
  wire [        QSW-1:0] new_pair = {6'd0, s_apb_pwdata[CW-1:0]} + {6'd0, s_apb_pwdata[16+:CW]};

  // --------------------------------------------------------------------------
  // Global registers
  // --------------------------------------------------------------------------
  reg                    sched_en_reg;
  reg                    sched_en_next;
  reg  [            3:0] tau_reg;
  reg  [            3:0] tau_next;
  reg  [            4:0] depth_reg;
  reg  [            4:0] depth_next;
  reg  [           15:0] class_wt_reg;
  reg  [           15:0] class_wt_next;
  reg  [`ATQ_PLANES-1:0] plane_enable_reg;
  reg  [`ATQ_PLANES-1:0] plane_enable_next;
  reg                    plane_write_reg;
  reg                    plane_write_next;
  reg  [ `ATQ_AGE_W-1:0] aging_reg;
  reg  [ `ATQ_AGE_W-1:0] aging_next;
  reg  [ `ATQ_LAG_W-1:0] lag_reg;
  reg  [ `ATQ_LAG_W-1:0] lag_next;
  reg  [           15:0] gap_age_reg;
  reg  [           15:0] gap_age_next;
  reg                    inj_enable_reg;
  reg                    inj_enable_next;
  reg                    inj_active_reg;
  reg                    inj_active_next;
  reg                    inj_plane_reg;
  reg                    inj_plane_next;
  reg  [`ATQ_PORT_W-1:0] inj_ingress_reg;
  reg  [`ATQ_PORT_W-1:0] inj_ingress_next;
  reg                    inj_all_reg;
  reg                    inj_all_next;
  reg  [           15:0] inj_count_reg;
  reg  [           15:0] inj_count_next;
  reg  [            8:0] inj_bit_reg;
  reg  [            8:0] inj_bit_next;
  reg  [ `ATQ_IRQ_W-1:0] irq_status_reg;
  reg  [ `ATQ_IRQ_W-1:0] irq_status_next;
  reg  [ `ATQ_IRQ_W-1:0] irq_enable_reg;
  reg  [ `ATQ_IRQ_W-1:0] irq_enable_next;
  reg                    irq_reg;
  reg                    irq_next;
  reg  [    N_PORTS-1:0] in_disable_reg;
  reg  [    N_PORTS-1:0] in_disable_next;
  reg  [    N_PORTS-1:0] out_disable_reg;
  reg  [    N_PORTS-1:0] out_disable_next;
  reg  [    N_PORTS-1:0] in_flush_reg;
  reg  [    N_PORTS-1:0] in_flush_next;
  reg  [    N_PORTS-1:0] out_flush_reg;
  reg  [    N_PORTS-1:0] out_flush_next;
  reg  [           15:0] pmon_window_reg;
  reg  [           15:0] pmon_window_next;
  reg  [            7:0] pmon_thresh_reg;
  reg  [            7:0] pmon_thresh_next;
  reg  [      SAT_W-1:0] sb_cor_reg;
  reg  [      SAT_W-1:0] sb_cor_next;
  reg  [      SAT_W-1:0] sb_unc_reg;
  reg  [      SAT_W-1:0] sb_unc_next;
  reg  [    N_PORTS-1:0] unid_stat_reg;
  reg  [    N_PORTS-1:0] unid_stat_next;

  // --------------------------------------------------------------------------
  // Per-port banks
  // --------------------------------------------------------------------------
  wire [ N_PORTS*32-1:0] port_rd_data;
  wire [    N_PORTS-1:0] port_rd_hit;
  wire [    N_PORTS-1:0] port_wr_reject;
  wire [N_PORTS*QSW-1:0] port_quota_sum;

  wire [           31:0] sel_rd_data = port_rd_data[port_index*32+:32];
  wire                   sel_rd_hit = port_rd_hit[port_index];
  wire                   sel_wr_reject = port_wr_reject[port_index];
  wire [        QSW-1:0] sel_quota_sum = port_quota_sum[port_index*QSW+:QSW];
  wire [        QSW-1:0] old_pair = {6'd0, sel_rd_data[CW-1:0]} + {6'd0, sel_rd_data[16+:CW]};

  // The sum check of a quota write runs in its access cycle on values
  // registered at setup, so that no adder sits behind the APB address.
  wire [        QSW-1:0] quota_sum_new = quota_total_reg - quota_old_reg + quota_new_reg;
  wire                   quota_over = quota_check_reg && (quota_sum_new > QUOTA_LIMIT_W);
  wire                   access_error = error_reg || quota_over;
  wire                   write_ok = complete && s_apb_pwrite && !access_error;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  wire                   cnt_valid;
  wire [           63:0] cnt_value;

  atq_csr_cnt #(
      .N_PORTS(N_PORTS)
  ) u_cnt (
      .clk     (clk),
      .rst     (rst),
      .ev      (ev),
      .rd_req  (capture && cnt_space && cnt_used && !cnt_high && !s_apb_pwrite && !rst),
      .rd_index(cnt_index),
      .rd_valid(cnt_valid),
      .rd_value(cnt_value)
  );

  // --------------------------------------------------------------------------
  // Read data and access check
  // --------------------------------------------------------------------------
  reg [31:0] rd_word;
  reg        mapped;
  reg        writable;
  reg        value_bad;

  always @* begin
    rd_word   = 32'd0;
    mapped    = 1'b1;
    writable  = 1'b1;
    value_bad = 1'b0;

    if (port_space) begin
      rd_word   = sel_rd_data;
      mapped    = sel_rd_hit;
      value_bad = sel_wr_reject;
    end else if (cnt_space) begin
      rd_word  = cnt_hi_latch_reg;
      mapped   = cnt_used;
      writable = 1'b0;
    end else begin
      case (word_addr)
        `ATQ_REG_ID: begin
          rd_word  = `ATQ_ID_VALUE;
          writable = 1'b0;
        end
        `ATQ_REG_CONFIG: begin
          rd_word  = CONFIG;
          writable = 1'b0;
        end
        `ATQ_REG_CTRL: begin
          rd_word[0] = sched_en_reg;
          rd_word[1] = sched_idle;
        end
        `ATQ_REG_TAU: begin
          rd_word[3:0] = tau_reg;
          value_bad = sched_en_reg || !sched_idle || s_apb_pwdata[0] || (s_apb_pwdata[3:0] == 4'd0) ||
                      ({1'b0, s_apb_pwdata[3:0]} >= PORTS_5);
        end
        `ATQ_REG_DEPTH: begin
          rd_word[4:0] = depth_reg;
          value_bad = sched_en_reg || (s_apb_pwdata[4:0] == 5'd0) ||
                      ({1'b0, s_apb_pwdata[4:0]} > {1'b0, PORTS_5});
        end
        `ATQ_REG_CLASS_WT: begin
          rd_word[15:0] = class_wt_reg;
          value_bad = (s_apb_pwdata[3:0] == 4'd0) || (s_apb_pwdata[7:4] == 4'd0) ||
                      (s_apb_pwdata[11:8] == 4'd0) || (s_apb_pwdata[15:12] == 4'd0);
        end
        `ATQ_REG_PLANE_CTRL: begin
          rd_word[1:0] = plane_enable_reg;
          value_bad    = (s_apb_pwdata[1:0] == 2'd0);
        end
        `ATQ_REG_PLANE_STAT: begin
          rd_word[1:0] = planes_in_service;
          rd_word[5:4] = plane_empty;
          rd_word[9:8] = plane_quarantined;
          writable     = 1'b0;
        end
        `ATQ_REG_AGING: begin
          rd_word[7:0] = aging_reg;
          value_bad    = (s_apb_pwdata[7:0] == 8'd0);
        end
        `ATQ_REG_LAG: begin
          rd_word[2:0] = lag_reg;
          value_bad    = (s_apb_pwdata[2:0] == 3'd0);
        end
        `ATQ_REG_GAP_AGE: begin
          rd_word[15:0] = gap_age_reg;
          value_bad     = (s_apb_pwdata[15:0] == 16'd0);
        end
        `ATQ_REG_INJ_CTRL: begin
          rd_word = {
            inj_count_reg, 7'd0, inj_all_reg, inj_ingress_reg, 2'd0, inj_plane_reg, inj_enable_reg
          };
        end
        `ATQ_REG_INJ_BIT: begin
          rd_word[8:0] = inj_bit_reg;
        end
        `ATQ_REG_IRQ_STATUS: begin
          rd_word[`ATQ_IRQ_W-1:0] = irq_status_reg;
        end
        `ATQ_REG_IRQ_ENABLE: begin
          rd_word[`ATQ_IRQ_W-1:0] = irq_enable_reg;
        end
        `ATQ_REG_IN_DISABLE: begin
          rd_word[N_PORTS-1:0] = in_disable_reg;
        end
        `ATQ_REG_OUT_DISABLE: begin
          rd_word[N_PORTS-1:0] = out_disable_reg;
        end
        `ATQ_REG_IN_FLUSH: begin
          rd_word[N_PORTS-1:0] = in_flush_reg;
        end
        `ATQ_REG_OUT_FLUSH: begin
          rd_word[N_PORTS-1:0] = out_flush_reg;
        end
        `ATQ_REG_PMON_WINDOW: begin
          rd_word[15:0] = pmon_window_reg;
          value_bad     = (s_apb_pwdata[15:0] == 16'd0);
        end
        `ATQ_REG_PMON_THRESH: begin
          rd_word[7:0] = pmon_thresh_reg;
          value_bad    = (s_apb_pwdata[7:0] == 8'd0);
        end
        `ATQ_REG_SB_COR: begin
          rd_word = sb_cor_reg;
        end
        `ATQ_REG_SB_UNC: begin
          rd_word = sb_unc_reg;
        end
        `ATQ_REG_UNID_STAT: begin
          rd_word[N_PORTS-1:0] = unid_stat_reg;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Per-port bank instances
  // --------------------------------------------------------------------------
  genvar p;
  generate
    for (p = 0; p < N_PORTS; p = p + 1) begin : g_port
      atq_csr_port #(
          .N_PORTS   (N_PORTS),
          .CELL_DEPTH(CELL_DEPTH)
      ) u_port (
          .clk              (clk),
          .rst              (rst),
          .wr_en            (write_ok && port_space && (port_sel == p)),
          .word             (s_apb_paddr[7:2]),
          .wdata            (s_apb_pwdata),
          .rd_data          (port_rd_data[p*32+:32]),
          .rd_hit           (port_rd_hit[p]),
          .wr_reject        (port_wr_reject[p]),
          .quota_sum        (port_quota_sum[p*QSW+:QSW]),
          .new_quota_sum    (quota_sum_new),
          .cfg_voq_thresh   (cfg_voq_thresh[p*`ATQ_CREDIT_W+:`ATQ_CREDIT_W]),
          .cfg_class_thresh (cfg_class_thresh[p*4*`ATQ_CREDIT_W+:4*`ATQ_CREDIT_W]),
          .cfg_prot_bucket  (cfg_prot_bucket[p*32+:32]),
          .cfg_shaper       (cfg_shaper[p*32+:32]),
          .cfg_class_quantum(cfg_class_quantum[p*24+:24]),
          .cfg_in_weight    (cfg_in_weight[p*N_PORTS*4+:N_PORTS*4]),
          .cfg_quota        (cfg_quota[p*N_PORTS*2*`ATQ_CREDIT_W+:N_PORTS*2*`ATQ_CREDIT_W])
      );
    end
  endgenerate


  always @* begin
    setup_seen_next   = setup_seen_reg;
    rd_data_next      = rd_data_reg;
    error_next        = error_reg;
    cnt_wait_next     = cnt_wait_reg;
    cnt_hi_latch_next = cnt_hi_latch_reg;
    quota_check_next  = quota_check_reg;
    quota_total_next  = quota_total_reg;
    quota_old_next    = quota_old_reg;
    quota_new_next    = quota_new_reg;

    if (!s_apb_psel || complete) begin
      setup_seen_next = 1'b0;
      cnt_wait_next   = 1'b0;
    end else if (capture) begin
      setup_seen_next  = 1'b1;
      rd_data_next     = rd_word;
      cnt_wait_next    = cnt_space && cnt_used && !cnt_high && !s_apb_pwrite && !rst;
      error_next       = !mapped || (s_apb_pwrite && (!writable || !strobe_ok || value_bad));
      quota_check_next = quota_word && s_apb_pwrite;
      quota_total_next = sel_quota_sum;
      quota_old_next   = old_pair;
      quota_new_next   = new_pair;
    end else if (cnt_wait_reg && cnt_valid) begin
      rd_data_next      = cnt_value[31:0];
      cnt_hi_latch_next = cnt_value[63:32];
      cnt_wait_next     = 1'b0;
    end
  end

  // A counter low-word read holds PREADY low for three cycles while its value
  // is summed, so that PRDATA always comes straight from a register.
  assign s_apb_pready  = complete;
  assign s_apb_prdata  = rd_data_reg;
  assign s_apb_pslverr = complete && access_error;

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------
  wire                     global_write = write_ok && !port_space && !cnt_space;

  wire                     wr_ctrl = global_write && (word_addr == `ATQ_REG_CTRL);
  wire                     wr_tau = global_write && (word_addr == `ATQ_REG_TAU);
  wire                     wr_depth = global_write && (word_addr == `ATQ_REG_DEPTH);
  wire                     wr_class_wt = global_write && (word_addr == `ATQ_REG_CLASS_WT);
  wire                     wr_plane_ctrl = global_write && (word_addr == `ATQ_REG_PLANE_CTRL);
  wire                     wr_aging = global_write && (word_addr == `ATQ_REG_AGING);
  wire                     wr_lag = global_write && (word_addr == `ATQ_REG_LAG);
  wire                     wr_gap_age = global_write && (word_addr == `ATQ_REG_GAP_AGE);
  wire                     wr_inj_ctrl = global_write && (word_addr == `ATQ_REG_INJ_CTRL);
  wire                     wr_inj_bit = global_write && (word_addr == `ATQ_REG_INJ_BIT);
  wire                     wr_irq_status = global_write && (word_addr == `ATQ_REG_IRQ_STATUS);
  wire                     wr_irq_enable = global_write && (word_addr == `ATQ_REG_IRQ_ENABLE);
  wire                     wr_in_disable = global_write && (word_addr == `ATQ_REG_IN_DISABLE);
  wire                     wr_out_disable = global_write && (word_addr == `ATQ_REG_OUT_DISABLE);
  wire                     wr_in_flush = global_write && (word_addr == `ATQ_REG_IN_FLUSH);
  wire                     wr_out_flush = global_write && (word_addr == `ATQ_REG_OUT_FLUSH);
  wire                     wr_pmon_window = global_write && (word_addr == `ATQ_REG_PMON_WINDOW);
  wire                     wr_pmon_thresh = global_write && (word_addr == `ATQ_REG_PMON_THRESH);
  wire                     wr_sb_cor = global_write && (word_addr == `ATQ_REG_SB_COR);
  wire                     wr_sb_unc = global_write && (word_addr == `ATQ_REG_SB_UNC);
  wire                     wr_unid_stat = global_write && (word_addr == `ATQ_REG_UNID_STAT);

  // --------------------------------------------------------------------------
  // Event reduction
  // --------------------------------------------------------------------------
  reg     [`ATQ_IRQ_W-1:0] irq_set;
  reg     [           4:0] inj_decrement;
  reg     [       SAT_W:0] sb_cor_sum;
  reg     [       SAT_W:0] sb_unc_sum;
  reg     [           8:0] sb_cor_step;
  reg     [           8:0] sb_unc_step;
  integer                  k;

  always @* begin
    irq_set                      = {`ATQ_IRQ_W{1'b0}};
    irq_set[`ATQ_IRQ_PLANE0_ERR] = irq_plane_err[0];
    irq_set[`ATQ_IRQ_PLANE1_ERR] = irq_plane_err[1];
    irq_set[`ATQ_IRQ_PLANE0_DRN] = irq_plane_drained[0];
    irq_set[`ATQ_IRQ_PLANE1_DRN] = irq_plane_drained[1];
    irq_set[`ATQ_IRQ_FLUSH_DONE] = |(in_flush_reg & in_flush_done) | |(out_flush_reg & flush_done);
    irq_set[`ATQ_IRQ_UNID]       = |unid_fail;
    inj_decrement                = 5'd0;
    for (k = 0; k < N_PORTS; k = k + 1) begin
      if (ev[k*EVW+`ATQ_EV_ING_ECC_UNC]) irq_set[`ATQ_IRQ_ING_ECC] = 1'b1;
      if (ev[k*EVW+`ATQ_EV_EGR_ECC_UNC]) irq_set[`ATQ_IRQ_EGR_ECC] = 1'b1;
      if (ev[k*EVW+`ATQ_EV_RSQ_GAP]) irq_set[`ATQ_IRQ_GAP] = 1'b1;
      if (ev[k*EVW+`ATQ_EV_RASM_CRC]) irq_set[`ATQ_IRQ_READ_CRC] = 1'b1;
      inj_decrement = inj_decrement + {4'd0, inj_done[k]};
    end

    sb_cor_step = {1'b0, sb_cor_count[7:0]} + {1'b0, sb_cor_count[15:8]};
    sb_unc_step = {1'b0, sb_unc_count[7:0]} + {1'b0, sb_unc_count[15:8]};
    sb_cor_sum  = {1'b0, sb_cor_reg} + {{(SAT_W - 8) {1'b0}}, sb_cor_step};
    sb_unc_sum  = {1'b0, sb_unc_reg} + {{(SAT_W - 8) {1'b0}}, sb_unc_step};
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  // AGING above its maximum is written as the maximum, because the twin
  // record timer has no tick period for a larger value.
  wire [`ATQ_AGE_W-1:0] aging_clamped = (s_apb_pwdata[7:0] > `ATQ_AGING_MAX) ?
      `ATQ_AGING_MAX : s_apb_pwdata[7:0];

  always @* begin
    sched_en_next     = wr_ctrl ? s_apb_pwdata[0] : sched_en_reg;
    tau_next          = wr_tau ? s_apb_pwdata[3:0] : tau_reg;
    depth_next        = wr_depth ? s_apb_pwdata[4:0] : depth_reg;
    class_wt_next     = wr_class_wt ? s_apb_pwdata[15:0] : class_wt_reg;
    plane_enable_next = wr_plane_ctrl ? s_apb_pwdata[1:0] : plane_enable_reg;
    plane_write_next  = wr_plane_ctrl;
    aging_next        = wr_aging ? aging_clamped : aging_reg;
    lag_next          = wr_lag ? s_apb_pwdata[2:0] : lag_reg;
    gap_age_next      = wr_gap_age ? s_apb_pwdata[15:0] : gap_age_reg;
    inj_bit_next      = wr_inj_bit ? s_apb_pwdata[8:0] : inj_bit_reg;
    irq_enable_next   = wr_irq_enable ? s_apb_pwdata[`ATQ_IRQ_W-1:0] : irq_enable_reg;
    in_disable_next   = wr_in_disable ? s_apb_pwdata[N_PORTS-1:0] : in_disable_reg;
    out_disable_next  = wr_out_disable ? s_apb_pwdata[N_PORTS-1:0] : out_disable_reg;
    pmon_window_next  = wr_pmon_window ? s_apb_pwdata[15:0] : pmon_window_reg;
    pmon_thresh_next  = wr_pmon_thresh ? s_apb_pwdata[7:0] : pmon_thresh_reg;

    // Injection control, a write wins over a decrement in the same cycle
    inj_plane_next    = inj_plane_reg;
    inj_ingress_next  = inj_ingress_reg;
    inj_all_next      = inj_all_reg;
    inj_enable_next   = inj_enable_reg;
    inj_count_next    = inj_count_reg;
    if (wr_inj_ctrl) begin
      inj_enable_next  = s_apb_pwdata[0];
      inj_plane_next   = s_apb_pwdata[1];
      inj_ingress_next = s_apb_pwdata[7:4];
      inj_all_next     = s_apb_pwdata[8];
      inj_count_next   = s_apb_pwdata[31:16];
    end else if (inj_decrement != 5'd0) begin
      inj_count_next = ({11'd0, inj_decrement} >= inj_count_reg) ? 16'd0 :
                       inj_count_reg - {11'd0, inj_decrement};
      if (inj_count_next == 16'd0) inj_enable_next = 1'b0;
    end
    inj_active_next = inj_enable_next && (inj_count_next != 16'd0);

    // Flush bits, a new request wins over a completion
    in_flush_next  = (in_flush_reg & ~in_flush_done) |
                     (wr_in_flush ? s_apb_pwdata[N_PORTS-1:0] : {N_PORTS{1'b0}});
    out_flush_next = (out_flush_reg & ~flush_done) | flush_req;

    // Cells of no identity, a hardware set wins over a clear
    unid_stat_next = (unid_stat_reg &
                      ~(wr_unid_stat ? s_apb_pwdata[N_PORTS-1:0] : {N_PORTS{1'b0}})) |
                     unid_fail;

    // Interrupts, a hardware set wins over a clear
    irq_status_next = (irq_status_reg &
                       ~(wr_irq_status ? s_apb_pwdata[`ATQ_IRQ_W-1:0] : {`ATQ_IRQ_W{1'b0}})) |
                      irq_set;
    irq_next = |(irq_status_next & irq_enable_next);

    // Sideband error totals saturate. The clear selects only at the end,
    // because the write decode arrives late from the APB inputs.
    if (wr_sb_cor) begin
      sb_cor_next = {{(SAT_W - 9) {1'b0}}, sb_cor_step};
    end else begin
      sb_cor_next = sb_cor_sum[SAT_W] ? {SAT_W{1'b1}} : sb_cor_sum[SAT_W-1:0];
    end
    if (wr_sb_unc) begin
      sb_unc_next = {{(SAT_W - 9) {1'b0}}, sb_unc_step};
    end else begin
      sb_unc_next = sb_unc_sum[SAT_W] ? {SAT_W{1'b1}} : sb_unc_sum[SAT_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst && !rst_last) begin
      setup_seen_reg   <= 1'b0;
      rd_data_reg      <= 32'd0;
      error_reg        <= 1'b0;
      cnt_wait_reg     <= 1'b0;
      cnt_hi_latch_reg <= 32'd0;
      quota_check_reg  <= 1'b0;
      quota_total_reg  <= {QSW{1'b0}};
      quota_old_reg    <= {QSW{1'b0}};
      quota_new_reg    <= {QSW{1'b0}};
    end else begin
      setup_seen_reg   <= setup_seen_next;
      rd_data_reg      <= rd_data_next;
      error_reg        <= error_next;
      cnt_wait_reg     <= cnt_wait_next;
      cnt_hi_latch_reg <= cnt_hi_latch_next;
      quota_check_reg  <= quota_check_next;
      quota_total_reg  <= quota_total_next;
      quota_old_reg    <= quota_old_next;
      quota_new_reg    <= quota_new_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sched_en_reg     <= 1'b1;
      tau_reg          <= `ATQ_RST_TAU;
      depth_reg        <= `ATQ_RST_DEPTH;
      class_wt_reg     <= `ATQ_RST_CLASS_WT;
      plane_enable_reg <= {`ATQ_PLANES{1'b1}};
      plane_write_reg  <= 1'b0;
      aging_reg        <= `ATQ_RST_AGING;
      lag_reg          <= `ATQ_RST_LAG;
      gap_age_reg      <= `ATQ_RST_GAP_AGE;
      inj_enable_reg   <= 1'b0;
      inj_active_reg   <= 1'b0;
      inj_plane_reg    <= 1'b0;
      inj_ingress_reg  <= {`ATQ_PORT_W{1'b0}};
      inj_all_reg      <= 1'b0;
      inj_count_reg    <= 16'd0;
      inj_bit_reg      <= 9'd0;
      irq_status_reg   <= {`ATQ_IRQ_W{1'b0}};
      irq_enable_reg   <= {`ATQ_IRQ_W{1'b0}};
      irq_reg          <= 1'b0;
      in_disable_reg   <= {N_PORTS{1'b0}};
      out_disable_reg  <= {N_PORTS{1'b0}};
      in_flush_reg     <= {N_PORTS{1'b0}};
      out_flush_reg    <= {N_PORTS{1'b0}};
      pmon_window_reg  <= `ATQ_RST_PMON_WINDOW;
      pmon_thresh_reg  <= `ATQ_RST_PMON_THRESH;
      sb_cor_reg       <= {SAT_W{1'b0}};
      sb_unc_reg       <= {SAT_W{1'b0}};
      unid_stat_reg    <= {N_PORTS{1'b0}};
    end else begin
      sched_en_reg     <= sched_en_next;
      tau_reg          <= tau_next;
      depth_reg        <= depth_next;
      class_wt_reg     <= class_wt_next;
      plane_enable_reg <= plane_enable_next;
      plane_write_reg  <= plane_write_next;
      aging_reg        <= aging_next;
      lag_reg          <= lag_next;
      gap_age_reg      <= gap_age_next;
      inj_enable_reg   <= inj_enable_next;
      inj_active_reg   <= inj_active_next;
      inj_plane_reg    <= inj_plane_next;
      inj_ingress_reg  <= inj_ingress_next;
      inj_all_reg      <= inj_all_next;
      inj_count_reg    <= inj_count_next;
      inj_bit_reg      <= inj_bit_next;
      irq_status_reg   <= irq_status_next;
      irq_enable_reg   <= irq_enable_next;
      irq_reg          <= irq_next;
      in_disable_reg   <= in_disable_next;
      out_disable_reg  <= out_disable_next;
      in_flush_reg     <= in_flush_next;
      out_flush_reg    <= out_flush_next;
      pmon_window_reg  <= pmon_window_next;
      pmon_thresh_reg  <= pmon_thresh_next;
      sb_cor_reg       <= sb_cor_next;
      sb_unc_reg       <= sb_unc_next;
      unid_stat_reg    <= unid_stat_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign irq              = irq_reg;
  assign cfg_sched_en     = sched_en_reg;
  assign cfg_tau          = tau_reg;
  assign cfg_depth        = depth_reg;
  assign cfg_class_wt     = class_wt_reg;
  assign cfg_plane_enable = plane_enable_reg;
  assign plane_ctrl_write = plane_write_reg;
  assign cfg_aging        = aging_reg;
  assign cfg_lag          = lag_reg;
  assign cfg_gap_age      = gap_age_reg;
  assign cfg_inj_enable   = inj_active_reg;
  assign cfg_inj_plane    = inj_plane_reg;
  assign cfg_inj_ingress  = inj_ingress_reg;
  assign cfg_inj_all      = inj_all_reg;
  assign cfg_inj_bit      = inj_bit_reg;
  assign cfg_in_disable   = in_disable_reg;
  assign cfg_out_disable  = out_disable_reg;
  assign cfg_in_flush     = in_flush_reg;
  assign flush_req        = wr_out_flush ? s_apb_pwdata[N_PORTS-1:0] : {N_PORTS{1'b0}};
  assign cfg_pmon_window  = pmon_window_reg;
  assign cfg_pmon_thresh  = pmon_thresh_reg;

endmodule
