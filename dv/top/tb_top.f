-f rtl/common/macro_models.f
-f rtl/qtm.f
-f rtl/qtm_sva.f
+incdir+dv/env
+incdir+dv/top
dv/env/qtm_tb_if.sv
dv/env/qtm_env_pkg.sv
dv/top/tb_top.sv
dv/cover/qtm_cover.sv
dv/cover/qtm_cover_bind.sv
