-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/csr/qtm_reg_pkg.sv
-f rtl/slice_port/slice_port.f
rtl/common/qtm_known_checker.sv
rtl/common/qtm_copy_check_checker.sv
rtl/common/qtm_copy_check_bind.sv
-f rtl/slice_port/slice_port_sva.f
dv/unit/slice_port/tb_qtm_slice_port.sv
