rtl/rdv_irq/qtm_rdv_irq_checker.sv
rtl/rdv_irq/qtm_rdv_irq_bind.sv
rtl/rdv_irq/qtm_rdv_evq_proof_checker.sv
rtl/rdv_irq/qtm_rdv_irq_known_bind.sv
