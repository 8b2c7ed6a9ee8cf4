// ============================================================================
// atq_tb_latency.sv : protected-cell step times through the switch
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module atq_tb_latency #(
    parameter int N = 16
) (
    input logic                      clk,
    input logic [             N-1:0] s_axis_tvalid,
    input logic [             N-1:0] s_axis_tready,
    input logic [             N-1:0] s_axis_tlast,
    input logic [N*`ATQ_TUSER_W-1:0] s_axis_tuser,
    input logic [             N-1:0] m_axis_tvalid,
    input logic [             N-1:0] m_axis_tready,
    input logic [             N-1:0] m_axis_tlast,
    input logic [N*`ATQ_TUSER_W-1:0] m_axis_tuser
);

  import atq_tb_pkg::*;

  localparam int UW = `ATQ_TUSER_W;
  localparam int BW = `ATQ_BEAT_W;
  localparam int SBW = `ATQ_SB_CODE_W;
  localparam int VW = `ATQ_VOQ_W;
  localparam int PW = `ATQ_PORT_W;
  localparam int STEPS = 12;

  // --------------------------------------------------------------------------
  // Step table
  // --------------------------------------------------------------------------
  typedef enum int {
    IN_BEAT,
    ADMITTED,
    ORIGINAL_GRANT,
    REPLICA_GRANT,
    FIRST_SENT,
    SECOND_SENT,
    FIRST_ARRIVED,
    SECOND_ARRIVED,
    RELEASED,
    OUT_BEAT,
    LAST_CELL_RELEASED,
    CELL_KEY
  } step_t;

  class step_times_t;
    longint t[STEPS];
    function new(longint id);
      foreach (t[k]) t[k] = -1;
      t[CELL_KEY] = id;
    endfunction
  endclass

  // Packet at an ingress between its first beat and the admission decision
  class arrival_t;
    int     dest;
    int     cls;
    longint cell_time[$];
  endclass

  step_times_t cell_steps    [longint];
  arrival_t    arrivals      [N]       [$];
  arrival_t    building      [N];
  int          in_beat       [N];
  int          out_beat      [N];
  int          admit_count   [N]       [N];
  int          original_count[N]       [N];
  int          replica_count [N]       [N];
  int          release_count [N]       [N];
  int          out_count     [N]       [N];
  int          first_cell    [N]       [N];
  int          mismatches;
  step_times_t done          [$];

  function automatic longint key(int ingress, int egress, int seq);
    return (longint'(ingress) << 24) | (longint'(egress) << 16) | (longint'(seq) & 64'hffff);
  endfunction

  function automatic void mark(int ingress, int egress, int seq, step_t step);
    longint id = key(ingress, egress, seq);
    if (!cell_steps.exists(id)) cell_steps[id] = new(id);
    if (cell_steps[id].t[step] < 0) cell_steps[id].t[step] = now_cycle;
  endfunction

  function automatic bit seen(int ingress, int egress, int seq, step_t step);
    longint id = key(ingress, egress, seq);
    return cell_steps.exists(id) && cell_steps[id].t[step] >= 0;
  endfunction

  // --------------------------------------------------------------------------
  // Ingress beats and admission
  // --------------------------------------------------------------------------
  logic [   N-1:0] admit_valid;
  logic [   N-1:0] admit_taken;
  logic [N*VW-1:0] admit_voq;
  logic [   N-1:0] replica_valid;
  logic [N*PW-1:0] replica_egress;
  logic [   N-1:0] rel_valid;
  logic [N*PW-1:0] rel_src;
  logic [ N*2-1:0] rel_class;
  logic [   N-1:0] rel_last;

  logic [   N-1:0] picks_full;
  logic [   N-1:0] pick_allowed;
  logic [   N-1:0] class0_chosen;
  logic [N*PW-1:0] class0_pointer;
  logic [ N*N-1:0] class0_window;

  for (genvar port = 0; port < N; port++) begin : g_port
    assign picks_full[port]            = tb_top.u_dut.u_rsv.g_ingress[port].picks_made >=
                                         tb_top.u_dut.u_rsv.planes_up;
    assign pick_allowed[port] = tb_top.u_dut.u_rsv.g_ingress[port].pick_allowed;
    assign class0_chosen[port] = tb_top.u_dut.u_rsv.g_ingress[port].u_pick.class_select[0];
    assign class0_pointer[port*PW+:PW] =
        PW'(tb_top.u_dut.u_rsv.g_ingress[port].u_pick.voq_ptr_reg[$clog2(
        N
    )-1:0]);
    assign class0_window[port*N+:N]    =
        tb_top.u_dut.u_rsv.g_ingress[port].u_pick.g_class[0].in_window;
    assign admit_valid[port] = tb_top.u_dut.g_ingress[port].u_ing.u_voq.pkt_valid;
    assign admit_taken[port] = tb_top.u_dut.g_ingress[port].u_ing.u_voq.admit;
    assign admit_voq[port*VW+:VW] = tb_top.u_dut.g_ingress[port].u_ing.u_voq.pkt_voq;
    assign replica_valid[port] = tb_top.u_dut.u_rsv.g_ingress[port].replica_valid;
    assign replica_egress[port*PW+:PW] = tb_top.u_dut.u_rsv.g_ingress[port].replica_egress;
    assign rel_valid[port] = tb_top.u_dut.g_egress[port].rel_valid;
    assign rel_src[port*PW+:PW] = tb_top.u_dut.g_egress[port].rel_src;
    assign rel_class[port*2+:2] = tb_top.u_dut.g_egress[port].rel_class;
    assign rel_last[port] = tb_top.u_dut.g_egress[port].rel_last;
  end

  function automatic void ingress_beat(int port);
    if (in_beat[port] == 0) begin
      building[port]      = new();
      building[port].dest = int'(s_axis_tuser[port*UW+:4]);
      building[port].cls  = int'(s_axis_tuser[port*UW+4+:2]);
    end
    if (in_beat[port] % 4 == 0) building[port].cell_time.push_back(now_cycle);
    in_beat[port] = in_beat[port] + 1;
    if (s_axis_tlast[port] === 1'b1) begin
      arrivals[port].push_back(building[port]);
      in_beat[port] = 0;
    end
  endfunction

  function automatic void admission(int port);
    arrival_t pkt;
    int       seq;
    if (arrivals[port].size() == 0) begin
      mismatches = mismatches + 1;
      return;
    end
    pkt = arrivals[port].pop_front();
    if (admit_taken[port] !== 1'b1 || pkt.cls != 0) return;
    if (int'(admit_voq[port*VW+:VW]) != pkt.dest) mismatches = mismatches + 1;
    foreach (pkt.cell_time[c]) begin
      seq                         = admit_count[port][pkt.dest];
      admit_count[port][pkt.dest] = seq + 1;
      mark(port, pkt.dest, seq, ADMITTED);
      cell_steps[key(port, pkt.dest, seq)].t[IN_BEAT] = pkt.cell_time[c];
    end
  endfunction

  // Grants, counted per protected VOQ in grant order
  function automatic void grants(int port);
    int egress;
    if (tb_top.u_dut.grant_valid[port] === 1'b1 &&
        tb_top.u_dut.grant_voq[port*VW+PW+:2] == 2'd0) begin
      egress = int'(tb_top.u_dut.grant_voq[port*VW+:PW]);
      mark(port, egress, original_count[port][egress], ORIGINAL_GRANT);
      original_count[port][egress] = original_count[port][egress] + 1;
    end
    if (replica_valid[port] === 1'b1) begin
      egress = int'(replica_egress[port*PW+:PW]);
      mark(port, egress, replica_count[port][egress], REPLICA_GRANT);
      replica_count[port][egress] = replica_count[port][egress] + 1;
    end
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < N; port++) begin
      if (s_axis_tvalid[port] === 1'b1 && s_axis_tready[port] === 1'b1) ingress_beat(port);
      if (admit_valid[port] === 1'b1) admission(port);
      grants(port);
    end
  end

  // --------------------------------------------------------------------------
  // Plane inlets and outlets
  // --------------------------------------------------------------------------
  function automatic void link_cell(logic valid, logic [BW-1:0] header, bit outlet);
    int ingress;
    int egress;
    int seq;
    if (valid !== 1'b1 || header[`ATQ_HDR_CLASS] != 2'd0) return;
    ingress = int'(header[`ATQ_HDR_SRC]);
    egress  = int'(header[`ATQ_HDR_DEST]);
    seq     = int'(header[`ATQ_HDR_SEQ]);
    if (!outlet) begin
      if (seen(ingress, egress, seq, FIRST_SENT)) mark(ingress, egress, seq, SECOND_SENT);
      else mark(ingress, egress, seq, FIRST_SENT);
    end else begin
      if (seen(ingress, egress, seq, FIRST_ARRIVED)) mark(ingress, egress, seq, SECOND_ARRIVED);
      else mark(ingress, egress, seq, FIRST_ARRIVED);
    end
  endfunction

  always @(posedge clk) begin
    if (tb_top.u_dut.slot_start === 1'b1) begin
      for (int port = 0; port < N; port++) begin
        link_cell(tb_top.u_dut.in_p0_valid[port], tb_top.u_dut.in_p0_data[port*BW+:BW], 1'b0);
        link_cell(tb_top.u_dut.in_p1_valid[port], tb_top.u_dut.in_p1_data[port*BW+:BW], 1'b0);
        link_cell(tb_top.u_dut.out_p0_valid[port], tb_top.u_dut.out_p0_data[port*BW+:BW], 1'b1);
        link_cell(tb_top.u_dut.out_p1_valid[port], tb_top.u_dut.out_p1_data[port*BW+:BW], 1'b1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Release and egress beats
  // --------------------------------------------------------------------------
  function automatic void release_cell(int port);
    int ingress = int'(rel_src[port*PW+:PW]);
    int seq = release_count[port][ingress];
    release_count[port][ingress] = seq + 1;
    mark(ingress, port, seq, RELEASED);
    if (rel_last[port] === 1'b1) begin
      for (int s = first_cell[port][ingress]; s <= seq; s++)
      mark(ingress, port, s, LAST_CELL_RELEASED);
      first_cell[port][ingress] = seq + 1;
    end
  endfunction

  function automatic void egress_beat(int port);
    int     ingress = int'(m_axis_tuser[port*UW+:4]);
    int     seq;
    longint id;
    if (m_axis_tuser[port*UW+4+:2] == 2'd0 && out_beat[port] % 4 == 0) begin
      seq                      = out_count[port][ingress];
      out_count[port][ingress] = seq + 1;
      id                       = key(ingress, port, seq);
      mark(ingress, port, seq, OUT_BEAT);
      if (measure_latency && cell_steps[id].t[IN_BEAT] >= 0) done.push_back(cell_steps[id]);
      cell_steps.delete(id);
    end
    out_beat[port] = (m_axis_tlast[port] === 1'b1) ? 0 : out_beat[port] + 1;
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < N; port++) begin
      if (rel_valid[port] === 1'b1 && rel_class[port*2+:2] == 2'd0) release_cell(port);
      if (m_axis_tvalid[port] === 1'b1 && m_axis_tready[port] === 1'b1) egress_beat(port);
    end
  end

  // --------------------------------------------------------------------------
  // Pick conditions that hold back a waiting protected VOQ
  // --------------------------------------------------------------------------
  // Each pick phase, every class 0 VOQ with an ungranted cell is charged with
  // the first condition of the pick that it fails, in the order below. A slot
  // is charged with the reason of its last pick.
  typedef enum int {
    HOLD_GRANTED,
    HOLD_PICK_COUNT,
    HOLD_SCHEDULE,
    HOLD_REPLICA,
    HOLD_DISABLED,
    HOLD_CREDIT,
    HOLD_PAIR_LIMIT,
    HOLD_WINDOW,
    HOLD_TABLE_CAP,
    HOLD_CLASS,
    HOLD_VOQ_ORDER,
    HOLD_REASONS
  } hold_t;

  localparam int VOQS = `ATQ_VOQS;

  longint hold_pick  [           2] [HOLD_REASONS];
  longint hold_slot  [HOLD_REASONS];
  hold_t  slot_reason[           N] [           N];
  bit     slot_waits [           N] [           N];

  function automatic hold_t hold_reason(int ingress, int egress);
    int pointer;
    int position;
    if (tb_top.u_dut.u_rsv.grant_valid_w[ingress] === 1'b1 &&
        tb_top.u_dut.u_rsv.grant_voq_w[ingress*VW+:VW] == VW'(egress))
      return HOLD_GRANTED;
    if (picks_full[ingress] === 1'b1) return HOLD_PICK_COUNT;
    if (pick_allowed[ingress] !== 1'b1) return HOLD_SCHEDULE;
    if (replica_valid[ingress] === 1'b1) return HOLD_REPLICA;
    if (tb_top.u_dut.u_rsv.cfg_sched_en !== 1'b1) return HOLD_DISABLED;
    if (tb_top.u_dut.u_rsv.egress_voq_ok[(egress*N+ingress)*`ATQ_CLASSES] !== 1'b1)
      return HOLD_CREDIT;
    if (tb_top.u_dut.u_rsv.pair_mode === 1'b1 && tb_top.u_dut.u_rsv.pair_room[ingress] !== 1'b1)
      return HOLD_PAIR_LIMIT;
    pointer  = int'(class0_pointer[ingress*PW+:PW]);
    position = (egress - pointer + N) % N;
    if (class0_window[ingress*N+position] !== 1'b1) return HOLD_WINDOW;
    if (tb_top.u_dut.u_rsv.table_room[ingress*N+egress] !== 1'b1) return HOLD_TABLE_CAP;
    if (class0_chosen[ingress] !== 1'b1) return HOLD_CLASS;
    return HOLD_VOQ_ORDER;
  endfunction

  always @(posedge clk) begin
    int    pick;
    hold_t reason;
    if (measure_latency && (tb_top.u_dut.slot_phase == 3'd1 || tb_top.u_dut.slot_phase == 3'd3))
    begin
      pick = (tb_top.u_dut.slot_phase == 3'd1) ? 0 : 1;
      for (int ingress = 0; ingress < N; ingress++) begin
        for (int egress = 0; egress < N; egress++) begin
          if (pick == 0) slot_waits[ingress][egress] = 1'b0;
          if (tb_top.u_dut.u_rsv.voq_pending[ingress*VOQS+egress] === 1'b1) begin
            reason = hold_reason(ingress, egress);
            hold_pick[pick][reason]++;
            if (pick == 0 || !slot_waits[ingress][egress] ||
                slot_reason[ingress][egress] != HOLD_GRANTED)
              slot_reason[ingress][egress] = reason;
            slot_waits[ingress][egress] = 1'b1;
          end
          if (pick == 1 && slot_waits[ingress][egress]) hold_slot[slot_reason[ingress][egress]]++;
        end
      end
    end
  end

  function automatic void hold_report();
    longint total = 0;
    foreach (hold_slot[r]) total += hold_slot[r];
    for (int r = 0; r < HOLD_REASONS; r++) begin
      hold_t reason = hold_t'(r);
      $display("LATENCY_HOLD %-16s slots %8d (%5.1f%%) pick_a %8d pick_b %8d", reason.name(),
               hold_slot[r], (total == 0) ? 0.0 : 100.0 * real'(hold_slot[r]) / real'(total),
               hold_pick[0][r], hold_pick[1][r]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Credit hold of one flow of classes 1 to 3
  // --------------------------------------------------------------------------
  // Each grant from hold_ingress to hold_egress takes one OTHER credit, and
  // each return is matched to the oldest grant still holding one. With
  // +credit_trace every pick, return and packet start of the flow is printed.
  int     hold_ingress = -1;
  int     hold_egress = 0;
  bit     hold_open;
  bit     hold_trace;
  bit     hold_mid_packet;
  longint hold_grant        [$];
  longint hold_sum;
  longint hold_max;
  longint hold_count;
  int     hold_in_use_max;

  function automatic void hold_watch(int ingress, int egress);
    hold_ingress    = ingress;
    hold_egress     = egress;
    hold_open       = 1'b0;
    hold_mid_packet = 1'b0;
    hold_trace      = $test$plusargs("credit_trace");
    hold_grant.delete();
  endfunction

  function automatic void hold_start();
    hold_sum        = 0;
    hold_max        = 0;
    hold_count      = 0;
    hold_in_use_max = hold_grant.size();
    hold_open       = 1'b1;
  endfunction

  always @(posedge clk) begin
    int     tau;
    int     slot;
    int     returned;
    longint held;
    if (hold_ingress >= 0) begin

      // Pick of the flow, with the CRI of its slot
      if (tb_top.u_dut.u_rsv.grant_valid_w[hold_ingress] === 1'b1 &&
          tb_top.u_dut.u_rsv.grant_voq_w[hold_ingress*VW+PW+:2] != 2'd0 &&
          int'(tb_top.u_dut.u_rsv.grant_voq_w[hold_ingress*VW+:PW]) == hold_egress) begin
        hold_grant.push_back(now_cycle);
        if (hold_trace) begin
          tau  = int'(tb_top.u_dut.u_rsv.cfg_tau);
          slot = int'(tb_top.u_dut.slot_count);
          $display("CREDIT_TRACE pick %0d phase %0d cri %0d", now_cycle, tb_top.u_dut.slot_phase,
                   (hold_ingress + tau * slot) % N);
        end
      end

      // Credit returns
      if (tb_top.u_dut.credit_valid[hold_egress] === 1'b1 &&
          tb_top.u_dut.credit_prot[hold_egress] === 1'b0 &&
          int'(tb_top.u_dut.credit_src[hold_egress*PW+:PW]) == hold_ingress) begin
        returned = int'(tb_top.u_dut.credit_count[hold_egress*`ATQ_CREDIT_W+:`ATQ_CREDIT_W]);
        if (hold_trace) $display("CREDIT_TRACE return %0d count %0d", now_cycle, returned);
        if (returned > hold_grant.size()) mismatches = mismatches + 1;
        while (returned > 0 && hold_grant.size() > 0) begin
          held     = now_cycle - hold_grant.pop_front();
          returned = returned - 1;
          if (hold_open) begin
            hold_sum += held;
            hold_count += 1;
            if (held > hold_max) hold_max = held;
          end
        end
      end
      if (hold_open && hold_grant.size() > hold_in_use_max) hold_in_use_max = hold_grant.size();

      // Packet starts of the flow at its egress
      if (m_axis_tvalid[hold_egress] === 1'b1 && m_axis_tready[hold_egress] === 1'b1) begin
        if (hold_trace && !hold_mid_packet && int'(m_axis_tuser[hold_egress*UW+:4]) == hold_ingress)
          $display("CREDIT_TRACE start %0d", now_cycle);
        hold_mid_packet = (m_axis_tlast[hold_egress] !== 1'b1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------
  function automatic longint span(step_times_t sample, step_t from, step_t to);
    return (sample.t[from] < 0 || sample.t[to] < 0) ? -1 : sample.t[to] - sample.t[from];
  endfunction

  function automatic string split(step_times_t sample);
    longint id = sample.t[CELL_KEY];
    return $sformatf(
        "ingress %0d egress %0d seq %0d total %0d in>admit %0d admit>grant %0d grant>replica %0d grant>send1 %0d send1>send2 %0d send1>arrive1 %0d send2>arrive2 %0d arrive1>release %0d release>lastrel %0d lastrel>out %0d",
        id >> 24,
        (id >> 16) & 'hff,
        id & 'hffff,
        span(
            sample, IN_BEAT, OUT_BEAT
        ),
        span(
            sample, IN_BEAT, ADMITTED
        ),
        span(
            sample, ADMITTED, ORIGINAL_GRANT
        ),
        span(
            sample, ORIGINAL_GRANT, REPLICA_GRANT
        ),
        span(
            sample, ORIGINAL_GRANT, FIRST_SENT
        ),
        span(
            sample, FIRST_SENT, SECOND_SENT
        ),
        span(
            sample, FIRST_SENT, FIRST_ARRIVED
        ),
        span(
            sample, SECOND_SENT, SECOND_ARRIVED
        ),
        span(
            sample, FIRST_ARRIVED, RELEASED
        ),
        span(
            sample, RELEASED, LAST_CELL_RELEASED
        ),
        span(
            sample, LAST_CELL_RELEASED, OUT_BEAT
        )
    );
  endfunction

  // Mean of every step over a group of cells, in cycles
  function automatic string mean_split(step_times_t cells[$]);
    step_t from[10] = '{
        IN_BEAT,
        IN_BEAT,
        ADMITTED,
        ORIGINAL_GRANT,
        ORIGINAL_GRANT,
        FIRST_SENT,
        FIRST_SENT,
        SECOND_SENT,
        FIRST_ARRIVED,
        LAST_CELL_RELEASED
    };
    step_t to[10] = '{
        OUT_BEAT,
        ADMITTED,
        ORIGINAL_GRANT,
        REPLICA_GRANT,
        FIRST_SENT,
        SECOND_SENT,
        FIRST_ARRIVED,
        SECOND_ARRIVED,
        RELEASED,
        OUT_BEAT
    };
    string text = "";
    foreach (from[s]) begin
      longint sum = 0;
      int     count = 0;
      foreach (cells[c]) begin
        longint value = span(cells[c], from[s], to[s]);
        if (value >= 0) begin
          sum += value;
          count++;
        end
      end
      text = {
        text,
        $sformatf(
            " %s>%s %.1f",
            from[s].name(),
            to[s].name(),
            (count == 0) ? -1.0 : real'(sum) / real'(count)
        )
      };
    end
    return text;
  endfunction

  function automatic void report();
    step_times_t sorted    [$];
    step_times_t tail      [$];
    longint      order     [$];
    int          tail_size;

    // Sort by total latency, with the sample index in the low bits
    foreach (done[k])
    order.push_back(((done[k].t[OUT_BEAT] - done[k].t[IN_BEAT]) << 24) | longint'(k));
    order.sort();
    foreach (order[k]) sorted.push_back(done[order[k]&'hffffff]);
    hold_report();
    $display("LATENCY_SPLIT cells %0d mismatches %0d", sorted.size(), mismatches);
    if (sorted.size() == 0) return;
    tail_size = (sorted.size() + 999) / 1000;
    for (int k = sorted.size() - tail_size; k < sorted.size(); k++) tail.push_back(sorted[k]);
    $display("LATENCY_SPLIT median %s", split(sorted[sorted.size()/2]));
    $display("LATENCY_SPLIT p99 %s", split(sorted[(sorted.size()*99)/100]));
    $display("LATENCY_SPLIT mean_all%s", mean_split(sorted));
    $display("LATENCY_SPLIT mean_slowest_0.1%%%s", mean_split(tail));
    foreach (tail[k]) $display("LATENCY_SPLIT slow %s", split(tail[k]));
  endfunction

endmodule
