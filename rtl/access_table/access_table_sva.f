rtl/access_table/qtm_access_table_checker.sv
rtl/access_table/qtm_access_table_bind.sv
