// ============================================================================
// atq_apb_master.sv : APB4 master
// ============================================================================
class atq_apb_master;

  virtual atq_apb_if vif;
  int                timeout;
  longint            accesses;
  int                errors;
  bit                busy;

  function new(virtual atq_apb_if bus);
    this.vif     = bus;
    this.timeout = 2000;
  endfunction

  function void bus_error(string msg);
    errors++;
    $display("[%0t] ERROR apb: %s", $time, msg);
  endfunction

  task reset_bus();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // --------------------------------------------------------------------------
  // One transfer: setup phase, then access phase until pready
  // --------------------------------------------------------------------------
  task access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
               input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited = 0;

    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'($urandom);
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < timeout);

    rdata  = vif.prdata;
    slverr = vif.pslverr === 1'b1;
    if (vif.pready !== 1'b1)
      bus_error($sformatf("no pready for %h after %0d cycles", addr, waited));
    else if (!write && $isunknown(vif.prdata))
      bus_error($sformatf("read of %h returned %h", addr, vif.prdata));
    if ($isunknown(vif.pslverr)) bus_error($sformatf("pslverr unknown at %h", addr));
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  task write(input logic [15:0] addr, input logic [31:0] data, output bit slverr,
             input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(input logic [15:0] addr, output logic [31:0] data, output bit slverr);
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // --------------------------------------------------------------------------
  // Checked forms
  // --------------------------------------------------------------------------
  task write_expect(input logic [15:0] addr, input logic [31:0] data, input bit expect_err,
                    input logic [3:0] strb = 4'hF);
    bit slverr;
    write(addr, data, slverr, strb);
    if (slverr != expect_err)
      bus_error(
          $sformatf(
          "write %h = %h strb %h: pslverr %0d, expected %0d", addr, data, strb, slverr, expect_err
          ));
  endtask

  task read_expect(input logic [15:0] addr, input logic [31:0] expect_data,
                   input bit expect_err = 1'b0);
    bit          slverr;
    logic [31:0] data;
    read(addr, data, slverr);
    if (slverr != expect_err)
      bus_error($sformatf("read %h: pslverr %0d, expected %0d", addr, slverr, expect_err));
    else if (!expect_err && data !== expect_data)
      bus_error($sformatf("read %h = %h, expected %h", addr, data, expect_data));
  endtask

  task read64(input logic [15:0] addr, output logic [63:0] data, output bit slverr);
    logic [31:0] low;
    logic [31:0] high;
    bit          err_low;
    bit          err_high;
    read(addr, low, err_low);
    read(addr + 16'd4, high, err_high);
    data   = {high, low};
    slverr = err_low | err_high;
  endtask

endclass
