// Register block assertion binding

bind qtm_csr qtm_csr_checker checker_i (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .enable_i(cfg_o.enable),
    .live_we_i(member_ctl.live_we),
    .live_i(member.live),
    .joining_i(member.joining),
    .force_clear_i(force_clear_o),
    .soft_reset_req_i({
      slice2_ctl.soft_reset_req, slice1_ctl.soft_reset_req, slice0_ctl.soft_reset_req
    }),
    .soft_reset_done_i({
      slice2_ctl.soft_reset_done, slice1_ctl.soft_reset_done, slice0_ctl.soft_reset_done
    }),
    .commit_i(acc_prog.commit),
    .rd_req_i(acc_prog.rd_req),
    .table_busy_i(acc_prog.busy),
    .node_valid_i(node_upd.valid),
    .node_ready_i(node_upd.ready),
    .node_cmd_i({node_upd.op, node_upd.node, node_upd.port}),
    .local_req_valid_i(local_regs.req_valid),
    .local_req_ready_i(local_regs.req_ready),
    .local_rsp_valid_i(local_regs.rsp_valid)
);
