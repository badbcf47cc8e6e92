-f rtl/pkg/pkg.f
rtl/common/qtm_tworail_cell.sv
rtl/common/qtm_tworail_tree.sv
rtl/common/qtm_code_check.sv
rtl/common/qtm_copy_check.sv
-f rtl/csr/csr.f
rtl/common/qtm_known_checker.sv
rtl/common/qtm_code_check_checker.sv
rtl/common/qtm_code_check_bind.sv
rtl/common/qtm_copy_check_checker.sv
rtl/common/qtm_copy_check_bind.sv
-f rtl/csr/csr_sva.f
dv/unit/csr/tb_csr.sv
