rtl/access_table/qtm_access_table_checker.sv
rtl/access_table/qtm_access_table_bind.sv
rtl/access_table/qtm_access_table_known_bind.sv
