rtl/membership/qtm_membership_checker.sv
rtl/membership/qtm_membership_bind.sv
