rtl/membership/qtm_member_update.sv
rtl/membership/qtm_membership.sv
