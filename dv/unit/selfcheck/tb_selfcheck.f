-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/selfcheck/selfcheck.f
rtl/common/qtm_known_checker.sv
-f rtl/selfcheck/selfcheck_sva.f
dv/unit/selfcheck/tb_selfcheck.sv
