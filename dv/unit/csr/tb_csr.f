-f rtl/pkg/pkg.f
-f rtl/csr/csr.f
rtl/common/qtm_known_checker.sv
-f rtl/csr/csr_sva.f
dv/unit/csr/tb_csr.sv
