-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/buf/buf.f
-f rtl/slice_port/slice_port.f
-f rtl/pio_voter/pio_voter.f
-f rtl/membership/membership.f
-f rtl/selfcheck/selfcheck.f
-f rtl/fabric_tx/fabric_tx.f
-f rtl/fabric_rx/fabric_rx.f
-f rtl/access_table/access_table.f
-f rtl/rx_accept/rx_accept.f
-f rtl/replicator/replicator.f
-f rtl/read_cmp/read_cmp.f
-f rtl/rdv_irq/rdv_irq.f
-f rtl/top/top.f
