-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common/tb_qtm_secded.sv
