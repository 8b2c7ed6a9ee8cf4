rtl/rsv/atq_rsv_pick.v
rtl/rsv/atq_rsv_replica.v
rtl/rsv/atq_rsv_egress.v
rtl/rsv/atq_rsv_sched.v
rtl/rsv/atq_rsv.v
