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
read_slang qtm_pkg.sv qtm_tx_pkg.sv qtm_tx_alloc.sv qtm_tx_entries.sv tx_entries_harness.sv --top qtm_tx_entries_harness
hierarchy -top qtm_tx_entries_harness
proc
flatten
prep -top qtm_tx_entries_harness

[files]
../rtl/pkg/qtm_pkg.sv
../rtl/fabric_tx/qtm_tx_pkg.sv
../rtl/fabric_tx/qtm_tx_alloc.sv
../rtl/fabric_tx/qtm_tx_entries.sv
tx_entries_harness.sv
