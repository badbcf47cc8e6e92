rtl/top/qtm_top.sv
