// ============================================================================
// atq_pmon_link.v : CRC and sideband check of one outlet
// ============================================================================
`include "atq_defs.vh"

module atq_pmon_link (
    input wire                        clk,
    input wire                        rst,
    input wire [`ATQ_SLOT_CYCLES-1:0] phase_ahead,

    input wire                      s_valid,
    input wire [   `ATQ_BEAT_W-1:0] s_data,
    input wire [`ATQ_SB_CODE_W-1:0] s_sb,

    output wire                      chk_valid,
    output wire                      chk_crc_ok,
    output wire                      chk_sb_ok,
    output wire [`ATQ_SB_DATA_W-1:0] chk_sb_id,
    output wire                      chk_sb_unc
);

  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam LAST_PHASE = SLOT_CYCLES - 1;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;
  localparam [`ATQ_CRC_W-1:0] CRC_INIT = 32'hFFFFFFFF;

  // --------------------------------------------------------------------------
  // Slot phase copy
  // --------------------------------------------------------------------------
  reg [SLOT_CYCLES-1:0] phase_reg;

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) phase_reg <= PHASE_FIRST;
      else phase_reg <= phase_ahead;
    end

  wire phase_start = phase_reg[0];
  wire phase_last = phase_reg[LAST_PHASE];

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg active_reg;
  reg active_next;
  reg [`ATQ_CRC_W-1:0] crc_reg;
  reg [`ATQ_CRC_W-1:0] crc_next;
  reg [`ATQ_CRC_W-1:0] header_crc_reg;
  reg [`ATQ_CRC_W-1:0] header_crc_next;
  reg sb_ok_reg;
  reg sb_ok_next;
  reg sb_unc_reg;
  reg sb_unc_next;
  reg [`ATQ_SB_DATA_W-1:0] sb_id_reg;
  reg [`ATQ_SB_DATA_W-1:0] sb_id_next;
  reg done_reg;
  reg done_next;
  reg crc_ok_reg;
  reg crc_ok_next;

  // --------------------------------------------------------------------------
  // CRC over the beat
  // --------------------------------------------------------------------------
  wire header_beat = s_valid && phase_start;
  wire [`ATQ_BEAT_W-1:0] crc_data = header_beat ? {{`ATQ_CRC_W{1'b0}}, s_data[`ATQ_BEAT_W-`ATQ_CRC_W-1:0]} : s_data;
  wire [`ATQ_CRC_W-1:0] crc_start = header_beat ? CRC_INIT : crc_reg;
  wire [`ATQ_CRC_W-1:0] crc_step;

  atq_crc32_step u_crc (
      .crc_in (crc_start),
      .data   (crc_data),
      .crc_out(crc_step)
  );

  // --------------------------------------------------------------------------
  // Sideband against header
  // --------------------------------------------------------------------------
  wire [`ATQ_SB_DATA_W-1:0] sb_data;
  wire                      sb_uncorrectable;
  wire                      unused_sb_corrected;

  atq_secded_dec #(
      .DATA_W(`ATQ_SB_DATA_W)
  ) u_sb_dec (
      .code         (s_sb),
      .data         (sb_data),
      .corrected    (unused_sb_corrected),
      .uncorrectable(sb_uncorrectable)
  );

  wire sb_match = (sb_data[`ATQ_SB_DEST] == s_data[`ATQ_HDR_DEST])
               && (sb_data[`ATQ_SB_SRC] == s_data[`ATQ_HDR_SRC])
               && (sb_data[`ATQ_SB_CLASS] == s_data[`ATQ_HDR_CLASS])
               && (sb_data[`ATQ_SB_PAIRED] == s_data[`ATQ_HDR_PAIRED])
               && (sb_data[`ATQ_SB_PAIR] == s_data[`ATQ_HDR_PAIR])
               && (sb_data[`ATQ_SB_PROT] == s_data[`ATQ_HDR_PROT]);

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  // A cell that loses valid before its last beat gets no verdict.
  always @* begin
    active_next     = active_reg && s_valid && !phase_last;
    crc_next        = crc_reg;
    header_crc_next = header_crc_reg;
    sb_ok_next      = sb_ok_reg;
    sb_unc_next     = sb_unc_reg;
    sb_id_next      = sb_id_reg;
    done_next       = 1'b0;
    crc_ok_next     = crc_ok_reg;

    if (header_beat) begin
      active_next     = 1'b1;
      crc_next        = crc_step;
      header_crc_next = s_data[`ATQ_HDR_CRC];
      sb_ok_next      = !sb_uncorrectable && sb_match;
      sb_unc_next     = sb_uncorrectable;
      sb_id_next      = sb_data;
    end else if (active_reg && s_valid) begin
      crc_next = crc_step;
      if (phase_last) begin
        done_next   = 1'b1;
        crc_ok_next = ~crc_step == header_crc_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= 1'b0;
      crc_reg        <= {`ATQ_CRC_W{1'b0}};
      header_crc_reg <= {`ATQ_CRC_W{1'b0}};
      sb_ok_reg      <= 1'b0;
      sb_unc_reg     <= 1'b0;
      sb_id_reg      <= {`ATQ_SB_DATA_W{1'b0}};
      done_reg       <= 1'b0;
      crc_ok_reg     <= 1'b0;
    end else begin
      active_reg     <= active_next;
      crc_reg        <= crc_next;
      header_crc_reg <= header_crc_next;
      sb_ok_reg      <= sb_ok_next;
      sb_unc_reg     <= sb_unc_next;
      sb_id_reg      <= sb_id_next;
      done_reg       <= done_next;
      crc_ok_reg     <= crc_ok_next;
    end
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  assign chk_valid  = done_reg;
  assign chk_crc_ok = crc_ok_reg;
  assign chk_sb_ok  = sb_ok_reg;
  assign chk_sb_id  = sb_id_reg;
  assign chk_sb_unc = sb_unc_reg;

endmodule
