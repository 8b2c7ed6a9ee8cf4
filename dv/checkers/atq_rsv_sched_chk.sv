// ============================================================================
// atq_rsv_sched_chk.sv : send schedule ring invariants
// ============================================================================
`include "atq_defs.vh"

module atq_rsv_sched_chk #(
    parameter int N_PORTS = 16
) (
    input logic                   clk,
    input logic                   rst,
    input logic [`ATQ_SLOT_W-1:0] slot_count,
    input logic [`ATQ_SLOT_W-1:0] target_slot,
    input logic [            1:0] target_fill,
    input logic                   write_valid,
    input logic [`ATQ_SLOT_W-1:0] read_slot_reg,
    input logic                   offer_now,
    input logic                   offer_two_now,
    input logic [ `ATQ_VOQ_W-1:0] read_voq_a,
    input logic [ `ATQ_VOQ_W-1:0] read_voq_b,
    input logic                   sched_valid,
    input logic                   sched_two,
    input logic [ `ATQ_VOQ_W-1:0] sched_voq_a,
    input logic [ `ATQ_VOQ_W-1:0] sched_voq_b
);

  logic [`ATQ_SLOT_W-1:0] read_lag;
  logic [`ATQ_SLOT_W-1:0] target_ahead;
  assign read_lag     = slot_count - read_slot_reg;
  assign target_ahead = target_slot - slot_count;

  // The lap tag tells two laps apart, so no entry may be written while the
  // read pointer is N slots or more behind.
  a_read_lag :
  assert property (@(posedge clk) disable iff (rst)
      write_valid |-> read_lag[`ATQ_SLOT_W-1] || (int'(read_lag) < N_PORTS))
  else
    $error(
        "grant written with the send schedule read pointer at slot %0d, %0d slots behind",
        read_slot_reg,
        read_lag
    );

  a_write_ahead :
  assert property (@(posedge clk) disable iff (rst)
      write_valid |-> (target_ahead >= 1) && (int'(target_ahead) <= N_PORTS))
  else $error("grant into slot %0d in slot %0d", target_slot, slot_count);

  a_write_room :
  assert property (@(posedge clk) disable iff (rst) write_valid |-> target_fill != 2'd2)
  else $error("grant into a full send schedule entry for slot %0d", target_slot);

  // The registered offer is looked up a cycle ahead, so it must equal the
  // entry under the read pointer
  logic offer_bad;
  assign offer_bad = (sched_valid != offer_now) || (sched_two != offer_two_now) ||
      (offer_now && (sched_voq_a != read_voq_a)) || (offer_two_now && (sched_voq_b != read_voq_b));

  a_offer_lookahead :
  assert property (@(posedge clk) disable iff (rst) !offer_bad)
  else
    $error(
        "registered offer valid %0b two %0b differs from the entry of slot %0d",
        sched_valid,
        sched_two,
        read_slot_reg
    );

endmodule

bind atq_rsv_sched atq_rsv_sched_chk #(
    .N_PORTS(N_PORTS)
) u_atq_rsv_sched_chk (
    .clk          (clk),
    .rst          (rst),
    .slot_count   (slot_count),
    .target_slot  (target_slot),
    .target_fill  (target_fill),
    .write_valid  (write_valid),
    .read_slot_reg(read_slot_reg),
    .offer_now    (offer_now),
    .offer_two_now(offer_two_now),
    .read_voq_a   (voq_a_reg[read_index*`ATQ_VOQ_W+:`ATQ_VOQ_W]),
    .read_voq_b   (voq_b_reg[read_index*`ATQ_VOQ_W+:`ATQ_VOQ_W]),
    .sched_valid  (sched_valid),
    .sched_two    (sched_two),
    .sched_voq_a  (sched_voq_a),
    .sched_voq_b  (sched_voq_b)
);
