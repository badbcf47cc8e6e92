-f rtl/pkg/pkg.f
-f rtl/common/macro_models.f
-f rtl/common/common.f
-f rtl/buf/buf.f
-f rtl/read_cmp/read_cmp.f
-f rtl/common/common_sva.f
-f rtl/buf/buf_sva.f
-f rtl/read_cmp/read_cmp_sva.f
dv/unit/read_cmp/tb_read_cmp.sv
