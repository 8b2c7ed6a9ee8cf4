// ============================================================================
// rsv_bound_cases.svh : grant wait bound under protected overload
// ============================================================================

// Sender sets of one egress
localparam int BOUND_ALL = 0;
localparam int BOUND_ODD = 1;
localparam int BOUND_EVEN = 2;

localparam int EP_BOUND = 8;
localparam int BOUND_SLOTS = (N_PORTS == 16) ? 1280 : 640;
localparam int BOUND_BACKLOG = 8;
localparam int BOUND_TRANSIT = 60;
localparam int BOUND_MARK = 32'h1000_0000;
localparam int BOUND_DRAIN = 40000;

// Pair-send limit of the pick rule
localparam int BOUND_PAIR_LIMIT = 12;

// --------------------------------------------------------------------------
// Case state
// --------------------------------------------------------------------------
int bound_egress;
int bound_class[N_PORTS];
bit bound_sender[N_PORTS];
bit bound_feed_on;

// Wait of every sender, in slots from its last grant or from the start
int run_start[N_PORTS];
bit run_clean[N_PORTS];
int worst_clean[N_PORTS];
int worst_raw[N_PORTS];
int bound_grants[N_PORTS];
int bound_limit[N_PORTS];

// Egress line: one cell leaves per slot, and the second copy of a pair is
// discarded on arrival
int wire_free;
bit copy_second[N_PORTS];

// Worst figures of every case of this build
localparam int BOUND_CASES = 12;
string summary_name[BOUND_CASES];
int summary_worst[BOUND_CASES];
int summary_raw[BOUND_CASES];
int summary_bound[BOUND_CASES];
int summary_count;
int credit_cycles;
int limit_cycles;

// --------------------------------------------------------------------------
// Bound of interface specification 6.3
// --------------------------------------------------------------------------
function automatic int units_of(int ingress);
  automatic int weight = int'(weight_vec[(bound_egress*N_PORTS+ingress)*4+:4]);
  automatic int per_grant = (bound_class[ingress] == 0 && planes == 2) ? 2 : 1;
  return 8 * weight * per_grant;
endfunction

function automatic int bound_of(int ingress);
  automatic int others = 0;
  automatic int owed = 0;
  for (int j = 0; j < np; j++) begin
    if (!bound_sender[j]) continue;
    if (j != ingress) others += units_of(j);
    if (bound_class[j] == 0 && planes == 2) owed += 2;
  end
  return 2 * N_PORTS + (2 * others + owed + planes - 1) / planes;
endfunction

// --------------------------------------------------------------------------
// Per cycle
// --------------------------------------------------------------------------

// Grants of the cycle that check_grants is about to compare
task automatic bound_sample();
  for (int i = 0; i < np; i++) begin
    automatic int v = int'(grant_voq[i*VOQ_W+:VOQ_W]);
    automatic int wait_slots;
    if (!bound_sender[i] || grant_valid[i] !== 1'b1) continue;
    if (v % 16 != bound_egress || v / 16 != bound_class[i]) begin
      fail($sformatf("bound case: ingress %0d granted VOQ %0d outside its traffic", i, v));
      continue;
    end
    wait_slots = abs_slot - run_start[i];
    if (wait_slots > worst_raw[i]) worst_raw[i] = wait_slots;
    if (run_clean[i] && wait_slots > worst_clean[i]) worst_clean[i] = wait_slots;
    run_start[i] = abs_slot;
    run_clean[i] = 1'b1;
    bound_grants[i]++;
  end
endtask

// A credit or pair-send shortage of any sender puts every open run outside
// the bound, because that sender then passes a table with room
task automatic bound_credit_check();
  automatic bit any_credit = 1'b0;
  automatic bit any_limit = 1'b0;
  for (int i = 0; i < np; i++) begin
    automatic bit prot = bound_class[i] == 0;
    automatic int need = (prot && planes == 2) ? 2 : 1;
    if (!bound_sender[i]) continue;
    any_credit |= ref_rsv_credits(i, bound_egress, int'(prot)) < need;
    any_limit |= prot && planes == 2 && ref_rsv_pair_sends(i) > BOUND_PAIR_LIMIT;
  end
  if (any_credit) credit_cycles++;
  if (any_limit) limit_cycles++;
  if (any_credit || any_limit) begin
    for (int i = 0; i < np; i++) run_clean[i] = 1'b0;
  end
endtask

// Every return, twin returns included, comes back from the egress line at line
// rate instead of after the random delay
task automatic bound_retime();
  for (int i = 0; i < np; i++) begin
    for (int k = 0; k < tw_q[i].size(); k++) begin
      if (tw_q[i][k].due >= BOUND_MARK) begin
        automatic return_t ret;
        automatic int      e = tw_q[i][k].src;
        ret.due  = BOUND_MARK;
        ret.src  = i;
        ret.prot = 1'b1;
        ret_q[e].push_back(ret);
        tw_q[i].delete(k);
        k--;
      end
    end
  end
  for (int e = 0; e < np; e++) begin
    foreach (ret_q[e][k]) begin
      automatic int arrival = cycle + BOUND_TRANSIT;
      automatic int src = ret_q[e][k].src;
      if (ret_q[e][k].due < BOUND_MARK) continue;
      if (ret_q[e][k].prot && planes == 2) copy_second[src] = !copy_second[src];
      if (ret_q[e][k].prot && planes == 2 && !copy_second[src]) begin
        ret_q[e][k].due = arrival;
      end else begin
        wire_free       = (wire_free > arrival ? wire_free : arrival) + `ATQ_SLOT_CYCLES;
        ret_q[e][k].due = wire_free;
      end
    end
  end
endtask

// Every sender keeps a backlog of packets at the egress
task automatic bound_refill();
  for (int i = 0; i < np; i++) begin
    automatic int v = bound_class[i] * 16 + bound_egress;
    if (!bound_sender[i]) continue;
    if (bound_feed_on && voq_cells[i][v] < BOUND_BACKLOG) begin
      add_packet(i, v, 1 + draw(bound_class[i] == 0 ? 3 : 6));
    end
  end
endtask

task automatic bound_cycle();
  @(posedge clk);
  if (bound_feed_on) bound_sample();
  cycle_step();
  bound_retime();
  if (bound_feed_on) bound_credit_check();
  bound_refill();
endtask

// --------------------------------------------------------------------------
// One case
// --------------------------------------------------------------------------
function automatic string case_name(int set, int other, int plane_count, int ring_step);
  automatic string senders;
  case (set)
    BOUND_ALL: senders = "every ingress class 0";
    BOUND_ODD: senders = $sformatf("odd ingresses class 0, ingress %0d class 1", other);
    default:   senders = $sformatf("even ingresses class 0, ingress %0d class 1", other);
  endcase
  return $sformatf(
      "%0s, %0s, tau %0d", senders, plane_count == 2 ? "2 planes" : "1 plane", ring_step
  );
endfunction

task automatic run_bound_case(int set, int plane_count, int ring_step, bit weighted);
  automatic int    other = -1;
  automatic int    drain = 0;
  automatic int    worst = 0;
  automatic int    worst_port = 0;
  automatic int    raw = 0;
  automatic int    limit = 0;
  automatic int    fewest = 1 << 30;
  automatic int    most = 0;
  automatic int    start_slot;
  automatic string name;

  kind         = EP_BOUND;
  tau          = ring_step;
  bound_egress = draw(N_PORTS);
  if (set == BOUND_ODD) other = 2 * draw(N_PORTS / 2);
  if (set == BOUND_EVEN) other = 2 * draw(N_PORTS / 2) + 1;
  for (int i = 0; i < np; i++) begin
    bound_sender[i] = set == BOUND_ALL || i == other || (i % 2 == 1) == (set == BOUND_ODD);
    bound_class[i]  = (i == other) ? 1 : 0;
    copy_second[i]  = 1'b0;
  end
  hot_egress  = bound_egress;
  return_min  = BOUND_MARK;
  return_span = 1;
  wire_free   = 0;
  reset_episode(int'(`ATQ_RST_DEPTH), int'(`ATQ_RST_CLASS_WT));
  name = case_name(set, other, plane_count, ring_step);
  if (weighted) name = {name, ", weights 1 to 4"};
  $display("N=%0d episode %0d bound case: %0s, egress %0d", N_PORTS, episode, name, bound_egress);

  // Planes, then one whole ring turn so that every table has the cap
  @(posedge clk);
  cycle_step();
  if (quota_full !== '1) fail($sformatf("quota_full 0x%0h after reset", quota_full));
  if (weighted) begin
    for (int i = 0; i < np; i++) begin
      automatic int w = 1 + draw(4);
      weight_vec[(bound_egress*N_PORTS+i)*4+:4] = 4'(w);
      ref_rsv_set_weight(bound_egress, i, w);
    end
    cfg_in_weight <= weight_vec;
  end
  if (plane_count == 1) begin
    planes_in_service <= 2'b01;
    planes = 1;
    ref_rsv_set_planes(1);
  end
  while (abs_slot < N_PORTS + 1 || phase != 4) bound_cycle();
  cfg_sched_en <= 1'b1;
  ref_rsv_set_sched_en(1);

  // Overload from the first slot with the scheduler on
  start_slot    = abs_slot + 1;
  credit_cycles = 0;
  limit_cycles  = 0;
  for (int i = 0; i < np; i++) begin
    run_start[i]    = start_slot;
    run_clean[i]    = 1'b1;
    worst_clean[i]  = 0;
    worst_raw[i]    = 0;
    bound_grants[i] = 0;
    bound_limit[i]  = bound_sender[i] ? bound_of(i) : 0;
  end
  bound_feed_on = 1'b1;
  while (!failed_episode && abs_slot < start_slot + BOUND_SLOTS) bound_cycle();

  // Runs still open at the end of the window count as waits
  bound_feed_on = 1'b0;
  for (int i = 0; i < np; i++) begin
    automatic int open_run = abs_slot - run_start[i];
    if (!bound_sender[i]) continue;
    if (open_run > worst_raw[i]) worst_raw[i] = open_run;
    if (run_clean[i] && open_run > worst_clean[i]) worst_clean[i] = open_run;
  end

  // Drain with every return
  while (!failed_episode && !idle() && drain < BOUND_DRAIN) begin
    bound_cycle();
    drain++;
  end
  repeat (10) bound_cycle();
  if (!failed_episode && !idle()) fail("bound case did not drain");
  if (!failed_episode && quota_full !== '1) begin
    fail($sformatf("quota_full 0x%0h after every credit returned", quota_full));
  end

  // Verdict against the bound of every sender
  for (int i = 0; i < np; i++) begin
    if (!bound_sender[i]) continue;
    if (worst_clean[i] > bound_limit[i]) begin
      fail($sformatf(
           "bound case: ingress %0d class %0d waited %0d slots for a grant, bound %0d",
           i,
           bound_class[i],
           worst_clean[i],
           bound_limit[i]
           ));
    end
    if (bound_grants[i] == 0) fail($sformatf("bound case: ingress %0d never granted", i));
    if (worst_clean[i] > worst) begin
      worst      = worst_clean[i];
      worst_port = i;
    end
    if (worst_raw[i] > raw) raw = worst_raw[i];
    if (bound_limit[i] > limit) limit = bound_limit[i];
    if (bound_grants[i] < fewest) fewest = bound_grants[i];
    if (bound_grants[i] > most) most = bound_grants[i];
  end
  $display(
      "N=%0d bound case %0s: worst wait %0d slots (ingress %0d class %0d, bound %0d), largest bound %0d, worst %0d with the runs that had a sender short, %0d to %0d grants per sender in %0d slots, cycles with a sender short of credit %0d, at the pair-send limit %0d",
      N_PORTS, name, worst, worst_port, bound_class[worst_port], bound_limit[worst_port], limit,
      raw, fewest, most, BOUND_SLOTS, credit_cycles, limit_cycles);
  if (other >= 0) begin
    $display("N=%0d bound case: class 1 ingress %0d worst wait %0d slots, bound %0d, %0d grants",
             N_PORTS, other, worst_clean[other], bound_limit[other], bound_grants[other]);
  end
  summary_name[summary_count]  = name;
  summary_worst[summary_count] = worst;
  summary_raw[summary_count]   = raw;
  summary_bound[summary_count] = limit;
  summary_count++;
  episode++;
endtask

// --------------------------------------------------------------------------
// Every case on two planes and on one, at the reset ring step and at N/2,
// where only two ingresses are ever first reservers, then with weights
// --------------------------------------------------------------------------
task automatic run_bound_cases();
  automatic int sets[6] = '{BOUND_ALL, BOUND_ODD, BOUND_EVEN, BOUND_ALL, BOUND_ODD, BOUND_ALL};
  summary_count = 0;
  foreach (sets[s]) begin
    for (int plane_count = 2; plane_count >= 1; plane_count--) begin
      run_bound_case(sets[s], plane_count, (s == 3 || s == 4) ? N_PORTS / 2 : int'(`ATQ_RST_TAU),
                     s == 5);
    end
  end
  for (int k = 0; k < summary_count; k++) begin
    $display(
        "N=%0d bound summary: %0s, worst wait %0d of bound %0d slots, %0d with the runs that had a sender short",
        N_PORTS, summary_name[k], summary_worst[k], summary_bound[k], summary_raw[k]);
  end
endtask
