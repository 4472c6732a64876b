rtl/csr/el_csr_cnt.v
rtl/csr/el_csr_dma.v
rtl/csr/el_csr.v
