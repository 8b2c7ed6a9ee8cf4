rtl/csr/atq_csr_port.v
rtl/csr/atq_csr_cnt.v
rtl/csr/atq_csr.v
rtl/csr/atq_flush.v
