-f rtl/pkg/pkg.f
-f rtl/csr/csr.f
-f rtl/csr/csr_sva.f
dv/unit/csr/tb_csr.sv
