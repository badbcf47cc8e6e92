// APB decode assertion binding

bind qtm_csr_apb qtm_csr_apb_checker checker_i (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_psel(apb_psel),
    .id_hit_i(id_hit),
    .group_hit_i({cfg_bus.hit, cmd_bus.hit, acc_bus.hit, evt_bus.hit}),
    .group_rdata_i({cfg_bus.rdata, cmd_bus.rdata, acc_bus.rdata, evt_bus.rdata})
);
