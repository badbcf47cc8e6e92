-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/membership/membership.f
-f rtl/membership/membership_sva.f
dv/unit/membership/tb_membership.sv
