rtl/dc/atq_dc_crc.v
rtl/dc/atq_dc_hdr.v
rtl/dc/atq_dc_twin.v
rtl/dc/atq_dc_fetch.v
rtl/dc/atq_dc_link.v
rtl/dc/atq_dc.v
