// ============================================================================
// atq_twin_events.v : decode of one plane's moves and drops
// ============================================================================
`include "atq_defs.vh"

module atq_twin_events #(
    parameter N_PORTS  = 16,
    // Derived, not to be overridden
    parameter STAGES   = $clog2(N_PORTS),
    parameter SE_COUNT = STAGES * N_PORTS / 2,
    parameter RECORDS  = N_PORTS * `ATQ_TWIN_RECORDS
) (
    input wire [             SE_COUNT*2-1:0] move_valid,
    input wire [SE_COUNT*2*`ATQ_TW_ID_W-1:0] move_id,
    input wire [             SE_COUNT*4-1:0] drop_valid,
    input wire [SE_COUNT*4*`ATQ_TW_ID_W-1:0] drop_id,

    // Per stage, the records whose copy left that stage
    output wire [STAGES*RECORDS-1:0] move_hit,
    output wire [       RECORDS-1:0] drop_hit
);

  localparam ELEMENTS = N_PORTS / 2;
  localparam ID_W = `ATQ_TW_ID_W;
  localparam [RECORDS-1:0] ONE = {{(RECORDS - 1) {1'b0}}, 1'b1};

  // Every report is decoded to a one-hot record vector, limited to the
  // ingresses that can reach its element, and the vectors are ORed.
  genvar stage;
  genvar element;
  genvar port;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam SPAN = 2 << stage;
      wire [RECORDS-1:0] move_acc[0:ELEMENTS*2];
      wire [RECORDS-1:0] drop_acc[0:ELEMENTS*4];

      assign move_acc[0] = {RECORDS{1'b0}};
      assign drop_acc[0] = {RECORDS{1'b0}};

      for (element = 0; element < ELEMENTS; element = element + 1) begin : g_element
        localparam SE = stage * ELEMENTS + element;
        localparam BASE = (element % (N_PORTS / SPAN)) * SPAN;
        localparam [RECORDS-1:0] REACH =
            {{(RECORDS - SPAN * `ATQ_TWIN_RECORDS) {1'b0}}, {(SPAN * `ATQ_TWIN_RECORDS) {1'b1}}} <<
            (BASE * `ATQ_TWIN_RECORDS);

        for (port = 0; port < 2; port = port + 1) begin : g_output
          wire [ID_W-1:0] id = move_id[(SE*2+port)*ID_W+:ID_W];
          assign move_acc[element*2+port+1] = move_acc[element*2+port] |
              ({RECORDS{move_valid[SE*2+port]}} & (ONE << id) & REACH);
        end

        for (port = 0; port < 4; port = port + 1) begin : g_offer
          wire [ID_W-1:0] id = drop_id[(SE*4+port)*ID_W+:ID_W];
          assign drop_acc[element*4+port+1] = drop_acc[element*4+port] |
              ({RECORDS{drop_valid[SE*4+port]}} & (ONE << id) & REACH);
        end
      end

      assign move_hit[stage*RECORDS+:RECORDS] = move_acc[ELEMENTS*2];
    end

    // Drops of every stage
    wire [RECORDS-1:0] drop_stage[0:STAGES];
    assign drop_stage[0] = {RECORDS{1'b0}};
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_drop
      assign drop_stage[stage+1] = drop_stage[stage] | g_stage[stage].drop_acc[ELEMENTS*4];
    end
    assign drop_hit = drop_stage[STAGES];
  endgenerate

endmodule
