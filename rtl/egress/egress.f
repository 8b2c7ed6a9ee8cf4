rtl/egress/atq_rasm_ctx.v
rtl/egress/atq_rasm_walk.v
rtl/egress/atq_rasm_read.v
rtl/egress/atq_rasm.v
rtl/egress/atq_egs_drr.v
rtl/egress/atq_egs_bucket.v
rtl/egress/atq_egs.v
