rtl/csr/qtm_csr_checker.sv
rtl/csr/qtm_csr_bind.sv
