+incdir+rtl/include
rtl/csr/hb_csr_regs.v
rtl/csr/hb_csr_seq.v
rtl/csr/hb_csr.v
