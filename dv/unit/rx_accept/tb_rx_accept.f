-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/macro_models.f
-f rtl/access_table/access_table.f
rtl/common/qtm_known_checker.sv
-f rtl/access_table/access_table_sva.f
-f rtl/rx_accept/rx_accept.f
-f rtl/rx_accept/rx_accept_sva.f
dv/unit/rx_accept/tb_rx_accept.sv
