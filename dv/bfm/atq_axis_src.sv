// ============================================================================
// atq_axis_src.sv : AXI4-Stream packet source
// ============================================================================

// ----------------------------------------------------------------------------
// Packet
// ----------------------------------------------------------------------------
class atq_axis_pkt;

  typedef enum int {
    KEEP_GOOD,
    KEEP_HOLE,
    KEEP_GAPPED_LAST,
    KEEP_EMPTY_LAST
  } keep_fault_t;

  int                 id;
  int                 port;
  bit           [7:0] tuser;
  byte unsigned       data       [$];
  int                 gap;
  keep_fault_t        keep_fault;
  longint             beat_time  [$];
  longint             last_time;
  int                 outcome;

  function new(int serial = 0);
    this.id         = serial;
    this.keep_fault = KEEP_GOOD;
    this.gap        = 0;
  endfunction

  function int len();
    return data.size();
  endfunction

  function int dest();
    return int'(tuser[3:0]);
  endfunction

  function int cls();
    return int'(tuser[5:4]);
  endfunction

  function int beats();
    int n = (data.size() + 15) / 16;
    if (n == 0) n = 1;
    if (keep_fault == KEEP_EMPTY_LAST) n++;
    return n;
  endfunction

  // Size and fill outside randomize(), from the caller's seeded $urandom
  function void fill(int bytes);
    data.delete();
    for (int k = 0; k < bytes; k++) data.push_back(8'($urandom));
    if (bytes >= 4) begin
      data[0] = id[7:0];
      data[1] = id[15:8];
      data[2] = id[23:16];
      data[3] = id[31:24];
    end
  endfunction

  function int unsigned hash();
    return payload_hash(data);
  endfunction

  // FNV-1a over the payload
  static function int unsigned payload_hash(const ref byte unsigned bytes[$]);
    int unsigned h = 32'h811C9DC5;
    foreach (bytes[k]) begin
      h = (h ^ 32'(bytes[k])) * 32'h01000193;
    end
    return h;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Source
// ----------------------------------------------------------------------------
class atq_axis_src;

  virtual atq_axis_if vif;
  int                 port;
  atq_axis_pkt        queue      [$];
  atq_axis_pkt        current;
  longint             cycle;
  longint             beats_sent;
  longint             pkts_sent;
  int                 aborted;
  bit                 in_reset;

  function new(virtual atq_axis_if bus, int index);
    this.vif  = bus;
    this.port = index;
  endfunction

  function void push(atq_axis_pkt pkt);
    queue.push_back(pkt);
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function int backlog();
    return queue.size() + (current != null ? 1 : 0);
  endfunction

  // Called when the last beat of a packet is accepted
  virtual function void pkt_done(atq_axis_pkt pkt);
  endfunction

  // Called for a packet cut off by reset
  virtual function void pkt_aborted(atq_axis_pkt pkt);
  endfunction

  // --------------------------------------------------------------------------
  // Beat contents
  // --------------------------------------------------------------------------
  function void beat_of(atq_axis_pkt pkt, int beat, output logic [127:0] tdata,
                        output logic [15:0] tkeep, output logic tlast);
    int nbeats = pkt.beats();
    int first = beat * 16;
    int rest = pkt.len() - first;

    tdata = '0;
    tkeep = '0;
    tlast = (beat == nbeats - 1);
    for (int k = 0; k < 16; k++) begin
      if (k < rest) begin
        tdata[8*k+:8] = pkt.data[first+k];
        tkeep[k]      = 1'b1;
      end
    end

    case (pkt.keep_fault)
      atq_axis_pkt::KEEP_HOLE: begin
        if (beat == 0 && !tlast) tkeep[7] = 1'b0;
        else if (beat == 0) tkeep = (rest >= 2) ? (tkeep & ~16'h1) : 16'h2;
      end
      atq_axis_pkt::KEEP_GAPPED_LAST: begin
        if (tlast) tkeep = (rest >= 2) ? (tkeep & ~16'h1) : 16'h2;
      end
      atq_axis_pkt::KEEP_EMPTY_LAST: begin
        if (tlast) tkeep = '0;
      end
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Drive loop
  // --------------------------------------------------------------------------
  task run();
    int           beat;
    int           gap_left;
    bit           stalled;
    logic [127:0] tdata;
    logic [ 15:0] tkeep;
    logic         tlast;

    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tkeep  <= '0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
    beat     = 0;
    gap_left = 0;
    forever begin
      @(posedge vif.clk);
      cycle++;

      // Handshake of the beat shown in the last cycle
      stalled = vif.tvalid === 1'b1 && vif.tready !== 1'b1 && current != null;
      if (vif.rst_n && vif.tvalid === 1'b1 && vif.tready === 1'b1 && current != null) begin
        current.beat_time.push_back(cycle);
        beats_sent++;
        beat++;
        if (beat == current.beats()) begin
          current.last_time = cycle;
          pkts_sent++;
          pkt_done(current);
          current = null;
        end
      end

      // Reset drops the packet on the wire and the queue at its start
      if (!vif.rst_n) begin
        if (!in_reset) begin
          if (current != null) begin
            aborted++;
            pkt_aborted(current);
          end
          current = null;
          queue.delete();
        end
        in_reset = 1'b1;
        vif.tvalid <= 1'b0;
        continue;
      end
      in_reset = 1'b0;
      if (stalled) continue;

      if (current == null && queue.size() > 0) begin
        current  = queue.pop_front();
        gap_left = current.gap;
        beat     = 0;
      end

      if (current == null || gap_left > 0) begin
        if (gap_left > 0) gap_left--;
        vif.tvalid <= 1'b0;
        vif.tuser  <= 8'($urandom);
      end else begin
        beat_of(current, beat, tdata, tkeep, tlast);
        vif.tvalid <= 1'b1;
        vif.tdata  <= tdata;
        vif.tkeep  <= tkeep;
        vif.tlast  <= tlast;
        vif.tuser  <= (beat == 0) ? current.tuser : 8'($urandom);
      end
    end
  endtask

endclass
