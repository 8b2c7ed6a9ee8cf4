rtl/common/atq_secded_enc.v
rtl/common/atq_secded_dec.v
rtl/common/atq_crc32_step.v
rtl/common/atq_fifo.v
rtl/common/atq_rst_sync.v
rtl/common/atq_slot.v
rtl/common/atq_rr_arb.v
rtl/common/atq_ram_sp.v
rtl/common/atq_ram_2p.v
