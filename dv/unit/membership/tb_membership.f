-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/membership/membership.f
rtl/common/qtm_known_checker.sv
-f rtl/membership/membership_sva.f
dv/unit/membership/tb_membership.sv
