-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/macro_models.f
-f rtl/fabric_tx/fabric_tx.f
rtl/common/qtm_known_checker.sv
-f rtl/fabric_tx/fabric_tx_sva.f
dv/unit/fabric_tx/tb_tx_drain.sv
