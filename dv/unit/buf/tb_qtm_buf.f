-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/common_sva.f
-f rtl/common/macro_models.f
-f rtl/buf/buf.f
-f rtl/buf/buf_sva.f
dv/unit/buf/tb_qtm_buf.sv
