-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/fabric_rx/fabric_rx.f
-f rtl/common/common_sva.f
-f rtl/fabric_rx/fabric_rx_sva.f
dv/unit/fabric_rx/tb_fabric_rx.sv
