[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang qtm_pkg.sv qtm_tx_pkg.sv qtm_ack_rx_if.sv qtm_tx_fifo.sv qtm_tx_ack.sv qtm_tx_alloc.sv qtm_tx_retire.sv qtm_tx_entries.sv qtm_tx_action.sv tx_ack_once_harness.sv --top qtm_tx_ack_once_harness -Werror=unconnected-input-port
hierarchy -top qtm_tx_ack_once_harness
proc
flatten
prep -top qtm_tx_ack_once_harness

[files]
../rtl/pkg/qtm_pkg.sv
../rtl/fabric_tx/qtm_tx_pkg.sv
../rtl/pkg/qtm_ack_rx_if.sv
../rtl/fabric_tx/qtm_tx_fifo.sv
../rtl/fabric_tx/qtm_tx_ack.sv
../rtl/fabric_tx/qtm_tx_alloc.sv
../rtl/fabric_tx/qtm_tx_retire.sv
../rtl/fabric_tx/qtm_tx_entries.sv
../rtl/fabric_tx/qtm_tx_action.sv
tx_ack_once_harness.sv
