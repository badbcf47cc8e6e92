[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 9

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang qtm_pkg.sv qtm_inb_op_if.sv qtm_buf_if.sv qtm_slot_if.sv qtm_memw_if.sv qtm_rdval_if.sv qtm_fetch_if.sv qtm_ring_if.sv qtm_member_if.sv qtm_voteout_if.sv qtm_evt_if.sv qtm_check_if.sv qtm_fifo.sv qtm_reg_slice.sv qtm_rr_arb.sv qtm_repl_pkg.sv qtm_repl_writer.sv qtm_replicator.sv replicator_harness.sv --top qtm_replicator_harness
hierarchy -top qtm_replicator_harness
prep -top qtm_replicator_harness

[files]
../rtl/pkg/qtm_pkg.sv
../rtl/pkg/qtm_inb_op_if.sv
../rtl/pkg/qtm_buf_if.sv
../rtl/pkg/qtm_slot_if.sv
../rtl/pkg/qtm_memw_if.sv
../rtl/pkg/qtm_rdval_if.sv
../rtl/pkg/qtm_fetch_if.sv
../rtl/pkg/qtm_ring_if.sv
../rtl/pkg/qtm_member_if.sv
../rtl/pkg/qtm_voteout_if.sv
../rtl/pkg/qtm_evt_if.sv
../rtl/pkg/qtm_check_if.sv
../rtl/common/qtm_fifo.sv
../rtl/common/qtm_reg_slice.sv
../rtl/common/qtm_rr_arb.sv
../rtl/replicator/qtm_repl_pkg.sv
../rtl/replicator/qtm_repl_writer.sv
../rtl/replicator/qtm_replicator.sv
replicator_harness.sv
