-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/replicator/replicator.f
rtl/common/qtm_known_checker.sv
-f rtl/replicator/replicator_sva.f
dv/unit/replicator/tb_qtm_replicator.sv
