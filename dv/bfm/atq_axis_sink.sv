// ============================================================================
// atq_axis_sink.sv : AXI4-Stream packet sink and protocol monitor
// ============================================================================

// ----------------------------------------------------------------------------
// Received packet
// ----------------------------------------------------------------------------
class atq_axis_rx;

  int           port;
  int           src;
  int           cls;
  bit           err;
  byte unsigned data     [$];
  longint       beat_time[$];

  function int unsigned hash();
    return atq_axis_pkt::payload_hash(data);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Sink
// ----------------------------------------------------------------------------
class atq_axis_sink;

  virtual atq_axis_if vif;
  int                 port;
  int                 n_ports;
  int                 ready_pct;
  bit                 hold;
  longint             cycle;
  longint             beats_taken;
  longint             pkts_taken;
  longint             last_beat_cycle;
  int                 errors;
  atq_axis_rx         current;

  function new(virtual atq_axis_if bus, int index, int ports);
    this.vif       = bus;
    this.port      = index;
    this.n_ports   = ports;
    this.ready_pct = 100;
  endfunction

  // Called when the last beat of a cell is accepted, and per packet
  virtual function void cell_done(int src, int cls);
  endfunction

  virtual function void pkt_done(atq_axis_rx pkt);
  endfunction

  function void protocol_error(string msg);
    errors++;
    $display("[%0t] ERROR egress %0d: %s", $time, port, msg);
  endfunction

  function bit mid_packet();
    return current != null;
  endfunction

  // --------------------------------------------------------------------------
  // Beat checks and collection
  // --------------------------------------------------------------------------
  function void take_beat(logic [127:0] tdata, logic [15:0] tkeep, logic tlast, logic [7:0] tuser);
    int bytes = 0;
    int beat;

    if ($isunknown({tdata, tkeep, tlast, tuser})) protocol_error("unknown value in accepted beat");

    // Keep shape
    if (!tlast && tkeep !== 16'hFFFF) protocol_error($sformatf("tkeep %h on a middle beat", tkeep));
    if (tlast) begin
      while (bytes < 16 && tkeep[bytes]) bytes++;
      if (bytes == 0 || (tkeep >> bytes) != 0)
        protocol_error($sformatf("last tkeep %h not contiguous from bit 0", tkeep));
    end else begin
      bytes = 16;
    end
    if (!tlast && tuser[6]) protocol_error("error bit on a beat other than the last");

    // Flow fields hold for the packet
    if (current == null) begin
      current      = new();
      current.port = port;
      current.src  = int'(tuser[3:0]);
      current.cls  = int'(tuser[5:4]);
      if (current.src >= n_ports) protocol_error($sformatf("source %0d out of range", current.src));
    end else if (current.src != int'(tuser[3:0]) || current.cls != int'(tuser[5:4])) begin
      protocol_error($sformatf("tuser flow changed in a packet: %h", tuser));
    end

    for (int k = 0; k < bytes; k++) current.data.push_back(tdata[8*k+:8]);
    current.beat_time.push_back(cycle);
    beat = current.beat_time.size();
    beats_taken++;
    last_beat_cycle = cycle;

    if (beat % 4 == 0 || tlast) cell_done(current.src, current.cls);
    if (tlast) begin
      current.err = tuser[6];
      pkts_taken++;
      pkt_done(current);
      current = null;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ready and monitor loop
  // --------------------------------------------------------------------------
  task run();
    bit           stalled;
    logic [127:0] held_data;
    logic [ 15:0] held_keep;
    logic         held_last;
    logic [  7:0] held_user;

    vif.tready <= 1'b0;
    stalled = 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;

      if (!vif.rst_n) begin
        current = null;
        stalled = 1'b0;
        vif.tready <= 1'b0;
        continue;
      end

      if ($isunknown(vif.tvalid)) protocol_error("tvalid unknown out of reset");

      // A stalled beat must stay as it was
      if (stalled) begin
        if (vif.tvalid !== 1'b1) protocol_error("tvalid dropped while stalled");
        else if (vif.tdata !== held_data || vif.tkeep !== held_keep || vif.tlast !== held_last ||
                 vif.tuser !== held_user)
          protocol_error("beat changed while stalled");
      end

      stalled = 1'b0;
      if (vif.tvalid === 1'b1) begin
        if (vif.tready === 1'b1) begin
          take_beat(vif.tdata, vif.tkeep, vif.tlast, vif.tuser);
        end else begin
          stalled   = 1'b1;
          held_data = vif.tdata;
          held_keep = vif.tkeep;
          held_last = vif.tlast;
          held_user = vif.tuser;
        end
      end

      if (hold) vif.tready <= 1'b0;
      else vif.tready <= ($urandom_range(99) < ready_pct);
    end
  endtask

endclass
