rtl/fabric/atq_se_queue.v
rtl/fabric/atq_se_arb.v
rtl/fabric/atq_se.v
rtl/fabric/atq_plane.v
