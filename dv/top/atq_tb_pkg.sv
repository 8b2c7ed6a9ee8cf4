// ============================================================================
// atq_tb_pkg.sv : top-level scoreboard hooks and shared test state
// ============================================================================
`timescale 1ns / 1ps

// A coverage build ends a failed test with $finish, because the coverage
// data is written only on a normal finish. The verdict is in the log.
`ifdef ATQ_TB_COVERAGE
`define ATQ_TB_STOP $finish
`else
`define ATQ_TB_STOP $fatal(1)
`endif

package atq_tb_pkg;

  import atq_ref_pkg::*;
  import atq_bfm_pkg::*;

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------
  int n_ports = 16;
  longint now_cycle;
  int errors;
  int max_errors = 20;

  // Register state as seen by a packet: REF_NO, REF_YES or REF_UNKNOWN
  int in_dis_state[16];
  int out_dis_state[16];
  int in_flush_state[16];
  int out_flush_state[16];

  // Offered and delivered packets and bytes, per ingress and egress
  longint offered_pkts[16][16];
  longint offered_bytes[16][16];
  longint delivered_pkts[16][16];
  longint delivered_bytes[16][16];
  longint window_bytes[16][16];
  longint window_class_bytes[16][16][4];
  bit window_open;

  // Packets refused at admission by the model's prediction, per egress: one
  // index per certain reason, and index 9 when the reason is uncertain
  longint refused_pkts[16][10];

  // Packets whose admission the model could not decide, per egress, those
  // of them with more than one possible drop reason, and packets delivered
  // per flow (ingress, egress, class)
  longint uncertain_pkts[16];
  longint ambiguous_pkts[16];
  longint delivered_flow[16][16][4];

  // Latency samples in cycles, protected class only
  int cell_latency[$];
  int pkt_latency[$];
  bit measure_latency;

  atq_axis_pkt in_flight[int];

  // --------------------------------------------------------------------------
  // Probes bound into the fabric (atq_tb_probes.sv)
  // --------------------------------------------------------------------------
  // Outlet events: a paired cell on both outlets of one egress in the same
  // slot, with the same source and pair index
  int twin_same_slot;
  int twin_same_slot_egress[16];

  // Outlet log for directed cases, one entry per cell header
  typedef struct {
    longint      cycle;
    int          plane;
    int          egress;
    logic [15:0] sb;
    int          seq;
  } outlet_event_t;

  bit outlet_log_on;
  outlet_event_t outlet_log[$];

  // Sideband and payload flips on the input links of last-stage elements.
  // A flip is armed for the next cell whose sideband names flip_src and
  // flip_dest (and the paired flag when flip_paired, and the sequence number
  // flip_seq unless it is negative), and flip_done counts the cells that
  // were flipped.
  bit flip_armed;
  int flip_src;
  int flip_dest;
  bit flip_paired;
  int flip_seq = -1;
  logic [21:0] flip_sb_mask;
  logic [127:0] flip_data_mask;
  int flip_done;
  longint flip_cycle;
  int flip_seqs[$];

  // Paired copies by (source, pair, sequence number) while pair_track is
  // set: copies that entered a first-stage queue and copies that reached an
  // outlet. A pair is in a plane while more of its copies entered than left.
  bit pair_track;
  int pair_entered[longint];
  int pair_left[longint];
  int pairs_in_plane[16];
  int pairs_in_plane_peak[16];

  // Cycles from the first copy of a pair entering its plane to each copy
  // leaving one, the longest seen, and the cell that had it
  longint pair_first_enter[longint];
  longint pair_residence_peak;
  longint pair_residence_key;

  function automatic void pair_event(int src, int pair, int seq, bit enter);
    longint key = (longint'(src) << 24) | (longint'(pair) << 16) | longint'(seq);
    int     entered = pair_entered.exists(key) ? pair_entered[key] : 0;
    int     left = pair_left.exists(key) ? pair_left[key] : 0;
    bit     in_plane = entered > left;
    if (!pair_track || src >= 16) return;
    if (enter) begin
      if (entered <= left) pair_first_enter[key] = now_cycle;
      pair_entered[key] = ++entered;
    end else begin
      pair_left[key] = ++left;
      if (pair_first_enter.exists(
              key
          ) && now_cycle - pair_first_enter[key] > pair_residence_peak) begin
        pair_residence_peak = now_cycle - pair_first_enter[key];
        pair_residence_key  = key;
      end
    end
    if (!in_plane && entered > left) pairs_in_plane[src]++;
    if (in_plane && entered <= left) pairs_in_plane[src]--;
    if (pairs_in_plane[src] > pairs_in_plane_peak[src])
      pairs_in_plane_peak[src] = pairs_in_plane[src];
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("[%0t] ERROR %s", $time, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED after %0d errors", errors);
      `ATQ_TB_STOP;
    end
  endfunction

  function automatic int merge_state(int a, int b);
    if (a == REF_YES || b == REF_YES) return REF_YES;
    if (a == REF_UNKNOWN || b == REF_UNKNOWN) return REF_UNKNOWN;
    return REF_NO;
  endfunction

  function automatic void clear_stats();
    for (int i = 0; i < 16; i++) begin
      for (int e = 0; e < 16; e++) begin
        offered_pkts[i][e]    = 0;
        offered_bytes[i][e]   = 0;
        delivered_pkts[i][e]  = 0;
        delivered_bytes[i][e] = 0;
        window_bytes[i][e]    = 0;
      end
      in_dis_state[i]    = REF_NO;
      out_dis_state[i]   = REF_NO;
      in_flush_state[i]  = REF_NO;
      out_flush_state[i] = REF_NO;
    end
    foreach (refused_pkts[e, r]) refused_pkts[e][r] = 0;
    foreach (uncertain_pkts[e]) uncertain_pkts[e] = 0;
    foreach (ambiguous_pkts[e]) ambiguous_pkts[e] = 0;
    foreach (delivered_flow[i, e, c]) delivered_flow[i][e][c] = 0;
    foreach (window_class_bytes[i, e, c]) window_class_bytes[i][e][c] = 0;
    cell_latency.delete();
    pkt_latency.delete();
    in_flight.delete();
    twin_same_slot = 0;
    foreach (twin_same_slot_egress[e]) twin_same_slot_egress[e] = 0;
    outlet_log_on = 1'b0;
    outlet_log.delete();
    flip_armed = 1'b0;
    flip_seq   = -1;
    flip_done  = 0;
    flip_seqs.delete();
    pair_track = 1'b0;
    pair_entered.delete();
    pair_left.delete();
    pair_first_enter.delete();
    pair_residence_peak = 0;
    pair_residence_key  = -1;
    foreach (pairs_in_plane[k]) begin
      pairs_in_plane[k]      = 0;
      pairs_in_plane_peak[k] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Ingress: every packet goes to the model at its tlast
  // --------------------------------------------------------------------------
  class tb_src extends atq_axis_src;

    bit          defer;
    atq_axis_pkt deferred[$];

    function new(virtual atq_axis_if bus, int index);
      super.new(bus, index);
    endfunction

    function void offer(atq_axis_pkt pkt, int flush);
      int dest = pkt.dest();
      int keep_bad = int'(pkt.keep_fault != atq_axis_pkt::KEEP_GOOD);
      int out_dis = (dest < n_ports) ? out_dis_state[dest] : REF_NO;

      pkt.outcome = ref_pkt_in(
          port,
          dest,
          pkt.cls(),
          pkt.len(),
          keep_bad,
          in_dis_state[port],
          out_dis,
          flush,
          int'(pkt.hash()),
          longint'(pkt.id)
      );
      if (dest < n_ports) begin
        offered_pkts[port][dest]++;
        offered_bytes[port][dest] += longint'(pkt.len());
        if ((pkt.outcome & REF_ADMIT) == 0)
          refused_pkts[dest][$onehot(pkt.outcome)?$clog2(pkt.outcome) : 9]++;
        if (!$onehot(pkt.outcome)) uncertain_pkts[dest]++;
        if ($countones(pkt.outcome & ~REF_ADMIT) > 1) ambiguous_pkts[dest]++;
      end
      if ((pkt.outcome & REF_ADMIT) != 0) in_flight[pkt.id] = pkt;
    endfunction

    function int flush_state(atq_axis_pkt pkt);
      int dest = pkt.dest();
      return merge_state(in_flush_state[port], (dest < n_ports) ? out_flush_state[dest] : REF_NO);
    endfunction

    virtual function void pkt_done(atq_axis_pkt pkt);
      if (defer) deferred.push_back(pkt);
      else offer(pkt, flush_state(pkt));
    endfunction

    // Hand deferred packets to the model once their flush state is known
    function void release_deferred(int flush);
      while (deferred.size() > 0) offer(deferred.pop_front(), flush);
      defer = 1'b0;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Egress: every cell and packet is checked against the model
  // --------------------------------------------------------------------------
  class tb_sink extends atq_axis_sink;

    function new(virtual atq_axis_if bus, int index, int ports);
      super.new(bus, index, ports);
    endfunction

    virtual function void cell_done(int src, int cls);
      ref_cell_out(port, src, cls);
    endfunction

    virtual function void pkt_done(atq_axis_rx pkt);
      longint      tag;
      int          status;
      atq_axis_pkt sent;

      status = ref_pkt_out(port, pkt.src, pkt.cls, pkt.data.size(), int'(pkt.hash()), int'(pkt.err),
                           tag);
      if (status != REF_OUT_OK) begin
        fail($sformatf("egress %0d: %s", port, ref_last_msg()));
        return;
      end
      if (pkt.src < n_ports) begin
        delivered_pkts[pkt.src][port]++;
        delivered_flow[pkt.src][port][pkt.cls]++;
        delivered_bytes[pkt.src][port] += longint'(pkt.data.size());
        if (window_open) begin
          window_bytes[pkt.src][port] += longint'(pkt.data.size());
          window_class_bytes[pkt.src][port][pkt.cls] += longint'(pkt.data.size());
        end
      end
      if (tag < 0 || !in_flight.exists(int'(tag))) return;

      // Latency, from the first beat in to the first beat out
      sent = in_flight[int'(tag)];
      if (measure_latency && pkt.cls == 0 && !pkt.err) begin
        pkt_latency.push_back(int'(pkt.beat_time[0] - sent.beat_time[0]));
        for (int b = 0; b < pkt.beat_time.size(); b += 4)
        cell_latency.push_back(int'(pkt.beat_time[b] - sent.beat_time[b]));
      end
      in_flight.delete(int'(tag));
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  function automatic int percentile(ref int samples[$], input real fraction);
    int sorted[$];
    int index;
    if (samples.size() == 0) return -1;
    sorted = samples;
    sorted.sort();
    index = int'($ceil(fraction * sorted.size())) - 1;
    if (index < 0) index = 0;
    if (index >= sorted.size()) index = sorted.size() - 1;
    return sorted[index];
  endfunction

endpackage
