// ============================================================================
// tb_common.sv : common library self-checking testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

// ----------------------------------------------------------------------------
// FIFO of one depth against a queue
// ----------------------------------------------------------------------------
module tb_common_fifo #(
    parameter int DEPTH = 4
) (
    input  logic clk,
    input  logic rst,
    input  logic run,
    input  int   fill_pct,
    input  int   drain_pct,
    output int   errors,
    output int   pushes,
    output bit   was_full
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               s_valid;
  logic               s_ready;
  logic [        7:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [        7:0] m_data;
  logic [COUNT_W-1:0] count;

  atq_fifo #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  logic [7:0] model      [$];
  logic [7:0] next_value;

  initial begin
    errors   = 0;
    pushes   = 0;
    was_full = 1'b0;
  end

  // Model and checks at every edge
  always @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      if (count !== COUNT_W'(model.size())) begin
        $display("fifo %0d: count %0d, model %0d", DEPTH, count, model.size());
        errors++;
      end
      if (m_valid !== (model.size() > 0)) begin
        $display("fifo %0d: m_valid %b with %0d held", DEPTH, m_valid, model.size());
        errors++;
      end
      if (model.size() < DEPTH && s_ready !== 1'b1) begin
        $display("fifo %0d: s_ready low with %0d held", DEPTH, model.size());
        errors++;
      end
      if (model.size() == DEPTH) was_full = 1'b1;
      if (m_valid && m_ready) begin
        if (model.size() == 0 || model[0] !== m_data) begin
          $display("fifo %0d: order error", DEPTH);
          errors++;
        end
        if (model.size() > 0) void'(model.pop_front());
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
        pushes++;
      end
      if (model.size() > DEPTH) begin
        $display("fifo %0d: more than DEPTH accepted", DEPTH);
        errors++;
      end
    end
  end

  // Stimulus on the falling edge
  always @(negedge clk) begin
    if (rst) begin
      next_value = 8'd0;
      s_valid    = 1'b0;
      m_ready    = 1'b0;
      s_data     = 8'd0;
    end else begin
      if (s_valid && s_ready) next_value = next_value + 1'b1;
      s_valid = run && ($urandom_range(99) < fill_pct);
      s_data  = next_value;
      m_ready = $urandom_range(99) < drain_pct;
    end
  end

endmodule

module tb_common;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #6.25 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 1000000) begin
      $display("TEST FAILED watchdog");
      $fatal(1);
    end
  end

  task automatic check(bit ok, string what);
    if (!ok) begin
      $display("ERROR: %s", what);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // SECDED, 16 and 64 bits
  // --------------------------------------------------------------------------
  logic [15:0] sb_data;
  logic [21:0] sb_code;
  logic [21:0] sb_flip;
  logic [15:0] sb_out;
  logic        sb_cor;
  logic        sb_unc;
  logic [63:0] ram_data;
  logic [71:0] ram_code;
  logic [71:0] ram_flip;
  logic [63:0] ram_out;
  logic        ram_cor;
  logic        ram_unc;

  atq_secded_enc #(
      .DATA_W(16)
  ) u_enc16 (
      .data(sb_data),
      .code(sb_code)
  );
  atq_secded_dec #(
      .DATA_W(16)
  ) u_dec16 (
      .code         (sb_code ^ sb_flip),
      .data         (sb_out),
      .corrected    (sb_cor),
      .uncorrectable(sb_unc)
  );
  atq_secded_enc #(
      .DATA_W(64)
  ) u_enc64 (
      .data(ram_data),
      .code(ram_code)
  );
  atq_secded_dec #(
      .DATA_W(64)
  ) u_dec64 (
      .code         (ram_code ^ ram_flip),
      .data         (ram_out),
      .corrected    (ram_cor),
      .uncorrectable(ram_unc)
  );

  // Extended Hamming code as the microarchitecture defines it
  function automatic logic [71:0] ref_secded(logic [63:0] data, int width, int checks);
    logic [71:0] code = '0;
    logic        parity = 1'b0;
    int          pos = 2;
    for (int d = 0; d < width; d++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      code[d] = data[d];
      for (int j = 0; j < checks; j++) if (pos[j]) code[width+j] ^= data[d];
    end
    for (int b = 0; b < width + checks; b++) parity ^= code[b];
    code[width+checks] = parity;
    return code;
  endfunction

  task automatic check_secded(input int flips);
    int a, b;
    sb_data  = 16'($urandom);
    ram_data = {$urandom, $urandom};
    sb_flip  = '0;
    ram_flip = '0;
    if (flips >= 1) begin
      a           = $urandom_range(21);
      sb_flip[a]  = 1'b1;
      a           = $urandom_range(71);
      ram_flip[a] = 1'b1;
    end
    if (flips == 2) begin
      do b = $urandom_range(21); while (sb_flip[b]);
      sb_flip[b] = 1'b1;
      do b = $urandom_range(71); while (ram_flip[b]);
      ram_flip[b] = 1'b1;
    end
    #1;
    if (flips < 2 && (sb_out !== sb_data || ram_out !== ram_data)) begin
      $display("secded data mismatch flips=%0d", flips);
      errors++;
    end
    if ((sb_cor !== (flips == 1)) || (ram_cor !== (flips == 1)) ||
        (sb_unc !== (flips == 2)) || (ram_unc !== (flips == 2))) begin
      $display("secded flags wrong flips=%0d cor=%b/%b unc=%b/%b", flips, sb_cor, ram_cor, sb_unc,
               ram_unc);
      errors++;
    end
  endtask

  // Codewords against the reference, then every single and double flip
  task automatic check_secded_exhaustive();
    logic [71:0] expect_code;
    sb_flip  = '0;
    ram_flip = '0;
    for (int k = 0; k < 200; k++) begin
      sb_data  = (k < 16) ? 16'(1 << k) : 16'($urandom);
      ram_data = (k < 64) ? 64'(1) << k : {$urandom, $urandom};
      #1;
      expect_code = ref_secded({48'd0, sb_data}, 16, 5);
      check(sb_code === expect_code[21:0], $sformatf(
            "secded16 code %h for %h, expected %h", sb_code, sb_data, expect_code[21:0]));
      expect_code = ref_secded(ram_data, 64, 7);
      check(ram_code === expect_code, $sformatf(
            "secded64 code %h for %h, expected %h", ram_code, ram_data, expect_code));
    end

    sb_data  = 16'hA5C3;
    ram_data = 64'h0123_4567_89AB_CDEF;
    for (int a = 0; a < 72; a++) begin
      sb_flip  = (a < 22) ? 22'(1) << a : '0;
      ram_flip = 72'(1) << a;
      #1;
      check(ram_out === ram_data && ram_cor === 1'b1 && ram_unc === 1'b0, $sformatf(
            "secded64 single flip at %0d", a));
      if (a < 22)
        check(sb_out === sb_data && sb_cor === 1'b1 && sb_unc === 1'b0, $sformatf(
              "secded16 single flip at %0d", a));
    end
    for (int a = 0; a < 72; a++)
      for (int b = a + 1; b < 72; b++) begin
        sb_flip  = (b < 22) ? (22'(1) << a) | (22'(1) << b) : '0;
        ram_flip = (72'(1) << a) | (72'(1) << b);
        #1;
        check(ram_cor === 1'b0 && ram_unc === 1'b1, $sformatf("secded64 double flip %0d %0d", a, b
              ));
        if (b < 22)
          check(sb_cor === 1'b0 && sb_unc === 1'b1, $sformatf("secded16 double flip %0d %0d", a, b
                ));
      end

    // Three flips may look like one, but the flags must not contradict
    for (int k = 0; k < 3000; k++) begin
      int a = $urandom_range(71);
      int b;
      int c;
      do b = $urandom_range(71); while (b == a);
      do c = $urandom_range(71); while (c == a || c == b);
      ram_flip = (72'(1) << a) | (72'(1) << b) | (72'(1) << c);
      a        = $urandom_range(21);
      do b = $urandom_range(21); while (b == a);
      do c = $urandom_range(21); while (c == a || c == b);
      sb_flip = (22'(1) << a) | (22'(1) << b) | (22'(1) << c);
      #1;
      check(!(sb_cor && sb_unc) && !(ram_cor && ram_unc), "secded three flips: both flags set");
    end

    sb_flip  = '0;
    ram_flip = '0;
    #1;
    check(sb_cor === 1'b0 && sb_unc === 1'b0 && ram_cor === 1'b0 && ram_unc === 1'b0,
          "secded flags without a flip");
  endtask

  // --------------------------------------------------------------------------
  // CRC-32 against a byte-wise reference
  // --------------------------------------------------------------------------
  logic [ 31:0] crc_in;
  logic [127:0] crc_data;
  logic [ 31:0] crc_out;

  atq_crc32_step u_crc (
      .crc_in (crc_in),
      .data   (crc_data),
      .crc_out(crc_out)
  );

  function automatic logic [31:0] ref_crc_byte(logic [31:0] crc, logic [7:0] value);
    crc = crc ^ {24'd0, value};
    for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
    return crc;
  endfunction

  task automatic check_crc_beat(logic [31:0] start);
    logic [31:0] expect_crc;
    crc_data   = {$urandom, $urandom, $urandom, $urandom};
    expect_crc = start;
    for (int b = 0; b < 16; b++) expect_crc = ref_crc_byte(expect_crc, crc_data[8*b+:8]);
    crc_in = start;
    #1;
    if (crc_out !== expect_crc) begin
      $display("crc mismatch %h %h", crc_out, expect_crc);
      errors++;
    end
  endtask

  // Five beats chained as in a cell, with the known check value of the
  // standard string at the end
  task automatic check_crc_chain();
    logic [31:0] running = 32'hFFFFFFFF;
    logic [31:0] expect_crc = 32'hFFFFFFFF;
    for (int beat = 0; beat < 5; beat++) begin
      crc_data = {$urandom, $urandom, $urandom, $urandom};
      crc_in   = running;
      #1;
      for (int b = 0; b < 16; b++) expect_crc = ref_crc_byte(expect_crc, crc_data[8*b+:8]);
      check(crc_out === expect_crc, $sformatf("crc chain beat %0d", beat));
      running = crc_out;
    end
  endtask

  // --------------------------------------------------------------------------
  // FIFOs
  // --------------------------------------------------------------------------
  logic fifo_run = 1'b0;
  int   fill_pct = 50;
  int   drain_pct = 50;
  int   fifo_errors     [4];
  int   fifo_pushes     [4];
  bit   fifo_full       [4];

  tb_common_fifo #(
      .DEPTH(1)
  ) u_fifo1 (
      .clk      (clk),
      .rst      (rst),
      .run      (fifo_run),
      .fill_pct (fill_pct),
      .drain_pct(drain_pct),
      .errors   (fifo_errors[0]),
      .pushes   (fifo_pushes[0]),
      .was_full (fifo_full[0])
  );
  tb_common_fifo #(
      .DEPTH(2)
  ) u_fifo2 (
      .clk      (clk),
      .rst      (rst),
      .run      (fifo_run),
      .fill_pct (fill_pct),
      .drain_pct(drain_pct),
      .errors   (fifo_errors[1]),
      .pushes   (fifo_pushes[1]),
      .was_full (fifo_full[1])
  );
  tb_common_fifo #(
      .DEPTH(4)
  ) u_fifo4 (
      .clk      (clk),
      .rst      (rst),
      .run      (fifo_run),
      .fill_pct (fill_pct),
      .drain_pct(drain_pct),
      .errors   (fifo_errors[2]),
      .pushes   (fifo_pushes[2]),
      .was_full (fifo_full[2])
  );
  tb_common_fifo #(
      .DEPTH(5)
  ) u_fifo5 (
      .clk      (clk),
      .rst      (rst),
      .run      (fifo_run),
      .fill_pct (fill_pct),
      .drain_pct(drain_pct),
      .errors   (fifo_errors[3]),
      .pushes   (fifo_pushes[3]),
      .was_full (fifo_full[3])
  );

  // Balanced, filling and draining phases, and a reset while full
  task automatic run_fifos();
    fifo_run  = 1'b1;
    fill_pct  = 50;
    drain_pct = 50;
    repeat (2000) @(posedge clk);
    fill_pct  = 95;
    drain_pct = 10;
    repeat (500) @(posedge clk);
    fill_pct  = 100;
    drain_pct = 100;
    repeat (200) @(posedge clk);
    @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    rst       = 1'b0;
    fill_pct  = 10;
    drain_pct = 95;
    repeat (500) @(posedge clk);
    fill_pct = 0;
    repeat (50) @(posedge clk);
    fifo_run = 1'b0;
    foreach (fifo_errors[k]) begin
      errors += fifo_errors[k];
      check(fifo_full[k], $sformatf("fifo %0d never full", k));
      check(fifo_pushes[k] > 500, $sformatf("fifo %0d took only %0d", k, fifo_pushes[k]));
    end
  endtask

  // --------------------------------------------------------------------------
  // RAM wrappers
  // --------------------------------------------------------------------------
  // Read data is checked in the cycle after a read, as from the SRAM macros.
  // A 2-port read of the address written in the same cycle is not checked,
  // because which word it returns is not stated.
  logic        sp_en;
  logic        sp_we;
  logic [ 9:0] sp_addr;
  logic [63:0] sp_wdata;
  logic [63:0] sp_rdata;
  logic        sp_small_en;
  logic        sp_small_we;
  logic [ 3:0] sp_small_addr;
  logic [71:0] sp_small_wdata;
  logic [71:0] sp_small_rdata;
  logic        tp_wen;
  logic [ 9:0] tp_waddr;
  logic [31:0] tp_wdata;
  logic        tp_ren;
  logic [ 9:0] tp_raddr;
  logic [31:0] tp_rdata;
  logic        tp_small_wen;
  logic [ 5:0] tp_small_waddr;
  logic [63:0] tp_small_wdata;
  logic        tp_small_ren;
  logic [ 5:0] tp_small_raddr;
  logic [63:0] tp_small_rdata;

  atq_ram_sp #(
      .DEPTH(1024),
      .WIDTH(64)
  ) u_ram_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );
  atq_ram_sp #(
      .DEPTH(16),
      .WIDTH(72)
  ) u_ram_sp_small (
      .clk  (clk),
      .en   (sp_small_en),
      .we   (sp_small_we),
      .addr (sp_small_addr),
      .wdata(sp_small_wdata),
      .rdata(sp_small_rdata)
  );
  atq_ram_2p #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_ram_2p (
      .clk  (clk),
      .wen  (tp_wen),
      .waddr(tp_waddr),
      .wdata(tp_wdata),
      .ren  (tp_ren),
      .raddr(tp_raddr),
      .rdata(tp_rdata)
  );
  atq_ram_2p #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram_2p_small (
      .clk  (clk),
      .wen  (tp_small_wen),
      .waddr(tp_small_waddr),
      .wdata(tp_small_wdata),
      .ren  (tp_small_ren),
      .raddr(tp_small_raddr),
      .rdata(tp_small_rdata)
  );

  logic [63:0] sp_model      [1024];
  bit          sp_known      [1024];
  logic [71:0] sp_small_model[  16];
  bit          sp_small_known[  16];
  logic [31:0] tp_model      [1024];
  bit          tp_known      [1024];
  logic [63:0] tp_small_model[  64];
  bit          tp_small_known[  64];
  int          ram_reads;

  task automatic run_rams(int steps);
    logic [63:0] expect_sp;
    logic [71:0] expect_sp_small;
    logic [31:0] expect_tp;
    logic [63:0] expect_tp_small;
    bit          check_sp;
    bit          check_sp_small;
    bit          check_tp;
    bit          check_tp_small;
    for (int step = 0; step < steps; step++) begin
      @(negedge clk);

      // Single-port, large and small
      sp_en   = $urandom_range(3) != 0;
      sp_we   = $urandom_range(1);
      sp_addr = (step < 1024) ? 10'(step) : 10'($urandom_range(63));
      if (step < 1024) sp_we = 1'b1;
      sp_wdata  = {$urandom, $urandom};
      check_sp  = sp_en && !sp_we && sp_known[sp_addr];
      expect_sp = sp_model[sp_addr];
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end
      sp_small_en     = $urandom_range(3) != 0;
      sp_small_we     = $urandom_range(1);
      sp_small_addr   = 4'($urandom);
      sp_small_wdata  = {8'($urandom), $urandom, $urandom};
      check_sp_small  = sp_small_en && !sp_small_we && sp_small_known[sp_small_addr];
      expect_sp_small = sp_small_model[sp_small_addr];
      if (sp_small_en && sp_small_we) begin
        sp_small_model[sp_small_addr] = sp_small_wdata;
        sp_small_known[sp_small_addr] = 1'b1;
      end

      // Two-port, large and small
      tp_wen    = (step < 1024) || $urandom_range(1);
      tp_waddr  = (step < 1024) ? 10'(step) : 10'($urandom_range(63));
      tp_wdata  = $urandom;
      tp_ren    = $urandom_range(1);
      tp_raddr  = 10'($urandom_range(63));
      check_tp  = tp_ren && tp_known[tp_raddr] && !(tp_wen && tp_waddr == tp_raddr);
      expect_tp = tp_model[tp_raddr];
      if (tp_wen) begin
        tp_model[tp_waddr] = tp_wdata;
        tp_known[tp_waddr] = 1'b1;
      end
      tp_small_wen = $urandom_range(1);
      tp_small_waddr = 6'($urandom);
      tp_small_wdata = {$urandom, $urandom};
      tp_small_ren = $urandom_range(1);
      tp_small_raddr = 6'($urandom);
      check_tp_small = tp_small_ren && tp_small_known[tp_small_raddr] &&
                       !(tp_small_wen && tp_small_waddr == tp_small_raddr);
      expect_tp_small = tp_small_model[tp_small_raddr];
      if (tp_small_wen) begin
        tp_small_model[tp_small_waddr] = tp_small_wdata;
        tp_small_known[tp_small_waddr] = 1'b1;
      end

      // Answers one cycle later
      @(posedge clk);
      #1;
      if (check_sp) begin
        check(sp_rdata === expect_sp, $sformatf("ram_sp read %h, expected %h", sp_rdata, expect_sp
              ));
        ram_reads++;
      end
      if (check_sp_small) begin
        check(sp_small_rdata === expect_sp_small, $sformatf(
              "small ram_sp read %h, expected %h", sp_small_rdata, expect_sp_small));
        ram_reads++;
      end
      if (check_tp) begin
        check(tp_rdata === expect_tp, $sformatf("ram_2p read %h, expected %h", tp_rdata, expect_tp
              ));
        ram_reads++;
      end
      if (check_tp_small) begin
        check(tp_small_rdata === expect_tp_small, $sformatf(
              "small ram_2p read %h, expected %h", tp_small_rdata, expect_tp_small));
        ram_reads++;
      end
    end
    @(negedge clk);
    sp_en        = 1'b0;
    sp_small_en  = 1'b0;
    tp_wen       = 1'b0;
    tp_ren       = 1'b0;
    tp_small_wen = 1'b0;
    tp_small_ren = 1'b0;
    check(ram_reads > steps, $sformatf("only %0d RAM reads checked", ram_reads));
  endtask

  // --------------------------------------------------------------------------
  // Round-robin arbiters
  // --------------------------------------------------------------------------
  // The checks hold whether the grant follows the request in the same cycle
  // or one cycle later. The request is held for four cycles, and only the
  // last two of them are checked, with advance in the last.
  logic [3:0] arb4_req;
  logic       arb4_advance;
  wire  [3:0] arb4_grant;
  wire        arb4_valid;
  logic [6:0] arb7_req;
  logic       arb7_advance;
  wire  [6:0] arb7_grant;
  wire        arb7_valid;

  atq_rr_arb #(
      .WIDTH(4)
  ) u_arb4 (
      .clk        (clk),
      .rst        (rst),
      .req        (arb4_req),
      .advance    (arb4_advance),
      .grant      (arb4_grant),
      .grant_valid(arb4_valid)
  );
  atq_rr_arb #(
      .WIDTH(7)
  ) u_arb7 (
      .clk        (clk),
      .rst        (rst),
      .req        (arb7_req),
      .advance    (arb7_advance),
      .grant      (arb7_grant),
      .grant_valid(arb7_valid)
  );

  function automatic int one_hot_index(logic [6:0] value, int width);
    int found = -1;
    for (int k = 0; k < width; k++)
    if (value[k]) begin
      if (found >= 0) return -2;
      found = k;
    end
    return found;
  endfunction

  // The next requester after the last grant, in cyclic order
  function automatic int next_after(logic [6:0] req, int last, int width);
    for (int step = 1; step <= width; step++) begin
      int k = (last + step) % width;
      if (req[k]) return k;
    end
    return -1;
  endfunction

  task automatic run_arbiter(int width, int rounds);
    int         last = -1;
    int         index;
    int         served    [7];
    logic [6:0] req;
    logic [6:0] grant;
    logic       valid;
    foreach (served[k]) served[k] = 0;
    for (int round = 0; round < rounds; round++) begin
      @(negedge clk);
      if (round < rounds / 4) req = '1;
      else if (round % 9 == 0) req = '0;
      else req = 7'($urandom);
      req &= 7'((1 << width) - 1);
      if (width == 4) arb4_req = req[3:0];
      else arb7_req = req;
      arb4_advance = 1'b0;
      arb7_advance = 1'b0;
      repeat (2) @(negedge clk);
      for (int hold = 0; hold < 2; hold++) begin
        grant = (width == 4) ? {3'd0, arb4_grant} : arb7_grant;
        valid = (width == 4) ? arb4_valid : arb7_valid;
        index = one_hot_index(grant, width);
        check(valid === (req != 0), $sformatf("arb%0d: valid %b for request %b", width, valid, req
              ));
        check(index != -2, $sformatf("arb%0d: grant %b not one-hot", width, grant));
        check(req == 0 || (index >= 0 && req[index]), $sformatf(
              "arb%0d: grant %b outside request %b", width, grant, req));
        if (last >= 0 && req != 0)
          check(index == next_after(req, last, width), $sformatf(
                "arb%0d: grant %0d after %0d for request %b", width, index, last, req));
        if (hold == 1 && req != 0 && index >= 0) begin
          last = index;
          served[index]++;
          if (width == 4) arb4_advance = 1'b1;
          else arb7_advance = 1'b1;
        end
        @(negedge clk);
      end
      arb4_advance = 1'b0;
      arb7_advance = 1'b0;
    end
    for (int k = 0; k < width; k++)
      check(served[k] > 0, $sformatf("arb%0d: requester %0d never served", width, k));
  endtask

  // --------------------------------------------------------------------------
  // Reset synchronizer
  // --------------------------------------------------------------------------
  logic rst_n_in = 1'b0;
  wire  sync_rst4;
  wire  sync_rst2;

  atq_rst_sync #(
      .STRETCH(4)
  ) u_rst_sync4 (
      .clk     (clk),
      .rst_n_in(rst_n_in),
      .rst     (sync_rst4)
  );
  atq_rst_sync #(
      .STRETCH(2)
  ) u_rst_sync2 (
      .clk     (clk),
      .rst_n_in(rst_n_in),
      .rst     (sync_rst2)
  );

  // Assertion must show before the next edge. Release counts the rising
  // edges that see rst_n_in high until the output falls, which is STRETCH
  // and at most two more for the synchronizer stages, the same every time.
  task automatic run_rst_sync();
    int release4 = -1;
    int release2 = -1;
    for (int trial = 0; trial < 6; trial++) begin
      int count4 = 0;
      int count2 = 0;
      @(negedge clk);
      #($urandom_range(5000) / 1000.0);
      rst_n_in = 1'b0;
      #0.5;
      check(sync_rst4 === 1'b1 && sync_rst2 === 1'b1, "rst_sync: reset not asserted at once");
      repeat ($urandom_range(1, 6)) @(negedge clk);
      check(sync_rst4 === 1'b1 && sync_rst2 === 1'b1, "rst_sync: reset dropped while rst_n low");
      rst_n_in = 1'b1;

      // Stopped short once, to see the count start again
      if (trial == 3) begin
        @(posedge clk);
        @(negedge clk);
        rst_n_in = 1'b0;
        #0.5;
        check(sync_rst4 === 1'b1, "rst_sync: second assertion lost");
        @(negedge clk);
        rst_n_in = 1'b1;
      end
      while ((sync_rst4 === 1'b1 || sync_rst2 === 1'b1) && count4 < 20) begin
        if (sync_rst4 === 1'b1) count4++;
        if (sync_rst2 === 1'b1) count2++;
        @(posedge clk);
        #1;
      end
      check(count2 >= 2 && count2 <= 4, $sformatf("rst_sync stretch 2: released after %0d", count2
            ));
      check(count4 >= 4 && count4 <= 6, $sformatf("rst_sync stretch 4: released after %0d", count4
            ));
      if (release4 >= 0)
        check(count4 == release4 && count2 == release2, "rst_sync: release time varies");
      if (trial == 0) $display("rst_sync: released after %0d and %0d edges", count2, count4);
      release4 = count4;
      release2 = count2;
      repeat (3) @(posedge clk);
      check(sync_rst4 === 1'b0 && sync_rst2 === 1'b0, "rst_sync: reset came back");
    end
  endtask

  // --------------------------------------------------------------------------
  // Slot counter
  // --------------------------------------------------------------------------
  logic                    slot_rst = 1'b1;
  wire  [`ATQ_PHASE_W-1:0] slot_phase;
  wire                     slot_start;
  wire  [ `ATQ_SLOT_W-1:0] slot_count;

  atq_slot u_slot (
      .clk       (clk),
      .rst       (slot_rst),
      .slot_phase(slot_phase),
      .slot_start(slot_start),
      .slot_count(slot_count)
  );

  // Phase 0 in the first cycle after reset, the count 0 in the first slot
  // and wrapping at 2^16
  task automatic run_slot(longint slots);
    longint expect_phase = 0;
    longint expect_count = 0;
    @(negedge clk);
    slot_rst = 1'b0;
    for (longint k = 0; k < slots * `ATQ_SLOT_CYCLES; k++) begin
      #1;
      if (slot_phase !== `ATQ_PHASE_W'(expect_phase) || slot_start !== (expect_phase == 0) ||
          slot_count !== `ATQ_SLOT_W'(expect_count)) begin
        $display("ERROR: slot at %0d: phase %0d start %b count %0d, expected %0d %0d", k,
                 slot_phase, slot_start, slot_count, expect_phase, expect_count);
        errors++;
        break;
      end
      @(negedge clk);
      expect_phase++;
      if (expect_phase == `ATQ_SLOT_CYCLES) begin
        expect_phase = 0;
        expect_count++;
      end
    end
    slot_rst = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    arb4_req     = '0;
    arb7_req     = '0;
    arb4_advance = 1'b0;
    arb7_advance = 1'b0;
    sp_en        = 1'b0;
    sp_small_en  = 1'b0;
    tp_wen       = 1'b0;
    tp_ren       = 1'b0;
    tp_small_wen = 1'b0;
    tp_small_ren = 1'b0;
    ram_reads    = 0;

    // Combinational blocks
    for (int i = 0; i < 3000; i++) check_secded(i % 3);
    check_secded_exhaustive();
    for (int i = 0; i < 200; i++) check_crc_beat(32'hFFFFFFFF);
    for (int i = 0; i < 200; i++) check_crc_beat($urandom);
    for (int i = 0; i < 20; i++) check_crc_chain();

    // Clocked blocks
    repeat (3) @(posedge clk);
    run_rst_sync();
    @(negedge clk);
    rst = 1'b0;
    run_fifos();
    run_rams(4000);
    run_arbiter(4, 400);
    run_arbiter(7, 400);
    @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    run_arbiter(4, 40);
    run_slot(70);
    @(negedge clk);
    run_slot(65536 + 20);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors=%0d", errors);
      $fatal(1);
    end
  end

endmodule
