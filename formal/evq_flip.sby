[options]
mode prove

[engines]
abc pdr

[script]
read_slang qtm_rdv_evq.sv evq_flip_harness.sv --top qtm_rdv_evq_flip_harness
hierarchy -top qtm_rdv_evq_flip_harness
proc
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.state_parity_q -port D -portbit 0 -ctrl flip_sel_i 4 1
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.write_ptr_q -port D -portbit 0 -ctrl flip_sel_i 4 2
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.write_ptr_q -port D -portbit 1 -ctrl flip_sel_i 4 3
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.read_ptr_q -port D -portbit 0 -ctrl flip_sel_i 4 4
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.read_ptr_q -port D -portbit 1 -ctrl flip_sel_i 4 5
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.count_q -port D -portbit 0 -ctrl flip_sel_i 4 6
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.count_q -port D -portbit 1 -ctrl flip_sel_i 4 7
mutate -mode inv -module qtm_rdv_evq_flip_harness -cell $driver$u_evq.count_q -port D -portbit 2 -ctrl flip_sel_i 4 8
prep -top qtm_rdv_evq_flip_harness

[files]
../rtl/rdv_irq/qtm_rdv_evq.sv
evq_flip_harness.sv
