-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/selfcheck/selfcheck.f
-f rtl/selfcheck/selfcheck_sva.f
dv/unit/selfcheck/tb_selfcheck.sv
