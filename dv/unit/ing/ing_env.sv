// ============================================================================
// ing_env.sv : ingress test environment with admission model
// ============================================================================
`include "atq_defs.vh"

module ing_env #(
    parameter int          N_PORTS    = 16,
    parameter int          CELL_DEPTH = 1024,
    parameter int unsigned SEED       = 1,
    parameter string       NAME       = "ing16"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  // The model runs in order inside each clocked process, so it uses blocking
  // assignments, and its integers carry fields narrower than 32 bits.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int VOQS = 64;
  localparam int COUNT_W = $clog2(CELL_DEPTH) + 1;
  localparam int MAX_BEATS = 96;
  // A send slot is at least three slots after its grant
  localparam int FETCH_DELAY = 12;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic               rst;
  logic               s_axis_tvalid;
  logic               s_axis_tready;
  logic [      127:0] s_axis_tdata;
  logic [       15:0] s_axis_tkeep;
  logic               s_axis_tlast;
  logic [        7:0] s_axis_tuser;
  logic [       63:0] voq_pending;
  logic [       63:0] voq_head_last;
  logic               grant_valid;
  logic [        5:0] grant_voq;
  logic               grant_pair;
  logic               fetch_valid;
  logic [        5:0] fetch_voq;
  logic               fetch_mode;
  logic               cell_pair;
  logic               cell_valid;
  logic [      511:0] cell_payload;
  logic               cell_first;
  logic               cell_last;
  logic [        4:0] cell_index;
  logic [        6:0] cell_bytes;
  logic [       10:0] cell_pkt_len;
  logic               cell_error;
  logic               cfg_in_disable;
  logic [N_PORTS-1:0] cfg_out_disable;
  logic [       10:0] cfg_voq_thresh;
  logic [       43:0] cfg_class_thresh;
  logic               cfg_in_flush;
  logic [N_PORTS-1:0] cfg_out_flush;
  logic               in_flush_done;
  logic               ing_flush_busy;
  logic [       39:0] ev;

  atq_ing #(
      .N_PORTS   (N_PORTS),
      .CELL_DEPTH(CELL_DEPTH)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tkeep    (s_axis_tkeep),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tuser    (s_axis_tuser),
      .voq_pending     (voq_pending),
      .voq_head_last   (voq_head_last),
      .grant_valid     (grant_valid),
      .grant_voq       (grant_voq),
      .grant_pair      (grant_pair),
      .fetch_valid     (fetch_valid),
      .fetch_voq       (fetch_voq),
      .fetch_mode      (fetch_mode),
      .cell_pair       (cell_pair),
      .cell_valid      (cell_valid),
      .cell_payload    (cell_payload),
      .cell_first      (cell_first),
      .cell_last       (cell_last),
      .cell_index      (cell_index),
      .cell_bytes      (cell_bytes),
      .cell_pkt_len    (cell_pkt_len),
      .cell_error      (cell_error),
      .cfg_in_disable  (cfg_in_disable),
      .cfg_out_disable (cfg_out_disable),
      .cfg_voq_thresh  (cfg_voq_thresh),
      .cfg_class_thresh(cfg_class_thresh),
      .cfg_in_flush    (cfg_in_flush),
      .cfg_out_flush   (cfg_out_flush),
      .in_flush_done   (in_flush_done),
      .ing_flush_busy  (ing_flush_busy),
      .ev              (ev)
  );

  // --------------------------------------------------------------------------
  // Random numbers, one generator per process
  // --------------------------------------------------------------------------
  int unsigned seed_offset;
  int unsigned test_rng;
  int unsigned drive_rng;
  int unsigned sched_rng;

  function automatic int unsigned step_rng(ref int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic int test_range(int low, int high);
    return low + int'(step_rng(test_rng) % unsigned'(high - low + 1));
  endfunction

  // --------------------------------------------------------------------------
  // Beat driver
  // --------------------------------------------------------------------------
  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic         last;
    logic [7:0]   user;
  } beat_t;

  beat_t beats_q      [$];
  int    gap_percent;
  int    beats_sent;
  int    stall_cycles;

  always @(posedge clk) begin
    if (rst) begin
      // Keep the next beat on the bus so that it can go in the first cycle after reset
      if (beats_q.size() != 0) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beats_q[0].data;
        s_axis_tkeep  <= beats_q[0].keep;
        s_axis_tlast  <= beats_q[0].last;
        s_axis_tuser  <= beats_q[0].user;
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        void'(beats_q.pop_front());
        beats_sent++;
      end
      if (s_axis_tvalid && !s_axis_tready) begin
        stall_cycles++;
      end else if (beats_q.size() != 0 && (gap_percent == 0 || (step_rng(
              drive_rng
          ) % 100) >= unsigned'(gap_percent))) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beats_q[0].data;
        s_axis_tkeep  <= beats_q[0].keep;
        s_axis_tlast  <= beats_q[0].last;
        s_axis_tuser  <= beats_q[0].user;
      end else begin
        s_axis_tvalid <= 1'b0;
        s_axis_tdata  <= 'x;
        s_axis_tkeep  <= 'x;
        s_axis_tlast  <= 1'bx;
        s_axis_tuser  <= 'x;
      end
    end
  end

  // Keep errors: 0 none, 1 short middle beat, 2 zero last keep, 3 gap in last keep
  task automatic queue_packet(int dest, int cls, int len, int keep_error = 0);
    int           nbeats;
    int           bad_beat;
    beat_t        beat;
    byte unsigned value;
    nbeats   = (len + 15) / 16;
    bad_beat = (keep_error == 1) ? test_range(0, (nbeats > 1) ? nbeats - 2 : 0) : nbeats - 1;
    for (int b = 0; b < nbeats; b++) begin
      for (int k = 0; k < 16; k++) begin
        value             = byte'(step_rng(test_rng));
        beat.data[8*k+:8] = value;
        beat.keep[k]      = (16 * b + k) < len;
      end
      beat.last = (b == nbeats - 1);
      beat.user = (b == 0) ? {2'b00, 2'(cls), 4'(dest)} : 8'(step_rng(test_rng));
      if (b == bad_beat) begin
        case (keep_error)
          1:       if (!beat.last) beat.keep = 16'h7FFF;
          2:       beat.keep = 16'h0000;
          3:       beat.keep = 16'h0005;
          default: ;
        endcase
      end
      beats_q.push_back(beat);
    end
  endtask

  // --------------------------------------------------------------------------
  // Admission model state
  // --------------------------------------------------------------------------
  typedef struct {
    int           pkt;
    int           index;
    int           cells;
    int           len;
    logic [511:0] payload;
    int           grant_cycle;
    bit           pair;
  } cell_t;

  typedef struct {
    int    due;
    cell_t entry;
  } answer_t;

  cell_t          voq_q            [VOQS] [$];
  cell_t          kept_q           [VOQS] [$];
  bit             in_pend          [VOQS];
  bit             in_flush_model;
  bit             out_flush_seen   [  16];
  int             flush_discards;
  int             hidden_grants;
  int             inflight_voq;
  int             flush_events;
  int             kept_fetches;
  int             ungranted        [VOQS];
  int             granted          [VOQS];
  int             queued           [VOQS];
  int             class_queued     [   4];
  int             model_free;
  int             last_change      [VOQS];
  answer_t        answers          [   $];
  logic    [31:0] ev_expect        [   $];

  // Packet on the bus
  logic    [ 7:0] bytes            [   $];
  int             pkt_id;
  int             cur_beats;
  int             cur_cells;
  int             cur_dest;
  int             cur_cls;
  bit             cur_active;
  bit             cur_in_dis;
  bit             cur_keep_err;
  bit             cur_oversize;
  bit             cur_full;

  // Statistics
  int             cycle;
  int             rx_packets;
  int             reason_count     [   9];
  int             admit_count      [   4];
  int             cells_checked;
  int             ev_seen;
  int             cor_events;
  int             unc_events;

  // Scheduler control
  bit             grant_enable;
  bit             fetch_enable;
  int             grant_percent;
  int             fetch_percent;
  int             pair_percent;
  int             kept_percent;
  int             grant_target;
  int             grant_budget;
  int             fetch_target;
  int             fetch_budget;
  bit             fetch_force_kept;
  int             slot_phase;
  bit             full_rate_check;
  bit             skip_payload     [   $];

  task automatic fail(string text);
    $display("TEST FAILED %s cycle %0d: %s", NAME, cycle, text);
    errors++;
  endtask

  function automatic logic [511:0] cell_payload_of(int first_byte, int count);
    logic [511:0] value;
    value = '0;
    for (int k = 0; k < count; k++) value[8*k+:8] = bytes[first_byte+k];
    return value;
  endfunction

  task automatic model_reset();
    for (int v = 0; v < VOQS; v++) begin
      voq_q[v].delete();
      kept_q[v].delete();
      in_pend[v]     = 0;
      ungranted[v]   = 0;
      granted[v]     = 0;
      queued[v]      = 0;
      last_change[v] = cycle;
    end
    for (int c = 0; c < 4; c++) class_queued[c] = 0;
    model_free     = CELL_DEPTH;
    in_flush_model = 0;
    foreach (out_flush_seen[e]) out_flush_seen[e] = 0;
    answers.delete();
    ev_expect.delete();
    bytes.delete();
    cur_active = 0;
  endtask

  // Verdict of the packet that ended in this cycle
  task automatic packet_end(logic [15:0] keep_last);
    int    len;
    int    reason;
    int    voq;
    bit    flush;
    bit    out_dis;
    cell_t item;
    len     = 16 * (cur_beats - 1) + $countones(keep_last);
    voq     = cur_cls * 16 + cur_dest;
    out_dis = (cur_dest < N_PORTS) ? cfg_out_disable[cur_dest] : 1'b0;
    flush   = cfg_in_flush || ((cur_dest < N_PORTS) ? cfg_out_flush[cur_dest] : 1'b0);
    reason  = -1;
    if (cur_in_dis) reason = 6;
    else if (cur_dest >= N_PORTS) reason = 5;
    else if (cur_keep_err) reason = 4;
    else if (cur_oversize) reason = 3;
    else if (out_dis) reason = 7;
    else if (flush) reason = 8;
    else if (cur_full) reason = 2;
    else if (class_queued[cur_cls] + cur_cells > int'(cfg_class_thresh[11*cur_cls+:11])) reason = 1;
    else if (queued[voq] + cur_cells > int'(cfg_voq_thresh)) reason = 0;

    rx_packets++;
    if (reason >= 0) begin
      reason_count[reason]++;
      model_free += cur_cells;
      ev_expect.push_back((32'h1 << 31) | (32'h1 << (4 + reason)));
    end else begin
      admit_count[cur_cls]++;
      ev_expect.push_back((32'h1 << 31) | (32'h1 << cur_cls));
      for (int k = 0; k < cur_cells; k++) begin
        item.pkt         = pkt_id;
        item.index       = k;
        item.cells       = cur_cells;
        item.len         = len;
        item.payload     = cell_payload_of(64 * k, (k == cur_cells - 1) ? len - 64 * k : 64);
        item.grant_cycle = 0;
        item.pair        = 0;
        voq_q[voq].push_back(item);
      end
      ungranted[voq] += cur_cells;
      queued[voq] += cur_cells;
      class_queued[cur_cls] += cur_cells;
      last_change[voq] = cycle;
    end
    pkt_id++;
    cur_active = 0;
    bytes.delete();
  endtask

  // Discard every ungranted cell of a VOQ but the spared ones at its head,
  // which a grant already in flight takes
  task automatic model_cut(int v, int spared = 0);
    automatic int cut = ungranted[v] - spared;
    model_free += cut;
    queued[v] -= cut;
    class_queued[v/16] -= cut;
    flush_discards += cut;
    repeat (cut) void'(voq_q[v].pop_back());
    ungranted[v]   = spared;
    last_change[v] = cycle;
  endtask

  // An ingress flush cuts a VOQ once its oldest ungranted cell starts a
  // packet, and an egress flush cuts its VOQs at once
  task automatic model_flush();
    for (int v = 0; v < VOQS; v++) begin
      automatic int spared = (v == inflight_voq) ? 1 : 0;
      automatic int left = ungranted[v] - spared;
      if (in_pend[v] && left != 0 && voq_q[v][granted[v]+spared].index == 0) model_cut(v, spared);
      if (ungranted[v] - spared == 0) in_pend[v] = 0;
      if ((v % 16) < N_PORTS && cfg_out_flush[v%16] && ungranted[v] - spared != 0)
        model_cut(v, spared);
    end
  endtask

  // --------------------------------------------------------------------------
  // Model, scheduler and scoreboard
  // --------------------------------------------------------------------------
  bit flush_seen;
  bit first_after_reset;

  // Grants that arrive while an ingress flush already hides their VOQ
  always @(posedge clk) begin
    if (!rst && grant_valid && dut.u_voq.in_hold[grant_voq]) hidden_grants++;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      model_reset();
      grant_valid <= 1'b0;
      fetch_valid <= 1'b0;
      slot_phase        = 0;
      flush_seen        = 0;
      first_after_reset = 1;
    end else begin
      // First cycle after reset must take a waiting beat
      if (first_after_reset && s_axis_tvalid && !s_axis_tready)
        fail("beat refused in the first cycle after reset");
      first_after_reset = 0;

      // Places in transit can hold a cell start back only when the buffer is nearly full
      if (full_rate_check && s_axis_tvalid && !s_axis_tready && model_free >= 48) begin
        fail("tready low in a full-rate run");
      end

      // Beats on the bus
      if (s_axis_tvalid && s_axis_tready) begin
        if (!cur_active) begin
          cur_active   = 1;
          cur_beats    = 0;
          cur_cells    = 0;
          cur_dest     = int'(s_axis_tuser[3:0]);
          cur_cls      = int'(s_axis_tuser[5:4]);
          cur_in_dis   = cfg_in_disable;
          cur_keep_err = 0;
          cur_oversize = 0;
          cur_full     = 0;
        end
        if (s_axis_tlast ? !(s_axis_tkeep != 0 && ((s_axis_tkeep & (s_axis_tkeep + 16'd1)) == 0))
                         : (s_axis_tkeep != 16'hFFFF))
          cur_keep_err = 1;
        if (cur_beats == MAX_BEATS) cur_oversize = 1;
        if (cur_beats % 4 == 0 && !cur_oversize &&
            !(cur_in_dis || cur_dest >= N_PORTS || cur_keep_err || cur_full)) begin
          if (model_free > 0) begin
            model_free--;
            cur_cells++;
          end else begin
            cur_full = 1;
          end
        end
        if (!cur_oversize) begin
          for (int k = 0; k < 16; k++)
          bytes.push_back(s_axis_tkeep[k] ? s_axis_tdata[8*k+:8] : 8'h00);
        end
        if (cur_beats < MAX_BEATS) cur_beats++;
      end

      // Fetch seen by the DUT in this cycle. A new fetch ends the cell's
      // count against the thresholds, and a kept cell holds its place until
      // the kept fetch.
      if (fetch_valid) begin
        automatic int      v = int'(fetch_voq);
        automatic answer_t answer;
        answer.due = cycle + 4;
        if (fetch_mode == 1'b0) begin
          if (granted[v] == 0) begin
            fail($sformatf("scheduler fetched VOQ %0d with nothing granted", v));
          end else begin
            answer.entry = voq_q[v].pop_front();
            answers.push_back(answer);
            granted[v]--;
            queued[v]--;
            class_queued[v/16]--;
            if (answer.entry.pair && !cfg_out_flush[v%16]) kept_q[v].push_back(answer.entry);
            else model_free++;
          end
        end else begin
          if (kept_q[v].size() == 0) begin
            fail($sformatf("scheduler fetched kept VOQ %0d with nothing kept", v));
          end else begin
            answer.entry = kept_q[v].pop_front();
            answers.push_back(answer);
            kept_fetches++;
            model_free++;
          end
        end
      end

      if (s_axis_tvalid && s_axis_tready && s_axis_tlast) packet_end(s_axis_tkeep);

      // Grant seen by the DUT in this cycle
      if (grant_valid) begin
        automatic int v = int'(grant_voq);
        if (ungranted[v] == 0) begin
          fail($sformatf("grant on VOQ %0d with no ungranted cell in the model", v));
        end else begin
          automatic int head = granted[v];
          if (voq_head_last[v] !== (voq_q[v][head].index == voq_q[v][head].cells - 1)) begin
            fail($sformatf(
                 "voq_head_last[%0d]=%b, model head is cell %0d of %0d",
                 v,
                 voq_head_last[v],
                 voq_q[v][head].index,
                 voq_q[v][head].cells
                 ));
          end
          voq_q[v][head].grant_cycle = cycle;
          voq_q[v][head].pair        = grant_pair;
          ungranted[v]--;
          granted[v]++;
          last_change[v] = cycle;
        end
      end

      // The grant of the next cycle is decided before the flush model, as the
      // scheduler picks before a flush that starts in the same cycle can hide
      // the VOQ. The model then cuts only the cells behind that grant.
      inflight_voq = -1;
      // Next cycle's grant at phases 1 and 3
      slot_phase   = (slot_phase + 1) % 5;
      grant_valid <= 1'b0;
      if (grant_enable && (slot_phase == 1 || slot_phase == 3) && (step_rng(
              sched_rng
          ) % 100) < unsigned'(grant_percent)) begin
        automatic int pick = int'(step_rng(sched_rng) % 64);
        automatic bit found = 0;
        for (int k = 0; k < VOQS && !found; k++) begin
          automatic int v = (pick + k) % VOQS;
          if (grant_target >= 0 && (v != grant_target || grant_budget == 0)) continue;
          if (voq_pending[v] && ungranted[v] != 0 && !(grant_valid && int'(grant_voq) == v) &&
              !((v % 16) < N_PORTS && cfg_out_flush[v%16])) begin
            if (grant_target >= 0) grant_budget--;
            found        = 1;
            inflight_voq = v;
            grant_valid <= 1'b1;
            grant_voq   <= 6'(v);
            grant_pair  <= (v / 16 == 0) && (step_rng(sched_rng) % 100) < unsigned'(pair_percent);
          end
        end
      end

      // Flush start, progress and end
      if (cfg_in_flush && !flush_seen) begin
        flush_seen     = 1;
        in_flush_model = 1;
        foreach (in_pend[v]) in_pend[v] = 1;
      end
      if (!cfg_in_flush) flush_seen = 0;
      model_flush();
      if (in_flush_done) begin
        foreach (in_pend[v]) if (in_pend[v]) fail($sformatf("flush done with VOQ %0d pending", v));
        in_flush_model = 0;
      end
      if (ev[`ATQ_EV_ING_FLUSH]) flush_events++;

      // Status against the model once settled. The model cuts the VOQs of a
      // flushed egress at once, and the design shows them until its own cut,
      // which ends when ing_flush_busy falls.
      for (int v = 0; v < VOQS; v++) begin
        if (cycle - last_change[v] > 3 && !dut.u_voq.flush_busy &&
            !((v % 16) < N_PORTS && cfg_out_flush[v%16] && ing_flush_busy) &&
            voq_pending[v] !== (ungranted[v] != 0)) begin
          fail($sformatf(
               "voq_pending[%0d]=%b, model holds %0d ungranted", v, voq_pending[v], ungranted[v]));
          last_change[v] = cycle;
        end
      end

      // Fetch answers
      if (answers.size() != 0 && answers[0].due < cycle) begin
        fail("fetch answer missing");
        void'(answers.pop_front());
      end
      if (cell_valid) begin
        if (answers.size() == 0 || answers[0].due != cycle) begin
          fail("unexpected fetch answer");
        end else begin
          automatic answer_t answer = answers.pop_front();
          automatic cell_t   c = answer.entry;
          automatic int      nbytes = (c.index == c.cells - 1) ? c.len - 64 * c.index : 64;
          cells_checked++;
          if (cell_pair !== c.pair)
            fail($sformatf("cell_pair %b of packet %0d cell %0d", cell_pair, c.pkt, c.index));
          if (cell_first !== (c.index == 0) || cell_last !== (c.index == c.cells - 1) ||
              int'(cell_index) != c.index || int'(cell_bytes) != nbytes || int'(cell_pkt_len) != c.len) begin
            fail($sformatf(
                 "cell of packet %0d: first %b last %b index %0d bytes %0d len %0d, expected index %0d of %0d, len %0d",
                 c.pkt,
                 cell_first,
                 cell_last,
                 cell_index,
                 cell_bytes,
                 cell_pkt_len,
                 c.index,
                 c.cells,
                 c.len
                 ));
          end
          if (skip_payload.size() != 0) begin
            if (!cell_error) fail("uncorrectable word not flagged");
            void'(skip_payload.pop_front());
          end else begin
            if (cell_error) fail("cell_error on a clean cell");
            if (cell_payload !== c.payload)
              fail($sformatf("payload of packet %0d cell %0d differs", c.pkt, c.index));
          end
        end
      end

      // Counter events in order
      if (ev[31]) begin
        ev_seen++;
        if (ev_expect.size() == 0) begin
          fail($sformatf("unexpected event %h", ev));
        end else begin
          automatic logic [31:0] want = ev_expect.pop_front();
          if ((ev[31:0] & 32'h80001FFF) != want)
            fail($sformatf("event %h, expected %h", ev[31:0] & 32'h80001FFF, want));
        end
      end else if ((ev[31:0] & 32'h00001FFF) != 0) begin
        fail($sformatf("verdict event without RX_PKT: %h", ev));
      end
      if (ev[13]) cor_events++;
      if (ev[14]) unc_events++;

      // Next cycle's fetch, at most one per two cycles
      fetch_valid <= 1'b0;
      if (fetch_enable && !fetch_valid && (step_rng(
              sched_rng
          ) % 100) < unsigned'(fetch_percent)) begin
        automatic int pick = int'(step_rng(sched_rng) % 64);
        automatic bit found = 0;
        automatic int kept_total = 0;
        foreach (kept_q[v]) kept_total += kept_q[v].size();
        for (int k = 0; k < VOQS && !found; k++) begin
          automatic int v = (pick + k) % VOQS;
          automatic bit can_new = granted[v] != 0 && cycle - voq_q[v][0].grant_cycle >= FETCH_DELAY;
          automatic bit can_kept = kept_q[v].size() != 0;
          // The send path holds at most 22 kept cells, so the model keeps to 16
          if (kept_total >= 16) can_new = 0;
          if (fetch_target >= 0) begin
            if (v != fetch_target || fetch_budget == 0) continue;
            if (fetch_force_kept) can_new = 0;
            else can_kept = 0;
          end
          if (can_new || can_kept) begin
            found = 1;
            if (fetch_target >= 0) fetch_budget--;
            fetch_valid <= 1'b1;
            fetch_voq <= 6'(v);
            fetch_mode <= !can_new || (can_kept && (step_rng(
                sched_rng
            ) % 100) < unsigned'(kept_percent));
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_sent();
    while (beats_q.size() != 0 || s_axis_tvalid) @(posedge clk);
    wait_cycles(4);
  endtask

  // Grant and fetch everything that is queued or kept
  task automatic drain();
    int total;
    grant_enable  = 1;
    fetch_enable  = 1;
    grant_percent = 100;
    fetch_percent = 100;
    do begin
      @(posedge clk);
      total = 0;
      for (int v = 0; v < VOQS; v++) total += queued[v] + kept_q[v].size();
    end while (total != 0 || answers.size() != 0);
    grant_enable = 0;
    fetch_enable = 0;
    wait_cycles(4);
    check_idle();
  endtask

  // Once drained, every count of the DUT reads zero and every place is free
  task automatic check_idle();
    int counts;
    int free_place;
    wait_cycles(8);
    counts = 0;
    for (int v = 0; v < VOQS; v++) begin
      counts += int'(dut.queued_flat[COUNT_W*v+:COUNT_W] != 0) + int'(dut.ungranted_flat[COUNT_W*v+:COUNT_W] != 0);
      counts += int'(dut.u_voq.pending_reg[v]);
    end
    for (int c = 0; c < 4; c++) counts += int'(dut.class_flat[COUNT_W*c+:COUNT_W] != 0);
    counts += $countones(dut.kept_valid);
    free_place = int'(dut.free_cells);
    if (counts != 0 || free_place != CELL_DEPTH)
      fail($sformatf(
           "drained ingress holds %0d nonzero counts and %0d of %0d places free",
           counts,
           free_place,
           CELL_DEPTH
           ));
  endtask

  task automatic set_defaults();
    cfg_in_disable   <= 1'b0;
    cfg_out_disable  <= '0;
    cfg_voq_thresh   <= 11'd256;
    cfg_class_thresh <= {4{11'd512}};
    cfg_in_flush     <= 1'b0;
    cfg_out_flush    <= '0;
    gap_percent     = 0;
    grant_enable    = 0;
    fetch_enable    = 0;
    grant_percent   = 60;
    fetch_percent   = 60;
    pair_percent    = 0;
    kept_percent    = 50;
    grant_target    = -1;
    grant_budget    = 0;
    fetch_target    = -1;
    fetch_budget    = 0;
    full_rate_check = 0;
  endtask

  task automatic apply_reset(int count);
    rst <= 1'b1;
    wait_cycles(count);
    rst <= 1'b0;
  endtask

  function automatic int any_dest();
    return test_range(0, N_PORTS - 1);
  endfunction

  // Basic lengths, one VOQ after another
  task automatic test_basic();
    int lengths[] = '{1, 15, 16, 17, 63, 64, 65, 127, 128, 129, 1000, 1535, 1536};
    foreach (lengths[k]) queue_packet(k % N_PORTS, k % 4, lengths[k]);
    wait_sent();
    drain();
  endtask

  // Each precedence rule once
  task automatic test_drop_reasons();
    // Ingress disabled wins over everything
    cfg_in_disable <= 1'b1;
    queue_packet(0, 1, 100, 2);
    wait_sent();
    cfg_in_disable <= 1'b0;

    // Malformed tkeep in three forms, and an oversize packet with bad tkeep
    queue_packet(1, 0, 200, 1);
    queue_packet(1, 0, 30, 2);
    queue_packet(1, 0, 40, 3);
    queue_packet(2, 0, 1700, 1);

    // Oversize, exactly one byte and many beats over
    queue_packet(2, 1, 1537);
    queue_packet(2, 1, 2500);
    queue_packet(2, 1, 1536);
    wait_sent();

    // Egress disabled beats flush
    cfg_out_disable[3] <= 1'b1;
    cfg_out_flush[3]   <= 1'b1;
    queue_packet(3, 2, 80);
    wait_sent();
    cfg_out_disable[3] <= 1'b0;
    queue_packet(3, 2, 80);
    wait_sent();
    cfg_out_flush[3] <= 1'b0;
    drain();
  endtask

  // VOQ and class thresholds
  task automatic test_thresholds();
    cfg_voq_thresh   <= 11'd10;
    cfg_class_thresh <= {11'd512, 11'd512, 11'd16, 11'd512};
    for (int k = 0; k < 6; k++) queue_packet(4, 0, 192);
    wait_sent();
    for (int k = 0; k < 6; k++) queue_packet((5 + k % 2) % N_PORTS, 1, 300);
    for (int k = 0; k < 4; k++) queue_packet(6 % N_PORTS, 1, 64);
    wait_sent();
    drain();
    cfg_voq_thresh   <= 11'd256;
    cfg_class_thresh <= {4{11'd512}};
  endtask

  // Fill the whole buffer, then one more packet finds no place
  task automatic test_full();
    cfg_voq_thresh   <= 11'd2047;
    cfg_class_thresh <= {4{11'd2047}};
    for (int k = 0; k < CELL_DEPTH / 24 + 1; k++) queue_packet(k % N_PORTS, k % 4, 1536);
    queue_packet(0, 0, 10);
    wait_sent();
    queue_packet(1, 0, 10);
    wait_sent();
    drain();
    queue_packet(1, 1, 700);
    wait_sent();
    drain();
    cfg_voq_thresh   <= 11'd256;
    cfg_class_thresh <= {4{11'd512}};
  endtask

  // Short packets back to back, then full-size cells at line rate
  task automatic test_line_rate();
    int stalls_before;
    grant_enable  = 1;
    fetch_enable  = 1;
    grant_percent = 100;
    fetch_percent = 100;
    stalls_before = stall_cycles;
    for (int k = 0; k < 400; k++) queue_packet(any_dest(), test_range(0, 3), test_range(1, 63));
    wait_sent();
    $display("%s: 400 packets of 1 to 63 bytes took %0d stall cycles", NAME,
             stall_cycles - stalls_before);
    stalls_before = stall_cycles;
    for (int k = 0; k < 400; k++) queue_packet(any_dest(), test_range(0, 3), test_range(1, 16));
    wait_sent();
    $display("%s: 400 one-beat packets took %0d stall cycles", NAME, stall_cycles - stalls_before);
    if (stall_cycles == stalls_before)
      fail("one-beat packets at line rate never filled the write path");
    drain();
    grant_enable    = 1;
    fetch_enable    = 1;
    full_rate_check = 1;
    for (int k = 0; k < 200; k++)
      queue_packet(any_dest(), test_range(0, 3), (k % 2 == 0) ? 64 : test_range(65, 1536));
    wait_sent();
    full_rate_check = 0;
    drain();
  endtask

  // Grant or fetch a number of cells of one VOQ only
  task automatic grant_only(int v, int count, int pair);
    grant_target  = v;
    grant_budget  = count;
    grant_enable  = 1;
    grant_percent = 100;
    pair_percent  = pair;
    while (grant_budget != 0) @(posedge clk);
    wait_cycles(2);
    grant_enable = 0;
    grant_target = -1;
    pair_percent = 0;
  endtask

  task automatic fetch_only(int v, int count, bit kept);
    fetch_target     = v;
    fetch_budget     = count;
    fetch_force_kept = kept;
    fetch_enable     = 1;
    fetch_percent    = 100;
    while (fetch_budget != 0) @(posedge clk);
    wait_cycles(6);
    fetch_enable = 0;
    fetch_target = -1;
  endtask

  // Flush with queued packets, one VOQ left in mid-packet with a packet
  // behind it. The partly granted packet is granted to its end while the
  // flush runs, and the one behind it is discarded.
  task automatic test_flush();
    int v;
    int discards_before;
    int partial;
    v = 3 * 16 + 7 % N_PORTS;
    for (int k = 0; k < 12; k++) queue_packet(k % N_PORTS, k % 4, test_range(1, 400));
    queue_packet(7 % N_PORTS, 3, 500);
    queue_packet(7 % N_PORTS, 3, 200);
    wait_sent();
    partial = voq_q[v][0].cells + 3;
    grant_only(v, partial, 0);
    wait_cycles(5);
    discards_before = flush_discards;
    cfg_in_flush <= 1'b1;
    wait_cycles(3);
    queue_packet(8 % N_PORTS, 0, 90);
    grant_enable  = 1;
    grant_percent = 100;
    while (!in_flush_done) @(posedge clk);
    grant_enable = 0;
    if (granted[v] != partial + 5)
      fail($sformatf(
           "partly granted packet: %0d cells granted, expected %0d", granted[v], partial + 5));
    if (ungranted[v] != 0) fail("cells left behind the partly granted packet");
    if (flush_discards == discards_before) fail("ingress flush discarded nothing");
    wait_sent();
    cfg_in_flush <= 1'b0;
    drain();
  endtask

  // Pair flags: a kept cell leaves the thresholds at its first fetch but
  // holds its place in the buffer until the kept fetch
  task automatic test_pairs();
    int v;
    int drops_before;
    int admits_before;
    v = 2 % N_PORTS;
    cfg_voq_thresh   <= 11'd12;
    cfg_class_thresh <= {11'd512, 11'd512, 11'd512, 11'd12};
    queue_packet(v, 0, 512);
    wait_sent();
    grant_only(v, 8, 100);
    fetch_only(v, 8, 0);
    if (kept_q[v].size() != 8) fail($sformatf("%0d cells kept, expected 8", kept_q[v].size()));
    if (int'(dut.free_cells) != CELL_DEPTH - 8)
      fail($sformatf("%0d places free with 8 cells kept", dut.free_cells));
    admits_before = admit_count[0];
    queue_packet(v, 0, 768);
    wait_sent();
    if (admit_count[0] != admits_before + 1) fail("kept cells counted against a threshold");
    drops_before = reason_count[0] + reason_count[1];
    queue_packet(v, 0, 64);
    wait_sent();
    if (reason_count[0] + reason_count[1] != drops_before + 1)
      fail("a VOQ at its threshold admitted another cell");
    fetch_only(v, 8, 1);
    grant_only(v, 12, 50);
    fetch_only(v, 12, 0);
    drain();
    cfg_voq_thresh   <= 11'd256;
    cfg_class_thresh <= {4{11'd512}};
  endtask

  // Egress flush: ungranted cells discarded, granted ones fetched and freed
  task automatic test_egress_flush();
    int e;
    int discards_before;
    bit busy_seen;
    e = 5 % N_PORTS;
    queue_packet(e, 0, 300);
    queue_packet(e, 1, 700);
    queue_packet(e, 2, 100);
    queue_packet(e, 3, 64);
    queue_packet((e + 1) % N_PORTS, 1, 200);
    wait_sent();
    grant_only(e, 3, 100);
    grant_only(16 + e, 4, 0);
    fetch_only(e, 1, 0);
    discards_before = flush_discards;
    cfg_out_flush[e] <= 1'b1;
    busy_seen = 0;
    for (int k = 0; k < 200 && !(busy_seen && !ing_flush_busy); k++) begin
      @(posedge clk);
      if (ing_flush_busy) busy_seen = 1;
    end
    if (!busy_seen) fail("ing_flush_busy never set");
    if (ing_flush_busy) fail("ing_flush_busy stuck");
    if (flush_discards - discards_before != 2 + 7 + 2 + 1)
      fail($sformatf("egress flush discarded %0d cells", flush_discards - discards_before));
    queue_packet(e, 2, 100);
    wait_sent();
    fetch_only(e, 2, 0);
    if (kept_q[e].size() != 1) fail("a new fetch in a flush kept its cell");
    fetch_only(e, 1, 1);
    fetch_only(16 + e, 4, 0);
    cfg_out_flush[e] <= 1'b0;
    wait_cycles(4);
    drain();
  endtask

  // Egress flush right behind a grant. The flush starts 1 to 6 cycles after
  // the grant, while the grant may still be moving the VOQ cursor. Only the
  // three ungranted cells may be discarded, and the granted cell must come
  // back whole at its fetch.
  task automatic test_flush_after_grant();
    int e;
    int v;
    int discards_before;
    e = 6 % N_PORTS;
    v = 2 * 16 + e;
    for (int delay = 0; delay <= 5; delay++) begin
      queue_packet(e, 2, 256);
      wait_sent();
      while (slot_phase != 0) @(posedge clk);
      discards_before = flush_discards;
      grant_target    = v;
      grant_budget    = 1;
      grant_enable    = 1;
      grant_percent   = 100;
      while (grant_budget != 0) @(posedge clk);
      grant_enable = 0;
      grant_target = -1;
      wait_cycles(1 + delay);
      cfg_out_flush[e] <= 1'b1;
      wait_cycles(2);
      while (ing_flush_busy) @(posedge clk);
      if (granted[v] != 1 || ungranted[v] != 0)
        fail($sformatf(
             "flush %0d cycles after a grant: %0d granted, %0d ungranted",
             delay,
             granted[v],
             ungranted[v]
             ));
      if (flush_discards - discards_before != 3)
        fail($sformatf(
             "flush %0d cycles after a grant discarded %0d cells",
             delay,
             flush_discards - discards_before
             ));
      fetch_only(v, 1, 0);
      cfg_out_flush[e] <= 1'b0;
      wait_cycles(4);
    end
    drain();
  endtask

  // Ingress flush around a grant of a one-cell packet. The scheduler
  // registers its grant, so a flush that starts at the pick hides the VOQ in
  // the cycle in which the grant arrives. The last-cell flag must still be
  // that of the granted cell, which the grant check above compares, and the
  // flush must cut the packets behind it. The grant is decided at the clock
  // edge after a falling edge that sees phase 0, and the flush request is
  // raised from two cycles before that falling edge to three after it.
  // Offset 0 makes the grant arrive hidden.
  task automatic test_in_flush_at_grant();
    int v;
    int waited;
    int hidden_before;
    int sync_phase;
    v             = 1 * 16 + 4 % N_PORTS;
    hidden_before = hidden_grants;
    for (int offset = -2; offset <= 3; offset++) begin
      for (int k = 0; k < 3; k++) queue_packet(4 % N_PORTS, 1, 64);
      wait_sent();
      sync_phase = offset < 0 ? 5 + offset : 0;
      do @(negedge clk); while (slot_phase != sync_phase);
      if (offset < 0) begin
        cfg_in_flush <= 1'b1;
        repeat (-offset) @(negedge clk);
      end
      grant_target  = v;
      grant_budget  = 1;
      grant_enable  = 1;
      grant_percent = 100;
      if (offset >= 0) begin
        repeat (offset) @(negedge clk);
        cfg_in_flush <= 1'b1;
      end
      waited = 0;
      while (!in_flush_done && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (!in_flush_done) fail($sformatf("ingress flush at offset %0d never ended", offset));
      grant_enable = 0;
      grant_target = -1;
      if (ungranted[v] != 0)
        fail($sformatf("ingress flush at offset %0d left %0d cells", offset, ungranted[v]));
      @(posedge clk);
      cfg_in_flush <= 1'b0;
      wait_cycles(4);
      drain();
    end
    if (hidden_grants == hidden_before)
      fail("no grant arrived while the ingress flush hid its VOQ");
  endtask

  // Single and double bit errors in the cell RAM
  task automatic test_ecc();
    int           v;
    int           addr;
    logic [575:0] word;
    v = 2 * 16 + 1;
    queue_packet(1, 2, 64);
    queue_packet(1, 2, 64);
    wait_sent();
    addr                              = int'(dut.u_voq.head_reg[v]);
    word                              = dut.u_buf.u_cell_ram.memory[addr];
    word[5]                           = ~word[5];
    word[72*3+9]                      = ~word[72*3+9];
    dut.u_buf.u_cell_ram.memory[addr] = word;
    drain();
    queue_packet(1, 2, 64);
    wait_sent();
    addr                              = int'(dut.u_voq.head_reg[v]);
    word                              = dut.u_buf.u_cell_ram.memory[addr];
    word[72*6+1]                      = ~word[72*6+1];
    word[72*6+40]                     = ~word[72*6+40];
    dut.u_buf.u_cell_ram.memory[addr] = word;
    skip_payload.push_back(1);
    drain();
  endtask

  // Reset with a packet on the wire, then a beat in the first cycle after it
  task automatic test_reset();
    for (int k = 0; k < 4; k++) queue_packet(k, 0, 300);
    wait_cycles(30);
    rst <= 1'b1;
    beats_q.delete();
    wait_cycles(2);
    queue_packet(5 % N_PORTS, 1, 70);
    wait_cycles(3);
    rst <= 1'b0;
    wait_sent();
    drain();
  endtask

  // Random traffic with every error kind and changing configuration
  task automatic test_random(int packets);
    grant_enable  = 1;
    fetch_enable  = 1;
    grant_percent = 50;
    fetch_percent = 50;
    gap_percent   = 20;
    pair_percent  = 50;
    cfg_voq_thresh <= 11'(test_range(30, 200));
    cfg_class_thresh <= {
      11'(test_range(60, 400)),
      11'(test_range(60, 400)),
      11'(test_range(60, 400)),
      11'(test_range(60, 400))
    };
    for (int k = 0; k < packets; k++) begin
      automatic int roll = test_range(0, 99);
      automatic
      int
      len = (roll < 30) ? test_range(
          1, 64
      ) : (roll < 95) ? test_range(
          65, 1536
      ) : test_range(
          1537, 1800
      );
      automatic int kerr = (test_range(0, 99) < 4) ? test_range(1, 3) : 0;
      queue_packet(test_range(0, 15), test_range(0, 3), len, kerr);
      if (k % 50 == 49) begin
        wait_sent();
        cfg_in_disable                            <= test_range(0, 9) == 0;
        cfg_out_disable                           <= '0;
        cfg_out_disable[test_range(0, N_PORTS-1)] <= test_range(0, 3) == 0;
        if (k % 200 == 199) begin
          grant_enable = 0;
          drain();
          grant_enable  = 1;
          grant_percent = test_range(10, 90);
          fetch_percent = test_range(10, 90);
        end
      end
    end
    wait_sent();
    cfg_in_disable  <= 1'b0;
    cfg_out_disable <= '0;
    gap_percent = 0;
    drain();
    cfg_voq_thresh   <= 11'd256;
    cfg_class_thresh <= {4{11'd512}};
  endtask

  initial begin
    rst    = 1'b1;
    done   = 0;
    errors = 0;
    if (!$value$plusargs("ing_seed=%d", seed_offset)) seed_offset = 0;
    test_rng       = (SEED + seed_offset) * 32'h9E3779B9 + 1;
    drive_rng      = (SEED + seed_offset) * 32'h85EBCA6B + 7;
    sched_rng      = (SEED + seed_offset) * 32'hC2B2AE35 + 3;
    s_axis_tvalid  = 1'b0;
    grant_valid    = 1'b0;
    fetch_valid    = 1'b0;
    grant_voq      = '0;
    grant_pair     = 1'b0;
    fetch_voq      = '0;
    fetch_mode     = 1'b0;
    flush_discards = 0;
    hidden_grants  = 0;
    flush_events   = 0;
    kept_fetches   = 0;
    set_defaults();
    apply_reset(5);

    $display("%s: cycle %0d %s", NAME, cycle, "test_basic");
    test_basic();
    $display("%s: cycle %0d %s", NAME, cycle, "test_drop_reasons");
    test_drop_reasons();
    $display("%s: cycle %0d %s", NAME, cycle, "test_thresholds");
    test_thresholds();
    $display("%s: cycle %0d %s", NAME, cycle, "test_full");
    test_full();
    $display("%s: cycle %0d %s", NAME, cycle, "test_line_rate");
    test_line_rate();
    $display("%s: cycle %0d %s", NAME, cycle, "test_flush");
    test_flush();
    $display("%s: cycle %0d %s", NAME, cycle, "test_pairs");
    test_pairs();
    $display("%s: cycle %0d %s", NAME, cycle, "test_egress_flush");
    test_egress_flush();
    $display("%s: cycle %0d %s", NAME, cycle, "test_flush_after_grant");
    test_flush_after_grant();
    $display("%s: cycle %0d %s", NAME, cycle, "test_in_flush_at_grant");
    test_in_flush_at_grant();
    $display("%s: cycle %0d %s", NAME, cycle, "test_ecc");
    test_ecc();
    $display("%s: cycle %0d %s", NAME, cycle, "test_reset");
    test_reset();
    $display("%s: cycle %0d %s", NAME, cycle, "test_random");
    test_random(1500);

    // Every reason this build can produce was seen
    for (int r = 0; r < 9; r++) begin
      if (reason_count[r] == 0 && !(r == 5 && N_PORTS == 16))
        fail($sformatf("drop reason %0d never produced", r));
    end
    if (cor_events == 0 || unc_events == 0) fail("ECC events not seen");
    if (ev_expect.size() != 0) fail($sformatf("%0d verdict events missing", ev_expect.size()));
    if (flush_events != flush_discards)
      fail($sformatf("%0d flush events, %0d cells discarded", flush_events, flush_discards));
    $display("%s: %0d packets, %0d cells checked, drops %p, admits %p", NAME, rx_packets,
             cells_checked, reason_count, admit_count);
    $display("%s: %0d kept fetches, %0d cells discarded by flushes", NAME, kept_fetches,
             flush_discards);
    done = 1;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
