-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/csr/qtm_reg_pkg.sv
-f rtl/pio_voter/pio_voter.f
rtl/common/qtm_known_checker.sv
-f rtl/pio_voter/pio_voter_sva.f
rtl/common/qtm_code_check_checker.sv
rtl/common/qtm_code_check_bind.sv
rtl/common/qtm_copy_check_checker.sv
rtl/common/qtm_copy_check_bind.sv
-f rtl/selfcheck/selfcheck.f
-f rtl/selfcheck/selfcheck_sva.f
dv/unit/pio_voter/tb_pio_voter.sv
