// ============================================================================
// tb_dc_smoke.sv : send path smoke test
// ============================================================================
`include "atq_defs.vh"

module tb_dc_smoke;

  localparam PORT_INDEX  = 5;
  localparam WATCHDOG    = 40000;
  localparam STEADY_END  = 400;
  localparam STRESS_END  = 2400;
  localparam OFFER_END   = 2400;
  localparam RESET_AT    = 1500;

  // --------------------------------------------------------------------------
  // Clock, reset and slot bus
  // --------------------------------------------------------------------------
  logic       clk = 1'b0;
  logic       rst = 1'b1;
  logic [2:0] slot_phase;
  logic       slot_start;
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
  logic [5:0]   sched_voq_a = '0;
  logic [5:0]   sched_voq_b = '0;
  logic         sched_pop;
  logic         fetch_valid;
  logic [5:0]   fetch_voq;
  logic         cell_valid = 1'b0;
  logic [511:0] cell_payload = '0;
  logic         cell_first = 1'b0;
  logic         cell_last = 1'b0;
  logic [4:0]   cell_index = '0;
  logic [6:0]   cell_bytes = '0;
  logic [10:0]  cell_pkt_len = '0;
  logic         cell_error = 1'b0;
  logic [1:0]   link_valid;
  logic [127:0] link_data [2];
  logic [21:0]  link_sb [2];
  logic [1:0]   link_credit = '0;
  logic [1:0]   planes_in_service = 2'b11;
  logic         cfg_inj_enable = 1'b0;
  logic         cfg_inj_plane = 1'b0;
  logic [3:0]   cfg_inj_ingress = PORT_INDEX;
  logic         cfg_inj_all = 1'b0;
  logic [8:0]   cfg_inj_bit = '0;
  logic         inj_done;
  logic [31:0]  ev;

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
      .cell_valid       (cell_valid),
      .cell_payload     (cell_payload),
      .cell_first       (cell_first),
      .cell_last        (cell_last),
      .cell_index       (cell_index),
      .cell_bytes       (cell_bytes),
      .cell_pkt_len     (cell_pkt_len),
      .cell_error       (cell_error),
      .m_p0_valid       (link_valid[0]),
      .m_p0_data        (link_data[0]),
      .m_p0_sb          (link_sb[0]),
      .m_p0_credit      (link_credit[0]),
      .m_p1_valid       (link_valid[1]),
      .m_p1_data        (link_data[1]),
      .m_p1_sb          (link_sb[1]),
      .m_p1_credit      (link_credit[1]),
      .planes_in_service(planes_in_service),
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
    int position = 2;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      do position++; while ((position & (position - 1)) == 0);
      for (int check_index = 0; check_index < 5; check_index++) begin
        if (position[check_index]) check[check_index] ^= data[bit_index];
      end
    end
    return {(^data) ^ (^check), check, data};
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard state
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
    logic [15:0]  seq;
    int           pop_slot;
  } cell_t;

  typedef struct {
    logic       two;
    logic [5:0] voq_a;
    logic [5:0] voq_b;
  } entry_t;

  cell_t       outstanding[$];
  cell_t       answer_line[4];
  logic [3:0]  answer_pipe = '0;
  entry_t      due[$];
  int          popped_slot_of_fetch[$];
  logic [15:0] next_seq[64];
  int          credit_model[2];
  int          credit_snapshot[2];
  logic [1:0]  service_snapshot;
  logic        inj_enable_snapshot;
  logic        inj_plane_snapshot;
  logic [8:0]  inj_bit_snapshot;
  int          return_timer[2][$];
  int          cycle = 0;
  int          errors = 0;
  int          cells_fetched = 0;
  int          cells_lost_in_reset = 0;
  int          cells_sent = 0;
  int          cells_injected = 0;
  int          inj_pulses = 0;
  int          steady_cells = 0;
  logic [639:0] rx_cell[2];
  logic [8:0]  inj_bit_at_send[2];
  logic        inj_expected[2];
  int          slot_cells[$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d slot %0d: %s", cycle, slot_count, message);
  endtask

  // --------------------------------------------------------------------------
  // Schedule and ingress models
  // --------------------------------------------------------------------------
  int pop_slot_pending;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      cells_lost_in_reset += outstanding.size();
      outstanding.delete();
      due.delete();
      foreach (next_seq[voq]) next_seq[voq] = '0;
      answer_pipe <= '0;
      cell_valid  <= 1'b0;
      sched_valid <= 1'b0;
    end else begin
      // New due entries at phase 0
      if (slot_start && cycle < OFFER_END && ($urandom % 8 != 0 || cycle < STEADY_END)) begin
        automatic entry_t entry;
        entry.two   = (cycle < STEADY_END) ? 1'b1 : 1'($urandom % 3 != 0);
        entry.voq_a = 6'($urandom % 12);
        entry.voq_b = 6'($urandom % 12);
        due.push_back(entry);
      end

      // Pop and fetch
      if (sched_pop) begin
        if (!sched_valid) fail("pop without offer");
        void'(due.pop_front());
        pop_slot_pending = slot_count;
      end
      if (fetch_valid) begin
        automatic cell_t fetched;
        fetched.voq = fetch_voq;
        for (int word = 0; word < 16; word++) fetched.payload[word*32+:32] = $urandom;
        fetched.first    = 1'($urandom);
        fetched.last     = 1'($urandom);
        fetched.index    = 5'($urandom % 24);
        fetched.bytes    = 7'($urandom % 64 + 1);
        fetched.len      = 11'($urandom % 1536 + 1);
        fetched.error    = ($urandom % 16 == 0);
        fetched.seq      = next_seq[fetch_voq];
        fetched.pop_slot = pop_slot_pending;
        if (sched_pop) fetched.pop_slot = slot_count;
        next_seq[fetch_voq] = next_seq[fetch_voq] + 1'b1;
        outstanding.push_back(fetched);
        answer_line[0] <= fetched;
        cells_fetched++;
      end
      answer_pipe <= {answer_pipe[2:0], fetch_valid};
      for (int stage = 1; stage < 4; stage++) answer_line[stage] <= answer_line[stage-1];
      cell_valid <= answer_pipe[2];
      if (answer_pipe[2]) begin
        cell_payload <= answer_line[2].payload;
        cell_first   <= answer_line[2].first;
        cell_last    <= answer_line[2].last;
        cell_index   <= answer_line[2].index;
        cell_bytes   <= answer_line[2].bytes;
        cell_pkt_len <= answer_line[2].len;
        cell_error   <= answer_line[2].error;
      end

      // Offer the oldest due entry, from the cycle after a pop
      if (due.size() > (sched_pop ? 1 : 0)) begin
        automatic entry_t head = due[sched_pop ? 1 : 0];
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
  // Plane inlet model
  // --------------------------------------------------------------------------
  // Credits come back after a delay. The stress phase holds them longer,
  // takes planes out of service at slot boundaries and injects errors.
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
          automatic int delay = (cycle < STEADY_END || cycle >= STRESS_END) ? 6 : 3 + int'($urandom % 40);
          return_timer[plane].push_back(cycle + delay);
        end
        if (return_timer[plane].size() > 0 && return_timer[plane][0] <= cycle) begin
          void'(return_timer[plane].pop_front());
          pulse[plane] = 1'b1;
        end
      end
      link_credit <= pulse;

      if (slot_phase == 3'd4) begin
        if (cycle > STEADY_END && cycle < STRESS_END && $urandom % 10 == 0) begin
          automatic logic [1:0] service = 2'($urandom % 3 + 1);
          planes_in_service <= service;
        end else if (cycle >= STRESS_END) begin
          planes_in_service <= 2'b11;
        end
        cfg_inj_enable <= (cycle > STEADY_END && cycle < STRESS_END && $urandom % 6 == 0);
        cfg_inj_plane  <= 1'($urandom);
        cfg_inj_bit    <= 9'($urandom);
        cfg_inj_all    <= 1'($urandom);
        cfg_inj_ingress <= ($urandom % 2 == 0) ? 4'(PORT_INDEX) : 4'(PORT_INDEX + 1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit view and plan snapshot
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
  cell_t sent_now[2];

  always @(posedge clk) begin
    if (!rst) begin
      if (inj_done) inj_pulses++;

      if (slot_start) begin
        automatic int    count = 0;
        automatic logic  open[2];
        automatic int    preferred;
        automatic bit    inj_selected;
        for (int plane = 0; plane < 2; plane++) begin
          open[plane] = service_snapshot[plane] && credit_snapshot[plane] > 0;
        end
        preferred = (open[1] && (!open[0] || credit_snapshot[1] > credit_snapshot[0])) ? 1 : 0;
        inj_selected = inj_enable_snapshot;

        // Cells of this slot are a prefix of the outstanding list
        for (int plane = 0; plane < 2; plane++) count += link_valid[plane];
        if (count > 0 && outstanding.size() < count) fail("more cells sent than fetched");
        if (count == 2) begin
          automatic int first_plane = -1;
          for (int plane = 0; plane < 2; plane++) begin
            if (link_data[plane][`ATQ_HDR_DEST] == outstanding[0].voq[3:0]
                && link_data[plane][`ATQ_HDR_CLASS] == outstanding[0].voq[5:4]
                && link_data[plane][`ATQ_HDR_SEQ] == outstanding[0].seq) first_plane = plane;
          end
          if (first_plane < 0) fail("oldest cell not sent with the second");
          else if (service_snapshot == planes_in_service && first_plane != preferred)
            fail($sformatf("oldest cell on plane %0d, credits %0d/%0d", first_plane,
                           credit_snapshot[0], credit_snapshot[1]));
          sent_now[first_plane]     = outstanding.pop_front();
          sent_now[1 - first_plane] = outstanding.pop_front();
        end else if (count == 1) begin
          automatic int plane = link_valid[1] ? 1 : 0;
          if (service_snapshot == planes_in_service && plane != preferred)
            fail($sformatf("single cell on plane %0d, preferred %0d", plane, preferred));
          sent_now[plane] = outstanding.pop_front();
        end
        slot_cells.push_back(count);

        for (int plane = 0; plane < 2; plane++) begin
          if (link_valid[plane]) begin
            automatic cell_t  expect_cell = sent_now[plane];
            automatic logic [127:0] header = link_data[plane];
            rx_cell[plane][127:0] = header;
            if (!planes_in_service[plane]) fail("send on a plane out of service");
            if (header[`ATQ_HDR_DEST] != expect_cell.voq[3:0]) fail("dest");
            if (header[`ATQ_HDR_CLASS] != expect_cell.voq[5:4]) fail("class");
            if (header[`ATQ_HDR_SRC] != 4'(PORT_INDEX)) fail("src");
            if (header[`ATQ_HDR_FIRST] != expect_cell.first) fail("first");
            if (header[`ATQ_HDR_LAST] != expect_cell.last) fail("last");
            if (header[`ATQ_HDR_PROT] != (expect_cell.voq[5:4] == 2'd0)) fail("prot");
            if (header[`ATQ_HDR_PAIRED] != 1'b0) fail("paired");
            if (header[`ATQ_HDR_IERR] != expect_cell.error) fail("ierr");
            if (header[`ATQ_HDR_INDEX] != expect_cell.index) fail("index");
            if (header[`ATQ_HDR_BYTES] != expect_cell.bytes) fail("bytes");
            if (header[`ATQ_HDR_LEN] != expect_cell.len) fail("len");
            if (header[`ATQ_HDR_PAIR] != 4'd0) fail("pair");
            if (header[`ATQ_HDR_SEQ] != expect_cell.seq) fail($sformatf("seq %0d expected %0d", header[`ATQ_HDR_SEQ], expect_cell.seq));
            if (header[`ATQ_HDR_TS] != slot_count) fail("timestamp");
            if ({header[63:48], header[43], header[31], header[23:21], header[15]} != '0) fail("unlisted bits");
            if (link_sb[plane] != secded16({expect_cell.voq[5:4] == 2'd0, 4'd0, 1'b0,
                                            expect_cell.voq[5:4], 4'(PORT_INDEX), expect_cell.voq[3:0]}))
              fail("sideband");
            if (slot_count < 16'(expect_cell.pop_slot + 2)) fail("sent before its send slot");
            if (cycle < STEADY_END - 20 && slot_count != 16'(expect_cell.pop_slot + 2))
              fail($sformatf("late send, popped in %0d", expect_cell.pop_slot));
            inj_expected[plane]    = inj_selected && inj_plane_snapshot == 1'(plane);
            inj_bit_at_send[plane] = inj_bit_snapshot;
            if (inj_expected[plane]) cells_injected++;
            rx_cell[plane][639:128] = expect_cell.payload;
            cells_sent++;
            if (cycle < STEADY_END) steady_cells++;
          end
        end
      end else begin
        for (int plane = 0; plane < 2; plane++) begin
          if (link_valid[plane]) begin
            automatic logic [127:0] want = rx_cell[plane][slot_phase*128+:128];
            automatic logic [127:0] flip = '0;
            if (inj_expected[plane] && inj_bit_at_send[plane][8:7] == 2'(slot_phase - 1))
              flip[inj_bit_at_send[plane][6:0]] = 1'b1;
            if (link_data[plane] != (want ^ flip)) fail($sformatf("payload beat %0d plane %0d", slot_phase, plane));
            if (slot_phase == 3'd4) begin
              automatic logic [639:0] zeroed = rx_cell[plane];
              zeroed[127:96] = '0;
              if (crc_cell(zeroed) != rx_cell[plane][127:96]) fail("CRC");
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // Reset in mid-traffic, then the send path starts over from sequence 0
    wait (cycle >= RESET_AT && slot_phase == 3'd2);
    @(posedge clk);
    rst <= 1'b1;
    repeat (6) @(posedge clk);
    rst <= 1'b0;

    wait (cycle >= STRESS_END);
    wait (due.size() == 0 && outstanding.size() == 0 && cycle > OFFER_END + 100);
    repeat (20) @(posedge clk);

    // Steady phase ran two-cell entries back to back
    if (steady_cells < 2 * (STEADY_END / 5 - 6)) fail($sformatf("steady throughput %0d cells", steady_cells));
    if (inj_pulses != cells_injected) fail($sformatf("inj_done %0d, injected %0d", inj_pulses, cells_injected));
    if (cells_injected == 0) fail("no injected cell seen");
    if (ev != '0) fail("event bits");

    $display("cells fetched %0d sent %0d lost in reset %0d injected %0d", cells_fetched, cells_sent,
             cells_lost_in_reset, cells_injected);
    if (cells_lost_in_reset == 0) fail("reset hit no traffic");
    if (errors == 0 && cells_sent + cells_lost_in_reset == cells_fetched) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors %0d", errors);
      $fatal(1);
    end
  end

  initial begin
    wait (cycle >= WATCHDOG);
    $display("TEST FAILED watchdog, outstanding %0d due %0d", outstanding.size(), due.size());
    $fatal(1);
  end

endmodule
