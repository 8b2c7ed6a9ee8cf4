rtl/rsq/atq_rsq_free.v
rtl/rsq/atq_rsq_buf.v
rtl/rsq/atq_rsq_arrive.v
rtl/rsq/atq_rsq.v
