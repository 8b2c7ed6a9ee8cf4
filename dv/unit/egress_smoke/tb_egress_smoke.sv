// ============================================================================
// tb_egress_smoke.sv : reassembly and egress scheduler smoke test
// ============================================================================
`include "atq_defs.vh"

module tb_egress_smoke #(
    parameter int N_PORTS = 16
);

  localparam int CELL_DEPTH = 1024;
  localparam int CTXS = N_PORTS * 4;
  localparam int CTX_W = $clog2(CTXS);
  localparam int WATCHDOG = 200000;
  localparam int SEED = 7;
  localparam int RANDOM_PKTS = 600;
  localparam int PROT_FLOW = 6 % N_PORTS;
  localparam int BULK_FLOW = 3 * N_PORTS + 4 % N_PORTS;

  // Packet kinds
  localparam int K_GOOD = 0;
  localparam int K_CRC = 1;
  localparam int K_UNC = 2;
  localparam int K_SKIP = 3;
  localparam int K_LENBAD = 4;
  localparam int K_GAP = 5;
  localparam int K_ORPHAN = 6;
  localparam int K_OPEN = 7;

  // --------------------------------------------------------------------------
  // Clock, reset and slots
  // --------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic [ 2:0] slot_phase;
  logic        slot_start;
  logic [15:0] slot_count;
  int          cycle = 0;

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
  logic                 rel_valid = 1'b0;
  logic [          9:0] rel_addr = '0;
  logic [          3:0] rel_src = '0;
  logic [          1:0] rel_class = '0;
  logic                 rel_first = 1'b0;
  logic                 rel_last = 1'b0;
  logic [          4:0] rel_index = '0;
  logic [          6:0] rel_bytes = '0;
  logic [         10:0] rel_pkt_len = '0;
  logic                 gap_valid = 1'b0;
  logic [          3:0] gap_src = '0;
  logic [          1:0] gap_class = '0;
  logic                 rd_req;
  logic [          9:0] rd_addr;
  logic                 rd_valid = 1'b0;
  logic [        639:0] rd_cell = '0;
  logic                 rd_unc = 1'b0;
  logic                 free_valid;
  logic [          9:0] free_addr;
  logic                 rasm_credit_valid;
  logic                 rasm_credit_ready;
  logic [          3:0] rasm_credit_src;
  logic                 rasm_credit_prot;
  logic [         10:0] rasm_credit_count;
  logic                 rsq_credit_valid = 1'b0;
  logic                 rsq_credit_ready;
  logic [          3:0] rsq_credit_src = '0;
  logic                 rsq_credit_prot = 1'b0;
  logic [         10:0] rsq_credit_count = '0;
  logic [     CTXS-1:0] ctx_pkt;
  logic [     CTXS-1:0] ctx_head_valid;
  logic [  CTXS*11-1:0] ctx_head_len;
  logic                 sel_valid;
  logic                 sel_ready;
  logic [    CTX_W-1:0] sel_ctx;
  logic                 beat_valid;
  logic                 beat_ready;
  logic [        127:0] beat_data;
  logic [         15:0] beat_keep;
  logic                 beat_last;
  logic                 beat_cell_end;
  logic                 beat_err;
  logic [          3:0] beat_src;
  logic [          1:0] beat_class;
  logic                 m_axis_tvalid;
  logic                 m_axis_tready = 1'b0;
  logic [        127:0] m_axis_tdata;
  logic [         15:0] m_axis_tkeep;
  logic                 m_axis_tlast;
  logic [          7:0] m_axis_tuser;
  logic                 credit_valid;
  logic [          3:0] credit_src;
  logic                 credit_prot;
  logic [         10:0] credit_count;
  logic [`ATQ_EV_W-1:0] rasm_ev;
  logic [`ATQ_EV_W-1:0] egs_ev;
  logic                 cfg_out_disable = 1'b0;
  logic                 flush_active = 1'b0;
  logic                 rasm_idle;
  logic                 egr_flush_idle;
  logic                 rsq_idle = 1'b0;
  logic [N_PORTS*4-1:0] cfg_in_weight = {N_PORTS{4'h1}};

  atq_rasm #(
      .N_PORTS   (N_PORTS),
      .CELL_DEPTH(CELL_DEPTH)
  ) u_rasm (
      .clk              (clk),
      .rst              (rst),
      .rel_valid        (rel_valid),
      .rel_addr         (rel_addr),
      .rel_src          (rel_src),
      .rel_class        (rel_class),
      .rel_first        (rel_first),
      .rel_last         (rel_last),
      .rel_index        (rel_index),
      .rel_bytes        (rel_bytes),
      .rel_pkt_len      (rel_pkt_len),
      .gap_valid        (gap_valid),
      .gap_src          (gap_src),
      .gap_class        (gap_class),
      .flush_active     (flush_active),
      .rasm_idle        (rasm_idle),
      .rd_req           (rd_req),
      .rd_addr          (rd_addr),
      .rd_valid         (rd_valid),
      .rd_cell          (rd_cell),
      .rd_unc           (rd_unc),
      .free_valid       (free_valid),
      .free_addr        (free_addr),
      .rasm_credit_valid(rasm_credit_valid),
      .rasm_credit_ready(rasm_credit_ready),
      .rasm_credit_src  (rasm_credit_src),
      .rasm_credit_prot (rasm_credit_prot),
      .rasm_credit_count(rasm_credit_count),
      .ctx_pkt          (ctx_pkt),
      .ctx_head_valid   (ctx_head_valid),
      .ctx_head_len     (ctx_head_len),
      .sel_valid        (sel_valid),
      .sel_ready        (sel_ready),
      .sel_ctx          (sel_ctx),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat_data        (beat_data),
      .beat_keep        (beat_keep),
      .beat_last        (beat_last),
      .beat_cell_end    (beat_cell_end),
      .beat_err         (beat_err),
      .beat_src         (beat_src),
      .beat_class       (beat_class),
      .ev               (rasm_ev)
  );

  atq_egs #(
      .N_PORTS(N_PORTS)
  ) u_egs (
      .clk              (clk),
      .rst              (rst),
      .slot_start       (slot_start),
      .cfg_out_disable  (cfg_out_disable),
      .flush_active     (flush_active),
      .rsq_idle         (rsq_idle),
      .rasm_idle        (rasm_idle),
      .egr_flush_idle   (egr_flush_idle),
      .cfg_prot_bucket  (32'h0C000280),
      .cfg_shaper       (32'h0C000500),
      .cfg_class_quantum(24'h181818),
      .cfg_in_weight    (cfg_in_weight),
      .ctx_pkt          (ctx_pkt),
      .ctx_head_valid   (ctx_head_valid),
      .ctx_head_len     (ctx_head_len),
      .sel_valid        (sel_valid),
      .sel_ready        (sel_ready),
      .sel_ctx          (sel_ctx),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat_data        (beat_data),
      .beat_keep        (beat_keep),
      .beat_last        (beat_last),
      .beat_cell_end    (beat_cell_end),
      .beat_err         (beat_err),
      .beat_src         (beat_src),
      .beat_class       (beat_class),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .rsq_credit_valid (rsq_credit_valid),
      .rsq_credit_ready (rsq_credit_ready),
      .rsq_credit_src   (rsq_credit_src),
      .rsq_credit_prot  (rsq_credit_prot),
      .rsq_credit_count (rsq_credit_count),
      .rasm_credit_valid(rasm_credit_valid),
      .rasm_credit_ready(rasm_credit_ready),
      .rasm_credit_src  (rasm_credit_src),
      .rasm_credit_prot (rasm_credit_prot),
      .rasm_credit_count(rasm_credit_count),
      .credit_valid     (credit_valid),
      .credit_src       (credit_src),
      .credit_prot      (credit_prot),
      .credit_count     (credit_count),
      .ev               (egs_ev)
  );

  // --------------------------------------------------------------------------
  // Reference CRC-32, byte at a time
  // --------------------------------------------------------------------------
  function automatic logic [31:0] crc_cell(input logic [639:0] cword);
    logic [31:0] crc;
    logic [ 7:0] octet;
    crc = 32'hFFFFFFFF;
    for (int n = 0; n < 80; n++) begin
      octet = (n >= 12 && n < 16) ? 8'h00 : cword[8*n+:8];
      crc   = crc ^ {24'h0, octet};
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus state
  // --------------------------------------------------------------------------
  // Per flow: cells to release (or gap markers) and the packets expected out
  logic [639:0] pend_cell             [      CTXS] [$];
  logic [ 31:0] pend_ctl              [      CTXS] [$];
  logic [  7:0] exp_bytes             [      CTXS] [$];
  int           exp_len               [      CTXS] [$];
  bit           exp_err               [      CTXS] [$];

  logic [639:0] ram                   [CELL_DEPTH];
  bit           ram_unc               [CELL_DEPTH];
  bit           in_use                [CELL_DEPTH];
  int           free_list             [         $];

  int           cells_released        [   N_PORTS] [2];
  int           credits_seen          [   N_PORTS] [2];
  int           rsq_injected          [   N_PORTS] [2];
  int           exp_discards = 0;
  int           exp_crc_events = 0;
  int           seen_discards = 0;
  int           seen_crc_events = 0;
  int           exp_pkts = 0;
  int           seen_pkts = 0;
  int           seen_cells_ev = 0;
  int           exp_cells = 0;
  int           seen_pkt_ev = 0;
  int           seen_flush_events = 0;
  int           errors = 0;
  int           tready_pct = 100;
  int           release_pct = 60;
  int           good_pct = 70;
  bit           inject_on = 1'b1;

  // Control word of a pending entry: bit 31 marks a gap, bit 30 an
  // uncorrectable read of the cell
  function automatic void add_packet(input int ctx, input int len, input int kind);
    int           cells;
    int           target;
    logic [  7:0] payload    [$];
    logic [639:0] cword;
    logic [ 31:0] ctl;
    int           bytes;
    int           index;
    int           start_cell;
    int           stop_cell;
    bit           deliver;
    bit           err;
    cells  = (len + 63) / 64;
    target = (cells > 1) ? 1 + ($urandom % (cells - 1)) : 0;
    for (int n = 0; n < len; n++) payload.push_back(8'($urandom));
    deliver    = (kind == K_GOOD || kind == K_CRC || kind == K_UNC);
    err        = (kind == K_CRC || kind == K_UNC);
    start_cell = (kind == K_ORPHAN) ? target : 0;
    stop_cell  = (kind == K_GAP || kind == K_OPEN) ? target : cells;

    for (int c = start_cell; c < stop_cell; c++) begin
      bytes = (c == cells - 1) ? len - 64 * c : 64;
      index = c;
      if (kind == K_SKIP && c >= target) index = c + 1;
      cword        = '0;
      cword[3:0]   = 4'd0;
      cword[7:4]   = 4'(ctx % N_PORTS);
      cword[9:8]   = 2'(ctx / N_PORTS);
      cword[10]    = (c == 0);
      cword[11]    = (c == cells - 1);
      cword[12]    = (ctx / N_PORTS) == 0;
      cword[20:16] = 5'(index);
      cword[30:24] = 7'(bytes);
      cword[42:32] = 11'(len);
      if (kind == K_LENBAD && c == cells - 1) cword[42:32] = 11'(len + 1);
      cword[79:64] = 16'($urandom);
      for (int b = 0; b < bytes; b++) cword[128+8*b+:8] = payload[64*c+b];
      cword[127:96] = crc_cell(cword);
      if (kind == K_CRC && c == target) begin
        int bit_pos;
        bit_pos                       = 128 + ($urandom % (8 * bytes));
        cword[bit_pos]                = ~cword[bit_pos];
        payload[64*c+(bit_pos-128)/8] = cword[128+8*((bit_pos-128)/8)+:8];
      end
      ctl     = '0;
      ctl[30] = (kind == K_UNC && c == target);
      if (err && c == target) exp_crc_events++;
      pend_cell[ctx].push_back(cword);
      pend_ctl[ctx].push_back(ctl);
    end

    if (kind == K_GAP) begin
      pend_cell[ctx].push_back('0);
      pend_ctl[ctx].push_back(32'h8000_0000);
    end

    if (deliver) begin
      foreach (payload[n]) exp_bytes[ctx].push_back(payload[n]);
      exp_len[ctx].push_back(len);
      exp_err[ctx].push_back(err);
      exp_pkts++;
      exp_cells += cells;
    end else if (kind != K_OPEN) begin
      exp_discards++;
    end
  endfunction

  function automatic int random_len();
    int pick;
    pick = $urandom % 10;
    if (pick < 3) return 1 + ($urandom % 64);
    if (pick < 5) return 64 * (1 + ($urandom % 4));
    if (pick < 8) return 65 + ($urandom % 512);
    return 1 + ($urandom % 1536);
  endfunction

  // Faults that cut a packet need at least two cells
  function automatic void random_packet();
    int kind;
    kind = (($urandom % 100) < good_pct) ? K_GOOD : K_CRC + ($urandom % 6);
    if (kind == K_SKIP || kind == K_GAP || kind == K_ORPHAN) begin
      add_packet($urandom % CTXS, 65 + ($urandom % 1472), kind);
    end else begin
      add_packet($urandom % CTXS, random_len(), kind);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Release, read answers, frees and credit sources
  // --------------------------------------------------------------------------
  logic [9:0] answer_addr  [$];
  int         answer_due   [$];
  int         last_due = 0;

  always @(posedge clk) begin
    cycle     <= cycle + 1;
    rel_valid <= 1'b0;
    gap_valid <= 1'b0;
    rd_valid  <= 1'b0;
    if (rst) rsq_credit_valid <= 1'b0;

    // The stand-in resequencer is idle when it offers no credit
    rsq_idle <= !rst && !rsq_credit_valid;

    if (!rst) begin
      // Gap markers and cells, in order per flow. A flushed egress releases
      // nothing.
      if (($urandom % 100) < release_pct && !flush_active) begin
        int ctx;
        ctx = $urandom % CTXS;
        for (int probe = 0; probe < CTXS; probe++) begin
          int f;
          f = (ctx + probe) % CTXS;
          if (pend_ctl[f].size() != 0 && pend_ctl[f][0][31]) begin
            gap_valid <= 1'b1;
            gap_src   <= 4'(f % N_PORTS);
            gap_class <= 2'(f / N_PORTS);
            void'(pend_ctl[f].pop_front());
            void'(pend_cell[f].pop_front());
            break;
          end
        end
        for (int probe = 0; probe < CTXS; probe++) begin
          int f;
          f = (ctx + 7 * probe) % CTXS;
          if (pend_ctl[f].size() != 0 && !pend_ctl[f][0][31] && free_list.size() != 0) begin
            int           addr;
            int           slot;
            logic [639:0] cword;
            slot = $urandom % free_list.size();
            addr = free_list[slot];
            free_list.delete(slot);
            cword         = pend_cell[f].pop_front();
            ram[addr]     = cword;
            ram_unc[addr] = pend_ctl[f][0][30];
            in_use[addr]  = 1'b1;
            void'(pend_ctl[f].pop_front());
            cells_released[cword[7:4]][cword[9:8]==2'd0]++;
            rel_valid   <= 1'b1;
            rel_addr    <= 10'(addr);
            rel_src     <= cword[7:4];
            rel_class   <= cword[9:8];
            rel_first   <= cword[10];
            rel_last    <= cword[11];
            rel_index   <= cword[20:16];
            rel_bytes   <= cword[30:24];
            rel_pkt_len <= cword[42:32];
            break;
          end
        end
      end

      // Read answers after one to four cycles, in order
      if (rd_req) begin
        int due;
        due = cycle + 1 + ($urandom % 4);
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        answer_addr.push_back(rd_addr);
        answer_due.push_back(due);
      end
      if (answer_due.size() != 0 && answer_due[0] == cycle + 1) begin
        int addr;
        addr = answer_addr.pop_front();
        void'(answer_due.pop_front());
        rd_valid <= 1'b1;
        rd_cell  <= ram[addr];
        rd_unc   <= ram_unc[addr];
      end

      if (free_valid) begin
        if (!in_use[free_addr]) begin
          $display("TEST FAILED free of unused place %0d at cycle %0d", free_addr, cycle);
          errors++;
        end
        in_use[free_addr] = 1'b0;
        free_list.push_back(free_addr);
      end

      // Extra credit returns standing in for the resequencer
      if (rsq_credit_valid && rsq_credit_ready) rsq_credit_valid <= 1'b0;
      if (rsq_credit_valid && flush_active) begin
        // a flushed egress drops the returns it still holds
        rsq_credit_valid <= 1'b0;
        rsq_injected[rsq_credit_src][rsq_credit_prot] -= int'(rsq_credit_count);
      end else if ((!rsq_credit_valid || rsq_credit_ready) && inject_on && !flush_active
                   && ($urandom % 50) == 0) begin
        int src;
        int grp;
        int count;
        src   = $urandom % N_PORTS;
        grp   = $urandom % 2;
        count = 1 + ($urandom % 5);
        rsq_injected[src][grp] += count;
        rsq_credit_valid <= 1'b1;
        rsq_credit_src   <= 4'(src);
        rsq_credit_prot  <= grp[0];
        rsq_credit_count <= 11'(count);
      end

      if (credit_valid) credits_seen[credit_src][credit_prot] += int'(credit_count);
      if (rasm_ev[`ATQ_EV_RASM_DISC]) seen_discards++;
      if (rasm_ev[`ATQ_EV_RASM_CRC]) seen_crc_events++;
      if (rasm_ev[`ATQ_EV_RASM_FLUSH]) seen_flush_events++;
      if (credit_valid && flush_active) begin
        $display("TEST FAILED credit return while flushed at cycle %0d", cycle);
        errors++;
      end
      if (egs_ev[`ATQ_EV_TX_CELLS]) seen_cells_ev++;
      if (|egs_ev[`ATQ_EV_TX_PKT_C0+:4]) seen_pkt_ev++;

      m_axis_tready <= ($urandom % 100) < tready_pct;
    end
  end

  // --------------------------------------------------------------------------
  // Output scoreboard
  // --------------------------------------------------------------------------
  logic [7:0] got_bytes            [$];
  int         out_order            [$];
  int         idle_in_burst = 0;
  bit         measuring = 1'b0;
  bit         burst_started = 1'b0;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  keep;
    logic         last;
    logic [7:0]   user;
  } beat_t;

  beat_t flush_beats      [$];
  int    flush_late_valid;
  bit    flush_cut_seen;

  // Beats taken while the egress is flushed, and anything presented after
  // the cut beat
  always @(posedge clk) begin
    if (!rst && flush_active) begin
      if (m_axis_tvalid && flush_cut_seen) flush_late_valid++;
      if (m_axis_tvalid && m_axis_tready) begin
        beat_t b;
        b.data = m_axis_tdata;
        b.keep = m_axis_tkeep;
        b.last = m_axis_tlast;
        b.user = m_axis_tuser;
        flush_beats.push_back(b);
        if (m_axis_tlast) flush_cut_seen = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && m_axis_tvalid && m_axis_tready && flush_active) begin
      if (m_axis_tlast) got_bytes.delete();
    end else if (!rst && m_axis_tvalid && m_axis_tready) begin
      for (int b = 0; b < 16; b++) begin
        if (m_axis_tkeep[b]) got_bytes.push_back(m_axis_tdata[8*b+:8]);
      end
      if (m_axis_tlast) begin
        int ctx;
        int len;
        bit err;
        ctx = int'(m_axis_tuser[5:4]) * N_PORTS + int'(m_axis_tuser[3:0]);
        if (exp_len[ctx].size() == 0) begin
          $display("TEST FAILED unexpected packet on flow %0d at cycle %0d", ctx, cycle);
          errors++;
        end else begin
          len = exp_len[ctx].pop_front();
          err = exp_err[ctx].pop_front();
          if (got_bytes.size() != len) begin
            $display("TEST FAILED flow %0d length %0d expected %0d at cycle %0d", ctx,
                     got_bytes.size(), len, cycle);
            errors++;
          end
          for (int n = 0; n < len; n++) begin
            logic [7:0] want;
            want = exp_bytes[ctx].pop_front();
            if (n < got_bytes.size() && got_bytes[n] != want) begin
              if (errors < 10) begin
                $display("TEST FAILED flow %0d byte %0d got %02x expected %02x at cycle %0d", ctx,
                         n, got_bytes[n], want, cycle);
              end
              errors++;
            end
          end
          if (m_axis_tuser[`ATQ_TUSER_ERR] != err) begin
            $display("TEST FAILED flow %0d error bit %0d expected %0d at cycle %0d", ctx,
                     m_axis_tuser[`ATQ_TUSER_ERR], err, cycle);
            errors++;
          end
        end
        seen_pkts++;
        out_order.push_back(ctx);
        got_bytes.delete();
      end
    end

    // Idle beats on the port while a preloaded burst drains at full tready
    if (measuring) begin
      if (m_axis_tvalid) burst_started = 1'b1;
      else if (burst_started && ctx_pkt != '0) idle_in_burst++;
      else if (burst_started && (u_rasm.u_read.pkt_active || beat_valid)) idle_in_burst++;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  function automatic bit drained();
    for (int f = 0; f < CTXS; f++) begin
      if (pend_ctl[f].size() != 0) return 1'b0;
    end
    return seen_pkts == exp_pkts && !m_axis_tvalid && !beat_valid && ctx_pkt == '0;
  endfunction

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (!drained() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    inject_on = 1'b0;
    repeat (200) @(posedge clk);
  endtask

  // Everything in the unit is lost at reset, so the model starts over
  task automatic clear_model();
    for (int f = 0; f < CTXS; f++) begin
      pend_cell[f].delete();
      pend_ctl[f].delete();
      exp_bytes[f].delete();
      exp_len[f].delete();
      exp_err[f].delete();
    end
    free_list.delete();
    for (int a = 0; a < CELL_DEPTH; a++) begin
      free_list.push_back(a);
      in_use[a] = 1'b0;
    end
    answer_addr.delete();
    answer_due.delete();
    got_bytes.delete();
    foreach (cells_released[i, j]) cells_released[i][j] = 0;
    foreach (credits_seen[i, j]) credits_seen[i][j] = 0;
    foreach (rsq_injected[i, j]) rsq_injected[i][j] = 0;
    exp_discards    = 0;
    exp_crc_events  = 0;
    seen_discards   = 0;
    seen_crc_events = 0;
    exp_pkts        = 0;
    seen_pkts       = 0;
    seen_pkt_ev     = 0;
    seen_cells_ev   = 0;
    exp_cells       = 0;
  endtask

  task automatic check_totals(input string phase);
    for (int s = 0; s < N_PORTS; s++) begin
      for (int g = 0; g < 2; g++) begin
        if (credits_seen[s][g] != cells_released[s][g] + rsq_injected[s][g]) begin
          $display(
              "TEST FAILED %s credits src %0d prot %0d: %0d returned, %0d cells + %0d injected",
              phase, s, g, credits_seen[s][g], cells_released[s][g], rsq_injected[s][g]);
          errors++;
        end
      end
    end
    if (free_list.size() != CELL_DEPTH) begin
      $display("TEST FAILED %s %0d places free, expected %0d", phase, free_list.size(), CELL_DEPTH);
      errors++;
    end
    if (seen_pkts != exp_pkts) begin
      $display("TEST FAILED %s %0d packets delivered, expected %0d", phase, seen_pkts, exp_pkts);
      errors++;
    end
    if (seen_pkt_ev != exp_pkts) begin
      $display("TEST FAILED %s %0d packet events, expected %0d", phase, seen_pkt_ev, exp_pkts);
      errors++;
    end
    if (seen_cells_ev != exp_cells) begin
      $display("TEST FAILED %s %0d cell events, expected %0d", phase, seen_cells_ev, exp_cells);
      errors++;
    end
    if (seen_discards != exp_discards) begin
      $display("TEST FAILED %s %0d discard events, expected %0d", phase, seen_discards,
               exp_discards);
      errors++;
    end
    if (seen_crc_events != exp_crc_events) begin
      $display("TEST FAILED %s %0d readout error events, expected %0d", phase, seen_crc_events,
               exp_crc_events);
      errors++;
    end
  endtask

  initial begin
    int seed;
    seed     = SEED;
    good_pct = 70;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("good=%d", good_pct));
    void'($urandom(seed));
    for (int a = 0; a < CELL_DEPTH; a++) free_list.push_back(a);

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // Random traffic over every flow, with faults and backpressure
    tready_pct  = 70;
    release_pct = 60;
    for (int p = 0; p < RANDOM_PKTS; p++) random_packet();
    wait_drained(150000);
    check_totals("random");
    inject_on   = 1'b1;

    // Preloaded packets at full tready must leave back to back
    tready_pct  = 0;
    release_pct = 100;
    repeat (4) @(posedge clk);
    for (int p = 0; p < 10; p++) add_packet(1 * N_PORTS + 3, 1024, K_GOOD);
    for (int p = 0; p < 10; p++) add_packet(2 * N_PORTS + 5 % N_PORTS, 64, K_GOOD);
    for (int p = 0; p < 6; p++) add_packet(0 * N_PORTS + 9 % N_PORTS, 512, K_GOOD);
    repeat (800) @(posedge clk);
    measuring  = 1'b1;
    tready_pct = 100;
    wait_drained(20000);
    measuring = 1'b0;
    check_totals("burst");
    if (idle_in_burst != 0) begin
      $display("TEST FAILED %0d idle cycles inside the preloaded burst", idle_in_burst);
      errors++;
    end

    // Ingress weights 1 and 3 inside one class, both backlogged
    tready_pct            = 0;
    cfg_in_weight[1*4+:4] = 4'd1;
    cfg_in_weight[2*4+:4] = 4'd3;
    repeat (4) @(posedge clk);
    for (int p = 0; p < 24; p++) begin
      add_packet(2 * N_PORTS + 1, 512, K_GOOD);
      add_packet(2 * N_PORTS + 2, 512, K_GOOD);
    end
    repeat (1200) @(posedge clk);
    out_order.delete();
    tready_pct = 100;
    wait_drained(20000);
    check_totals("weights");
    begin
      int light;
      light = 0;
      for (int n = 0; n < 24; n++) if (out_order[n] == 2 * N_PORTS + 1) light++;
      if (light < 5 || light > 7) begin
        $display("TEST FAILED weight 1 flow sent %0d of the first 24 packets, expected 6", light);
        errors++;
      end
    end

    // Protected packets overtake a class 3 backlog
    tready_pct = 0;
    repeat (4) @(posedge clk);
    for (int p = 0; p < 6; p++) add_packet(BULK_FLOW, 1024, K_GOOD);
    repeat (200) @(posedge clk);
    for (int p = 0; p < 4; p++) add_packet(PROT_FLOW, 256, K_GOOD);
    repeat (200) @(posedge clk);
    out_order.delete();
    tready_pct = 100;
    wait_drained(20000);
    check_totals("priority");
    for (int n = 1; n < 5; n++) begin
      if (out_order[n] != PROT_FLOW) begin
        $display("TEST FAILED packet %0d after release is flow %0d, expected protected flow %0d",
                 n, out_order[n], PROT_FLOW);
        errors++;
      end
    end

    // A disabled egress finishes what it started and then holds
    tready_pct = 100;
    for (int p = 0; p < 20; p++) add_packet($urandom % CTXS, random_len(), K_GOOD);
    repeat (150) @(posedge clk);
    cfg_out_disable <= 1'b1;
    repeat (300) @(posedge clk);
    begin
      int held;
      held = seen_pkts;
      repeat (1000) @(posedge clk);
      if (seen_pkts != held || m_axis_tvalid) begin
        $display("TEST FAILED disabled egress sent %0d packets", seen_pkts - held);
        errors++;
      end
    end
    cfg_out_disable <= 1'b0;
    wait_drained(20000);
    check_totals("disable");

    // Egress flush: one packet is on the wire and held by tready, others are
    // queued complete and one is open in its context
    inject_on   = 1'b0;
    tready_pct  = 0;
    release_pct = 100;
    repeat (50) @(posedge clk);
    begin
      int    released_before;
      int    cells_before;
      beat_t held;
      released_before = 0;
      foreach (cells_released[i, j]) released_before += cells_released[i][j];
      cells_before = seen_cells_ev;
      for (int p = 0; p < 3; p++) add_packet(1 * N_PORTS + 2, 1024, K_GOOD);
      for (int p = 0; p < 2; p++) add_packet(2 * N_PORTS + 3, 512, K_GOOD);
      add_packet(3 * N_PORTS + 4, 1024, K_OPEN);
      add_packet(0 * N_PORTS + 5, 700, K_OPEN);
      repeat (800) @(posedge clk);
      tready_pct = 100;
      repeat (12) @(posedge clk);
      tready_pct = 0;
      repeat (20) @(posedge clk);
      if (!m_axis_tvalid || m_axis_tready || m_axis_tlast) begin
        $display("TEST FAILED flush setup: no beat held inside a packet");
        errors++;
      end
      held.data = m_axis_tdata;
      held.keep = m_axis_tkeep;
      held.last = m_axis_tlast;
      held.user = m_axis_tuser;
      flush_beats.delete();
      flush_cut_seen   = 1'b0;
      flush_late_valid = 0;
      flush_active <= 1'b1;
      repeat (60) @(posedge clk);
      if (flush_beats.size() != 0 || !m_axis_tvalid || m_axis_tdata != held.data) begin
        $display("TEST FAILED held beat changed or taken while tready was low");
        errors++;
      end
      tready_pct = 100;
      begin
        int waited;
        waited = 0;
        while (!egr_flush_idle && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        if (!egr_flush_idle) begin
          $display("TEST FAILED flush did not reach idle");
          errors++;
        end
      end
      repeat (20) @(posedge clk);
      if (flush_beats.size() != 2) begin
        $display("TEST FAILED %0d beats taken during the flush, expected 2", flush_beats.size());
        errors++;
      end else begin
        if (flush_beats[0].data != held.data || flush_beats[0].last || flush_beats[0].keep != held.keep
            || flush_beats[0].user != held.user) begin
          $display("TEST FAILED the held beat did not go out unchanged");
          errors++;
        end
        if (!flush_beats[1].last || !flush_beats[1].user[`ATQ_TUSER_ERR]
            || flush_beats[1].keep != 16'hFFFF || flush_beats[1].data != '0
            || flush_beats[1].user[5:0] != held.user[5:0]) begin
          $display("TEST FAILED cut beat last %0d user %02x keep %04x data %032x",
                   flush_beats[1].last, flush_beats[1].user, flush_beats[1].keep,
                   flush_beats[1].data);
          errors++;
        end
      end
      if (flush_late_valid != 0) begin
        $display("TEST FAILED %0d valid cycles after the cut beat", flush_late_valid);
        errors++;
      end
      if (free_list.size() != CELL_DEPTH) begin
        $display("TEST FAILED %0d places free after the flush, expected %0d", free_list.size(),
                 CELL_DEPTH);
        errors++;
      end
      begin
        int released_now;
        released_now = 0;
        foreach (cells_released[i, j]) released_now += cells_released[i][j];
        if (seen_flush_events != released_now - released_before - (seen_cells_ev - cells_before)) begin
          $display("TEST FAILED %0d flush events, %0d cells released and %0d sent",
                   seen_flush_events, released_now - released_before, seen_cells_ev - cells_before);
          errors++;
        end
        $display("flush: %0d cells discarded, %0d sent before the cut", seen_flush_events,
                 seen_cells_ev - cells_before);
      end
      flush_active <= 1'b0;
      @(posedge clk);
      clear_model();
      seen_flush_events = 0;
    end
    inject_on   = 1'b1;
    tready_pct  = 70;
    release_pct = 60;
    for (int p = 0; p < 100; p++) random_packet();
    wait_drained(50000);
    check_totals("after flush");

    // Flushes at random points of random traffic. Cells not yet released
    // stand for cells that the resequencer discards.
    for (int round = 0; round < 6; round++) begin
      int waited;
      inject_on   = 1'b1;
      tready_pct  = 40 + 20 * (round % 3);
      release_pct = 60;
      for (int p = 0; p < 40; p++) random_packet();
      repeat (200 + $urandom % 1500) @(posedge clk);
      flush_cut_seen   = 1'b0;
      flush_late_valid = 0;
      flush_active <= 1'b1;
      @(posedge clk);
      for (int f = 0; f < CTXS; f++) begin
        pend_cell[f].delete();
        pend_ctl[f].delete();
      end
      repeat ($urandom % 100) @(posedge clk);
      waited = 0;
      while (!egr_flush_idle && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (!egr_flush_idle || free_list.size() != CELL_DEPTH || flush_late_valid != 0) begin
        $display("TEST FAILED flush round %0d: idle %0d, %0d places free, %0d late beats", round,
                 egr_flush_idle, free_list.size(), flush_late_valid);
        errors++;
      end
      flush_active <= 1'b0;
      inject_on = 1'b0;
      repeat (50) @(posedge clk);
      clear_model();
      seen_flush_events = 0;
    end
    inject_on   = 1'b1;
    tready_pct  = 70;
    release_pct = 60;
    for (int p = 0; p < 100; p++) random_packet();
    wait_drained(50000);
    check_totals("after random flushes");

    // Reset in mid-traffic, then a fresh run from clean state
    tready_pct = 70;
    for (int p = 0; p < 60; p++) add_packet($urandom % CTXS, random_len(), K_GOOD);
    repeat (400) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    clear_model();
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    for (int p = 0; p < 100; p++) random_packet();
    wait_drained(50000);
    check_totals("after reset");

    $display("delivered %0d packets, discarded %0d, readout errors %0d, cycles %0d", seen_pkts,
             seen_discards, seen_crc_events, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
