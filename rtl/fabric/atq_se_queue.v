// ============================================================================
// atq_se_queue.v : switch-element input queue with per-output offers
// ============================================================================
`include "atq_defs.vh"

module atq_se_queue #(
    parameter ROUTE_BIT = 0
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [`ATQ_SLOT_CYCLES-1:0] phase_ahead,
    input  wire                        s_valid,
    input  wire [     `ATQ_BEAT_W-1:0] s_data,
    input  wire [  `ATQ_SB_CODE_W-1:0] s_sb,
    output wire                        s_credit,
    output wire                        sb_cor,
    output wire                        sb_unc,
    output wire [                 1:0] offer_valid,
    output wire [    2*`ATQ_AGE_W-1:0] offer_count,
    output wire [   4*`ATQ_PAIR_W-1:0] offer_pair,
    output wire [                 1:0] offer_paired,
    input  wire [                 1:0] send,
    input  wire [                 1:0] lose,
    input  wire [                 1:0] drop,
    output wire [                 1:0] send_paired,
    output wire [   4*`ATQ_PAIR_W-1:0] send_pair,
    output wire [   2*`ATQ_BEAT_W-1:0] m_data,
    output wire [2*`ATQ_SB_CODE_W-1:0] m_sb,
    output wire                        busy
);

  localparam PLACES = `ATQ_SE_QUEUE_DEPTH;
  localparam PLACE_W = $clog2(PLACES);
  localparam BEATS = `ATQ_CELL_BEATS;
  localparam BEAT_W = `ATQ_BEAT_W;
  localparam SB_W = `ATQ_SB_CODE_W;
  localparam AGE_W = `ATQ_AGE_W;
  localparam SLOT_CYCLES = `ATQ_SLOT_CYCLES;
  localparam LAST_PHASE = SLOT_CYCLES - 1;
  localparam [SLOT_CYCLES-1:0] PHASE_FIRST = 1;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam OWED_W = 2;
  localparam [PLACES-1:0] PLACE_FIRST = 1;

  integer                          place;
  integer                          other;
  integer                          output_index;
  integer                          sending_output;
  integer                          arrival_other;
  integer                          departure_output;

  // --------------------------------------------------------------------------
  // Slot phase copies
  // --------------------------------------------------------------------------
  // The element hands over the phase of the next cycle. One copy steers the
  // control and the writes, and each place has its own copy for the beat
  // select of its reads, which loads every bit of a beat.
  reg     [       SLOT_CYCLES-1:0] phase_reg;
  reg     [PLACES*SLOT_CYCLES-1:0] read_phase_reg;

  // Kept, because synthesis would merge equal copies into one register
  (* keep *) always
    @(posedge clk) begin
      if (rst) begin
        phase_reg      <= PHASE_FIRST;
        read_phase_reg <= {PLACES{PHASE_FIRST}};
      end else begin
        phase_reg      <= phase_ahead;
        read_phase_reg <= {PLACES{phase_ahead}};
      end
    end

  wire                      header_beat = phase_reg[0];
  wire                      slot_end = phase_reg[LAST_PHASE];

  // --------------------------------------------------------------------------
  // Sideband correction
  // --------------------------------------------------------------------------
  wire [`ATQ_SB_DATA_W-1:0] sb_fixed;
  wire [          SB_W-1:0] sb_clean;
  wire                      sb_corrected;
  wire                      sb_uncorrectable;

  atq_secded_dec #(
      .DATA_W(`ATQ_SB_DATA_W)
  ) u_sb_dec (
      .code         (s_sb),
      .data         (sb_fixed),
      .corrected    (sb_corrected),
      .uncorrectable(sb_uncorrectable)
  );

  atq_secded_enc #(
      .DATA_W(`ATQ_SB_DATA_W)
  ) u_sb_enc (
      .data(sb_fixed),
      .code(sb_clean)
  );

  // An uncorrectable codeword travels on unchanged and the cell is steered by
  // the header destination, which the outlet check will still catch.
  wire [       SB_W-1:0] sb_store = sb_uncorrectable ? s_sb : sb_clean;
  wire [`ATQ_PORT_W-1:0] dest = sb_uncorrectable ? s_data[`ATQ_HDR_DEST] : sb_fixed[`ATQ_SB_DEST];
  wire                   route_in = dest[ROUTE_BIT];
  wire                   arrival = s_valid && header_beat;
  wire                   paired_in = !sb_uncorrectable && sb_fixed[`ATQ_SB_PAIRED];

  assign sb_cor = arrival && sb_corrected;
  assign sb_unc = arrival && sb_uncorrectable;

  // --------------------------------------------------------------------------
  // Place state
  // --------------------------------------------------------------------------
  reg [       PLACES-1:0] valid_reg;
  reg [       PLACES-1:0] valid_next;
  reg [       PLACES-1:0] route_reg;
  reg [       PLACES-1:0] route_next;
  reg [       PLACES-1:0] paired_reg;
  reg [       PLACES-1:0] paired_next;
  reg [PLACES*PLACES-1:0] older_reg;
  reg [PLACES*PLACES-1:0] older_next;
  reg [ PLACES*AGE_W-1:0] count_reg;
  reg [ PLACES*AGE_W-1:0] count_next;
  reg [  PLACES*SB_W-1:0] sb_reg;
  reg [  PLACES*SB_W-1:0] sb_next;
  reg                     write_active_reg;
  reg                     write_active_next;
  reg [      PLACE_W-1:0] write_place_reg;
  reg [      PLACE_W-1:0] write_place_next;
  reg [              1:0] send_valid_reg;
  reg [              1:0] send_valid_next;
  reg [    2*PLACE_W-1:0] send_place_reg;
  reg [    2*PLACE_W-1:0] send_place_next;
  reg [     2*PLACES-1:0] read_select_reg;
  reg [     2*PLACES-1:0] read_select_next;
  reg                     credit_reg;
  reg                     credit_next;
  reg [       OWED_W-1:0] credit_owed_reg;
  reg [       OWED_W-1:0] credit_owed_next;

  // --------------------------------------------------------------------------
  // Free place for an arrival
  // --------------------------------------------------------------------------
  reg [      PLACE_W-1:0] free_place;
  reg                     free_found;

  always @* begin
    free_place = {PLACE_W{1'b0}};
    free_found = 1'b0;
    for (place = PLACES - 1; place >= 0; place = place - 1) begin
      if (!valid_reg[place]) begin
        free_place = place[PLACE_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  wire    allocate = arrival && free_found;
  integer free_index;

  always @* free_index = {{(32 - PLACE_W) {1'b0}}, free_place};

  // --------------------------------------------------------------------------
  // Places in transfer
  // --------------------------------------------------------------------------
  reg [PLACES-1:0] sending;

  always @* begin
    sending = {PLACES{1'b0}};
    for (sending_output = 0; sending_output < 2; sending_output = sending_output + 1) begin
      if (send_valid_reg[sending_output]) begin
        sending[send_place_reg[sending_output*PLACE_W+:PLACE_W]] = 1'b1;
      end
    end
  end

  wire [   PLACES-1:0] release_place = slot_end ? sending : {PLACES{1'b0}};

  // --------------------------------------------------------------------------
  // Oldest waiting cell per output
  // --------------------------------------------------------------------------
  reg  [ 2*PLACES-1:0] candidate;
  reg  [          1:0] oldest_valid;
  reg  [2*PLACE_W-1:0] oldest_place;
  reg                  has_older;

  always @* begin
    oldest_valid = 2'b00;
    oldest_place = {2 * PLACE_W{1'b0}};
    for (output_index = 0; output_index < 2; output_index = output_index + 1) begin
      for (place = 0; place < PLACES; place = place + 1) begin
        candidate[output_index*PLACES+place] = valid_reg[place] && !sending[place] &&
            (route_reg[place] == output_index[0]);
      end
      for (place = 0; place < PLACES; place = place + 1) begin
        has_older = 1'b0;
        for (other = 0; other < PLACES; other = other + 1) begin
          if (candidate[output_index*PLACES+other] && older_reg[other*PLACES+place])
            has_older = 1'b1;
        end
        if (candidate[output_index*PLACES+place] && !has_older) begin
          oldest_valid[output_index]                  = 1'b1;
          oldest_place[output_index*PLACE_W+:PLACE_W] = place[PLACE_W-1:0];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lag drops
  // --------------------------------------------------------------------------
  reg [PLACES-1:0] drop_place;

  always @* begin
    drop_place = {PLACES{1'b0}};
    for (output_index = 0; output_index < 2; output_index = output_index + 1) begin
      if (slot_end && drop[output_index] && oldest_valid[output_index]) begin
        drop_place[oldest_place[output_index*PLACE_W+:PLACE_W]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  reg [PLACE_W-1:0] offered;

  always @* begin
    arrival_other     = 0;
    departure_output  = 0;
    valid_next        = valid_reg & ~release_place & ~drop_place;
    route_next        = route_reg;
    paired_next       = paired_reg;
    older_next        = older_reg;
    count_next        = count_reg;
    sb_next           = sb_reg;
    write_active_next = write_active_reg;
    write_place_next  = write_place_reg;
    send_valid_next   = send_valid_reg;
    send_place_next   = send_place_reg;
    read_select_next  = read_select_reg;
    offered           = {PLACE_W{1'b0}};

    // arrival
    if (allocate) begin
      valid_next[free_place]              = 1'b1;
      route_next[free_place]              = route_in;
      paired_next[free_place]             = paired_in;
      count_next[free_place*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      sb_next[free_place*SB_W+:SB_W]      = sb_store;
      for (arrival_other = 0; arrival_other < PLACES; arrival_other = arrival_other + 1) begin
        older_next[free_index*PLACES+arrival_other] = 1'b0;
        older_next[arrival_other*PLACES+free_index] = valid_reg[arrival_other];
      end
      write_active_next = 1'b1;
      write_place_next  = free_place;
    end else if (slot_end) begin
      write_active_next = 1'b0;
    end

    // contention counters and departures
    if (slot_end) begin
      for (
          departure_output = 0; departure_output < 2; departure_output = departure_output + 1
      ) begin
        offered = oldest_place[departure_output*PLACE_W+:PLACE_W];
        if (send[departure_output]) begin
          count_next[offered*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        end else if (lose[departure_output] && count_reg[offered*AGE_W+:AGE_W] != AGE_MAX) begin
          count_next[offered*AGE_W+:AGE_W] = count_reg[offered*AGE_W+:AGE_W] + 1'b1;
        end
      end
      send_valid_next = send & oldest_valid;
      send_place_next = oldest_place;
      for (
          departure_output = 0; departure_output < 2; departure_output = departure_output + 1
      ) begin
        read_select_next[departure_output*PLACES+:PLACES] =
            PLACE_FIRST << oldest_place[departure_output*PLACE_W+:PLACE_W];
      end
    end
  end

  // Up to four places can be released in one cycle (two departures and two
  // lag drops), so every pulse after the first is owed and sent one cycle
  // after the one before.
  wire [2:0] released = {2'd0, send_valid_reg[0]} + {2'd0, send_valid_reg[1]} +
      {2'd0, drop_place[0]} + {2'd0, drop_place[1]} + {2'd0, drop_place[2]} + {2'd0, drop_place[3]};

  always @* begin
    if (slot_end) begin
      credit_next      = released != 3'd0;
      credit_owed_next = (released == 3'd0) ? {OWED_W{1'b0}} : released[OWED_W-1:0] - 1'b1;
    end else begin
      credit_next = credit_owed_reg != {OWED_W{1'b0}};
      credit_owed_next = (credit_owed_reg == {OWED_W{1'b0}}) ? {OWED_W{1'b0}} :
          credit_owed_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg        <= {PLACES{1'b0}};
      route_reg        <= {PLACES{1'b0}};
      paired_reg       <= {PLACES{1'b0}};
      older_reg        <= {PLACES * PLACES{1'b0}};
      count_reg        <= {PLACES * AGE_W{1'b0}};
      sb_reg           <= {PLACES * SB_W{1'b0}};
      write_active_reg <= 1'b0;
      write_place_reg  <= {PLACE_W{1'b0}};
      send_valid_reg   <= 2'b00;
      send_place_reg   <= {2 * PLACE_W{1'b0}};
      read_select_reg  <= {2{PLACE_FIRST}};
      credit_reg       <= 1'b0;
      credit_owed_reg  <= {OWED_W{1'b0}};
    end else begin
      valid_reg        <= valid_next;
      route_reg        <= route_next;
      paired_reg       <= paired_next;
      older_reg        <= older_next;
      count_reg        <= count_next;
      sb_reg           <= sb_next;
      write_active_reg <= write_active_next;
      write_place_reg  <= write_place_next;
      send_valid_reg   <= send_valid_next;
      send_place_reg   <= send_place_next;
      read_select_reg  <= read_select_next;
      credit_reg       <= credit_next;
      credit_owed_reg  <= credit_owed_next;
    end
  end

  // --------------------------------------------------------------------------
  // Cell storage
  // --------------------------------------------------------------------------
  // A header claims the free place and the payload beats follow it into the
  // same place, one beat register per phase.
  reg  [       PLACES-1:0] write_select;
  wire [PLACES*BEAT_W-1:0] place_data;

  always @* begin
    write_select = {PLACES{1'b0}};
    if (header_beat) begin
      if (allocate) write_select[free_place] = 1'b1;
    end else if (write_active_reg) begin
      write_select[write_place_reg] = 1'b1;
    end
  end

  genvar store_place;
  genvar store_beat;
  generate
    for (store_place = 0; store_place < PLACES; store_place = store_place + 1) begin : g_place
      wire [BEATS*BEAT_W-1:0] place_store;

      // Storage holds data only and needs no reset
      for (store_beat = 0; store_beat < BEATS; store_beat = store_beat + 1) begin : g_beat
        reg [BEAT_W-1:0] beat_reg;

        always @(posedge clk) begin
          if (write_select[store_place] && phase_reg[store_beat]) beat_reg <= s_data;
        end

        assign place_store[store_beat*BEAT_W+:BEAT_W] = beat_reg;
      end

      // Beat select
      reg     [BEAT_W-1:0] beat_or;
      integer              read_beat;

      always @* begin
        beat_or = {BEAT_W{1'b0}};
        for (read_beat = 0; read_beat < BEATS; read_beat = read_beat + 1) begin
          beat_or = beat_or | ({BEAT_W{read_phase_reg[store_place*SLOT_CYCLES+read_beat]}} &
              place_store[read_beat*BEAT_W+:BEAT_W]);
        end
      end

      assign place_data[store_place*BEAT_W+:BEAT_W] = beat_or;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar output_slot;
  generate
    for (output_slot = 0; output_slot < 2; output_slot = output_slot + 1) begin : g_output
      wire    [PLACE_W-1:0] read_place = send_place_reg[output_slot*PLACE_W+:PLACE_W];
      wire    [PLACE_W-1:0] offer_at = oldest_place[output_slot*PLACE_W+:PLACE_W];

      // Place select
      reg     [ BEAT_W-1:0] data_or;
      integer               select_place;

      always @* begin
        data_or = {BEAT_W{1'b0}};
        for (select_place = 0; select_place < PLACES; select_place = select_place + 1) begin
          data_or = data_or | ({BEAT_W{read_select_reg[output_slot*PLACES+select_place]}} &
              place_data[select_place*BEAT_W+:BEAT_W]);
        end
      end

      assign m_data[output_slot*BEAT_W+:BEAT_W] = data_or;
      assign m_sb[output_slot*SB_W+:SB_W] = sb_reg[read_place*SB_W+:SB_W];
      assign offer_count[output_slot*AGE_W+:AGE_W] = count_reg[offer_at*AGE_W+:AGE_W];
      assign offer_pair[output_slot*2*`ATQ_PAIR_W+:2*`ATQ_PAIR_W] = {
        sb_reg[offer_at*SB_W+`ATQ_SB_SRC_LSB+:`ATQ_PORT_W],
        sb_reg[offer_at*SB_W+`ATQ_SB_PAIR_LSB+:`ATQ_PAIR_W]
      };
      assign offer_paired[output_slot] = oldest_valid[output_slot] && paired_reg[offer_at];
      assign send_paired[output_slot] = send_valid_reg[output_slot] && paired_reg[read_place];
      assign send_pair[output_slot*2*`ATQ_PAIR_W+:2*`ATQ_PAIR_W] = {
        sb_reg[read_place*SB_W+`ATQ_SB_SRC_LSB+:`ATQ_PORT_W],
        sb_reg[read_place*SB_W+`ATQ_SB_PAIR_LSB+:`ATQ_PAIR_W]
      };
    end
  endgenerate

  assign offer_valid = oldest_valid;
  assign s_credit    = credit_reg;
  assign busy        = |valid_reg;

endmodule
