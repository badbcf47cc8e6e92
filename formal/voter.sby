[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 7

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang qtm_pkg.sv qtm_pio_op_if.sv qtm_tx_req_if.sv qtm_local_if.sv qtm_inb_op_if.sv qtm_rdrsp_if.sv qtm_member_if.sv qtm_voteout_if.sv qtm_evt_if.sv qtm_check_if.sv qtm_fifo.sv qtm_reg_slice.sv qtm_tworail_cell.sv qtm_tworail_tree.sv qtm_pio_voter_pkg.sv qtm_pio_vote_compare.sv qtm_pio_vote_deadline.sv qtm_pio_vote_classify.sv qtm_pio_vote_decide.sv qtm_pio_vote_core.sv qtm_pio_vote_request.sv qtm_pio_exec.sv qtm_pio_cfg_check.sv qtm_pio_voter.sv voter_checker.sv voter_harness.sv --top qtm_pio_voter_harness
hierarchy -top qtm_pio_voter_harness
prep -top qtm_pio_voter_harness

[files]
../rtl/pkg/qtm_pkg.sv
../rtl/pkg/qtm_pio_op_if.sv
../rtl/pkg/qtm_tx_req_if.sv
../rtl/pkg/qtm_local_if.sv
../rtl/pkg/qtm_inb_op_if.sv
../rtl/pkg/qtm_rdrsp_if.sv
../rtl/pkg/qtm_member_if.sv
../rtl/pkg/qtm_voteout_if.sv
../rtl/pkg/qtm_evt_if.sv
../rtl/pkg/qtm_check_if.sv
../rtl/common/qtm_fifo.sv
../rtl/common/qtm_reg_slice.sv
../rtl/common/qtm_tworail_cell.sv
../rtl/common/qtm_tworail_tree.sv
../rtl/pio_voter/qtm_pio_voter_pkg.sv
../rtl/pio_voter/qtm_pio_vote_compare.sv
../rtl/pio_voter/qtm_pio_vote_deadline.sv
../rtl/pio_voter/qtm_pio_vote_classify.sv
../rtl/pio_voter/qtm_pio_vote_decide.sv
../rtl/pio_voter/qtm_pio_vote_core.sv
../rtl/pio_voter/qtm_pio_vote_request.sv
../rtl/pio_voter/qtm_pio_exec.sv
../rtl/pio_voter/qtm_pio_cfg_check.sv
../rtl/pio_voter/qtm_pio_voter.sv
voter_checker.sv
voter_harness.sv
