// ============================================================================
// atq_ing_seg.v : ingress segmentation into buffer cells
// ============================================================================
`include "atq_defs.vh"

module atq_ing_seg #(
    parameter N_PORTS = 16,
    parameter ADDR_W  = 10
) (
    input wire clk,
    input wire rst,

    // Ingress stream
    input  wire                    s_axis_tvalid,
    output wire                    s_axis_tready,
    input  wire [ `ATQ_BEAT_W-1:0] s_axis_tdata,
    input  wire [ `ATQ_KEEP_W-1:0] s_axis_tkeep,
    input  wire                    s_axis_tlast,
    input  wire [`ATQ_TUSER_W-1:0] s_axis_tuser,

    // Configuration
    input wire               cfg_in_disable,
    input wire [N_PORTS-1:0] cfg_out_disable,
    input wire               cfg_flush_any,
    input wire [N_PORTS-1:0] cfg_out_flush,

    // Cell allocation
    input  wire              alloc_valid,
    input  wire [ADDR_W-1:0] alloc_addr,
    input  wire              alloc_wait,
    output wire              alloc_take,

    // Write path space
    input wire path_ready,

    // Cell write
    output wire                      cell_write_valid,
    output wire [        ADDR_W-1:0] cell_write_addr,
    output wire [`ATQ_PAYLOAD_W-1:0] cell_write_data,

    // Chain link inside a packet
    output wire              link_we,
    output wire [ADDR_W-1:0] link_addr,
    output wire [ADDR_W-1:0] link_next,

    // Packet descriptor, one cycle after tlast
    output wire                   pkt_valid,
    output wire [ `ATQ_VOQ_W-1:0] pkt_voq,
    output wire [  `ATQ_VOQS-1:0] pkt_select,
    output wire [ `ATQ_INDEX_W:0] pkt_cells,
    output wire [ `ATQ_LEN_W-1:0] pkt_len,
    output wire [     ADDR_W-1:0] pkt_head,
    output wire [     ADDR_W-1:0] pkt_tail,
    output wire                   pkt_drop,
    output wire [`ATQ_DROP_W-1:0] pkt_reason
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam KEEP_W = `ATQ_KEEP_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam CLASS_W = `ATQ_CLASS_W;
  localparam CELLS_W = `ATQ_INDEX_W + 1;
  localparam LEN_W = `ATQ_LEN_W;
  localparam BEATS_W = 7;
  localparam LANES = `ATQ_PAYLOAD_BEATS;
  localparam [LANES-1:0] POSITION_FIRST = 1;
  localparam [`ATQ_VOQS-1:0] VOQ_FIRST = 1;
  localparam [BEATS_W-1:0] MAX_BEATS = 7'd96;
  localparam integer PORTS_INT = N_PORTS;
  localparam [PORT_W:0] PORTS = PORTS_INT[PORT_W:0];

  // --------------------------------------------------------------------------
  // Packet state
  // --------------------------------------------------------------------------
  reg active_reg;
  reg active_next;
  reg [BEATS_W-1:0] beats_reg;
  reg [BEATS_W-1:0] beats_next;
  reg [PORT_W-1:0] dest_reg;
  reg [PORT_W-1:0] dest_next;
  reg [CLASS_W-1:0] class_reg;
  reg [CLASS_W-1:0] class_next;
  reg in_dis_reg;
  reg in_dis_next;
  reg dest_bad_reg;
  reg dest_bad_next;
  reg keep_err_reg;
  reg keep_err_next;
  reg oversize_reg;
  reg oversize_next;
  reg full_reg;
  reg full_next;
  reg [CELLS_W-1:0] cells_reg;
  reg [CELLS_W-1:0] cells_next;
  reg cur_valid_reg;
  reg cur_valid_next;
  reg [ADDR_W-1:0] cur_reg;
  reg [ADDR_W-1:0] cur_next;
  reg [ADDR_W-1:0] head_reg;
  reg [ADDR_W-1:0] head_next;
  reg [3*BEAT_W-1:0] stage_reg;
  reg [3*BEAT_W-1:0] stage_next;

  reg [LANES*LANES-1:0] lane_position_reg;
  wire [LANES-1:0] position_next = POSITION_FIRST << beats_next[1:0];

  // Descriptor
  reg pkt_valid_reg;
  reg pkt_valid_next;
  reg [`ATQ_VOQ_W-1:0] pkt_voq_reg;
  reg [`ATQ_VOQ_W-1:0] pkt_voq_next;
  reg [`ATQ_VOQS-1:0] pkt_select_reg;
  reg [`ATQ_VOQS-1:0] pkt_select_next;
  reg [CELLS_W-1:0] pkt_cells_reg;
  reg [CELLS_W-1:0] pkt_cells_next;
  reg [LEN_W-1:0] pkt_len_reg;
  reg [LEN_W-1:0] pkt_len_next;
  reg [ADDR_W-1:0] pkt_head_reg;
  reg [ADDR_W-1:0] pkt_head_next;
  reg [ADDR_W-1:0] pkt_tail_reg;
  reg [ADDR_W-1:0] pkt_tail_next;
  reg pkt_drop_reg;
  reg pkt_drop_next;
  reg [`ATQ_DROP_W-1:0] pkt_reason_reg;
  reg [`ATQ_DROP_W-1:0] pkt_reason_next;

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  wire accept = s_axis_tvalid && s_axis_tready;
  wire first = !active_reg;
  wire [1:0] position = beats_reg[1:0];
  wire cell_slot = position == 2'd0;
  wire [PORT_W-1:0] dest_now = first ? s_axis_tuser[`ATQ_TUSER_DEST] : dest_reg;
  wire [CLASS_W-1:0] class_now = first ? s_axis_tuser[`ATQ_TUSER_CLASS] : class_reg;
  wire in_dis_now = first ? cfg_in_disable : in_dis_reg;
  wire dest_bad_now = first ? ({1'b0, s_axis_tuser[`ATQ_TUSER_DEST]} >= PORTS) : dest_bad_reg;

  wire [KEEP_W-1:0] keep_plus = s_axis_tkeep + {{(KEEP_W - 1) {1'b0}}, 1'b1};
  wire keep_full = &s_axis_tkeep;
  wire                  keep_contiguous = (s_axis_tkeep != {KEEP_W{1'b0}}) &&
                                          ((keep_plus & s_axis_tkeep) == {KEEP_W{1'b0}});
  wire beat_keep_err = s_axis_tlast ? !keep_contiguous : !keep_full;
  wire keep_err_now = keep_err_reg || beat_keep_err;
  wire oversize_now = oversize_reg || (beats_reg == MAX_BEATS);
  wire discard_now = in_dis_now || dest_bad_now || keep_err_now || oversize_now || full_reg;
  wire discard_reg = in_dis_reg || dest_bad_reg || keep_err_reg || oversize_reg || full_reg;

  wire want_cell = cell_slot && !discard_now;
  wire no_place = accept && want_cell && !alloc_valid;
  wire cur_valid_now = cell_slot ? (want_cell && alloc_valid) : cur_valid_reg;
  wire [ADDR_W-1:0] cur_now = (want_cell && alloc_valid) ? alloc_addr : cur_reg;
  wire cell_end = (position == 2'd3) || s_axis_tlast;

  // Bytes in the last beat, valid for a contiguous tkeep
  reg [4:0] keep_bytes;
  integer byte_index;
  always @* begin
    keep_bytes = 5'd0;
    for (byte_index = 0; byte_index < KEEP_W; byte_index = byte_index + 1) begin
      keep_bytes = keep_bytes + {4'd0, s_axis_tkeep[byte_index]};
    end
  end

  reg [BEAT_W-1:0] beat_masked;
  always @* begin
    for (byte_index = 0; byte_index < KEEP_W; byte_index = byte_index + 1) begin
      beat_masked[byte_index*8+:8] = s_axis_tdata[byte_index*8+:8] & {8{s_axis_tkeep[byte_index]}};
    end
  end

  // --------------------------------------------------------------------------
  // Stall control
  // --------------------------------------------------------------------------
  // A cell start waits while a free place is still on its way to the
  // allocator, because taking the beat then would drop the packet as full.
  wire start_expected = cell_slot && (beats_reg != MAX_BEATS) && !(active_reg && discard_reg);

  assign s_axis_tready = !rst && path_ready && !(start_expected && alloc_wait);

  // --------------------------------------------------------------------------
  // Cell assembly
  // --------------------------------------------------------------------------
  // Beat b of the cell is staged below the position, the input beat at the
  // position and zero above it. Each beat lane has its own copy of the
  // position decode, because the select loads every bit of the lane.
  reg     [`ATQ_PAYLOAD_W-1:0] cell_data;
  reg     [         LANES-1:0] lane_below;
  integer                      lane;
  integer                      upper;
  integer                      stage_lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_below[lane] = 1'b0;
      for (upper = lane + 1; upper < LANES; upper = upper + 1) begin
        lane_below[lane] = lane_below[lane] | lane_position_reg[lane*LANES+upper];
      end
      if (lane_below[lane]) begin
        cell_data[lane*BEAT_W+:BEAT_W] = stage_reg[lane*BEAT_W+:BEAT_W];
      end else if (lane_position_reg[lane*LANES+lane]) begin
        cell_data[lane*BEAT_W+:BEAT_W] = beat_masked;
      end else begin
        cell_data[lane*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      end
    end
  end

  assign alloc_take       = accept && want_cell && alloc_valid;
  assign cell_write_valid = accept && cell_end && cur_valid_now;
  assign cell_write_addr  = cur_now;
  assign cell_write_data  = cell_data;

  assign link_we          = alloc_take && (cells_reg != {CELLS_W{1'b0}});
  assign link_addr        = cur_reg;
  assign link_next        = alloc_addr;

  // --------------------------------------------------------------------------
  // Drop reason known at tlast
  // --------------------------------------------------------------------------
  wire [`ATQ_MAX_PORTS-1:0] out_dis_wide = {{(`ATQ_MAX_PORTS - N_PORTS) {1'b0}}, cfg_out_disable};
  wire [`ATQ_MAX_PORTS-1:0] out_flush_wide = {{(`ATQ_MAX_PORTS - N_PORTS) {1'b0}}, cfg_out_flush};
  wire                      full_now = full_reg || no_place;

  reg                       drop_now;
  reg  [   `ATQ_DROP_W-1:0] reason_now;
  always @* begin
    drop_now   = 1'b1;
    reason_now = `ATQ_DROP_FULL;
    if (in_dis_now) begin
      reason_now = `ATQ_DROP_IN_DIS;
    end else if (dest_bad_now) begin
      reason_now = `ATQ_DROP_DEST;
    end else if (keep_err_now) begin
      reason_now = `ATQ_DROP_TKEEP;
    end else if (oversize_now) begin
      reason_now = `ATQ_DROP_OVERSIZE;
    end else if (out_dis_wide[dest_now]) begin
      reason_now = `ATQ_DROP_OUT_DIS;
    end else if (cfg_flush_any || out_flush_wide[dest_now]) begin
      reason_now = `ATQ_DROP_FLUSH;
    end else if (!full_now) begin
      drop_now = 1'b0;
    end
  end

  wire [LEN_W-1:0] len_now = {beats_reg, 4'd0} + {{(LEN_W - 5) {1'b0}}, keep_bytes};

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @* begin
    active_next     = active_reg;
    beats_next      = beats_reg;
    dest_next       = dest_reg;
    class_next      = class_reg;
    in_dis_next     = in_dis_reg;
    dest_bad_next   = dest_bad_reg;
    keep_err_next   = keep_err_reg;
    oversize_next   = oversize_reg;
    full_next       = full_reg;
    cells_next      = cells_reg;
    cur_valid_next  = cur_valid_reg;
    cur_next        = cur_reg;
    head_next       = head_reg;
    stage_next      = stage_reg;
    pkt_valid_next  = 1'b0;
    pkt_voq_next    = pkt_voq_reg;
    pkt_select_next = pkt_select_reg;
    pkt_cells_next  = pkt_cells_reg;
    pkt_len_next    = pkt_len_reg;
    pkt_head_next   = pkt_head_reg;
    pkt_tail_next   = pkt_tail_reg;
    pkt_drop_next   = pkt_drop_reg;
    pkt_reason_next = pkt_reason_reg;

    // The loop runs in every pass so that its index is never held as a latch
    for (stage_lane = 0; stage_lane < LANES - 1; stage_lane = stage_lane + 1) begin
      if (accept && lane_position_reg[stage_lane*LANES+stage_lane]) begin
        stage_next[stage_lane*BEAT_W+:BEAT_W] = beat_masked;
      end
    end

    if (accept) begin
      // Beat bookkeeping
      dest_next      = dest_now;
      class_next     = class_now;
      in_dis_next    = in_dis_now;
      dest_bad_next  = dest_bad_now;
      keep_err_next  = keep_err_now;
      oversize_next  = oversize_now;
      full_next      = full_now;
      cur_valid_next = cur_valid_now;
      cur_next       = cur_now;
      if (alloc_take) begin
        cells_next = cells_reg + 1'b1;
        if (cells_reg == {CELLS_W{1'b0}}) head_next = alloc_addr;
      end

      // Packet end
      if (s_axis_tlast) begin
        active_next     = 1'b0;
        beats_next      = {BEATS_W{1'b0}};
        keep_err_next   = 1'b0;
        oversize_next   = 1'b0;
        full_next       = 1'b0;
        cells_next      = {CELLS_W{1'b0}};
        pkt_valid_next  = 1'b1;
        pkt_voq_next    = {class_now, dest_now};
        pkt_select_next = VOQ_FIRST << {class_now, dest_now};
        pkt_cells_next  = cells_reg + {{(CELLS_W - 1) {1'b0}}, alloc_take};
        pkt_len_next    = len_now;
        pkt_head_next   = (cells_reg == {CELLS_W{1'b0}}) ? alloc_addr : head_reg;
        pkt_tail_next   = cur_now;
        pkt_drop_next   = drop_now;
        pkt_reason_next = reason_now;
      end else begin
        active_next = 1'b1;
        if (beats_reg != MAX_BEATS) beats_next = beats_reg + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= 1'b0;
      beats_reg      <= {BEATS_W{1'b0}};
      dest_reg       <= {PORT_W{1'b0}};
      class_reg      <= {CLASS_W{1'b0}};
      in_dis_reg     <= 1'b0;
      dest_bad_reg   <= 1'b0;
      keep_err_reg   <= 1'b0;
      oversize_reg   <= 1'b0;
      full_reg       <= 1'b0;
      cells_reg      <= {CELLS_W{1'b0}};
      cur_valid_reg  <= 1'b0;
      pkt_valid_reg  <= 1'b0;
      pkt_select_reg <= {`ATQ_VOQS{1'b0}};
      pkt_cells_reg  <= {CELLS_W{1'b0}};
      pkt_drop_reg   <= 1'b0;
      pkt_reason_reg <= {`ATQ_DROP_W{1'b0}};
    end else begin
      active_reg     <= active_next;
      beats_reg      <= beats_next;
      dest_reg       <= dest_next;
      class_reg      <= class_next;
      in_dis_reg     <= in_dis_next;
      dest_bad_reg   <= dest_bad_next;
      keep_err_reg   <= keep_err_next;
      oversize_reg   <= oversize_next;
      full_reg       <= full_next;
      cells_reg      <= cells_next;
      cur_valid_reg  <= cur_valid_next;
      pkt_valid_reg  <= pkt_valid_next;
      pkt_select_reg <= pkt_select_next;
      pkt_cells_reg  <= pkt_cells_next;
      pkt_drop_reg   <= pkt_drop_next;
      pkt_reason_reg <= pkt_reason_next;
    end
  end

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) lane_position_reg <= {LANES{POSITION_FIRST}};
      else lane_position_reg <= {LANES{position_next}};
    end

  // Addresses and staged beats are qualified by the control state above
  always @(posedge clk) begin
    cur_reg      <= cur_next;
    head_reg     <= head_next;
    stage_reg    <= stage_next;
    pkt_voq_reg  <= pkt_voq_next;
    pkt_len_reg  <= pkt_len_next;
    pkt_head_reg <= pkt_head_next;
    pkt_tail_reg <= pkt_tail_next;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign pkt_valid  = pkt_valid_reg;
  assign pkt_voq    = pkt_voq_reg;
  assign pkt_select = pkt_select_reg;
  assign pkt_cells  = pkt_cells_reg;
  assign pkt_len    = pkt_len_reg;
  assign pkt_head   = pkt_head_reg;
  assign pkt_tail   = pkt_tail_reg;
  assign pkt_drop   = pkt_drop_reg;
  assign pkt_reason = pkt_reason_reg;

  wire unused_tuser = &{1'b0, s_axis_tuser[`ATQ_TUSER_W-1:PORT_W+CLASS_W]};

endmodule
