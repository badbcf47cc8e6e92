[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang qtm_pkg.sv qtm_pio_voter_pkg.sv qtm_pio_vote_decide.sv decide_harness.sv --top qtm_pio_vote_decide_harness
hierarchy -top qtm_pio_vote_decide_harness
prep -top qtm_pio_vote_decide_harness

[files]
../rtl/pkg/qtm_pkg.sv
../rtl/pio_voter/qtm_pio_voter_pkg.sv
../rtl/pio_voter/qtm_pio_vote_decide.sv
decide_harness.sv
