// ============================================================================
// atq_plane_props.sv : formal harness for one plane
// ============================================================================
`include "atq_defs.vh"

module atq_plane_props #(
    parameter N_PORTS = 4,
    parameter PART    = 0
) (
    input wire                                             clk,
    input wire                                             rst,
    input wire [                              N_PORTS-1:0] in_request,
    input wire [                  N_PORTS*`ATQ_PORT_W-1:0] in_dest,
    input wire [                              N_PORTS-1:0] in_paired,
    input wire [                           `ATQ_AGE_W-1:0] aging,
    input wire [$clog2(N_PORTS)*N_PORTS*2*`ATQ_ROLE_W-1:0] role,
    input wire [ $clog2(N_PORTS)*N_PORTS*2*`ATQ_LAG_W-1:0] distance,
    input wire [            $clog2(N_PORTS)*N_PORTS*2-1:0] lag
);

  localparam STAGES = $clog2(N_PORTS);
  localparam ELEMENTS = N_PORTS / 2;
  localparam SE_COUNT = STAGES * ELEMENTS;
  localparam DEPTH = `ATQ_SE_QUEUE_DEPTH;
  localparam SB_W = `ATQ_SB_CODE_W;
  localparam SB_DATA_W = `ATQ_SB_DATA_W;
  localparam PORT_W = `ATQ_PORT_W;
  localparam AGE_W = `ATQ_AGE_W;
  localparam AGING_MAX = 3;
  localparam COUNT_W = 8;
  localparam [`ATQ_PHASE_W-1:0] LAST_PHASE = `ATQ_SLOT_CYCLES - 1;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  wire [`ATQ_PHASE_W-1:0] slot_phase;
  wire                    slot_start;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count()
  );

  // --------------------------------------------------------------------------
  // Inlet senders
  // --------------------------------------------------------------------------
  // The sideband carries the destination and the paired flag, so that routing
  // and lag drops are the only header content the plane sees. Roles,
  // distances and lag marks are free. Payload is held at zero.
  reg  [   3*N_PORTS-1:0] inlet_credit_reg;
  reg  [     N_PORTS-1:0] in_valid_reg;
  wire [     N_PORTS-1:0] in_header;
  wire [     N_PORTS-1:0] s_valid;
  wire [     N_PORTS-1:0] s_credit;
  wire [N_PORTS*SB_W-1:0] s_sb;

  genvar port;
  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_inlet
      assign in_header[port] = slot_start && in_request[port] &&
          (inlet_credit_reg[port*3+:3] != 3'd0);

      atq_secded_enc #(
          .DATA_W(SB_DATA_W)
      ) u_enc (
          .data({
            {(SB_DATA_W - `ATQ_SB_PAIRED - 1) {1'b0}},
            in_paired[port],
            {(`ATQ_SB_PAIRED - PORT_W) {1'b0}},
            in_dest[port*PORT_W+:PORT_W]
          }),
          .code(s_sb[port*SB_W+:SB_W])
      );

      always @(posedge clk) begin
        if (rst) inlet_credit_reg[port*3+:3] <= DEPTH[2:0];
        else
          inlet_credit_reg[port*3+:3] <= inlet_credit_reg[port*3+:3] -
              {2'd0, in_header[port]} + {2'd0, s_credit[port]};
      end
    end
  endgenerate

  assign s_valid = slot_start ? in_header : in_valid_reg;

  always @(posedge clk) begin
    if (rst) in_valid_reg <= {N_PORTS{1'b0}};
    else in_valid_reg <= s_valid;
  end

  // --------------------------------------------------------------------------
  // Plane under proof
  // --------------------------------------------------------------------------
  wire [     N_PORTS-1:0] m_valid;
  wire [N_PORTS*SB_W-1:0] m_sb;

  atq_plane #(
      .N_PORTS(N_PORTS),
      .PLANE  (0)
  ) u_plane (
      .clk            (clk),
      .rst            (rst),
      .slot_phase     (slot_phase),
      .slot_start     (slot_start),
      .s_valid        (s_valid),
      .s_data         ({N_PORTS * `ATQ_BEAT_W{1'b0}}),
      .s_sb           (s_sb),
      .s_credit       (s_credit),
      .m_valid        (m_valid),
      .m_data         (),
      .m_sb           (m_sb),
      .cfg_aging      (aging),
      .plane_empty    (),
      .sb_cor_count   (),
      .sb_unc_count   (),
      .tw_offer_paired(),
      .tw_offer_id    (),
      .tw_offer_role  (role),
      .tw_offer_dist  (distance),
      .tw_offer_lag   (lag),
      .tw_move_valid  (),
      .tw_move_id     (),
      .tw_drop_valid  (),
      .tw_drop_id     ()
  );

  // --------------------------------------------------------------------------
  // Input assumptions
  // --------------------------------------------------------------------------
  reg [AGE_W-1:0] aging_reg;

  always @(posedge clk) aging_reg <= aging;

  integer dest_index;

  always @* begin
    assume (rst == !started_reg);
    assume (aging <= AGING_MAX);
    if (started_reg) assume (aging == aging_reg);
    for (dest_index = 0; dest_index < N_PORTS; dest_index = dest_index + 1) begin
      assume (in_dest[dest_index*PORT_W+:PORT_W] < N_PORTS);
    end
  end

  // --------------------------------------------------------------------------
  // Cells held in the elements
  // --------------------------------------------------------------------------
  function [3:0] ones;
    input [3:0] bits;
    begin
      ones = {3'd0, bits[0]} + {3'd0, bits[1]} + {3'd0, bits[2]} + {3'd0, bits[3]};
    end
  endfunction

  wire [      SE_COUNT*4-1:0] se_held;
  wire [      SE_COUNT*2-1:0] queue_full;
  wire [      SE_COUNT*4-1:0] se_drop;
  wire [        SE_COUNT-1:0] se_balance_ok;
  wire [      SE_COUNT*4-1:0] se_count;
  wire [SE_COUNT*COUNT_W-1:0] se_delta;

  genvar stage;
  genvar element;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      for (element = 0; element < ELEMENTS; element = element + 1) begin : g_element
        localparam SE = stage * ELEMENTS + element;

        wire [3:0] q0_valid = u_plane.g_stage[stage].g_element[element].u_se.u_queue0.valid_reg;
        wire [3:0] q1_valid = u_plane.g_stage[stage].g_element[element].u_se.u_queue1.valid_reg;
        wire [3:0] q0_sending = u_plane.g_stage[stage].g_element[element].u_se.u_queue0.sending;
        wire [3:0] q1_sending = u_plane.g_stage[stage].g_element[element].u_se.u_queue1.sending;
        wire [3:0] q0_held = q0_valid & ~(q0_sending &{4{!slot_start}});
        wire [3:0] q1_held = q1_valid & ~(q1_sending &{4{!slot_start}});

        assign se_held[SE*4+:4]    = ones(q0_held) + ones(q1_held);
        assign se_drop[SE*4+:4]    = ones(u_plane.g_stage[stage].g_element[element].u_se.lag_drop);
        assign queue_full[SE*2+:2] = {q1_valid == 4'hf, q0_valid == 4'hf};

        // Held cells of the next cycle, from the next state of both queues
        wire [3:0] q0_valid_next = u_plane.g_stage[stage].g_element[element].u_se.u_queue0.valid_next;
        wire [3:0] q1_valid_next = u_plane.g_stage[stage].g_element[element].u_se.u_queue1.valid_next;
        wire [1:0] q0_send_next = u_plane.g_stage[stage].g_element[element].u_se.u_queue0.send_valid_next;
        wire [1:0] q1_send_next = u_plane.g_stage[stage].g_element[element].u_se.u_queue1.send_valid_next;
        wire [3:0] q0_place_next = u_plane.g_stage[stage].g_element[element].u_se.u_queue0.send_place_next;
        wire [3:0] q1_place_next = u_plane.g_stage[stage].g_element[element].u_se.u_queue1.send_place_next;
        wire start_next = slot_phase == LAST_PHASE;
        wire [3:0] q0_sending_next = ({3'd0, q0_send_next[0]} << q0_place_next[1:0]) |
                                     ({3'd0, q0_send_next[1]} << q0_place_next[3:2]);
        wire [3:0] q1_sending_next = ({3'd0, q1_send_next[0]} << q1_place_next[1:0]) |
                                     ({3'd0, q1_send_next[1]} << q1_place_next[3:2]);
        wire [3:0] held_next = ones(
            q0_valid_next & ~(q0_sending_next &{4{!start_next}})
        ) + ones(
            q1_valid_next & ~(q1_sending_next &{4{!start_next}})
        );

        // Cells in by the inputs, and out by the sends of a slot start and the lag drops
        wire [1:0] se_in = {
          u_plane.g_stage[stage].g_element[element].u_se.s1_valid,
          u_plane.g_stage[stage].g_element[element].u_se.s0_valid
        } & {2{slot_start}};
        wire [1:0] se_out = u_plane.g_stage[stage].g_element[element].u_se.out_valid_reg &
            {2{slot_start}};

        assign se_balance_ok[SE] = held_next == se_held[SE*4+:4] + ones(
            {2'd0, se_in}
        ) - ones(
            {2'd0, se_out}
        ) - se_drop[SE*4+:4];

        // Cells counted into this element, less those counted out
        reg [3:0] count_reg;

        assign se_delta[SE*COUNT_W+:COUNT_W] = {{(COUNT_W - 4) {1'b0}}, ones(
            {2'd0, se_in}
        )} - {{(COUNT_W - 4) {1'b0}}, ones(
            {2'd0, se_out}
        )} - {{(COUNT_W - 4) {1'b0}}, se_drop[SE*4+:4]};
        assign se_count[SE*4+:4] = count_reg;

        always @(posedge clk) begin
          if (rst) count_reg <= 4'd0;
          else count_reg <= count_reg + se_delta[SE*COUNT_W+:4];
        end
      end
    end
  endgenerate

  reg     [COUNT_W-1:0] occupancy;
  reg     [COUNT_W-1:0] counted;
  reg     [COUNT_W-1:0] moved;
  integer               se_index;

  always @* begin
    occupancy = {COUNT_W{1'b0}};
    counted   = {COUNT_W{1'b0}};
    moved     = {COUNT_W{1'b0}};
    for (se_index = 0; se_index < SE_COUNT; se_index = se_index + 1) begin
      occupancy = occupancy + {{(COUNT_W - 4) {1'b0}}, se_held[se_index*4+:4]};
      counted   = counted + {{(COUNT_W - 4) {1'b0}}, se_count[se_index*4+:4]};
      moved     = moved + se_delta[se_index*COUNT_W+:COUNT_W];
    end
  end

  // --------------------------------------------------------------------------
  // Cell count from the inlet and outlet headers
  // --------------------------------------------------------------------------
  wire    [N_PORTS-1:0] out_header = m_valid & {N_PORTS{slot_start}};
  reg     [COUNT_W-1:0] inside_reg;
  reg     [COUNT_W-1:0] inside_next;
  integer               link_index;

  // A lag drop leaves the plane at the end of its slot
  always @* begin
    inside_next = inside_reg;
    for (link_index = 0; link_index < N_PORTS; link_index = link_index + 1) begin
      inside_next = inside_next + {{(COUNT_W - 1) {1'b0}}, in_header[link_index]} -
          {{(COUNT_W - 1) {1'b0}}, out_header[link_index]};
    end
    for (link_index = 0; link_index < SE_COUNT; link_index = link_index + 1) begin
      inside_next = inside_next - {{(COUNT_W - 4) {1'b0}}, se_drop[link_index*4+:4]};
    end
  end

  always @(posedge clk) begin
    if (rst) inside_reg <= {COUNT_W{1'b0}};
    else inside_reg <= inside_next;
  end

  // --------------------------------------------------------------------------
  // Outlet destination
  // --------------------------------------------------------------------------
  wire [N_PORTS-1:0] outlet_ok;

  generate
    for (port = 0; port < N_PORTS; port = port + 1) begin : g_outlet
      wire [SB_DATA_W-1:0] outlet_sb;
      wire                 outlet_unc;

      atq_secded_dec #(
          .DATA_W(SB_DATA_W)
      ) u_dec (
          .code         (m_sb[port*SB_W+:SB_W]),
          .data         (outlet_sb),
          .corrected    (),
          .uncorrectable(outlet_unc)
      );

      assign outlet_ok[port] = !out_header[port] ||
          (!outlet_unc && outlet_sb[`ATQ_SB_DEST] == port);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Part 0 checks the cell count and part 1 the routing.
  always @* begin
    if (!rst && PART == 0) begin
      a_cells_conserved : assert (inside_reg == occupancy);
      a_occupancy_bound : assert (inside_reg <= 2 * SE_COUNT * DEPTH);
      a_no_arrival_at_full : assert ((in_header & queue_full[N_PORTS-1:0]) == {N_PORTS{1'b0}});
    end
    if (!rst && PART == 1) begin
      a_outlet_destination : assert (outlet_ok == {N_PORTS{1'b1}});
    end
  end

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // Reachable-state facts for an inductive proof, checked with the
  // properties. Every held sideband is a clean codeword whose destination
  // agrees with the element that holds it and with its route.
  localparam PLACES = DEPTH;
  localparam SPACE_W = 3;

  wire [SE_COUNT-1:0] se_route_ok;
  wire [SE_COUNT-1:0] se_count_ok;
  wire [SE_COUNT-1:0] se_phase_ok;

  // Every stage, element, queue and place keeps its own copy of the phase
  wire [`ATQ_SLOT_CYCLES-1:0] phase_hot = {{(`ATQ_SLOT_CYCLES - 1) {1'b0}}, 1'b1} << slot_phase;
  wire phase_ok = slot_phase <= LAST_PHASE && se_phase_ok == {SE_COUNT{1'b1}} &&
      u_plane.stage_phase == {STAGES{slot_phase}} &&
      u_plane.stage_start == {STAGES{slot_start}};

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage_inv
      for (element = 0; element < ELEMENTS; element = element + 1) begin : g_element_inv
        localparam SE = stage * ELEMENTS + element;
        localparam HALF_LOG = STAGES - 1 - stage;
        localparam BLOCK = element >> HALF_LOG;
        localparam INDEX = element % (1 << HALF_LOG);
        localparam NEXT0 = (2 * BLOCK) * (1 << HALF_LOG) + INDEX;
        localparam NEXT1 = NEXT0 + (1 << HALF_LOG);
        localparam [PORT_W-1:0] ABOVE = (2 * element) >> (STAGES - stage);

        wire [1:0] out_valid = u_plane.g_stage[stage].g_element[element].u_se.out_valid_reg;
        wire [1:0] out_queue = u_plane.g_stage[stage].g_element[element].u_se.out_queue_reg;
        wire [2*SPACE_W-1:0] space = u_plane.g_stage[stage].g_element[element].u_se.space_reg;
        wire [3:0] send_valid = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.send_valid_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.send_valid_reg
        };
        wire [7:0] send_place = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.send_place_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.send_place_reg
        };
        wire [2*PLACES-1:0] valid = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.valid_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.valid_reg
        };
        wire [2*PLACES-1:0] route = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.route_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.route_reg
        };
        wire [2*PLACES*SB_W-1:0] place_sb = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.sb_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.sb_reg
        };
        wire [1:0] credit_now = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.credit_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.credit_reg
        };
        wire [3:0] credit_owed = {
          u_plane.g_stage[stage].g_element[element].u_se.u_queue1.credit_owed_reg,
          u_plane.g_stage[stage].g_element[element].u_se.u_queue0.credit_owed_reg
        };

        // Places of this element, queue by queue
        wire [2*PLACES-1:0] place_ok;

        genvar queue;
        genvar place;
        for (queue = 0; queue < 2; queue = queue + 1) begin : g_queue
          for (place = 0; place < PLACES; place = place + 1) begin : g_place
            localparam P = queue * PLACES + place;
            wire [  SB_W-1:0] sb = place_sb[P*SB_W+:SB_W];
            wire [  SB_W-1:0] clean;
            wire [PORT_W-1:0] dest = sb[`ATQ_SB_DEST];

            // Compared with the codeword of its destination and pair flag
            // alone, as the inlets send it, so that the other check bits are
            // fixed by five bits instead of sixteen
            atq_secded_enc #(
                .DATA_W(SB_DATA_W)
            ) u_enc (
                .data({
                  {(SB_DATA_W - `ATQ_SB_PAIRED - 1) {1'b0}},
                  sb[`ATQ_SB_PAIRED],
                  {(`ATQ_SB_PAIRED - PORT_W) {1'b0}},
                  dest
                }),
                .code(clean)
            );

            assign place_ok[P] = !valid[P] ||
                (clean == sb && dest < N_PORTS && route[P] == dest[HALF_LOG] &&
                 (stage == 0 || (dest >> (HALF_LOG + 1)) == ABOVE));
          end
        end

        // Sends, credits and the link to the next stage
        wire [1:0] send_ok;
        wire [1:0] space_ok;
        genvar side;
        for (side = 0; side < 2; side = side + 1) begin : g_side
          wire [PLACES-1:0] next_valid;
          wire              next_credit;
          wire [       1:0] next_owed;

          if (stage < STAGES - 1) begin : g_inner
            localparam NEXT = (side == 0) ? NEXT0 : NEXT1;
            assign next_valid = g_stage_inv[stage+1].g_element_inv[NEXT/2].valid[(NEXT%2)*PLACES+:PLACES];
            assign next_credit = g_stage_inv[stage+1].g_element_inv[NEXT/2].credit_now[NEXT%2];
            assign next_owed = g_stage_inv[stage+1].g_element_inv[NEXT/2].credit_owed[(NEXT%2)*2+:2];
          end else begin : g_last
            assign next_valid  = {PLACES{1'b0}};
            assign next_credit = 1'b0;
            assign next_owed   = 2'd0;
          end

          assign send_ok[side] =
              (!send_valid[side] || (valid[send_place[side*2+:2]] &&
                  route[send_place[side*2+:2]] == side && out_valid[side] && out_queue[side] == 1'b0)) &&
              (!send_valid[2+side] || (valid[PLACES+send_place[(2+side)*2+:2]] &&
                  route[PLACES+send_place[(2+side)*2+:2]] == side && out_valid[side] &&
                  out_queue[side] == 1'b1)) &&
              (!out_valid[side] || send_valid[out_queue[side]*2+side]);

          assign space_ok[side] = (stage == STAGES - 1 ||
               ({3'd0, space[side*SPACE_W+:SPACE_W]} + {2'd0, ones(
              next_valid
          )} + {5'd0, next_credit} + {4'd0, next_owed} + {5'd0, slot_start && out_valid[side]}) ==
              DEPTH);
        end

        wire [1:0] queue_ok;
        for (queue = 0; queue < 2; queue = queue + 1) begin : g_queue_ok
          wire [2:0] upstream = (stage == 0) ? inlet_credit_reg[(2*element+queue)*3+:3] : 3'd0;
          wire [1:0] owed = credit_owed[queue*2+:2];
          assign queue_ok[queue] = (owed == 2'd0 || {1'b0, owed} + slot_phase <= 3'd3) &&
              (!credit_now[queue] || slot_phase <= 3'd3) &&
              (credit_now[queue] || owed == 2'd0) &&
              (stage != 0 || ({1'b0, upstream} + ones(
              valid[queue*PLACES+:PLACES]
          ) + {3'd0, credit_now[queue]} + {2'd0, owed}) == DEPTH);
        end

        assign se_phase_ok[SE] = u_plane.g_stage[stage].g_element[element].u_se.phase_reg == phase_hot &&
            u_plane.g_stage[stage].g_element[element].u_se.u_queue0.phase_reg == phase_hot &&
            u_plane.g_stage[stage].g_element[element].u_se.u_queue1.phase_reg == phase_hot &&
            u_plane.g_stage[stage].g_element[element].u_se.u_queue0.read_phase_reg == {PLACES{phase_hot}} &&
            u_plane.g_stage[stage].g_element[element].u_se.u_queue1.read_phase_reg == {PLACES{phase_hot}};
        assign se_route_ok[SE] = place_ok == {2 * PLACES{1'b1}} && send_ok == 2'b11;
        assign se_count_ok[SE] = send_ok == 2'b11 && space_ok == 2'b11 && queue_ok == 2'b11;
      end
    end
  endgenerate

  // The cell count is also kept per element, and the inlet and outlet count
  // of a cycle is matched to the sum of the element counts, so that the
  // induction step never has to regroup the sum over the whole plane.
  always @* begin
    if (!rst && PART == 0) begin
      a_element_balance : assert (se_balance_ok == {SE_COUNT{1'b1}});
      a_element_counted : assert (se_count == se_held);
      a_counted_total : assert (inside_reg == counted);
      a_moved_total : assert (inside_next - inside_reg == moved);
    end
  end

  always @* begin
    if (!rst) begin
      a_phase_range : assert (phase_ok);
      if (PART == 0)
        a_element_count :
        assert (se_count_ok == {SE_COUNT{1'b1}});
        else a_element_route : assert (se_route_ok == {SE_COUNT{1'b1}});
    end
  end

endmodule
