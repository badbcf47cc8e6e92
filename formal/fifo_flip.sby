[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang qtm_fifo.sv fifo_flip_harness.sv --top qtm_fifo_flip_harness -G Depth=4
depth3: read_slang qtm_fifo.sv fifo_flip_harness.sv --top qtm_fifo_flip_harness -G Depth=3
hierarchy -top qtm_fifo_flip_harness
proc
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.ready_q -port D -portbit 0 -ctrl flip_sel_i 4 1
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.write_ptr_parity_q -port D -portbit 0 -ctrl flip_sel_i 4 2
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.read_ptr_parity_q -port D -portbit 0 -ctrl flip_sel_i 4 3
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.count_parity_q -port D -portbit 0 -ctrl flip_sel_i 4 4
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.write_ptr_q -port D -portbit 0 -ctrl flip_sel_i 4 5
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.write_ptr_q -port D -portbit 1 -ctrl flip_sel_i 4 6
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.read_ptr_q -port D -portbit 0 -ctrl flip_sel_i 4 7
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.read_ptr_q -port D -portbit 1 -ctrl flip_sel_i 4 8
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.count_q -port D -portbit 0 -ctrl flip_sel_i 4 9
mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.count_q -port D -portbit 1 -ctrl flip_sel_i 4 10
depth4: mutate -mode inv -module qtm_fifo_flip_harness -cell $driver$u_fifo.count_q -port D -portbit 2 -ctrl flip_sel_i 4 11
prep -top qtm_fifo_flip_harness

[files]
../rtl/common/qtm_fifo.sv
fifo_flip_harness.sv
