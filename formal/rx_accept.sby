[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang qtm_pkg.sv qtm_rx_hdr_if.sv qtm_acc_lookup_if.sv qtm_ack_req_if.sv qtm_inb_op_if.sv qtm_rdrsp_if.sv qtm_slot_if.sv qtm_rd_credit_if.sv qtm_rd_open_if.sv qtm_evt_if.sv qtm_check_if.sv qtm_ram_1r1w.sv qtm_ram_1r1w_tile.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv qtm_rx_accept.sv rx_accept_checker.sv rx_accept_harness.sv --top qtm_rx_accept_harness
hierarchy -top qtm_rx_accept_harness
proc
chformal -lower
# Start from the state that reset and the 128-cycle table sweep leave
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 132 -zinit -w qtm_rx_accept_harness
prep -top qtm_rx_accept_harness

[files]
../rtl/pkg/qtm_pkg.sv
../rtl/pkg/qtm_rx_hdr_if.sv
../rtl/access_table/qtm_acc_lookup_if.sv
../rtl/pkg/qtm_ack_req_if.sv
../rtl/pkg/qtm_inb_op_if.sv
../rtl/pkg/qtm_rdrsp_if.sv
../rtl/pkg/qtm_slot_if.sv
../rtl/pkg/qtm_rd_credit_if.sv
../rtl/pkg/qtm_rd_open_if.sv
../rtl/pkg/qtm_evt_if.sv
../rtl/pkg/qtm_check_if.sv
../rtl/common/qtm_ram_1r1w.sv
../rtl/common/qtm_ram_1r1w_tile.sv
../rtl/common/macros/fakeregfile_128x64.sv
../rtl/common/macros/fakeregfile_64x64.sv
../rtl/common/macros/fakeregfile_32x46.sv
../rtl/rx_accept/qtm_rx_accept.sv
rx_accept_checker.sv
rx_accept_harness.sv
