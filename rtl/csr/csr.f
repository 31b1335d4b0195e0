// csr
rtl/csr/hbv_csr_ring.sv
rtl/csr/hbv_csr_dst.sv
rtl/csr/hbv_csr.sv
