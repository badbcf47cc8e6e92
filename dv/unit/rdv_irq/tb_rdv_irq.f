-f rtl/pkg/pkg.f
rtl/common/qtm_fifo.sv
rtl/common/qtm_fifo_checker.sv
rtl/common/qtm_fifo_bind.sv
rtl/common/qtm_tworail_cell.sv
rtl/common/qtm_tworail_tree.sv
rtl/common/qtm_code_check.sv
rtl/common/qtm_code_check_checker.sv
rtl/common/qtm_code_check_bind.sv
rtl/csr/qtm_rdv_regs_if.sv
-f rtl/rdv_irq/rdv_irq.f
rtl/common/qtm_known_checker.sv
-f rtl/rdv_irq/rdv_irq_sva.f
dv/unit/rdv_irq/tb_rdv_irq.sv
