// Bind the access table handshake check

bind qtm_access_table qtm_known_checker #(
    .Width(6)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        prog.rd_valid,
        lookup.req_valid,
        lookup.ready,
        lookup.rsp_valid,
        evt.evt.valid,
        check.fatal
    })
);
