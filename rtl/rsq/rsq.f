rtl/rsq/atq_rsq_free.v
rtl/rsq/atq_rsq_buf.v
rtl/rsq/atq_rsq_arrive.v
rtl/rsq/atq_rsq_first.v
rtl/rsq/atq_rsq_flow.v
rtl/rsq/atq_rsq_pick.v
rtl/rsq/atq_rsq_out.v
rtl/rsq/atq_rsq.v
