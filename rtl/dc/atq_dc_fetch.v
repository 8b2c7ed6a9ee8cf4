// ============================================================================
// atq_dc_fetch.v : schedule pops, cell fetches and their answers
// ============================================================================
`include "atq_defs.vh"

module atq_dc_fetch #(
    parameter N_PORTS      = 16,
    parameter BUFFER_CELLS = 6,
    parameter ENTRY_W      = 3,
    parameter STAMP_W      = 5,
    parameter ANSWER_DELAY = 4
) (
    input wire clk,
    input wire rst,

    // Send schedule and ingress cell fetch
    input  wire                         sched_valid,
    input  wire                         sched_two,
    input  wire [       `ATQ_VOQ_W-1:0] sched_voq_a,
    input  wire [       `ATQ_VOQ_W-1:0] sched_voq_b,
    output wire                         sched_pop,
    output wire                         fetch_valid,
    output wire [       `ATQ_VOQ_W-1:0] fetch_voq,
    output wire [`ATQ_FETCH_MODE_W-1:0] fetch_mode,
    input  wire                         cell_valid,
    input  wire [   `ATQ_PAYLOAD_W-1:0] cell_payload,
    input  wire                         cell_first,
    input  wire                         cell_last,
    input  wire [     `ATQ_INDEX_W-1:0] cell_index,
    input  wire [     `ATQ_BYTES_W-1:0] cell_bytes,
    input  wire [       `ATQ_LEN_W-1:0] cell_pkt_len,
    input  wire                         cell_error,
    input  wire                         cell_pair,

    input wire [N_PORTS-1:0] flush_active,
    input wire [N_PORTS-1:0] flush_restore,

    // Buffer space and the entry at its tail
    input wire               has_room,
    input wire [ENTRY_W-1:0] tail,

    // Fetch decision
    output wire                   decide,
    output wire [ `ATQ_VOQ_W-1:0] decide_voq,
    output wire [    ENTRY_W-1:0] decide_entry,
    output wire [`ATQ_PORT_W-1:0] decide_egress,
    output wire                   decide_void,
    output wire                   take_second,
    output wire                   take_phantom,
    output wire [    ENTRY_W-1:0] tail_second,
    input  wire                   decide_owed,
    input  wire                   decide_phantom,

    // Answers, pair flags and second-copy lookups
    output wire                   answer_pair,
    output wire                   answer_void,
    output wire [`ATQ_PORT_W-1:0] answer_egress,
    input  wire [    STAMP_W-1:0] answer_stamp,
    output wire                   kept_pending,
    output wire [`ATQ_PORT_W-1:0] kept_egress,

    // Sequence number of a new cell, one cycle after its fetch
    output wire                  seq_pending,
    output wire [   ENTRY_W-1:0] seq_entry,
    output wire [`ATQ_SEQ_W-1:0] seq_value,

    // Answered cell and its payload CRC term, ready to store
    output reg                       stage_valid_reg,
    output reg  [       ENTRY_W-1:0] stage_entry_reg,
    output reg  [`ATQ_PAYLOAD_W-1:0] stage_payload_reg,
    output reg                       stage_first_reg,
    output reg                       stage_last_reg,
    output reg  [  `ATQ_INDEX_W-1:0] stage_index_reg,
    output reg  [  `ATQ_BYTES_W-1:0] stage_bytes_reg,
    output reg  [    `ATQ_LEN_W-1:0] stage_len_reg,
    output reg                       stage_error_reg,
    output reg                       stage_pair_reg,
    output reg  [       STAMP_W-1:0] stage_stamp_reg,
    output wire [    `ATQ_CRC_W-1:0] stage_crc,

    // Flush discards
    output reg                   void_valid_reg,
    output reg [`ATQ_PORT_W-1:0] void_dest_reg,
    output reg                   ev_flush_reg
);

  localparam PORTS = `ATQ_MAX_PORTS;
  localparam PORT_W = `ATQ_PORT_W;
  localparam VOQ_W = `ATQ_VOQ_W;
  localparam LAST_STAGE = ANSWER_DELAY - 1;

  integer                            stage;
  integer                            voq_index;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg                                fetch_last_reg;
  reg                                second_pending_reg;
  reg                                second_pending_next;
  reg     [               VOQ_W-1:0] second_voq_reg;
  reg     [               VOQ_W-1:0] second_voq_next;
  reg     [             ENTRY_W-1:0] second_entry_reg;
  reg     [             ENTRY_W-1:0] second_entry_next;
  reg     [           `ATQ_VOQS-1:0] seq_known_reg;
  reg     [           `ATQ_VOQS-1:0] seq_known_next;

  // Fetches in flight, stage k answered ANSWER_DELAY - 1 - k cycles later
  reg     [        ANSWER_DELAY-1:0] pipe_valid_reg;
  reg     [        ANSWER_DELAY-1:0] pipe_new_reg;
  reg     [        ANSWER_DELAY-1:0] pipe_void_reg;
  reg     [        ANSWER_DELAY-1:0] pipe_prot_reg;
  reg     [ ANSWER_DELAY*PORT_W-1:0] pipe_egress_reg;
  reg     [ANSWER_DELAY*ENTRY_W-1:0] pipe_entry_reg;
  reg     [               VOQ_W-1:0] seq_voq_reg;

  // --------------------------------------------------------------------------
  // Fetch decision
  // --------------------------------------------------------------------------
  // A protected VOQ takes the second copy its egress owes first, then a
  // phantom left by a flush, then a new cell. While a new fetch of the same
  // protected VOQ is still unanswered, its pair flag is unknown, so the
  // decision waits for the answer.
  wire    [               PORTS-1:0] flush_wide = {{(PORTS - N_PORTS) {1'b0}}, flush_active};
  wire    [               PORTS-1:0] restore_wide = {{(PORTS - N_PORTS) {1'b0}}, flush_restore};

  assign decide_voq    = second_pending_reg ? second_voq_reg : sched_voq_a;
  assign decide_entry  = second_pending_reg ? second_entry_reg : tail;
  assign decide_egress = decide_voq[PORT_W-1:0];

  wire decide_prot = decide_voq[VOQ_W-1:PORT_W] == `ATQ_PROT_CLASS;

  reg  unresolved;
  always @* begin
    unresolved = 1'b0;
    for (stage = 0; stage < ANSWER_DELAY; stage = stage + 1) begin
      if (pipe_valid_reg[stage] && pipe_new_reg[stage] && pipe_prot_reg[stage] &&
          (pipe_egress_reg[stage*PORT_W+:PORT_W] == decide_egress))
        unresolved = 1'b1;
    end
  end

  assign take_second  = decide_prot && decide_owed;
  assign take_phantom = decide_prot && !decide_owed && decide_phantom;
  assign decide_void  = take_phantom || (!take_second && flush_wide[decide_egress]);

  wire hold = decide_prot && !decide_owed && !decide_phantom && unresolved;

  // A two-cell entry takes its second fetch two cycles after the first, and
  // the next pop waits for the cycle after that, to keep one fetch per two
  // cycles.
  wire fetch_second = second_pending_reg && !fetch_last_reg && !hold;

  assign sched_pop   = !rst && sched_valid && has_room && !second_pending_reg && !fetch_last_reg &&
                       !hold;
  assign decide = sched_pop || fetch_second;

  assign fetch_valid = decide && !take_phantom;
  assign fetch_voq = decide_voq;
  assign fetch_mode = take_second ? `ATQ_FETCH_KEPT : `ATQ_FETCH_NEW;

  assign tail_second = (tail == BUFFER_CELLS - 1) ? {ENTRY_W{1'b0}} : tail + 1'b1;

  // --------------------------------------------------------------------------
  // Answers
  // --------------------------------------------------------------------------
  assign answer_egress = pipe_egress_reg[LAST_STAGE*PORT_W+:PORT_W];
  assign answer_void = pipe_void_reg[LAST_STAGE];
  assign answer_pair   = cell_valid && cell_pair && pipe_new_reg[LAST_STAGE] &&
                         pipe_prot_reg[LAST_STAGE];
  assign kept_pending = pipe_valid_reg[0] && !pipe_new_reg[0];
  assign kept_egress = pipe_egress_reg[0+:PORT_W];

  // --------------------------------------------------------------------------
  // Sequence numbers
  // --------------------------------------------------------------------------
  // Words of the sequence RAM are not reset, so a VOQ reads as zero until
  // its first write. Only a new cell that is sent takes a number.
  wire [`ATQ_SEQ_W-1:0] seq_read;

  assign seq_entry   = pipe_entry_reg[0+:ENTRY_W];
  assign seq_pending = pipe_valid_reg[0] && pipe_new_reg[0] && !pipe_void_reg[0];
  assign seq_value   = seq_known_reg[seq_voq_reg] ? seq_read : {`ATQ_SEQ_W{1'b0}};

  atq_ram_2p #(
      .DEPTH(`ATQ_VOQS),
      .WIDTH(`ATQ_SEQ_W)
  ) u_seq_ram (
      .clk  (clk),
      .wen  (seq_pending),
      .waddr(seq_voq_reg),
      .wdata(seq_value + 1'b1),
      .ren  (fetch_valid),
      .raddr(fetch_voq),
      .rdata(seq_read)
  );

  // --------------------------------------------------------------------------
  // Payload CRC term
  // --------------------------------------------------------------------------
  atq_dc_crc #(
      .DATA_W(`ATQ_PAYLOAD_W)
  ) u_crc_payload (
      .data(stage_payload_reg),
      .crc (stage_crc)
  );

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @* begin
    second_pending_next = second_pending_reg;
    second_voq_next     = second_voq_reg;
    second_entry_next   = second_entry_reg;
    seq_known_next      = seq_known_reg;

    if (sched_pop) begin
      if (sched_two) begin
        second_pending_next = 1'b1;
        second_voq_next     = sched_voq_b;
        second_entry_next   = tail_second;
      end
    end else if (fetch_second) begin
      second_pending_next = 1'b0;
    end

    // Sequence state of a flushed egress starts over
    if (seq_pending) seq_known_next[seq_voq_reg] = 1'b1;
    for (voq_index = 0; voq_index < `ATQ_VOQS; voq_index = voq_index + 1) begin
      if (restore_wide[voq_index%PORTS]) seq_known_next[voq_index] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fetch_last_reg     <= 1'b0;
      second_pending_reg <= 1'b0;
      second_voq_reg     <= {VOQ_W{1'b0}};
      second_entry_reg   <= {ENTRY_W{1'b0}};
      pipe_valid_reg     <= {ANSWER_DELAY{1'b0}};
      seq_known_reg      <= {`ATQ_VOQS{1'b0}};
      stage_valid_reg    <= 1'b0;
      void_valid_reg     <= 1'b0;
      void_dest_reg      <= {PORT_W{1'b0}};
      ev_flush_reg       <= 1'b0;
    end else begin
      fetch_last_reg     <= decide;
      second_pending_reg <= second_pending_next;
      second_voq_reg     <= second_voq_next;
      second_entry_reg   <= second_entry_next;
      pipe_valid_reg     <= {pipe_valid_reg[ANSWER_DELAY-2:0], fetch_valid};
      seq_known_reg      <= seq_known_next;
      stage_valid_reg    <= cell_valid;
      void_valid_reg     <= decide && decide_void;
      void_dest_reg      <= decide_egress;
      ev_flush_reg       <= decide && decide_void && !take_phantom;
    end
  end

  // Fetch details in flight are qualified by their valid bits
  always @(posedge clk) begin
    pipe_new_reg    <= {pipe_new_reg[ANSWER_DELAY-2:0], !take_second};
    pipe_void_reg   <= {pipe_void_reg[ANSWER_DELAY-2:0], decide_void};
    pipe_prot_reg   <= {pipe_prot_reg[ANSWER_DELAY-2:0], decide_prot};
    pipe_egress_reg <= {pipe_egress_reg[(ANSWER_DELAY-1)*PORT_W-1:0], decide_egress};
    pipe_entry_reg  <= {pipe_entry_reg[(ANSWER_DELAY-1)*ENTRY_W-1:0], decide_entry};
    seq_voq_reg     <= decide_voq;
  end

  always @(posedge clk) begin
    if (cell_valid) begin
      stage_payload_reg <= cell_payload;
      stage_first_reg   <= cell_first;
      stage_last_reg    <= cell_last;
      stage_index_reg   <= cell_index;
      stage_bytes_reg   <= cell_bytes;
      stage_len_reg     <= cell_pkt_len;
      stage_error_reg   <= cell_error;
      stage_entry_reg   <= pipe_entry_reg[LAST_STAGE*ENTRY_W+:ENTRY_W];
      stage_pair_reg    <= answer_pair && !answer_void;
      stage_stamp_reg   <= answer_stamp;
    end
  end

endmodule
