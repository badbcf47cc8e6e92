rtl/read_cmp/qtm_read_cmp_checker.sv
rtl/read_cmp/qtm_read_cmp_bind.sv
rtl/read_cmp/qtm_read_cmp_known_bind.sv
