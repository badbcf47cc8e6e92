rtl/common/qtm_secded_pkg.sv
rtl/common/qtm_ram_1p_tile.sv
rtl/common/qtm_ram_1p.sv
rtl/common/qtm_ram_1r1w_tile.sv
rtl/common/qtm_ram_1r1w.sv
rtl/common/qtm_fifo.sv
rtl/common/qtm_rr_arb.sv
rtl/common/qtm_reg_slice.sv
rtl/common/qtm_secded_enc.sv
rtl/common/qtm_secded_dec.sv
rtl/common/qtm_crc32.sv
rtl/common/qtm_tworail_cell.sv
rtl/common/qtm_tworail_tree.sv
rtl/common/qtm_code_check.sv
rtl/common/qtm_copy_check.sv
