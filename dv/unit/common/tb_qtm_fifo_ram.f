-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/common/macro_models.f
dv/unit/common/tb_qtm_fifo_ram.sv
