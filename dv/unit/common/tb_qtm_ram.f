-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/macro_models.f
dv/unit/common/tb_qtm_ram_1p_env.sv
dv/unit/common/tb_qtm_ram_1r1w_env.sv
dv/unit/common/tb_qtm_ram.sv
