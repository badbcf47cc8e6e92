rtl/pio_voter/qtm_pio_voter_pkg.sv
rtl/pio_voter/qtm_pio_vote_compare.sv
rtl/pio_voter/qtm_pio_vote_deadline.sv
rtl/pio_voter/qtm_pio_cfg_check.sv
rtl/pio_voter/qtm_pio_vote_classify.sv
rtl/pio_voter/qtm_pio_vote_decide.sv
rtl/pio_voter/qtm_pio_vote_core.sv
rtl/pio_voter/qtm_pio_vote_request.sv
rtl/pio_voter/qtm_pio_exec.sv
rtl/pio_voter/qtm_pio_join.sv
rtl/pio_voter/qtm_pio_voter.sv
