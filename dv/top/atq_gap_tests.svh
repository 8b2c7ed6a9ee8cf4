// ============================================================================
// atq_gap_tests.svh : gap timer test sequences
// ============================================================================

// --------------------------------------------------------------------------
// armed_pause and blind_pause: an armed flow paused by its egress
// --------------------------------------------------------------------------
// Flow (i, e, 1) has an OTHER quota of SEQ_WINDOW and is armed with no
// known loss left. In armed_pause its cell 0 fails with its identity and
// cell SEQ_WINDOW moves the window past it at once, so the lost count
// stays at one and the known-loss count returns to zero. In blind_pause a
// cell of another ingress fails with neither CRC nor sideband, which arms
// the flow and names none, and the flow then sends as many cells without
// loss. Once the gap age has passed with nothing held, the sink of e is
// held low while the flow sends SEQ_WINDOW - 1 one-cell packets, a
// three-cell packet and a one-cell packet. The credits run out after the
// first cell of the three-cell packet, which stays open in reassembly
// while the gap timer expires with nothing held. No cell at or above the
// expected number was lost, so no gap may be sent alone, RASM_DISC of e
// must not move during the stall, and every packet must arrive in order
// once the sink takes beats again. The model follows every outlet cell of
// the flow.
localparam int PAUSE_SRC = 3;
localparam int PAUSE_DEST = 6;
localparam int PAUSE_BLIND_SRC = 1;
localparam int PAUSE_GAP_AGE = 256;
localparam int PAUSE_LONG_AGE = 65535;
localparam int PAUSE_STALL = (N == 16) ? 3408 : 3344;

task automatic pause_setup(int i, int e);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd255);
  raise_quotas(16'(1 << i), e, 1024 / N);
  set_voq_thresh(i, 2047);
  for (int c = 0; c < 4; c++) set_class_thresh(i, c, 2047);
  reg_write(`ATQ_REG_GAP_AGE, 32'(PAUSE_LONG_AGE));
  ref_rsq_track(i, e, 1);
  rsq_start();
endtask

task automatic pause_expect_failed(int e, longint count, string tag);
  longint failed;
  read_count(e, `ATQ_EV_RSQ_FAILED, failed);
  if (failed != count)
    fail($sformatf("%s: RSQ_FAILED of egress %0d is %0d, expected %0d", tag, e, failed, count));
endtask

// The flow is armed, and no loss of known identity is left
task automatic pause_expect_armed(int e, string tag);
  if (ref_rsq_lost_open(e) != 1 || ref_rsq_known(e) != 0)
    fail($sformatf(
         "%s: the model gives a lost count of %0d and a known-loss count of %0d, expected 1 and 0",
         tag,
         ref_rsq_lost_open(
             e
         ),
         ref_rsq_known(
             e
         )
         ));
endtask

// Gap age with nothing held, then the stall
task automatic pause_stall(int i, int e, string tag);
  int     window = 1024 / N;
  longint first;
  longint disc_before;
  longint disc_stall;
  longint model_before;
  longint start;

  reg_write(`ATQ_REG_GAP_AGE, 32'(PAUSE_GAP_AGE));
  cycles(5 * PAUSE_GAP_AGE + 8 * N + 200);

  read_count(e, `ATQ_EV_RASM_DISC, disc_before);
  model_before = ref_rsq_discarded(e);
  first        = ref_rsq_expected(i, e, 1);
  sink[e].hold = 1'b1;
  for (int k = 0; k < window - 1; k++) send(i, e, 1, 64, 0);
  send(i, e, 1, 192, 0);
  send(i, e, 1, 64, 0);
  start = cycle;

  // RASM_DISC is read just before the sink takes beats again
  cycles(PAUSE_STALL - 40);
  read_count(e, `ATQ_EV_RASM_DISC, disc_stall);
  if (ref_rsq_expected(i, e, 1) != first + window)
    fail($sformatf(
         "%s: the model released cells %0d to %0d in the stall, and the credits of the pair allow up to %0d, the first cell of the three-cell packet",
         tag,
         first,
         ref_rsq_expected(
             i, e, 1
         ) - 1,
         first + window - 1
         ));
  while (cycle - start < PAUSE_STALL) cycles(1);
  sink[e].hold = 1'b0;
  $display("%s: RASM_DISC of egress %0d %0d before the stall and %0d at its end, model %0d and %0d",
           tag, e, disc_before, disc_stall, model_before, ref_rsq_discarded(e));
  if (disc_stall != disc_before)
    fail($sformatf(
         "%s: RASM_DISC of egress %0d rose from %0d to %0d while its sink was held",
         tag,
         e,
         disc_before,
         disc_stall
         ));
  if (ref_rsq_discarded(e) != model_before)
    fail(
        $sformatf(
        "%s: the model discarded %0d packets in the stall", tag, ref_rsq_discarded(e) - model_before
        ));
  wait_flow_empty(i, e, 1, 20000, tag);
endtask

// Counters of e against the model. The failed cell of unknown identity is
// not a cell of the tracked flow.
task automatic pause_finish(int e, int unknown, string tag);
  longint failed;
  drain();
  rsq_stop();
  rsq_expect_counters(e);
  failed = ref_rsq_failed(e) + unknown;
  ref_counter_allow(e, `ATQ_EV_RSQ_FAILED, failed, failed);
  ref_counter_allow(e, `ATQ_EV_RSQ_GAP, ref_rsq_gap_releases(e), ref_rsq_gap_releases(e));
  ref_counter_allow(e, `ATQ_EV_RASM_DISC, ref_rsq_discarded(e), ref_rsq_discarded(e));
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P0, unknown ? 0 : 1, 1);
  ref_counter_allow(e, `ATQ_EV_OUT_ERR_P1, 0, unknown);
  check_counters();
  rsq_report(tag, e);
  $display("%s: releases with a gap %0d, gaps sent alone %0d, RASM_DISC %0d, from the model", tag,
           ref_rsq_gap_releases(e), ref_rsq_alone(e), ref_rsq_discarded(e));
  if (ref_rsq_alone(e) != 0)
    fail($sformatf("%s: the model sent %0d gaps alone", tag, ref_rsq_alone(e)));

  reg_write(`ATQ_REG_GAP_AGE, 32'd256);
  reg_write(`ATQ_REG_PMON_THRESH, 32'd4);
endtask

task automatic test_armed_pause();
  int i = PAUSE_SRC;
  int e = PAUSE_DEST;
  int window = 1024 / N;
  bit seen;

  pause_setup(i, e);

  // Cell 0 fails on plane 0 with its identity
  rsq_inj_src   = i;
  rsq_inj_plane = 0;
  rsq_inj_left  = 1;
  reg_write(`ATQ_REG_INJ_CTRL, (32'h1 << 16) | 32'(i << 4) | 32'h1);
  send(i, e, 1, 64, 0);
  poll_bits(`ATQ_REG_INJ_CTRL, 32'h1, 32'h0, 5000, "armed_pause injection", seen);
  if (!seen) return;
  cycles(300);
  pause_expect_failed(e, 1, "armed_pause");
  if (rsq_inj_left != 0) fail("armed_pause: the corrupted cell never left plane 0");

  // Cell SEQ_WINDOW moves the window past it
  for (int k = 0; k < window + 8; k++) send(i, e, 1, 64, 0);
  wait_sources_idle_port(i, 20000);
  wait_flow_empty(i, e, 1, 20000, "armed_pause");
  if (ref_rsq_forced(e) != 1)
    fail($sformatf("armed_pause: %0d window moves, the stimulus needs one", ref_rsq_forced(e)));
  pause_expect_armed(e, "armed_pause");

  pause_stall(i, e, "armed_pause");
  pause_finish(e, 0, "armed_pause");
  restore_quotas(16'(1 << i), e);
endtask

task automatic test_blind_pause();
  int            i = PAUSE_SRC;
  int            e = PAUSE_DEST;
  int            j = PAUSE_BLIND_SRC;
  int            window = 1024 / N;
  logic   [31:0] data;
  longint        start;
  longint        out_err;
  longint        count;

  pause_setup(i, e);

  // A cell of ingress j fails with neither CRC nor sideband
  ref_allow_flow_loss(j, e, 1, 1);
  rsq_watch_dest     = e;
  rsq_watch_seq[j]   = 0;
  rsq_watch_cycle[j] = -1;
  arm_flip(j, e, 1'b0, 22'h000003, 128'h100);
  send(j, e, 1, 64, 0);
  wait_flip(1, 20000, "blind_pause");
  start = cycle;
  while (rsq_watch_cycle[j] < 0 && cycle - start < 5000) cycles(1);
  rsq_watch_dest = -1;
  if (rsq_watch_cycle[j] < 0) fail("blind_pause: the cell of no identity never left its plane");
  else ref_rsq_unknown(rsq_watch_cycle[j]);
  cycles(300);
  pause_expect_failed(e, 1, "blind_pause");
  reg_read(`ATQ_REG_UNID_STAT, data);
  if (data != 32'(1 << e)) fail($sformatf("blind_pause: UNID_STAT %h, expected %h", data, 1 << e));
  reg_read(`ATQ_REG_SB_UNC, data);
  if (data != 32'd1) fail($sformatf("blind_pause: SB_UNC %0d after one double flip", data));
  pause_expect_armed(e, "blind_pause");

  // As many cells as armed_pause sends, with no loss and no move
  for (int k = 0; k < window + 9; k++) send(i, e, 1, 64, 0);
  wait_sources_idle_port(i, 20000);
  wait_flow_empty(i, e, 1, 20000, "blind_pause");
  if (ref_rsq_forced(e) != 0 || ref_rsq_gap_releases(e) != 0)
    fail($sformatf(
         "blind_pause: %0d window moves and %0d releases with a gap before the stall",
         ref_rsq_forced(
             e
         ),
         ref_rsq_gap_releases(
             e
         )
         ));

  pause_stall(i, e, "blind_pause");
  out_err = 0;
  read_count(e, `ATQ_EV_OUT_ERR_P0, count);
  out_err += count;
  read_count(e, `ATQ_EV_OUT_ERR_P1, count);
  out_err += count;
  if (out_err != 1)
    fail($sformatf("blind_pause: OUT_ERR of egress %0d is %0d, expected 1", e, out_err));
  pause_finish(e, 1, "blind_pause");
  reg_write(`ATQ_REG_UNID_STAT, 32'hFFFF);
  reg_write(`ATQ_REG_IRQ_STATUS, 32'hFFFFFFFF);
  restore_quotas(16'(1 << i), e);
endtask
