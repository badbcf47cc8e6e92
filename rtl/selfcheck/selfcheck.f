rtl/selfcheck/qtm_selfcheck.sv
