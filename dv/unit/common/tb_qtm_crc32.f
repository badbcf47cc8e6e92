-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/common_sva.f
dv/unit/common/tb_qtm_crc32.sv
