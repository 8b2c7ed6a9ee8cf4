rtl/ing/atq_ing_seg.v
rtl/ing/atq_ing_free.v
rtl/ing/atq_ing_voq.v
rtl/ing/atq_ing_kept.v
rtl/ing/atq_ing_buf.v
rtl/ing/atq_ing.v
