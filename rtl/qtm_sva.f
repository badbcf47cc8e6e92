-f rtl/common/common_sva.f
-f rtl/buf/buf_sva.f
-f rtl/slice_port/slice_port_sva.f
-f rtl/pio_voter/pio_voter_sva.f
-f rtl/membership/membership_sva.f
-f rtl/selfcheck/selfcheck_sva.f
-f rtl/fabric_tx/fabric_tx_sva.f
-f rtl/fabric_rx/fabric_rx_sva.f
-f rtl/access_table/access_table_sva.f
-f rtl/rx_accept/rx_accept_sva.f
-f rtl/replicator/replicator_sva.f
-f rtl/read_cmp/read_cmp_sva.f
-f rtl/csr/csr_sva.f
-f rtl/rdv_irq/rdv_irq_sva.f
