// ============================================================================
// tb_pmon_smoke.sv : outlet check and quarantine smoke test
// ============================================================================
`include "atq_defs.vh"

module tb_pmon_smoke;

  localparam N_PORTS = 16;
  localparam EVW = `ATQ_EV_W;
  localparam LINKS = 2 * N_PORTS;
  localparam WATCHDOG = 20000;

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
  logic [      LINKS-1:0] outlet_valid = '0;
  logic [  LINKS*128-1:0] outlet_data = '0;
  logic [   LINKS*22-1:0] outlet_sb = '0;
  logic [      LINKS-1:0] chk_valid;
  logic [      LINKS-1:0] chk_crc_ok;
  logic [      LINKS-1:0] chk_sb_ok;
  logic [   LINKS*16-1:0] chk_sb_id;
  logic [      LINKS-1:0] chk_sb_unc;
  logic [            1:0] plane_empty = 2'b00;
  logic [            1:0] cfg_plane_enable = 2'b11;
  logic                   plane_ctrl_write = 1'b0;
  logic [           15:0] cfg_pmon_window = 16'd20;
  logic [            7:0] cfg_pmon_thresh = 8'd3;
  logic [            1:0] planes_in_service;
  logic [            1:0] plane_quarantined;
  logic [            1:0] irq_plane_err;
  logic [            1:0] irq_plane_drained;
  logic [    N_PORTS-1:0] unid_fail;
  logic [N_PORTS*EVW-1:0] ev;

  atq_pmon #(
      .N_PORTS(N_PORTS)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .slot_phase       (slot_phase),
      .slot_start       (slot_start),
      .slot_count       (slot_count),
      .s_p0_valid       (outlet_valid[N_PORTS-1:0]),
      .s_p0_data        (outlet_data[N_PORTS*128-1:0]),
      .s_p0_sb          (outlet_sb[N_PORTS*22-1:0]),
      .s_p1_valid       (outlet_valid[LINKS-1:N_PORTS]),
      .s_p1_data        (outlet_data[LINKS*128-1:N_PORTS*128]),
      .s_p1_sb          (outlet_sb[LINKS*22-1:N_PORTS*22]),
      .chk_valid        (chk_valid),
      .chk_crc_ok       (chk_crc_ok),
      .chk_sb_ok        (chk_sb_ok),
      .chk_sb_id        (chk_sb_id),
      .chk_sb_unc       (chk_sb_unc),
      .plane_empty      (plane_empty),
      .cfg_plane_enable (cfg_plane_enable),
      .plane_ctrl_write (plane_ctrl_write),
      .cfg_pmon_window  (cfg_pmon_window),
      .cfg_pmon_thresh  (cfg_pmon_thresh),
      .planes_in_service(planes_in_service),
      .plane_quarantined(plane_quarantined),
      .irq_plane_err    (irq_plane_err),
      .irq_plane_drained(irq_plane_drained),
      .unid_fail        (unid_fail),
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
  // Cell generator
  // --------------------------------------------------------------------------
  // Fault kinds: 0 none, 1 payload bit, 2 one sideband bit, 3 two sideband
  // bits, 4 sideband field that disagrees with the header, 5 payload bit and
  // two sideband bits (a cell of no identity).
  typedef struct {
    logic        valid;
    int          fault;
    logic [15:0] sb_data;
  } expect_t;

  logic    [639:0] cell_bits         [LINKS];
  logic    [ 21:0] cell_sb           [LINKS];
  expect_t         pending           [LINKS];
  expect_t         judged            [LINKS];
  int              load_percent = 50;
  int              fault_plane       [    2];
  int              fault_percent     [    2];
  int              errors = 0;
  int              cycle = 0;
  int              failures_seen     [    2];
  int              irq_err_count     [    2];
  int              irq_drained_count [    2];
  int              unid_seen;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d slot %0d: %s", cycle, slot_count, message);
  endtask

  task automatic build_cell(input int link, input int fault);
    automatic logic [127:0] header = '0;
    automatic logic [ 15:0] sb_data = '0;
    automatic logic [639:0] bits;
    automatic logic [ 21:0] code;
    automatic int           flip;
    header[`ATQ_HDR_DEST] = 4'(link % N_PORTS);
    header[`ATQ_HDR_SRC] = 4'($urandom);
    header[`ATQ_HDR_CLASS] = 2'($urandom);
    header[`ATQ_HDR_PROT] = header[`ATQ_HDR_CLASS] == 2'd0;
    header[`ATQ_HDR_PAIRED] = 1'($urandom);
    header[`ATQ_HDR_PAIR] = 4'($urandom);
    header[`ATQ_HDR_SEQ] = 16'($urandom);
    header[`ATQ_HDR_TS] = slot_count;
    sb_data[`ATQ_SB_DEST] = header[`ATQ_HDR_DEST];
    sb_data[`ATQ_SB_SRC] = header[`ATQ_HDR_SRC];
    sb_data[`ATQ_SB_CLASS] = header[`ATQ_HDR_CLASS];
    sb_data[`ATQ_SB_PAIRED] = header[`ATQ_HDR_PAIRED];
    sb_data[`ATQ_SB_PAIR] = header[`ATQ_HDR_PAIR];
    sb_data[`ATQ_SB_PROT] = header[`ATQ_HDR_PROT];
    bits = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      header
    };
    bits[127:96] = crc_cell(bits);
    if (fault == 4) begin
      flip          = int'($urandom % 16);
      sb_data[flip] = ~sb_data[flip];
    end
    code = secded16(sb_data);
    if (fault == 1 || fault == 5) begin
      flip       = 128 + int'($urandom % 512);
      bits[flip] = ~bits[flip];
    end
    if (fault == 2 || fault == 3 || fault == 5) begin
      flip       = int'($urandom % 22);
      code[flip] = ~code[flip];
    end
    if (fault == 3 || fault == 5) begin
      flip       = (flip + 1 + int'($urandom % 21)) % 22;
      code[flip] = ~code[flip];
    end
    cell_bits[link]       = bits;
    cell_sb[link]         = code;
    pending[link].valid   = 1'b1;
    pending[link].fault   = fault;
    pending[link].sb_data = sb_data;
  endtask

  // Cells start at phase 0; drive each beat one cycle ahead
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      foreach (pending[link]) pending[link].valid = 1'b0;
      foreach (judged[link]) judged[link].valid = 1'b0;
      outlet_valid <= '0;
    end else begin
      if (slot_phase == 3'd4) begin
        judged = pending;
        for (int link = 0; link < LINKS; link++) begin
          automatic int plane = link / N_PORTS;
          automatic int fault = 0;
          pending[link].valid = 1'b0;
          if (int'($urandom % 100) < load_percent) begin
            if (int'($urandom % 100) < fault_percent[plane]) fault = 1 + int'($urandom % 5);
            else if ($urandom % 8 == 0) fault = 2;
            build_cell(link, fault);
          end
          outlet_valid[link]         <= pending[link].valid;
          outlet_data[link*128+:128] <= cell_bits[link][127:0];
          outlet_sb[link*22+:22]     <= cell_sb[link];
        end
      end else begin
        for (int link = 0; link < LINKS; link++) begin
          outlet_data[link*128+:128] <= cell_bits[link][(slot_phase+1)*128+:128];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Verdict checks
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      failures_seen     = '{0, 0};
      irq_err_count     = '{0, 0};
      irq_drained_count = '{0, 0};
      unid_seen         = 0;
    end else begin
      for (int plane = 0; plane < 2; plane++) begin
        if (irq_plane_err[plane]) irq_err_count[plane]++;
        if (irq_plane_drained[plane]) irq_drained_count[plane]++;
      end
      for (int link = 0; link < LINKS; link++) begin
        automatic int plane = link / N_PORTS;
        automatic int fault = judged[link].fault;
        automatic bit want_crc = fault != 1 && fault != 5;
        automatic bit want_unc = fault == 3 || fault == 5;
        automatic bit want_sb = fault != 3 && fault != 4 && fault != 5;
        automatic bit want_fail = !(want_crc && want_sb);
        automatic bit event_bit = ev[(link%N_PORTS)*EVW+`ATQ_EV_OUT_ERR_P0+plane];
        if (slot_start && judged[link].valid) begin
          if (!chk_valid[link]) fail($sformatf("link %0d no verdict", link));
          if (chk_crc_ok[link] != want_crc)
            fail($sformatf("link %0d crc_ok %0d", link, chk_crc_ok[link]));
          if (chk_sb_ok[link] != want_sb)
            fail($sformatf("link %0d sb_ok %0d fault %0d", link, chk_sb_ok[link], judged[link].fault
                 ));
          if (chk_sb_unc[link] != want_unc) fail($sformatf("link %0d sb_unc", link));
          if (!want_unc && chk_sb_id[link*16+:16] != judged[link].sb_data)
            fail($sformatf("link %0d sb_id", link));
          if (event_bit != want_fail) fail($sformatf("link %0d event", link));
          if (want_fail) failures_seen[plane]++;
        end else begin
          if (chk_valid[link]) fail($sformatf("link %0d verdict without cell", link));
          if (event_bit) fail($sformatf("link %0d event without cell", link));
        end
      end
      for (int port = 0; port < N_PORTS; port++) begin
        automatic bit want_unid = 1'b0;
        for (int plane = 0; plane < 2; plane++) begin
          automatic int link = plane * N_PORTS + port;
          if (slot_start && judged[link].valid && judged[link].fault == 5) want_unid = 1'b1;
        end
        if (unid_fail[port] != want_unid)
          fail($sformatf("egress %0d unid_fail %0d expected %0d", port, unid_fail[port], want_unid
               ));
        if (want_unid) unid_seen++;
        if ((ev[port*EVW+:EVW] & ~(EVW'(3) << `ATQ_EV_OUT_ERR_P0)) != '0)
          fail("event bit outside 29 and 30");
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  task automatic wait_slots(input int slots);
    repeat (slots * 5) @(posedge clk);
  endtask

  task automatic expect_service(input logic [1:0] service, input logic [1:0] quarantined,
                                input string step);
    if (planes_in_service !== service)
      fail($sformatf("%s: planes_in_service %b expected %b", step, planes_in_service, service));
    if (plane_quarantined !== quarantined)
      fail($sformatf("%s: quarantined %b expected %b", step, plane_quarantined, quarantined));
  endtask

  task automatic readmit(input logic [1:0] enable);
    @(posedge clk);
    cfg_plane_enable <= enable;
    plane_ctrl_write <= 1'b1;
    @(posedge clk);
    plane_ctrl_write <= 1'b0;
  endtask

  initial begin
    fault_percent = '{0, 0};
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // Clean traffic with corrected sideband bits
    wait_slots(100);
    expect_service(2'b11, 2'b00, "clean");
    if (failures_seen[0] + failures_seen[1] != 0) fail("failures on clean traffic");
    if (irq_err_count[0] + irq_err_count[1] != 0) fail("interrupt on clean traffic");

    // Faults on plane 1 take it out of service
    fault_percent = '{0, 5};
    wait (irq_err_count[1] == 1);
    fault_percent = '{0, 0};
    wait_slots(2);
    expect_service(2'b01, 2'b10, "plane 1 quarantined");

    // Faults on plane 0 raise the interrupt but keep it in service
    wait_slots(25);
    fault_percent = '{5, 0};
    wait (irq_err_count[0] == 1);
    fault_percent = '{0, 0};
    wait_slots(2);
    expect_service(2'b01, 2'b10, "last plane kept");

    // Plane 1 drains, then software re-admits it
    plane_empty <= 2'b10;
    wait_slots(2);
    plane_empty <= 2'b00;
    wait_slots(1);
    if (irq_drained_count[1] != 1 || irq_drained_count[0] != 0) fail("drained interrupt");
    readmit(2'b11);
    wait_slots(2);
    expect_service(2'b11, 2'b00, "re-admitted");

    // Both planes cross in the same window: plane 0 leaves, plane 1 stays
    wait_slots(25);
    fault_percent = '{100, 100};
    wait_slots(1);
    fault_percent = '{0, 0};
    wait_slots(3);
    expect_service(2'b10, 2'b01, "both crossed");
    if (irq_err_count[0] != 2 || irq_err_count[1] != 2) fail("interrupts for both planes");

    // Software clears plane 1 and re-admits plane 0 in one write
    readmit(2'b01);
    wait_slots(2);
    expect_service(2'b01, 2'b00, "swap by write");
    readmit(2'b11);
    wait_slots(2);
    expect_service(2'b11, 2'b00, "both enabled");

    // Errors below the threshold in every window stay silent
    cfg_pmon_thresh <= 8'd200;
    fault_percent = '{10, 10};
    wait_slots(200);
    fault_percent = '{0, 0};
    wait_slots(2);
    expect_service(2'b11, 2'b00, "below threshold");
    if (irq_err_count[0] != 2 || irq_err_count[1] != 2) fail("interrupt below threshold");
    if (failures_seen[0] == 0 || failures_seen[1] == 0) fail("no failures seen");
    if (unid_seen == 0) fail("no cell of unknown identity seen");

    // Reset in mid-traffic with plane 1 quarantined
    $display("failures plane 0 %0d plane 1 %0d, unid %0d", failures_seen[0], failures_seen[1],
             unid_seen);
    wait_slots(25);
    cfg_pmon_thresh <= 8'd3;
    fault_percent = '{0, 100};
    wait (irq_err_count[1] == 3);
    fault_percent = '{0, 0};
    wait_slots(2);
    expect_service(2'b01, 2'b10, "before reset");
    wait (slot_phase == 3'd2);
    rst <= 1'b1;
    repeat (7) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    expect_service(2'b11, 2'b00, "after reset");
    fault_percent = '{0, 5};
    wait_slots(20);
    fault_percent = '{0, 0};
    wait_slots(2);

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
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
