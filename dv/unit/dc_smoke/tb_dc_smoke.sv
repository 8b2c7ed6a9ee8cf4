// ============================================================================
// tb_dc_smoke.sv : send path test with ingress and twin responders
// ============================================================================
`include "atq_defs.vh"

module tb_dc_smoke;

  // The responders and the scoreboard run in order inside each clocked
  // process, so they use blocking assignments.
  /* verilator lint_off BLKSEQ */

  localparam int PORT_INDEX = 5;
  localparam int WATCHDOG = 200000;
  localparam int RECORDS = 16;

  // --------------------------------------------------------------------------
  // Clock, reset and slot bus
  // --------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic [ 2:0] slot_phase;
  logic        slot_start;
  logic [15:0] slot_count;

  always #5 clk = ~clk;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic         sched_valid = 1'b0;
  logic         sched_two = 1'b0;
  logic [  5:0] sched_voq_a = '0;
  logic [  5:0] sched_voq_b = '0;
  logic         sched_pop;
  logic         fetch_valid;
  logic [  5:0] fetch_voq;
  logic         fetch_mode;
  logic         cell_valid = 1'b0;
  logic [511:0] cell_payload = '0;
  logic         cell_first = 1'b0;
  logic         cell_last = 1'b0;
  logic [  4:0] cell_index = '0;
  logic [  6:0] cell_bytes = '0;
  logic [ 10:0] cell_pkt_len = '0;
  logic         cell_error = 1'b0;
  logic         cell_pair = 1'b0;
  logic [  1:0] link_valid;
  logic [127:0] link_data                    [2];
  logic [ 21:0] link_sb                      [2];
  logic [  1:0] link_credit = '0;
  logic [  1:0] planes_in_service = 2'b11;
  logic         tw_free_valid;
  logic [  3:0] tw_free_pair;
  logic         tw_take_valid;
  logic [  3:0] tw_take_dest;
  logic [ 15:0] tw_take_seq;
  logic [  1:0] tw_sent_valid;
  logic [  7:0] tw_sent_pair;
  logic [  1:0] tw_sent_second;
  logic         tw_cancel_valid;
  logic [  3:0] tw_cancel_pair;
  logic [  3:0] tw_query_pair;
  logic         tw_query_passed;
  logic         tw_query_failed;
  logic [ 15:0] flush_active = '0;
  logic [ 15:0] flush_restore = '0;
  logic         void_valid;
  logic [  3:0] void_dest;
  logic         cfg_inj_enable = 1'b0;
  logic         cfg_inj_plane = 1'b0;
  logic [  3:0] cfg_inj_ingress = PORT_INDEX;
  logic         cfg_inj_all = 1'b0;
  logic [  8:0] cfg_inj_bit = '0;
  logic         inj_done;
  logic [ 39:0] ev;

  atq_dc #(
      .N_PORTS   (16),
      .PORT_INDEX(PORT_INDEX)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .slot_phase       (slot_phase),
      .slot_start       (slot_start),
      .slot_count       (slot_count),
      .sched_valid      (sched_valid),
      .sched_two        (sched_two),
      .sched_voq_a      (sched_voq_a),
      .sched_voq_b      (sched_voq_b),
      .sched_pop        (sched_pop),
      .fetch_valid      (fetch_valid),
      .fetch_voq        (fetch_voq),
      .fetch_mode       (fetch_mode),
      .cell_valid       (cell_valid),
      .cell_payload     (cell_payload),
      .cell_first       (cell_first),
      .cell_last        (cell_last),
      .cell_index       (cell_index),
      .cell_bytes       (cell_bytes),
      .cell_pkt_len     (cell_pkt_len),
      .cell_error       (cell_error),
      .cell_pair        (cell_pair),
      .m_p0_valid       (link_valid[0]),
      .m_p0_data        (link_data[0]),
      .m_p0_sb          (link_sb[0]),
      .m_p0_credit      (link_credit[0]),
      .m_p1_valid       (link_valid[1]),
      .m_p1_data        (link_data[1]),
      .m_p1_sb          (link_sb[1]),
      .m_p1_credit      (link_credit[1]),
      .planes_in_service(planes_in_service),
      .tw_free_valid    (tw_free_valid),
      .tw_free_pair     (tw_free_pair),
      .tw_take_valid    (tw_take_valid),
      .tw_take_dest     (tw_take_dest),
      .tw_take_seq      (tw_take_seq),
      .tw_sent_valid    (tw_sent_valid),
      .tw_sent_pair     (tw_sent_pair),
      .tw_sent_second   (tw_sent_second),
      .tw_cancel_valid  (tw_cancel_valid),
      .tw_cancel_pair   (tw_cancel_pair),
      .tw_query_pair    (tw_query_pair),
      .tw_query_passed  (tw_query_passed),
      .tw_query_failed  (tw_query_failed),
      .flush_active     (flush_active),
      .flush_restore    (flush_restore),
      .void_valid       (void_valid),
      .void_dest        (void_dest),
      .cfg_inj_enable   (cfg_inj_enable),
      .cfg_inj_plane    (cfg_inj_plane),
      .cfg_inj_ingress  (cfg_inj_ingress),
      .cfg_inj_all      (cfg_inj_all),
      .cfg_inj_bit      (cfg_inj_bit),
      .inj_done         (inj_done),
      .ev               (ev)
  );

  // --------------------------------------------------------------------------
  // Reference functions
  // --------------------------------------------------------------------------
  function automatic logic [31:0] crc_cell(input logic [639:0] bits);
    logic [31:0] crc = 32'hFFFFFFFF;
    for (int byte_index = 0; byte_index < 80; byte_index++) begin
      crc ^= {24'h0, bits[byte_index*8+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [21:0] secded16(input logic [15:0] data);
    logic [4:0] check = '0;
    int         position = 2;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      do position++; while ((position & (position - 1)) == 0);
      for (int check_index = 0; check_index < 5; check_index++) begin
        if (position[check_index]) check[check_index] ^= data[bit_index];
      end
    end
    return {(^data) ^ (^check), check, data};
  endfunction

  // --------------------------------------------------------------------------
  // Cells, copies and the scoreboard state
  // --------------------------------------------------------------------------
  typedef struct {
    logic [5:0]   voq;
    logic [511:0] payload;
    logic         first;
    logic         last;
    logic [4:0]   index;
    logic [6:0]   bytes;
    logic [10:0]  len;
    logic         error;
    bit           pair;
    // Progress
    bit           fetched;
    bit           voided;
    logic [15:0]  seq;
    int           first_slot;
    int           first_plane;
    int           record;
    logic [127:0] header;
    logic [21:0]  sb;
    bit           first_sent;
    bit           second_sent;
    bit           second_cancelled;
    bit           kept;
    bit           freed;
  } cell_t;

  typedef struct {
    int voq;
    int slot;
    bit pair;
  } token_t;

  typedef struct {
    logic       two;
    logic [5:0] voq_a;
    logic [5:0] voq_b;
    bit         pair_a;
    bit         pair_b;
  } entry_t;

  // A copy leaving the buffer: the cell and whether it is the second copy
  typedef struct {
    int id;
    bit second;
    int pop_slot;
  } copy_t;

  cell_t         cells                                                          [      $];
  int            granted                                                        [     64] [$];
  int            kept_q                                                         [     64] [$];
  token_t        tokens                                                         [      $];
  entry_t        due                                                            [      $];
  logic   [15:0] next_seq                                                       [     64];
  copy_t         answer_line                                                    [      4];
  logic   [ 3:0] answer_pipe = '0;
  copy_t         buffer_q                                                       [      $];
  int            credit_model                                                   [      2];
  int            credit_snapshot                                                [      2];
  logic   [ 1:0] service_snapshot;
  logic          inj_enable_snapshot;
  logic          inj_plane_snapshot;
  logic   [ 8:0] inj_bit_snapshot;
  int            return_timer                                                   [      2] [$];
  int            cycle = 0;
  int            errors = 0;
  int            pop_slot_pending;

  // Traffic control
  int            gen_rate = 0;  // percent chance of a grant per half slot
  int            pair_rate = 0;  // percent of class 0 grants that are pairs
  int            class_low = 1;  // class range of new grants
  int            class_high = 3;
  int            egress_mask = 16'h0FFF;
  int            replica_spread = 3;  // replica token delay 1 to this, in slots
  bit            exact_timing = 0;
  bit            credit_stress = 0;
  bit            service_stress = 0;
  bit            inject_stress = 0;
  int            p0_delay = 6;

  // Twin responder
  bit            rec_busy                                                       [RECORDS];
  int            rec_cell                                                       [RECORDS];
  bit            rec_passed                                                     [RECORDS];
  bit            rec_failed                                                     [RECORDS];
  int            rec_pass_slot                                                  [RECORDS];
  bit            rec_done                                                       [RECORDS];
  int            rec_release_at                                                 [RECORDS];
  bit            hold_records = 0;
  int            pass_delay_low = 4;
  int            pass_delay_high = 20;
  bit            pass_snapshot                                                  [RECORDS];
  bit            fail_snapshot                                                  [RECORDS];
  logic   [15:0] flush_snapshot;

  // Counts
  int            cells_sent = 0;
  int            seconds_sent = 0;
  int            seconds_cancelled = 0;
  int            cells_voided = 0;
  int            phantoms_expected = 0;
  int            voids_seen = 0;
  int            flush_events = 0;
  int            wait_events = 0;
  int            cancel_events = 0;
  int            cells_lost_in_reset = 0;
  int            cells_injected = 0;
  int            inj_pulses = 0;
  int            steady_cells = 0;
  int            fetch_order = 0;
  int            two_copies_seen = 0;
  int            two_seconds_seen = 0;

  // Outstanding pair sends as the scheduler counts them, and send slots per
  // egress not yet taken, sent, cancelled or void
  int            pair_sends = 0;
  int            slots_open                                                     [     16];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d slot %0d: %s", cycle, slot_count, message);
  endtask

  // Cell identity by flow and sequence number
  function automatic int find_cell(logic [5:0] voq, logic [15:0] seq);
    for (int index = cells.size() - 1; index >= 0; index--) begin
      if (cells[index].voq == voq && cells[index].fetched && !cells[index].voided &&
          cells[index].seq == seq)
        return index;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Grants, send schedule and ingress responder
  // --------------------------------------------------------------------------
  task automatic grant_cell(int voq, bit pair);
    automatic cell_t c;
    automatic int    now = int'(slot_count);
    c.voq = 6'(voq);
    for (int word = 0; word < 16; word++) c.payload[word*32+:32] = $urandom;
    c.first            = 1'($urandom);
    c.last             = 1'($urandom);
    c.index            = 5'($urandom % 24);
    c.bytes            = 7'($urandom % 64 + 1);
    c.len              = 11'($urandom % 1536 + 1);
    c.error            = ($urandom % 16 == 0);
    c.pair             = pair;
    c.fetched          = 0;
    c.voided           = 0;
    c.first_sent       = 0;
    c.second_sent      = 0;
    c.second_cancelled = 0;
    c.kept             = 0;
    c.freed            = 0;
    c.record           = -1;
    cells.push_back(c);
    granted[voq].push_back(cells.size() - 1);
    tokens.push_back('{voq, now + 3, pair});
    slots_open[voq%16]++;
    if (pair) begin
      tokens.push_back('{voq, now + 3 + 1 + int'($urandom % replica_spread), 1'b1});
      slots_open[voq%16]++;
      pair_sends += 2;
    end
  endtask

  // Tokens due in this slot become send-schedule entries of two cells
  task automatic schedule_due();
    automatic int     now = int'(slot_count);
    automatic token_t ready                  [$];
    tokens.sort() with (item.slot);
    while (tokens.size() != 0 && tokens[0].slot <= now) ready.push_back(tokens.pop_front());
    while (ready.size() != 0) begin
      automatic entry_t entry;
      automatic token_t token = ready.pop_front();
      entry.voq_a  = 6'(token.voq);
      entry.pair_a = token.pair;
      entry.two    = ready.size() != 0;
      entry.voq_b  = 6'd0;
      entry.pair_b = 1'b0;
      if (entry.two) begin
        token        = ready.pop_front();
        entry.voq_b  = 6'(token.voq);
        entry.pair_b = token.pair;
      end
      due.push_back(entry);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      cells_lost_in_reset += buffer_q.size();
      foreach (granted[voq]) granted[voq].delete();
      foreach (kept_q[voq]) kept_q[voq].delete();
      foreach (next_seq[voq]) next_seq[voq] = '0;
      foreach (cells[index]) if (!cells[index].freed) cells[index].voided = 1;
      tokens.delete();
      due.delete();
      pair_sends = 0;
      foreach (slots_open[egress]) slots_open[egress] = 0;
      buffer_q.delete();
      answer_pipe <= '0;
      cell_valid  <= 1'b0;
      sched_valid <= 1'b0;
    end else begin
      // New grants at phases 1 and 3, classes and pairs as configured
      if ((slot_phase == 3'd1 || slot_phase == 3'd3) && int'($urandom % 100) < gen_rate) begin
        automatic int cls = class_low + int'($urandom % (class_high - class_low + 1));
        automatic int egress;
        do egress = int'($urandom % 16); while (!egress_mask[egress]);
        grant_cell(cls * 16 + egress, cls == 0 && int'($urandom % 100) < pair_rate);
      end
      if (slot_start) schedule_due();

      // Pop and fetch
      if (sched_pop) begin
        automatic entry_t taken;
        if (!sched_valid) fail("pop without offer");
        taken = due.pop_front();
        pair_sends -= int'(taken.pair_a) + int'(taken.two && taken.pair_b);
        pop_slot_pending = slot_count;
      end
      if (fetch_valid) begin
        automatic copy_t copy;
        automatic int    voq = int'(fetch_voq);
        copy.pop_slot = sched_pop ? int'(slot_count) : pop_slot_pending;
        copy.id       = -1;
        copy.second   = fetch_mode == `ATQ_FETCH_KEPT;
        if (!copy.second) begin
          if (granted[voq].size() == 0) begin
            fail($sformatf("new fetch of VOQ %0d with no granted cell", voq));
          end else begin
            copy.id                = granted[voq].pop_front();
            cells[copy.id].fetched = 1;
            if (flush_active[voq%16]) begin
              cells[copy.id].voided = 1;
              cells[copy.id].freed  = 1;
              cells_voided++;
              if (cells[copy.id].pair) phantoms_expected++;
            end else begin
              cells[copy.id].seq = next_seq[voq];
              next_seq[voq]      = next_seq[voq] + 1'b1;
              if (cells[copy.id].pair) begin
                cells[copy.id].kept = 1;
                kept_q[voq].push_back(copy.id);
              end else begin
                cells[copy.id].freed = 1;
              end
            end
          end
        end else begin
          if (kept_q[voq].size() == 0) begin
            fail($sformatf("kept fetch of VOQ %0d with no kept cell", voq));
          end else begin
            copy.id = kept_q[voq].pop_front();
            if (cells[copy.id].freed) fail("kept cell freed twice");
            cells[copy.id].freed = 1;
          end
        end
        answer_line[0] <= copy;
        if (copy.id >= 0 && !cells[copy.id].voided) buffer_q.push_back(copy);
      end
      answer_pipe <= {answer_pipe[2:0], fetch_valid};
      for (int stage = 1; stage < 4; stage++) answer_line[stage] <= answer_line[stage-1];
      cell_valid <= answer_pipe[2];
      if (answer_pipe[2]) begin
        automatic int index = answer_line[2].id;
        if (index >= 0) begin
          cell_payload <= cells[index].payload;
          cell_first   <= cells[index].first;
          cell_last    <= cells[index].last;
          cell_index   <= cells[index].index;
          cell_bytes   <= cells[index].bytes;
          cell_pkt_len <= cells[index].len;
          cell_error   <= cells[index].error;
          cell_pair    <= cells[index].pair;
        end
      end

      // Offer the oldest due entry, from the cycle after a pop
      if (due.size() > (sched_pop ? 1 : 0)) begin
        automatic entry_t head = due[sched_pop?1 : 0];
        sched_valid <= 1'b1;
        sched_two   <= head.two;
        sched_voq_a <= head.voq_a;
        sched_voq_b <= head.voq_b;
      end else begin
        sched_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Twin responder
  // --------------------------------------------------------------------------
  always_comb begin
    tw_free_valid = 1'b0;
    tw_free_pair  = '0;
    for (int record = RECORDS - 1; record >= 0; record--) begin
      if (!rec_busy[record]) begin
        tw_free_valid = 1'b1;
        tw_free_pair  = 4'(record);
      end
    end
    tw_query_passed = rec_passed[tw_query_pair];
    tw_query_failed = rec_failed[tw_query_pair];
  end

  always @(posedge clk) begin
    if (rst) begin
      foreach (rec_busy[record]) begin
        rec_busy[record]   = 0;
        rec_passed[record] = 0;
        rec_failed[record] = 0;
        rec_done[record]   = 0;
      end
    end else begin
      // Records change only at phase 0, as in the fabric
      if (slot_start) begin
        foreach (rec_busy[record]) begin
          if (rec_busy[record] && cells[rec_cell[record]].first_sent && !rec_passed[record] &&
              !rec_failed[record] && int'(slot_count) >= rec_pass_slot[record])
            rec_passed[record] = 1;
          if (rec_busy[record] && rec_done[record] && !hold_records &&
              int'(slot_count) >= rec_release_at[record]) begin
            rec_busy[record] = 0;
            rec_done[record] = 0;
          end
        end
      end

      if (tw_take_valid) begin
        automatic int index = find_cell(6'(tw_take_dest), tw_take_seq);
        if (!tw_free_valid) fail("twin take without a free record");
        if (rec_busy[tw_free_pair]) fail("twin take of a busy record");
        if (index < 0 || !cells[index].pair) begin
          fail($sformatf("twin take for egress %0d seq %0d, no pair cell", tw_take_dest, tw_take_seq
               ));
        end else begin
          if (cells[index].record >= 0) fail("second take for one cell");
          cells[index].record = int'(tw_free_pair);
        end
        rec_busy[tw_free_pair]      = 1;
        rec_cell[tw_free_pair]      = index;
        rec_passed[tw_free_pair]    = 0;
        rec_failed[tw_free_pair]    = 0;
        rec_done[tw_free_pair]      = 0;
        rec_pass_slot[tw_free_pair] = 32'h7FFFFFFF;
      end

      if (tw_cancel_valid) begin
        automatic int record = int'(tw_cancel_pair);
        automatic int index = rec_cell[record];
        automatic int own = 1 - cells[index].first_plane;
        automatic bit one = planes_in_service == 2'b01 || planes_in_service == 2'b10;
        cancel_events++;
        if (!rec_busy[record] || !cells[index].first_sent || cells[index].second_sent ||
            cells[index].second_cancelled)
          fail($sformatf("cancel of record %0d in the wrong state", record));
        else if (!(rec_passed[record] || flush_active[cells[index].voq%16] ||
                   (one && !planes_in_service[own] && !rec_failed[record])))
          fail($sformatf(
               "record %0d cancelled against the rule: cell %0d passed %b failed %b service %b own %0d first slot %0d",
               record,
               index,
               rec_passed[record],
               rec_failed[record],
               planes_in_service,
               own,
               cells[index].first_slot
               ));
        cells[index].second_cancelled = 1;
        rec_done[record]              = 1;
        rec_release_at[record]        = int'(slot_count) + 2;
        seconds_cancelled++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Plane inlet model
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    automatic logic [1:0] pulse;
    pulse = '0;
    if (rst) begin
      return_timer[0].delete();
      return_timer[1].delete();
      link_credit <= '0;
    end else begin
      for (int plane = 0; plane < 2; plane++) begin
        if (link_valid[plane] && slot_start) begin
          automatic
          int
          delay = credit_stress ? 3 + int'($urandom % 40) : (plane == 0) ? p0_delay : 6;
          return_timer[plane].push_back(cycle + delay);
        end
        if (return_timer[plane].size() > 0 && return_timer[plane][0] <= cycle) begin
          void'(return_timer[plane].pop_front());
          pulse[plane] = 1'b1;
        end
      end
      link_credit <= pulse;

      if (slot_phase == 3'd4) begin
        if (service_stress && $urandom % 10 == 0) planes_in_service <= 2'($urandom % 3 + 1);
        cfg_inj_enable  <= inject_stress && $urandom % 6 == 0;
        cfg_inj_plane   <= 1'($urandom);
        cfg_inj_bit     <= 9'($urandom);
        cfg_inj_all     <= 1'($urandom);
        cfg_inj_ingress <= ($urandom % 2 == 0) ? 4'(PORT_INDEX) : 4'(PORT_INDEX + 1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Snapshots at the planning phase
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      credit_model = '{4, 4};
    end else begin
      if (slot_phase == 3'd4) begin
        credit_snapshot     = credit_model;
        service_snapshot    = planes_in_service;
        inj_enable_snapshot = cfg_inj_enable && (cfg_inj_all || cfg_inj_ingress == 4'(PORT_INDEX));
        inj_plane_snapshot  = cfg_inj_plane;
        inj_bit_snapshot    = cfg_inj_bit;
        flush_snapshot      = flush_active;
        foreach (rec_passed[record]) begin
          pass_snapshot[record] = rec_passed[record];
          fail_snapshot[record] = rec_failed[record];
        end
      end
      for (int plane = 0; plane < 2; plane++) begin
        if (link_valid[plane] && slot_start) credit_model[plane]--;
        if (link_credit[plane]) credit_model[plane]++;
        if (credit_model[plane] < 0) fail($sformatf("plane %0d sent without credit", plane));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Link monitor
  // --------------------------------------------------------------------------
  logic [639:0] rx_cell        [2];
  logic [  8:0] inj_bit_at_send[2];
  logic         inj_expected   [2];

  // Which buffered copy a header is, matched against the oldest copies
  function automatic int match_copy(logic [127:0] header);
    for (int position = 0; position < buffer_q.size() && position < 6; position++) begin
      automatic cell_t c = cells[buffer_q[position].id];
      if (header[`ATQ_HDR_DEST] == c.voq[3:0] && header[`ATQ_HDR_CLASS] == c.voq[5:4] &&
          header[`ATQ_HDR_SEQ] == c.seq && header[`ATQ_HDR_PAIRED] == (c.pair && 1'b1) &&
          (!buffer_q[position].second || c.first_sent))
        return position;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      if (inj_done) inj_pulses++;
      if (void_valid) begin
        voids_seen++;
        slots_open[void_dest]--;
      end
      if (ev[`ATQ_EV_DC_FLUSH]) flush_events++;
      if (ev[`ATQ_EV_TWIN_WAIT]) wait_events++;
      if (ev[`ATQ_EV_TWIN_CANCEL] != tw_cancel_valid) fail("TWIN_CANCEL event without cancel");
      if ((ev & ~((40'h1 << `ATQ_EV_DC_FLUSH) | (40'h1 << `ATQ_EV_TWIN_WAIT) |
                  (40'h1 << `ATQ_EV_TWIN_CANCEL))) != '0)
        fail("event bit of another unit");

      if (slot_start) begin
        automatic int position                              [2] = '{-1, -1};
        automatic int count = link_valid[0] + link_valid[1];
        automatic bit open                                  [2];
        automatic int preferred;
        for (int plane = 0; plane < 2; plane++) begin
          open[plane] = service_snapshot[plane] && credit_snapshot[plane] > 0;
        end
        preferred = (open[1] && (!open[0] || credit_snapshot[1] > credit_snapshot[0])) ? 1 : 0;

        for (int plane = 0; plane < 2; plane++) begin
          if (link_valid[plane]) begin
            position[plane] = match_copy(link_data[plane]);
            if (position[plane] < 0)
              fail($sformatf("plane %0d header %h matches no buffered copy", plane, link_data[plane]
                   ));
          end
        end
        if (count == 2 && position[0] == position[1]) fail("one copy on both planes");
        if (count == 2 && position[0] >= 0 && position[1] >= 0) begin
          automatic bit paired0 = cells[buffer_q[position[0]].id].pair;
          automatic bit paired1 = cells[buffer_q[position[1]].id].pair;
          automatic bit second0 = buffer_q[position[0]].second;
          automatic bit second1 = buffer_q[position[1]].second;
          if (paired0 && paired1 && !second0 && !second1) fail("two first copies in one slot");
          if (paired0 && paired1) two_copies_seen++;
          if (second0 && second1) two_seconds_seen++;
        end

        for (int plane = 0; plane < 2; plane++) begin
          if (position[plane] >= 0) begin
            automatic copy_t         copy = buffer_q[position[plane]];
            automatic int            index = copy.id;
            automatic cell_t         c = cells[index];
            automatic logic  [127:0] header = link_data[plane];
            automatic bit            older = count == 1 || position[plane] < position[1-plane];
            automatic bit            single = !c.pair;

            slots_open[c.voq%16]--;
            if (position[plane] > 1) fail("copy sent past two older ones");
            if (!planes_in_service[plane]) fail("send on a plane out of service");
            if (slot_count < 16'(copy.pop_slot + 2)) fail("sent before its send slot");
            if (exact_timing && slot_count != 16'(copy.pop_slot + 2))
              fail($sformatf("late send, popped in %0d", copy.pop_slot));

            if (!copy.second) begin
              // Single or first copy: fields, plane choice
              if (header[`ATQ_HDR_SRC] != 4'(PORT_INDEX)) fail("src");
              if (header[`ATQ_HDR_FIRST] != c.first) fail("first");
              if (header[`ATQ_HDR_LAST] != c.last) fail("last");
              if (header[`ATQ_HDR_PROT] != (c.voq[5:4] == 2'd0)) fail("prot");
              if (header[`ATQ_HDR_IERR] != c.error) fail("ierr");
              if (header[`ATQ_HDR_INDEX] != c.index) fail("index");
              if (header[`ATQ_HDR_BYTES] != c.bytes) fail("bytes");
              if (header[`ATQ_HDR_LEN] != c.len) fail("len");
              if (header[`ATQ_HDR_TS] != slot_count) fail("timestamp");
              if ({header[63:48], header[43], header[31], header[23:21], header[15]} != '0)
                fail("unlisted bits");
              if (single && header[`ATQ_HDR_PAIR] != 4'd0) fail("pair of a single");
              if (link_sb[plane] != secded16(
                      {c.voq[5:4] == 2'd0, single ? 4'd0 : 4'(c.record),
                                              !single, c.voq[5:4], 4'(PORT_INDEX), c.voq[3:0]}
                  ))
                fail("sideband");
              if (older && service_snapshot == planes_in_service && plane != preferred)
                fail($sformatf("cell on plane %0d, preferred %0d", plane, preferred));
              if (single) begin
                cells[index].first_sent = 1;
                cells_sent++;
                if (tw_sent_valid[plane]) fail("single reported as a copy");
              end else begin
                if (c.record < 0 || header[`ATQ_HDR_PAIR] != 4'(c.record))
                  fail($sformatf("first copy pair %0d, record %0d", header[`ATQ_HDR_PAIR], c.record
                       ));
                if (!tw_sent_valid[plane] || tw_sent_second[plane] ||
                    tw_sent_pair[plane*4+:4] != 4'(c.record))
                  fail("first copy not reported to the twin records");
                cells[index].first_sent = 1;
                cells[index].first_plane = plane;
                cells[index].header = header;
                cells[index].sb = link_sb[plane];
                cells[index].first_slot = int'(slot_count);
                rec_pass_slot[c.record]  = int'(slot_count) + pass_delay_low +
                    int'($urandom % (pass_delay_high - pass_delay_low + 1));
              end
            end else begin
              // Second copy: the first copy's header, the rule's plane
              automatic int own = 1 - c.first_plane;
              automatic bit one = service_snapshot == 2'b01 || service_snapshot == 2'b10;
              if (header != c.header || link_sb[plane] != c.sb) fail("second copy header differs");
              if (!c.first_sent || c.second_sent || c.second_cancelled)
                fail("second copy in the wrong state");
              if (!tw_sent_valid[plane] || !tw_sent_second[plane] ||
                  tw_sent_pair[plane*4+:4] != 4'(c.record))
                fail("second copy not reported to the twin records");
              if (pass_snapshot[c.record] || flush_snapshot[c.voq%16] ||
                  (one && !service_snapshot[own] && !fail_snapshot[c.record]))
                fail($sformatf("record %0d second copy sent against the cancel rule", c.record));
              if (plane != (service_snapshot[own] ? own : 1 - own))
                fail($sformatf("second copy on plane %0d, first on %0d", plane, c.first_plane));
              cells[index].second_sent = 1;
              rec_done[c.record]       = 1;
              rec_release_at[c.record] = int'(slot_count) + 4;
              seconds_sent++;
            end

            rx_cell[plane][127:0]   = header;
            rx_cell[plane][639:128] = c.payload;
            inj_expected[plane]     = inj_enable_snapshot && inj_plane_snapshot == 1'(plane);
            inj_bit_at_send[plane]  = inj_bit_snapshot;
            if (inj_expected[plane]) cells_injected++;
            if (exact_timing) steady_cells++;
          end
        end

        // Sent copies leave the buffer
        for (int pass = 0; pass < 2; pass++) begin
          automatic int top = (position[0] > position[1]) ? 0 : 1;
          if (position[top] >= 0) begin
            buffer_q.delete(position[top]);
            position[top] = -1;
          end
        end
      end else begin
        for (int plane = 0; plane < 2; plane++) begin
          if (link_valid[plane]) begin
            automatic logic [127:0] want = rx_cell[plane][slot_phase*128+:128];
            automatic logic [127:0] flip = '0;
            if (inj_expected[plane] && inj_bit_at_send[plane][8:7] == 2'(slot_phase - 1))
              flip[inj_bit_at_send[plane][6:0]] = 1'b1;
            if (link_data[plane] != (want ^ flip))
              fail($sformatf("payload beat %0d plane %0d", slot_phase, plane));
            if (slot_phase == 3'd4) begin
              automatic logic [639:0] zeroed = rx_cell[plane];
              zeroed[127:96] = '0;
              if (crc_cell(zeroed) != rx_cell[plane][127:96]) fail("CRC");
            end
          end
        end
      end

      // A cancelled second copy leaves the buffer without a send
      if (tw_cancel_valid) begin
        for (int position = 0; position < buffer_q.size(); position++) begin
          if (buffer_q[position].second && cells[buffer_q[position].id].record ==
              int'(tw_cancel_pair)) begin
            if (position != 0) fail("cancel of a copy behind the oldest");
            slots_open[cells[buffer_q[position].id].voq%16]--;
            buffer_q.delete(position);
            break;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design paths reached
  // --------------------------------------------------------------------------
  int reach_hold = 0;
  int reach_behind_check = 0;
  int reach_late_cancel = 0;
  int reach_phantom = 0;
  int reach_replan = 0;
  int reach_behind_paired = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (u_dut.u_fetch.hold && (u_dut.sched_valid || u_dut.u_fetch.second_pending_reg))
        reach_hold++;
      if (u_dut.check_valid && !u_dut.head_check) reach_behind_check++;
      if (u_dut.drop_cancelled) reach_late_cancel++;
      if (u_dut.decide && u_dut.take_phantom) reach_phantom++;
      if (u_dut.plan_write && !u_dut.plan_take) reach_replan++;
      if (u_dut.plan_phase && u_dut.behind_go && !u_dut.cand_single[1]) reach_behind_paired++;
    end
  end

  // --------------------------------------------------------------------------
  // Unsent first copy with its second copy behind
  // --------------------------------------------------------------------------
  // A first copy whose send was called off at a boundary is counted at a later
  // plan phase in which its second copy is next, both planes are open and the
  // first copy's plane is preferred again. Its sent state is taken from the
  // link monitor.
  int reach_unsent_pair = 0;

  always @(posedge clk) begin
    automatic int record = int'(u_dut.entry_rec_reg[u_dut.head_reg]);
    if (!rst && u_dut.plan_phase && u_dut.cand_ready[0] && u_dut.cand_first[0] &&
        u_dut.cand_linked[0] && u_dut.cand_ready[1] && u_dut.cand_copy2[1] &&
        u_dut.cand_linked[1] && u_dut.entry_rec_reg[u_dut.head_behind] == 4'(record) &&
        rec_busy[record] && !cells[rec_cell[record]].first_sent && (&u_dut.plane_open) &&
        u_dut.first_plane == u_dut.u_twin.plane_reg[record])
      reach_unsent_pair++;
  end

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------
  task automatic wait_slots(int count);
    repeat (count * 5) @(posedge clk);
  endtask

  // The planes in service change at a slot boundary only
  task automatic set_service(logic [1:0] service);
    @(posedge clk);
    while (slot_phase != 3'd4) @(posedge clk);
    planes_in_service <= service;
  endtask

  // Wait until every grant has left, with a bound
  task automatic settle(int limit_slots);
    int slots = 0;
    while ((tokens.size() != 0 || due.size() != 0 || buffer_q.size() != 0 || sched_valid)
           && slots < limit_slots) begin
      wait_slots(1);
      slots++;
    end
    if (slots >= limit_slots)
      fail($sformatf(
           "traffic did not drain: tokens %0d due %0d buffered %0d",
           tokens.size(),
           due.size(),
           buffer_q.size()
           ));
    wait_slots(4);
  endtask

  // Every cell fetched is accounted for exactly as its kind requires
  task automatic audit(string name);
    int singles = 0, pairs = 0, open = 0;
    foreach (cells[index]) begin
      automatic cell_t c = cells[index];
      if (c.voided) continue;
      if (!c.fetched) begin
        open++;
      end else if (!c.pair) begin
        singles++;
        if (!c.first_sent) fail($sformatf("%s: single %0d never sent", name, index));
      end else begin
        pairs++;
        if (!c.first_sent) fail($sformatf("%s: pair cell %0d first copy never sent", name, index));
        if (c.second_sent == c.second_cancelled)
          fail($sformatf(
               "%s: pair cell %0d second copy sent %b cancelled %b",
               name,
               index,
               c.second_sent,
               c.second_cancelled
               ));
        if (!c.freed) fail($sformatf("%s: pair cell %0d never freed", name, index));
      end
    end
    if (open != 0) fail($sformatf("%s: %0d granted cells never fetched", name, open));
    $display("%s: singles %0d pairs %0d second copies sent %0d cancelled %0d", name, singles,
             pairs, seconds_sent, seconds_cancelled);
  endtask

  task automatic clear_cells();
    cells.delete();
  endtask

  task automatic do_reset();
    rst <= 1'b1;
    repeat (6) @(posedge clk);
    rst <= 1'b0;
    clear_cells();
  endtask

  // Unpaired traffic of classes 1 to 3 back to back: the sends keep the
  // timing of the unpaired path exactly
  task automatic test_steady();
    exact_timing = 1;
    class_low    = 1;
    class_high   = 3;
    gen_rate     = 100;
    wait_slots(80);
    gen_rate = 0;
    settle(40);
    exact_timing = 0;
    if (steady_cells < 2 * 70) fail($sformatf("steady throughput %0d cells", steady_cells));
    audit("steady");
  endtask

  // Random grants of every class with pairs, credit, service and injection stress
  task automatic test_random(int slots);
    class_low      = 0;
    class_high     = 3;
    pair_rate      = 100;
    gen_rate       = 70;
    credit_stress  = 1;
    inject_stress  = 1;
    replica_spread = 6;
    wait_slots(slots);
    gen_rate = 0;
    settle(400);
    credit_stress = 0;
    inject_stress = 0;
    audit("random");
  endtask

  // Service changes with pairs in flight
  task automatic test_service(int slots);
    class_low      = 0;
    class_high     = 2;
    pair_rate      = 100;
    gen_rate       = 60;
    service_stress = 1;
    wait_slots(slots);
    gen_rate       = 0;
    service_stress = 0;
    set_service(2'b11);
    settle(400);
    audit("service");
  endtask

  // All 16 records busy: the next first copy waits, is counted once and
  // goes when a record frees, and nothing is lost
  task automatic test_records();
    int waits;
    int sent_before;
    class_low      = 0;
    class_high     = 0;
    pair_rate      = 100;
    replica_spread = 2;
    hold_records   = 1;
    waits          = wait_events;
    for (int id = 0; id < 17; id++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell(id % 12, 1);
    end
    wait_slots(60);
    if (wait_events - waits != 1)
      fail($sformatf("record wait counted %0d times", wait_events - waits));
    sent_before = 0;
    foreach (cells[index]) if (cells[index].pair && cells[index].first_sent) sent_before++;
    if (sent_before != 16) fail($sformatf("%0d first copies sent with 16 records", sent_before));
    hold_records = 0;
    settle(200);
    if (wait_events - waits != 1)
      fail($sformatf("record wait counted %0d times after release", wait_events - waits));
    audit("records");
  endtask

  // First copies pass before the replica slots: every second copy is cancelled
  task automatic test_cancel();
    int cancelled;
    cancelled       = seconds_cancelled;
    class_low       = 0;
    class_high      = 0;
    pair_rate       = 100;
    replica_spread  = 1;
    pass_delay_low  = 0;
    pass_delay_high = 0;
    for (int id = 0; id < 6; id++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell(id, 1);
      tokens[tokens.size()-1].slot += 8;
    end
    settle(100);
    if (seconds_cancelled - cancelled != 6)
      fail($sformatf("%0d of 6 second copies cancelled", seconds_cancelled - cancelled));
    pass_delay_low  = 4;
    pass_delay_high = 20;
    audit("cancel");
  endtask

  // One plane in service before the second copies go: a copy bound for the
  // plane out of service is cancelled unless its first copy failed, and
  // then it goes on the plane in service
  task automatic test_one_plane();
    int sent;
    int cancelled;
    int start;
    int kinds      [3] = '{0, 0, 0};
    bit marked     [8] = '{default: 0};
    bit toggle = 1;
    start           = cells.size();
    p0_delay        = 12;
    class_low       = 0;
    class_high      = 0;
    pair_rate       = 100;
    pass_delay_low  = 1000;
    pass_delay_high = 1000;
    sent            = seconds_sent;
    cancelled       = seconds_cancelled;
    for (int id = 0; id < 8; id++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell(id, 1);
      tokens[tokens.size()-1].slot += 12;
    end
    wait_slots(8);
    for (int index = start; index < cells.size(); index++) begin
      if (cells[index].first_sent && cells[index].first_plane == 0) begin
        marked[index-start] = toggle;
        if (toggle) rec_failed[cells[index].record] = 1;
        toggle = !toggle;
      end
    end
    set_service(2'b01);
    settle(100);
    set_service(2'b11);
    for (int index = start; index < cells.size(); index++) begin
      automatic cell_t c = cells[index];
      if (c.first_plane == 1) begin
        kinds[0]++;
        if (!c.second_sent)
          fail($sformatf("cell %0d bound for the good plane was cancelled", index));
      end else if (marked[index-start]) begin
        kinds[1]++;
        if (!c.second_sent)
          fail($sformatf("cell %0d with a failed first copy was cancelled", index));
      end else begin
        kinds[2]++;
        if (!c.second_cancelled)
          fail($sformatf("cell %0d bound for the quarantined plane was sent", index));
      end
    end
    if (kinds[0] == 0 || kinds[1] == 0 || kinds[2] == 0)
      fail($sformatf("one-plane cases not all reached: %p", kinds));
    p0_delay = 6;
    $display("one plane: %0d second copies sent, %0d cancelled", seconds_sent - sent,
             seconds_cancelled - cancelled);
    pass_delay_low  = 4;
    pass_delay_high = 20;
    audit("one plane");
  endtask

  // Egress flush: cells fetched in the flush are voided, half-sent second
  // copies cancelled, and the sequence numbers start over after restore
  task automatic test_flush();
    int e;
    int voided;
    int voids;
    int phantoms;
    int flushes;
    int cancelled;
    e               = 3;
    cancelled       = seconds_cancelled;
    class_low       = 0;
    class_high      = 1;
    pair_rate       = 100;
    egress_mask     = 1 << e;
    pass_delay_low  = 1000;
    pass_delay_high = 1000;
    voided          = cells_voided;
    voids           = voids_seen;
    phantoms        = phantoms_expected;
    flushes         = flush_events;
    for (int id = 0; id < 12; id++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell((id % 2) * 16 + e, id % 2 == 0);
      if (id % 2 == 0) tokens[tokens.size()-1].slot += 10;
      if (id == 5) flush_active[e] <= 1'b1;
    end
    settle(100);
    $display("flush: %0d cells voided, %0d replica grants voided, %0d second copies cancelled",
             cells_voided - voided, phantoms_expected - phantoms, seconds_cancelled - cancelled);
    if (phantoms_expected == phantoms) fail("flush voided no replica grant");
    if (seconds_cancelled == cancelled) fail("flush cancelled no second copy");
    if (cells_voided == voided) fail("flush voided no cell");
    if (voids_seen - voids != (cells_voided - voided) + (phantoms_expected - phantoms))
      fail($sformatf(
           "%0d voids, %0d cells and %0d replica grants discarded",
           voids_seen - voids,
           cells_voided - voided,
           phantoms_expected - phantoms
           ));
    if (flush_events - flushes != cells_voided - voided)
      fail($sformatf("%0d flush events for %0d cells", flush_events - flushes, cells_voided - voided
           ));
    @(posedge clk);
    flush_restore[e] <= 1'b1;
    flush_active[e]  <= 1'b0;
    @(posedge clk);
    flush_restore[e] <= 1'b0;
    foreach (next_seq[voq]) if (voq % 16 == e) next_seq[voq] = '0;
    pass_delay_low  = 4;
    pass_delay_high = 20;
    for (int id = 0; id < 4; id++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell((id % 2) * 16 + e, id % 2 == 0);
    end
    settle(100);
    egress_mask = 16'h0FFF;
    audit("flush");
  endtask

  // Service changes under random credit returns, so that a first copy whose
  // send was called off at a boundary is planned again with both planes open.
  // One plane leaves service for a single slot at a time.
  task automatic test_service_credit(int slots);
    class_low      = 0;
    class_high     = 1;
    pair_rate      = 100;
    gen_rate       = 30;
    replica_spread = 2;
    credit_stress  = 1;
    for (int slot = 0; slot < slots; slot++) begin
      set_service(($urandom % 100 < 40) ? 2'(1 << ($urandom % 2)) : 2'b11);
    end
    gen_rate = 0;
    set_service(2'b11);
    settle(600);
    credit_stress = 0;
    if (reach_unsent_pair == 0)
      fail("no unsent first copy planned again with its second copy behind");
    $display("service and credit: unsent first copies planned again %0d", reach_unsent_pair);
    audit("service and credit");
  endtask

  // A flush of one egress between each pair grant and its first fetch,
  // sixteen times. The first fetch discards the cell and the replica's send
  // slot is void, so both schedule entries are taken and every send slot is
  // accounted for. Protected pairs to that egress then go on both planes.
  task automatic test_flush_pairs();
    int e;
    int voids;
    int phantoms;
    int start;
    e               = 5;
    class_low       = 0;
    class_high      = 0;
    pair_rate       = 100;
    replica_spread  = 3;
    egress_mask     = 1 << e;
    pass_delay_low  = 1000;
    pass_delay_high = 1000;
    voids           = voids_seen;
    phantoms        = phantoms_expected;
    for (int round = 0; round < 16; round++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell(e, 1'b1);
      flush_active[e] <= 1'b1;
      settle(40);
      if (slots_open[e] != 0)
        fail($sformatf(
             "round %0d: %0d send slots of egress %0d unaccounted", round, slots_open[e], e));
      if (pair_sends != 0)
        fail($sformatf("round %0d: %0d pair sends outstanding", round, pair_sends));
      @(posedge clk);
      flush_restore[e] <= 1'b1;
      flush_active[e]  <= 1'b0;
      @(posedge clk);
      flush_restore[e] <= 1'b0;
      foreach (next_seq[voq]) if (voq % 16 == e) next_seq[voq] = '0;
    end
    $display("flush pairs: %0d voids, %0d void replica slots", voids_seen - voids,
             phantoms_expected - phantoms);
    if (voids_seen - voids != 32) fail($sformatf("%0d voids in 16 rounds", voids_seen - voids));
    if (phantoms_expected - phantoms != 16)
      fail($sformatf("%0d void replica slots in 16 rounds", phantoms_expected - phantoms));

    start = cells.size();
    for (int id = 0; id < 12; id++) begin
      @(posedge clk);
      while (slot_phase != 3'd1) @(posedge clk);
      grant_cell(e, 1'b1);
    end
    settle(200);
    for (int index = start; index < cells.size(); index++) begin
      if (!cells[index].first_sent || !cells[index].second_sent)
        fail($sformatf(
             "pair cell %0d after the flushes sent %b %b",
             index,
             cells[index].first_sent,
             cells[index].second_sent
             ));
    end
    if (slots_open[e] != 0) fail($sformatf("%0d send slots unaccounted at the end", slots_open[e]));
    if (pair_sends != 0) fail($sformatf("%0d pair sends outstanding at the end", pair_sends));
    pass_delay_low  = 4;
    pass_delay_high = 20;
    egress_mask     = 16'h0FFF;
    audit("flush pairs");
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (10) @(posedge clk);

    $display("cycle %0d test_steady", cycle);
    test_steady();

    // Reset in mid-traffic, then the send path starts over from sequence 0
    $display("cycle %0d reset in traffic", cycle);
    class_low  = 0;
    class_high = 3;
    pair_rate  = 100;
    gen_rate   = 80;
    wait_slots(30);
    while (slot_phase != 3'd2) @(posedge clk);
    do_reset();
    gen_rate = 0;
    if (cells_lost_in_reset == 0) fail("reset hit no traffic");
    wait_slots(2);

    $display("cycle %0d test_records", cycle);
    test_records();
    $display("cycle %0d test_cancel", cycle);
    test_cancel();
    $display("cycle %0d test_one_plane", cycle);
    test_one_plane();
    $display("cycle %0d test_flush", cycle);
    test_flush();
    $display("cycle %0d test_random", cycle);
    test_random(600);
    $display("cycle %0d test_service", cycle);
    test_service(300);
    $display("cycle %0d test_service_credit", cycle);
    test_service_credit(2000);
    $display("cycle %0d test_flush_pairs", cycle);
    test_flush_pairs();

    if (inj_pulses != cells_injected)
      fail($sformatf("inj_done %0d, injected %0d", inj_pulses, cells_injected));
    if (cells_injected == 0) fail("no injected cell seen");
    if (cancel_events != seconds_cancelled) fail("cancel events");
    $display(
        "paths: hold %0d, check behind %0d, late cancel %0d, phantom %0d, replan %0d, paired behind %0d",
        reach_hold, reach_behind_check, reach_late_cancel, reach_phantom, reach_replan,
        reach_behind_paired);
    $display("slots with two paired copies %0d, with two second copies %0d", two_copies_seen,
             two_seconds_seen);
    if (reach_hold == 0 || reach_behind_check == 0 || reach_phantom == 0 ||
        reach_behind_paired == 0 || two_copies_seen == 0 || two_seconds_seen == 0)
      fail("a send path was never reached");

    $display("cells sent %0d, second copies %0d, cancelled %0d, voided %0d, lost in reset %0d",
             cells_sent, seconds_sent, seconds_cancelled, cells_voided, cells_lost_in_reset);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors %0d", errors);
      $fatal(1);
    end
  end

  initial begin
    wait (cycle >= WATCHDOG);
    $display("TEST FAILED watchdog, buffered %0d due %0d", buffer_q.size(), due.size());
    $fatal(1);
  end

  /* verilator lint_on BLKSEQ */

endmodule
