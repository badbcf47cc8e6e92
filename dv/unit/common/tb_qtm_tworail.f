-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common/tb_qtm_tworail_env.sv
dv/unit/common/tb_qtm_tworail.sv
