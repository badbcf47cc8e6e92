rtl/rdv_irq/qtm_rdv_evq.sv
rtl/rdv_irq/qtm_rdv_irq.sv
