rtl/selfcheck/qtm_selfcheck_checker.sv
rtl/selfcheck/qtm_selfcheck_bind.sv
rtl/selfcheck/qtm_selfcheck_known_bind.sv
