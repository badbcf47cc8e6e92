-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/csr/qtm_reg_pkg.sv
-f rtl/pio_voter/pio_voter.f
-f rtl/selfcheck/selfcheck.f
faultsim/qtm_voter_fs_lines.sv
faultsim/qtm_voter_fs.sv
