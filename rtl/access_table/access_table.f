rtl/access_table/qtm_acc_lookup_if.sv
rtl/access_table/qtm_access_table.sv
