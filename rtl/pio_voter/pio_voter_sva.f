rtl/pio_voter/qtm_pio_voter_checker.sv
rtl/pio_voter/qtm_pio_voter_bind.sv
rtl/pio_voter/qtm_pio_join_checker.sv
rtl/pio_voter/qtm_pio_join_bind.sv
rtl/pio_voter/qtm_pio_majority_checker.sv
rtl/pio_voter/qtm_pio_majority_bind.sv
rtl/pio_voter/qtm_pio_voter_known_bind.sv
rtl/pio_voter/qtm_pio_voter_input_checker.sv
rtl/pio_voter/qtm_pio_voter_input_bind.sv
