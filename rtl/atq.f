+incdir+rtl/include
-f rtl/common/common.f
-f rtl/ing/ing.f
-f rtl/rsv/rsv.f
-f rtl/dc/dc.f
-f rtl/pmon/pmon.f
-f rtl/fabric/fabric.f
-f rtl/twin/twin.f
-f rtl/rsq/rsq.f
-f rtl/egress/egress.f
-f rtl/csr/csr.f
-f rtl/top/top.f
