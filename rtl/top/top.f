rtl/top/atq_top.v
