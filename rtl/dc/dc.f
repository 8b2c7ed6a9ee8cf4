rtl/dc/atq_dc_hdr.v
rtl/dc/atq_dc_twin.v
rtl/dc/atq_dc.v
