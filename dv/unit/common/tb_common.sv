// ============================================================================
// tb_common.sv : common library self-checking testbench
// ============================================================================
`timescale 1ns / 1ps
`include "atq_defs.vh"

module tb_common;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #6.25 clk = ~clk;

  int errors = 0;
  int cycle  = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("TEST FAILED watchdog");
      $fatal(1);
    end
  end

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

  atq_secded_enc #(.DATA_W(16)) u_enc16 (.data(sb_data), .code(sb_code));
  atq_secded_dec #(.DATA_W(16)) u_dec16 (
      .code         (sb_code ^ sb_flip),
      .data         (sb_out),
      .corrected    (sb_cor),
      .uncorrectable(sb_unc)
  );
  atq_secded_enc #(.DATA_W(64)) u_enc64 (.data(ram_data), .code(ram_code));
  atq_secded_dec #(.DATA_W(64)) u_dec64 (
      .code         (ram_code ^ ram_flip),
      .data         (ram_out),
      .corrected    (ram_cor),
      .uncorrectable(ram_unc)
  );

  task automatic check_secded(input int flips);
    int a, b;
    sb_data  = 16'($urandom);
    ram_data = {$urandom, $urandom};
    sb_flip  = '0;
    ram_flip = '0;
    if (flips >= 1) begin
      a = $urandom_range(21);
      sb_flip[a] = 1'b1;
      a = $urandom_range(71);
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

  // --------------------------------------------------------------------------
  // CRC-32 against a byte-wise reference
  // --------------------------------------------------------------------------
  logic [31:0]  crc_in;
  logic [127:0] crc_data;
  logic [31:0]  crc_out;

  atq_crc32_step u_crc (.crc_in(crc_in), .data(crc_data), .crc_out(crc_out));

  function automatic logic [31:0] ref_crc_byte(logic [31:0] crc, logic [7:0] value);
    crc = crc ^ {24'd0, value};
    for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
    return crc;
  endfunction

  task automatic check_crc_beat();
    logic [31:0] expect_crc;
    logic [31:0] running;
    running  = 32'hFFFFFFFF;
    crc_data = {$urandom, $urandom, $urandom, $urandom};
    expect_crc = 32'hFFFFFFFF;
    for (int b = 0; b < 16; b++) expect_crc = ref_crc_byte(expect_crc, crc_data[8*b+:8]);
    crc_in = running;
    #1;
    if (crc_out !== expect_crc) begin
      $display("crc mismatch %h %h", crc_out, expect_crc);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // FIFO
  // --------------------------------------------------------------------------
  logic       f_s_valid;
  logic       f_s_ready;
  logic [7:0] f_s_data;
  logic       f_m_valid;
  logic       f_m_ready;
  logic [7:0] f_m_data;
  logic [2:0] f_count;

  atq_fifo #(.WIDTH(8), .DEPTH(5)) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(f_s_valid),
      .s_ready(f_s_ready),
      .s_data (f_s_data),
      .m_valid(f_m_valid),
      .m_ready(f_m_ready),
      .m_data (f_m_data),
      .count  (f_count)
  );

  logic [7:0] fifo_model[$];
  logic [7:0] next_value = 8'd0;

  always @(posedge clk) begin
    if (!rst) begin
      if (f_m_valid && f_m_ready) begin
        if (fifo_model.size() == 0 || fifo_model[0] !== f_m_data) begin
          $display("fifo order error");
          errors++;
        end else begin
          void'(fifo_model.pop_front());
        end
      end
      if (f_s_valid && f_s_ready) fifo_model.push_back(f_s_data);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    f_s_valid = 1'b0;
    f_m_ready = 1'b0;
    f_s_data  = 8'd0;
    for (int i = 0; i < 3000; i++) check_secded(i % 3);
    for (int i = 0; i < 200; i++) check_crc_beat();
    repeat (3) @(posedge clk);
    rst = 1'b0;
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      if (f_s_valid && f_s_ready) next_value = next_value + 1'b1;
      f_s_valid = $urandom_range(1);
      f_s_data  = next_value;
      f_m_ready = $urandom_range(1);
      if (f_count > 5) begin
        $display("fifo count over depth");
        errors++;
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED errors=%0d", errors);
      $fatal(1);
    end
  end

endmodule
