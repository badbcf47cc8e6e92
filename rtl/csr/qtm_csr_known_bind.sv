// Bind the register block handshake check

bind qtm_csr qtm_known_checker #(
    .Width(14)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        apb_pready,
        acc_prog.rd_valid,
        node_upd.valid,
        node_upd.ready,
        local_regs.req_valid,
        local_regs.req_ready,
        local_regs.rsp_valid,
        cfg_evt.evt.valid,
        check.fatal,
        apb_psel,
        apb_penable,
        apb_pslverr,
        member_ctl.live_we,
        member_ctl.probation_we
    })
);
