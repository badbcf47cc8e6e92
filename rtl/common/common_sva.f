rtl/common/qtm_fifo_checker.sv
rtl/common/qtm_fifo_bind.sv
rtl/common/qtm_rr_arb_checker.sv
rtl/common/qtm_rr_arb_bind.sv
rtl/common/qtm_reg_slice_checker.sv
rtl/common/qtm_reg_slice_bind.sv
rtl/common/qtm_crc32_checker.sv
rtl/common/qtm_crc32_bind.sv
rtl/common/qtm_fifo_proof_checker.sv
rtl/common/qtm_known_checker.sv
rtl/common/qtm_code_check_checker.sv
rtl/common/qtm_code_check_bind.sv
rtl/common/qtm_copy_check_checker.sv
rtl/common/qtm_copy_check_bind.sv
