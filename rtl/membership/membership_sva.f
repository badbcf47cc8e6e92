rtl/membership/qtm_membership_checker.sv
rtl/membership/qtm_membership_bind.sv
rtl/membership/qtm_membership_known_bind.sv
